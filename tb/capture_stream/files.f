rtl/km_pkg.sv
rtl/model/fakeram_256x128.sv
rtl/km_ram_1rw.sv
rtl/km_capture_ctrl.sv
rtl/km_stream_out.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/capture_stream/cs_model.sv
tb/capture_stream/cs_env.sv
tb/capture_stream/tb_capture_stream.sv
