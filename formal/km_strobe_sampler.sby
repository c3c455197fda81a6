# Strobe sampler: within a run, bus cycles keep the accept spacing of 2 x FILTER_LEN (the aligner's rate).
# prove: smtbmc k-induction and abc pdr in parallel; the first proof wins. One data pin, FILTER_LEN = 2.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
prove: timeout 300
cover: mode cover
cover: depth 24
cover: timeout 300

[engines]
prove: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS km_pkg.sv km_strobe_sampler.sv km_strobe_sampler_props.sv --top km_strobe_sampler_props -G WIDTH=1 -G FILTER_LEN=2
prep -top km_strobe_sampler_props

[files]
../rtl/km_pkg.sv
../rtl/km_strobe_sampler.sv
km_strobe_sampler_props.sv
