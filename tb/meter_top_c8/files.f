-f tb/meter_top/files.f
tb/meter_top_c8/tb_meter_top_c8.sv
