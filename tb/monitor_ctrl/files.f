rtl/km_pkg.sv
rtl/km_monitor_ctrl.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/monitor_ctrl/mon_model.sv
tb/monitor_ctrl/tb_monitor_ctrl.sv
