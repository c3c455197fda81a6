# LFSR bank: every channel's register equals a bitwise reference LFSR fed the same clear, shift and data.
# prove: smtbmc k-induction and abc pdr in parallel; the first proof wins.
[tasks]
prove_ch1  ch1 prove
prove_ch2  ch2 prove
prove_ch32 ch32 prove
cover_ch2  ch2 cover_mode

[options]
prove: mode prove
prove: depth 2
prove: timeout 300
cover_mode: mode cover
cover_mode: depth 24

[engines]
prove: smtbmc yices
prove: abc pdr
cover_mode: smtbmc yices

[script]
ch1:  read_slang -DSYNTHESIS sig_pkg.sv sig_lfsr.sv sig_lfsr_props.sv --top sig_lfsr_props -G CHANNELS=1
ch2:  read_slang -DSYNTHESIS sig_pkg.sv sig_lfsr.sv sig_lfsr_props.sv --top sig_lfsr_props -G CHANNELS=2
ch32: read_slang -DSYNTHESIS sig_pkg.sv sig_lfsr.sv sig_lfsr_props.sv --top sig_lfsr_props -G CHANNELS=32
prep -top sig_lfsr_props

[files]
../rtl/sig/sig_pkg.sv
../rtl/sig/sig_lfsr.sv
sig_lfsr_props.sv
