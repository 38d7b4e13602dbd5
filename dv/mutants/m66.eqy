# Equivalence of mutant m66 with the unchanged link input, at a reduced build of four layers, two
# segments per link and one store read port. The mutant resets deadline_qidx_q to
# ones. The entry is loaded at every processed ev_open and read only to end deadline_wait_q, which
# only such an open sets, so the reset value is never read. The harness brings the entry out as
# deadline_seen_o while the link waits.
#
# deadline_qidx_q is left unmatched and kept in one partition with deadline_wait_q and the harness
# output. The induction then sees deadline_seen_o equal in the steps before, which makes the entry
# equal whenever the close compares it.

[gold]
read_slang -DSYNTHESIS gold/tt_pkg.sv gold/tt_fifo.sv gold/tt_projection.sv gold/tt_link_input.sv m66_waiting.sv --top tt_link_input_waiting
prep -top tt_link_input_waiting
memory_map
opt

[gate]
read_slang -DSYNTHESIS gate/tt_pkg.sv gate/tt_fifo.sv gate/tt_projection.sv gate/tt_link_input.sv m66_waiting.sv --top tt_link_input_waiting
prep -top tt_link_input_waiting
memory_map
opt

[match tt_link_input_waiting]
gold-nomatch u_link.deadline_qidx_q

# The configuration ports of the link are the harness inputs under another name, and matched bit by
# bit they gave 6,648 of the 7,585 partitions.
gold-nomatch u_link.evcfg_i
gold-nomatch u_link.xcfg_i

[collect tt_link_input_waiting]
group deadline_seen_o,u_link.deadline_wait_q,u_link.deadline_qidx_q

[strategy simple]
use sat
depth 2

[strategy induction]
use sby
engine smtbmc yices
depth 2
