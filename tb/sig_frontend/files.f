rtl/km_pkg.sv
rtl/km_sync_2ff.sv
rtl/km_glitch_filter.sv
rtl/sig/sig_pkg.sv
rtl/sig/sig_frontend.sv
rtl/sig/sig_gate.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/sig_gate/sg_model_pkg.sv
tb/sig_frontend/sfe_model_pkg.sv
tb/sig_frontend/sfe_env.sv
tb/sig_frontend/tb_sig_frontend.sv
