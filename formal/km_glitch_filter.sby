# Glitch filter: the filtered level changes only after FILTER_LEN equal samples, and always after them.
# prove: smtbmc k-induction and abc pdr in parallel; the first proof wins. Two pins, FILTER_LEN 2, 3 and 8.
[tasks]
prove_len2 len2
prove_len3 len3
prove_len8 len8
cover_len3 len3

[options]
prove_len2: mode prove
prove_len2: depth 4
prove_len3: mode prove
prove_len3: depth 5
prove_len8: mode prove
prove_len8: depth 10
cover_len3: mode cover
cover_len3: depth 12

[engines]
prove_len2: smtbmc yices
prove_len2: abc pdr
prove_len3: smtbmc yices
prove_len3: abc pdr
prove_len8: smtbmc yices
prove_len8: abc pdr
cover_len3: smtbmc yices

[script]
len2: read_slang -DSYNTHESIS km_pkg.sv km_glitch_filter.sv km_glitch_filter_props.sv --top km_glitch_filter_props -G PINS=2 -G FILTER_LEN=2
len3: read_slang -DSYNTHESIS km_pkg.sv km_glitch_filter.sv km_glitch_filter_props.sv --top km_glitch_filter_props -G PINS=2 -G FILTER_LEN=3
len8: read_slang -DSYNTHESIS km_pkg.sv km_glitch_filter.sv km_glitch_filter_props.sv --top km_glitch_filter_props -G PINS=2 -G FILTER_LEN=8
prep -top km_glitch_filter_props

[files]
../rtl/km_pkg.sv
../rtl/km_glitch_filter.sv
km_glitch_filter_props.sv
