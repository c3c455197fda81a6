rtl/km_pkg.sv
rtl/km_strobe_sampler.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/strobe_sampler/ss_model_pkg.sv
tb/strobe_sampler/tb_strobe_sampler.sv
