rtl/busdec/busdec_pkg.sv
rtl/model/fakeram_256x128.sv
tb/common/km_bench_pkg.sv
tb/common/km_bench_clock.sv
tb/common/km_axil_if.sv
tb/common/km_axil_master_pkg.sv
tb/busdec_frontend/bdfe_model_pkg.sv
tb/busdec_cycle/bdcy_model_pkg.sv
tb/busdec_filter/bdfl_model_pkg.sv
tb/busdec_top/bd_ref_pkg.sv
tb/busdec_top/bd_z80_if.sv
tb/busdec_top/bd_z80_pkg.sv
tb/busdec_top/tb_busdec_top.sv
tb/gate/busdec_gate_records.sv
tb/gate/asap7_dff_verilator.v
