# Planted ROM reader sampler fault against the unmodified RTL: gold is the repository's RTL (copied to
# gold/ by tests/mutants.sh), gate the mutated copy (rtl/), both under tests/equiv/romread_datapath.sv.
[gold]
read_slang --top romread_datapath gold/rtl/km_pkg.sv gold/rtl/km_sync_2ff.sv gold/rtl/romread/romread_pkg.sv gold/rtl/romread/romread_sample.sv gold/rtl/romread/romread_check.sv gold/rtl/romread/romread_pack.sv tests/equiv/romread_datapath.sv
prep -top romread_datapath

[gate]
read_slang --top romread_datapath rtl/km_pkg.sv rtl/km_sync_2ff.sv rtl/romread/romread_pkg.sv rtl/romread/romread_sample.sv rtl/romread/romread_check.sv rtl/romread/romread_pack.sv tests/equiv/romread_datapath.sv
prep -top romread_datapath

# The word-last flag is read only together with its word's valid bit, a register loaded in the same cycle as
# the flag: keep the flag, the valid bit and the packer's beat decisions (beat_complete, push) out of the
# matching, so that the proof reaches from the flag's readers back to the valid bit's load.
[match *]
gold-nomatch word_last
gold-nomatch u_sample.word_last_*
gold-nomatch u_sample.o_word_last
gold-nomatch word_valid
gold-nomatch u_sample.word_valid_*
gold-nomatch u_sample.o_word_valid
gold-nomatch u_check.i_word_valid
gold-nomatch u_pack.i_word_last
gold-nomatch u_pack.i_word_valid
gold-nomatch u_pack.beat_complete
gold-nomatch u_pack.push

# One partition, k-induction with smtbmc and x-propagation. eqy's sat strategy is not used: on these
# harnesses its base case finds no counterexample even for a plainly non-equivalent fault.
[collect *]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 6
