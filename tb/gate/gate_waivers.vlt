`verilator_config
// The routed netlist is the top level synthesized at its default parameters and keeps no parameter list, so
// the top-level bench's parameter overrides (the same default values) have nothing to bind to.
lint_off -rule PINNOTFOUND -file "*tb/top/tb_top.sv" -match "Parameter not found: *"
