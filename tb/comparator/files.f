rtl/km_pkg.sv
rtl/km_comparator.sv
tb/comparator/cmp_model.sv
tb/comparator/tb_comparator.sv
