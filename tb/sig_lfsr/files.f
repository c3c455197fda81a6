rtl/km_pkg.sv
rtl/sig/sig_pkg.sv
rtl/sig/sig_lfsr.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/sig_lfsr/sl_model_pkg.sv
tb/sig_lfsr/sl_env.sv
tb/sig_lfsr/tb_sig_lfsr.sv
