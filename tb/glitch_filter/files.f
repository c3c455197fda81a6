rtl/km_pkg.sv
rtl/km_glitch_filter.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/glitch_filter/gf_model_pkg.sv
tb/glitch_filter/tb_glitch_filter.sv
