rtl/km_pkg.sv
rtl/sig/sig_pkg.sv
rtl/sig/sig_gate.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/sig_gate/sg_model_pkg.sv
tb/sig_gate/sg_tests_pkg.sv
tb/sig_gate/sg_env.sv
tb/sig_gate/tb_sig_gate.sv
