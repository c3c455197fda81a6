# kestrel_meter timing constraints: one 400 MHz core clock (ASAP7 units: ps, fF).
set clk_period 2500
create_clock -name core_clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Synchronous ports (AXI4-Lite, AXI4-Stream, reset, interrupt). The logic outside the block may take up to 30%
# of the period on each side (-max). At the fastest, a neighbouring flop drives an input with no logic between
# (-min 0), and a receiving flop needs 25 ps of hold after the edge (-min -25), so hold is checked and
# repaired at every port. Inputs are driven by a BUFx2 cell; outputs drive 4 fF (a few gate inputs and a short
# wire).
set io_max_delay  [expr {$clk_period * 0.3}]
set in_min_delay  0
set out_min_delay -25
set sync_inputs   [get_ports {i_rst_n i_axil_* i_axis_tready}]
set sync_outputs  [get_ports {o_axil_* o_axis_* o_irq}]
set_input_delay  -max $io_max_delay  -clock core_clk $sync_inputs
set_input_delay  -min $in_min_delay  -clock core_clk $sync_inputs
set_output_delay -max $io_max_delay  -clock core_clk $sync_outputs
set_output_delay -min $out_min_delay -clock core_clk $sync_outputs
set_load 4 $sync_outputs

# The oscillator inputs are asynchronous to i_clk by design: each enters a two-flop synchronizer
# (km_sync_2ff), so no clock relation exists to check and hold is not checked on them. Their delay to the
# first flop is bounded instead, with clock latency ignored, to a fifth of a sample (500 ps), so an edge is seen
# in the sample it arrives in or the next. The channels are independent: make pnr_report prints the bound's
# slack and the delays, and their spread means nothing here.
set async_max_delay [expr {$clk_period * 0.2}]
set async_inputs    [get_ports {i_osc*}]
set_input_delay 0 -clock core_clk $async_inputs
set_max_delay -ignore_clock_latency $async_max_delay -from $async_inputs
set_false_path -hold -from $async_inputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $sync_inputs $async_inputs]
