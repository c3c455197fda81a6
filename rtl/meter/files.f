rtl/km_pkg.sv
rtl/km_sync_2ff.sv
rtl/km_glitch_filter.sv
rtl/meter/meter_pkg.sv
rtl/meter/meter_mul.sv
rtl/meter/meter_div_engine.sv
rtl/meter/meter_arbiter.sv
rtl/meter/meter_fifo.sv
rtl/meter/meter_channel.sv
rtl/meter/meter_divider.sv
rtl/meter/meter_result.sv
rtl/meter/meter_regs.sv
rtl/meter/kestrel_meter.sv
