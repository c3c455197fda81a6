# Planted replay register-file fault against the unmodified RTL: gold is the repository's RTL (copied to gold/ by
# tests/mutants.sh), gate the mutated copy (rtl/), both replay_regs with its AXI4-Lite slave port.
[gold]
read_slang --top replay_regs gold/rtl/replay/replay_pkg.sv gold/rtl/km_axil_slave.sv gold/rtl/replay/replay_regs.sv
prep -top replay_regs
memory_map

[gate]
read_slang --top replay_regs rtl/replay/replay_pkg.sv rtl/km_axil_slave.sv rtl/replay/replay_regs.sv
prep -top replay_regs
memory_map

# The legality flag is read only when the port presents a write, and the port's AW and W holding flags reset
# with it: keep the flag, the write decision made from it and both holding flags out of the matching, so that
# the partition holds the reset relation between them; the whole unit is one partition.
[match *]
gold-nomatch table_legal_r
gold-nomatch wr_ok
gold-nomatch wr_error
gold-nomatch u_port.aw_held_r
gold-nomatch u_port.w_held_r

[collect *]
group *

[strategy sat]
use sat
depth 2
