-f rtl/meter/files.f
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/meter_channel/mch_model_pkg.sv
tb/meter_channel/tb_meter_channel.sv
