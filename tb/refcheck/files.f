rtl/km_pkg.sv
tb/top/km_ref_pkg.sv
tb/refcheck/tb_refcheck.sv
