# Pin front end: accepted bus cycles at least 2 x FILTER_LEN core cycles apart (the aligner's rate assumption).
# prove: smtbmc k-induction and abc pdr in parallel; the first proof wins. One data pin, MAX_PERIOD = 15.
[tasks]
prove_len2 len2 prove
prove_len3 len3 prove
cover_len2 len2 cover

[options]
prove: mode prove
prove: depth 8
prove: timeout 300
cover: mode cover
cover: depth 20
cover: timeout 300

[engines]
prove: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
--pycode-begin--
flen = 3 if "len3" in tags else 2
output("read_slang -DSYNTHESIS km_pkg.sv km_sync_2ff.sv km_glitch_filter.sv km_edge_qualifier.sv "
       "km_pin_frontend.sv km_pin_frontend_props.sv --top km_pin_frontend_props -G WIDTH=1 "
       "-G FILTER_LEN=%d -G MAX_PERIOD=15" % flen)
--pycode-end--
prep -top km_pin_frontend_props

[files]
../rtl/km_pkg.sv
../rtl/km_sync_2ff.sv
../rtl/km_glitch_filter.sv
../rtl/km_edge_qualifier.sv
../rtl/km_pin_frontend.sv
km_pin_frontend_props.sv
