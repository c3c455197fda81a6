# Edge qualifier: accept, violation and timeout pulses against the specification's state table.
# prove: smtbmc k-induction (with the helper invariants) and abc pdr in parallel; the first proof wins.
# Depth 8: the base case reaches a clear pulse in a violation's cycle (step 6) and the count after it.
[tasks]
prove     max15
prove_max4096 max4096
cover     max15

[options]
prove: mode prove
prove: depth 8
prove: timeout 300
prove_max4096: mode prove
prove_max4096: depth 8
prove_max4096: timeout 300
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
prove: abc pdr
prove_max4096: smtbmc yices
prove_max4096: abc pdr
cover: smtbmc yices

[script]
max15:   read_slang -DSYNTHESIS -DKIND_HELPERS km_pkg.sv km_edge_qualifier.sv km_edge_qualifier_props.sv --top km_edge_qualifier_props -G MAX_PERIOD=15
max4096: read_slang -DSYNTHESIS -DKIND_HELPERS km_pkg.sv km_edge_qualifier.sv km_edge_qualifier_props.sv --top km_edge_qualifier_props -G MAX_PERIOD=4096
prep -top km_edge_qualifier_props

[files]
../rtl/km_pkg.sv
../rtl/km_edge_qualifier.sv
km_edge_qualifier_props.sv
