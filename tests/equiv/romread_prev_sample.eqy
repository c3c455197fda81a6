# Planted ROM reader sampler fault against the unmodified RTL: gold is the repository's RTL (copied to
# gold/ by tests/mutants.sh), gate the mutated copy (rtl/), both under tests/equiv/romread_sample_window.sv.
[gold]
read_slang --top romread_sample_window gold/rtl/km_pkg.sv gold/rtl/km_sync_2ff.sv gold/rtl/romread/romread_pkg.sv gold/rtl/romread/romread_sample.sv tests/equiv/romread_sample_window.sv
prep -top romread_sample_window

[gate]
read_slang --top romread_sample_window rtl/km_pkg.sv rtl/km_sync_2ff.sv rtl/romread/romread_pkg.sv rtl/romread/romread_sample.sv tests/equiv/romread_sample_window.sv
prep -top romread_sample_window

# The previous sample is read only by a sample that is not its read's first, and the cycle before such a
# sample held a sample: keep the previous-sample register, the strobe pipeline and the harness's window flag
# out of the matching, so that the proof reaches from the previous sample's reader back to the strobes.
[match *]
gold-nomatch u_sample.prev_*
gold-nomatch u_sample.s1_*
gold-nomatch u_sample.s2_*
gold-nomatch u_sample.data_sample
gold-nomatch u_sample.run_diff
gold-nomatch u_sample.flush
gold-nomatch u_sample.i_sample_first
gold-nomatch window_open_r
gold-nomatch sample_first

# One partition, k-induction with smtbmc and x-propagation. eqy's sat strategy is not used: on these
# harnesses its base case finds no counterexample even for a plainly non-equivalent fault.
[collect *]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 6
