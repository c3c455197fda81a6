rtl/km_pkg.sv
rtl/km_comparator.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/comparator/cmp_model.sv
tb/comparator/tb_comparator.sv
