# Divider engine: at done, dividend = quotient x divisor + remainder with remainder below the divisor,
# overflow exactly when the quotient does not fit (zero divisor included) and then saturated, the quotient
# zero above bit Q-1, done exactly 2 x (Q + 1) cycles after the start, for every Q of 1..QUO_W. Scaled through
# DIVISOR_W and QUO_W (8 x 8 did not close within 300 s).
# prove: smtbmc k-induction (with the helper invariants) and abc pdr in parallel; the first proof wins.
[tasks]
prove_w4   w4 prove
prove_w5   w5 prove
prove_w6   w6 prove
prove_d8q4 d8q4 prove
prove_d4q8 d4q8 prove
cover_w4   w4 cover_mode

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
w4: read_slang -DSYNTHESIS -DKIND_HELPERS meter_div_engine.sv meter_divider_props.sv --top meter_divider_props -G DIVISOR_W=4 -G QUO_W=4
w6: read_slang -DSYNTHESIS -DKIND_HELPERS meter_div_engine.sv meter_divider_props.sv --top meter_divider_props -G DIVISOR_W=6 -G QUO_W=6
w5: read_slang -DSYNTHESIS -DKIND_HELPERS meter_div_engine.sv meter_divider_props.sv --top meter_divider_props -G DIVISOR_W=5 -G QUO_W=5
d8q4: read_slang -DSYNTHESIS -DKIND_HELPERS meter_div_engine.sv meter_divider_props.sv --top meter_divider_props -G DIVISOR_W=8 -G QUO_W=4
d4q8: read_slang -DSYNTHESIS -DKIND_HELPERS meter_div_engine.sv meter_divider_props.sv --top meter_divider_props -G DIVISOR_W=4 -G QUO_W=8
prep -top meter_divider_props

[files]
../rtl/meter/meter_div_engine.sv
meter_divider_props.sv
