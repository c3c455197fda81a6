# Signature path (gate, LFSR bank, results): no result without a START then a STOP, the reported signature is the
# LFSR of the closing cycle, nothing reported for a timed-out gate.
# prove: smtbmc k-induction (with the helper invariants) and abc pdr in parallel; the first proof wins.
[tasks]
prove_ch1 ch1 prove
prove_ch2 ch2 prove
cover_ch2 ch2 cover_mode

[options]
prove: mode prove
prove: depth 4
prove: timeout 300
cover_mode: mode cover
cover_mode: depth 20

[engines]
prove: smtbmc yices
prove: abc pdr
cover_mode: smtbmc yices

[script]
ch1: read_slang -DSYNTHESIS -DKIND_HELPERS sig_pkg.sv sig_gate.sv sig_lfsr.sv sig_result.sv sig_result_props.sv --top sig_result_props -G CHANNELS=1 -G GATE_W=4
ch2: read_slang -DSYNTHESIS -DKIND_HELPERS sig_pkg.sv sig_gate.sv sig_lfsr.sv sig_result.sv sig_result_props.sv --top sig_result_props -G CHANNELS=2 -G GATE_W=4
prep -top sig_result_props

[files]
../rtl/sig/sig_pkg.sv
../rtl/sig/sig_gate.sv
../rtl/sig/sig_lfsr.sv
../rtl/sig/sig_result.sv
sig_result_props.sv
