# Equivalence of mutant m09 with the unchanged formatter, seen at its ports. The mutant loads
# trk_done_o in every cycle except the summary cycle, so the two copies differ while
# trk_done_valid_o is low. The flops of trk_done_o are left unmatched, and the harness compares
# trk_done_o only while trk_done_valid_o is asserted, which is all that the receiver may read.

[gold]
read_slang -DSYNTHESIS gold/tt_pkg.sv gold/tt_fifo.sv gold/tt_ram_1r1w.sv gold/tt_axis_slice.sv gold/tt_outfmt.sv m09_observed.sv --top tt_outfmt_observed
prep -top tt_outfmt_observed

[gate]
read_slang -DSYNTHESIS gate/tt_pkg.sv gate/tt_fifo.sv gate/tt_ram_1r1w.sv gate/tt_axis_slice.sv gate/tt_outfmt.sv m09_observed.sv --top tt_outfmt_observed
prep -top tt_outfmt_observed

[match tt_outfmt_observed]
gold-nomatch u_outfmt.trk_done_o
gold-nomatch trk_done

# The qualified output needs the state sequence from the walk to the summary, with the packet state,
# the request and the track count of both copies compared in every step. They are kept in one
# partition, because partitions cut at these signals would take them as unrelated inputs.
[collect tt_outfmt_observed]
group trk_done_seen_o,trk_done_valid_o,u_outfmt.trk_done_valid_o,u_outfmt.packet_end,u_outfmt.state_q,u_outfmt.current_q,u_outfmt.track_index_q,u_outfmt.record_valid_q,u_outfmt.read_valid_q,u_outfmt.request_pop,u_outfmt.u_request_fifo.pop_ready_i

[strategy simple]
use sat
depth 5

[strategy induction]
use sby
engine smtbmc yices
depth 6
