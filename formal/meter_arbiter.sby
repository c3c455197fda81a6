# Round-robin arbiter: the grant is the specified round robin (first requester after the last grant), one-hot
# or zero, only to a requester, only when ready and not clearing, always when ready with a request; a channel
# that keeps requesting sees at most CHANNELS-1 grants to others (no starvation).
# prove: smtbmc k-induction (with the helper invariants) and abc pdr in parallel; the first proof wins.
[tasks]
prove_ch1  ch1 prove
prove_ch2  ch2 prove
prove_ch3  ch3 prove
prove_ch4  ch4 prove
prove_ch8  ch8 prove
cover_ch4  ch4 cover_mode

[options]
prove: mode prove
prove: depth 2
prove: timeout 300
cover_mode: mode cover
cover_mode: depth 12

[engines]
prove: smtbmc yices
prove: abc pdr
cover_mode: smtbmc yices

[script]
ch1: read_slang -DSYNTHESIS -DKIND_HELPERS meter_pkg.sv meter_arbiter.sv meter_arbiter_props.sv --top meter_arbiter_props -G CHANNELS=1
ch2: read_slang -DSYNTHESIS -DKIND_HELPERS meter_pkg.sv meter_arbiter.sv meter_arbiter_props.sv --top meter_arbiter_props -G CHANNELS=2
ch3: read_slang -DSYNTHESIS -DKIND_HELPERS meter_pkg.sv meter_arbiter.sv meter_arbiter_props.sv --top meter_arbiter_props -G CHANNELS=3
ch4: read_slang -DSYNTHESIS -DKIND_HELPERS meter_pkg.sv meter_arbiter.sv meter_arbiter_props.sv --top meter_arbiter_props -G CHANNELS=4
ch8: read_slang -DSYNTHESIS -DKIND_HELPERS meter_pkg.sv meter_arbiter.sv meter_arbiter_props.sv --top meter_arbiter_props -G CHANNELS=8
prep -top meter_arbiter_props

[files]
../rtl/meter/meter_pkg.sv
../rtl/meter/meter_arbiter.sv
meter_arbiter_props.sv
