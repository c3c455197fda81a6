# Planted aligner fault against the unmodified RTL: gold is the repository's RTL (copied to gold/ by
# tests/mutants.sh), gate the mutated copy (rtl/), both under tests/equiv/eq_arm_aligner.sv.
[gold]
read_slang --top eq_arm_aligner gold/rtl/km_pkg.sv gold/rtl/km_monitor_ctrl.sv gold/rtl/km_skew_aligner.sv tests/equiv/eq_arm_aligner.sv
prep -top eq_arm_aligner

[gate]
read_slang --top eq_arm_aligner rtl/km_pkg.sv rtl/km_monitor_ctrl.sv rtl/km_skew_aligner.sv tests/equiv/eq_arm_aligner.sv
prep -top eq_arm_aligner

# The arm-cycle relation (run start only in an idle cycle) lives in the monitor's state: keep the arm nets and
# the aligner's pop decisions out of the matching, so that each partition reaches back to that state.
[match *]
gold-nomatch *run_start*
gold-nomatch *armed*
gold-nomatch u_aligner.pop_a
gold-nomatch u_aligner.pop_b
gold-nomatch u_aligner.pop_pair
gold-nomatch u_aligner.nonempty_*
gold-nomatch u_aligner.o_*
gold-nomatch u_monitor.o_*

[strategy sat]
use sat
depth 1
