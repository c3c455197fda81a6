# Planted cycle-decoder fault against the unmodified RTL: gold is the repository's RTL (copied to gold/ by
# tests/mutants.sh), gate the mutated copy (rtl/), busdec_cycle alone with every input free.
[gold]
read_slang --top busdec_cycle gold/rtl/busdec/busdec_pkg.sv gold/rtl/busdec/busdec_cycle.sv
prep -top busdec_cycle

[gate]
read_slang --top busdec_cycle rtl/busdec/busdec_pkg.sv rtl/busdec/busdec_cycle.sv
prep -top busdec_cycle

# The pending-change time is read only while a change is pending (spend_r not 0). A change becomes pending
# only at a trailing edge with nothing pending, which loads the time, and the cycle after a trailing edge is
# idle, so it is never one. Keep the time out of the matching and the unit in one partition, so that the
# induction holds its relation to the pending set and the cycle state, which stay matched.
[match *]
gold-nomatch spend_ts_*

[collect *]
group *

[strategy sat]
use sat
depth 4
