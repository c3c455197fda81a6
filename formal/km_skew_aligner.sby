# Skew aligner: skew bound and loss, FIFO overflow, pop order, index order, no pair after the loss.
# prove: smtbmc k-induction (with the helper invariants) and abc pdr in parallel; the first proof wins.
# WIDTH = 2 and FILTER_LEN = 2 (the fastest legal bus-cycle rate); the control group for every legal MAX_SKEW.
[tasks]
control_skew1 control skew1 prove
control_skew2 control skew2 prove
control_skew3 control skew3 prove
control_skew4 control skew4 prove
control_skew5 control skew5 prove
control_skew6 control skew6 prove
control_skew7 control skew7 prove
index_skew2   index skew2 prove
index_skew4   index skew4 prove
data_skew2    control index data skew2 prove
data_skew4    control index data skew4 prove
cover_skew2   control index data skew2 cover
cover_skew4   control index data skew4 cover

[options]
prove: mode prove
prove: depth 6
prove: timeout 300
cover: mode cover
cover: depth 24
cover: timeout 300

[engines]
prove: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
--pycode-begin--
defs = []
if "control" in tags: defs.append("-DPROPS_CONTROL")
if "index" in tags: defs.append("-DPROPS_INDEX")
if "data" in tags: defs.append("-DPROPS_DATA")
skew = ([k for k in range(1, 8) if ("skew%d" % k) in tags] + [2])[0]
output("read_slang -DSYNTHESIS -DKIND_HELPERS %s km_pkg.sv km_skew_aligner.sv km_skew_aligner_props.sv "
       "--top km_skew_aligner_props -G WIDTH=2 -G FILTER_LEN=2 -G MAX_SKEW=%d" % (" ".join(defs), skew))
--pycode-end--
prep -top km_skew_aligner_props

[files]
../rtl/km_pkg.sv
../rtl/km_skew_aligner.sv
km_skew_aligner_props.sv
