# Result FIFO: never overflows (a push while full is not taken, occupancy never above DEPTH), count and flags
# as the specification's queue, and the head always the oldest entry (data order). WIDTH 2, DEPTH 2 to 16.
# prove: smtbmc k-induction (with the helper invariants) and abc pdr in parallel; the first proof wins.
[tasks]
prove_depth2  depth2 prove
prove_depth4  depth4 prove
prove_depth8  depth8 prove
prove_depth16 depth16 prove
cover_depth4  depth4 cover_mode

[options]
prove: mode prove
prove: depth 2
prove: timeout 300
cover_mode: mode cover
cover_mode: depth 16

[engines]
prove: smtbmc yices
prove: abc pdr
cover_mode: smtbmc yices

[script]
depth2:  read_slang -DSYNTHESIS -DKIND_HELPERS meter_fifo.sv meter_fifo_props.sv --top meter_fifo_props -G WIDTH=2 -G DEPTH=2
depth4:  read_slang -DSYNTHESIS -DKIND_HELPERS meter_fifo.sv meter_fifo_props.sv --top meter_fifo_props -G WIDTH=2 -G DEPTH=4
depth8:  read_slang -DSYNTHESIS -DKIND_HELPERS meter_fifo.sv meter_fifo_props.sv --top meter_fifo_props -G WIDTH=2 -G DEPTH=8
depth16: read_slang -DSYNTHESIS -DKIND_HELPERS meter_fifo.sv meter_fifo_props.sv --top meter_fifo_props -G WIDTH=2 -G DEPTH=16
prep -top meter_fifo_props

[files]
../rtl/meter/meter_fifo.sv
meter_fifo_props.sv
