rtl/km_pkg.sv
rtl/km_edge_qualifier.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/edge_qualifier/eq_model_pkg.sv
tb/edge_qualifier/tb_edge_qualifier.sv
