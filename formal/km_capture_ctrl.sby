# Capture ring: no write reaches an unread slot (pre-trigger records stay intact), ring order, oldest-first
# reads, shared SRAM port. prove: smtbmc k-induction (with helpers) and abc pdr in parallel; first proof wins.
# DEPTH = 4 and 8.
[tasks]
prove_depth4 depth4 prove
prove_depth8 depth8 prove
cover_depth4 depth4 cover

[options]
prove: mode prove
prove: depth 4
prove: timeout 300
cover: mode cover
cover: depth 16
cover: timeout 300

[engines]
prove: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
depth4: read_slang -DSYNTHESIS -DKIND_HELPERS km_pkg.sv km_capture_ctrl.sv km_capture_ctrl_props.sv --top km_capture_ctrl_props -G DEPTH=4
depth8: read_slang -DSYNTHESIS -DKIND_HELPERS km_pkg.sv km_capture_ctrl.sv km_capture_ctrl_props.sv --top km_capture_ctrl_props -G DEPTH=8
prep -top km_capture_ctrl_props

[files]
../rtl/km_pkg.sv
../rtl/km_capture_ctrl.sv
km_capture_ctrl_props.sv
