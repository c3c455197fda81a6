rtl/km_pkg.sv
rtl/km_skew_aligner.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/skew_aligner/al_model_pkg.sv
tb/skew_aligner/tb_skew_aligner.sv
