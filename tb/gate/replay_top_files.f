rtl/replay/replay_pkg.sv
rtl/model/fakeram_256x128.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/common/km_axil_if.sv
tb/common/km_axil_master_pkg.sv
tb/replay_seq/replay_seq_model_pkg.sv
tb/replay_timing/replay_timing_model_pkg.sv
tb/replay_compare/replay_compare_model_pkg.sv
tb/replay_top/replay_ref_pkg.sv
tb/replay_top/replay_chip_pkg.sv
tb/replay_top/replay_chip.sv
tb/replay_top/replay_axis_source.sv
tb/replay_top/replay_axis_sink.sv
+incdir+tb/replay_top
tb/replay_top/tb_replay_top.sv
tb/gate/asap7_dff_verilator.v
