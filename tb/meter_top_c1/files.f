-f tb/meter_top/files.f
tb/meter_top_c1/tb_meter_top_c1.sv
