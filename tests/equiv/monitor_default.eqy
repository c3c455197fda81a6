# Planted monitor-control fault against the unmodified RTL: gold is the repository's RTL (copied to gold/ by
# tests/mutants.sh), gate the mutated copy (rtl/). The state register stays out of the matching and the whole
# unit is one partition with the state on its outputs (o_state), so the proof is an induction over that state.
[gold]
read_slang --top km_monitor_ctrl gold/rtl/km_pkg.sv gold/rtl/km_monitor_ctrl.sv
prep -top km_monitor_ctrl

[gate]
read_slang --top km_monitor_ctrl rtl/km_pkg.sv rtl/km_monitor_ctrl.sv
prep -top km_monitor_ctrl

[match *]
gold-nomatch state_r
gold-nomatch state_nxt

[collect *]
group *

[strategy sat]
use sat
depth 4
