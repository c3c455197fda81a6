rtl/romread/romread_pkg.sv
+incdir+tb/romread_top
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/common/km_axil_if.sv
tb/common/km_axil_master_pkg.sv
tb/romread_top/rr_board_pkg.sv
tb/romread_top/rr_crc_ref_pkg.sv
tb/romread_top/rr_model_pkg.sv
tb/romread_top/rr_rom_model.sv
tb/romread_top/rr_axis_sink.sv
tb/romread_top/tb_romread_top.sv
tb/gate/asap7_dff_verilator.v
