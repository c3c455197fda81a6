rtl/meter/meter_pkg.sv
rtl/meter/meter_mul.sv
rtl/meter/meter_div_engine.sv
rtl/meter/meter_arbiter.sv
rtl/meter/meter_divider.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/meter_divider/mdiv_ref_pkg.sv
tb/meter_divider/mdiv_env.sv
tb/meter_divider/tb_meter_divider.sv
