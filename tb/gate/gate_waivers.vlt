`verilator_config
// A netlist is the top level synthesized at its default parameters and keeps no parameter list, so each
// top-level bench's parameter overrides (the same default values) have nothing to bind to.
lint_off -rule PINNOTFOUND -file "*tb/top/tb_top.sv" -match "Parameter not found: *"
lint_off -rule PINNOTFOUND -file "*tb/sig_top/tb_sig_top.sv" -match "Parameter not found: *"
lint_off -rule PINNOTFOUND -file "*tb/meter_top/tb_meter_top.sv" -match "Parameter not found: *"
lint_off -rule PINNOTFOUND -file "*tb/replay_top/tb_replay_top.sv" -match "Parameter not found: *"
lint_off -rule PINNOTFOUND -file "*tb/busdec_top/tb_busdec_top.sv" -match "Parameter not found: *"
lint_off -rule PINNOTFOUND -file "*tb/romread_top/tb_romread_top.sv" -match "Parameter not found: *"
