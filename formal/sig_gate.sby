# Gate control: legal transitions and the state machine, no completed gate without a START then a STOP,
# GATE_TIMEOUT exactly at MAX_GATE; the clock decisions (taken, CLOCK_FAST, count) in their own tasks.
# prove: smtbmc k-induction (with the helper invariants) and abc pdr in parallel; the first proof wins.
[tasks]
control_w4 w4 control
control_w6 w6 control
clock_w4   w4c clock
clock_w6   w6c clock
cover_w4   w4c cover_mode

[options]
control: mode prove
control: depth 4
control: timeout 300
clock: mode prove
clock: depth 4
clock: timeout 300
cover_mode: mode cover
cover_mode: depth 24

[engines]
control: smtbmc yices
control: abc pdr
clock: smtbmc yices
clock: abc pdr
cover_mode: smtbmc yices

[script]
w4:  read_slang -DSYNTHESIS -DKIND_HELPERS sig_pkg.sv sig_gate.sv sig_gate_props.sv --top sig_gate_props -G GATE_W=4
w6:  read_slang -DSYNTHESIS -DKIND_HELPERS sig_pkg.sv sig_gate.sv sig_gate_props.sv --top sig_gate_props -G GATE_W=6
w4c: read_slang -DSYNTHESIS -DKIND_HELPERS -DCLOCK_PROPS sig_pkg.sv sig_gate.sv sig_gate_props.sv --top sig_gate_props -G GATE_W=4
w6c: read_slang -DSYNTHESIS -DKIND_HELPERS -DCLOCK_PROPS sig_pkg.sv sig_gate.sv sig_gate_props.sv --top sig_gate_props -G GATE_W=6
prep -top sig_gate_props

[files]
../rtl/sig/sig_pkg.sv
../rtl/sig/sig_gate.sv
sig_gate_props.sv
