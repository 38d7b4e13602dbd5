# Equivalence of mutant m44 with the unchanged remover, at a reduced build of four layers, two
# segments per link and one import per layer and side. The mutant resets seq_q to ones. Every
# processed ev_open clears seq_q of its bank, and a bank takes candidates only after its ev_open,
# so the reset value is never read. The harness feeds candidates of a bank only once the bank has
# opened since reset and brings seq_q of each opened bank out as seq_seen_o.
#
# seq_q and the position and rank formed from it are left unmatched, and the stage that takes the
# rank is kept in one partition with the open flags, the clear and the accept. The induction then
# sees seq_seen_o equal in the steps before, which is what makes the stored ranks equal.

[gold]
read_slang -DSYNTHESIS gold/tt_pkg.sv gold/tt_dedup_alloc.sv gold/tt_dedup.sv m44_opened.sv --top tt_dedup_opened
prep -top tt_dedup_opened
memory_map
opt

[gate]
read_slang -DSYNTHESIS gate/tt_pkg.sv gate/tt_dedup_alloc.sv gate/tt_dedup.sv m44_opened.sv --top tt_dedup_opened
prep -top tt_dedup_opened
memory_map
opt

[match tt_dedup_opened]
gold-nomatch u_dedup.seq_q
gold-nomatch u_dedup.position_in
gold-nomatch u_dedup.rank_in

[collect tt_dedup_opened]
group seq_seen_o,opened_q,offered,u_dedup.cand_valid_i,u_dedup.cand_i,u_dedup.ev_open_i,u_dedup.ev_tag_i,u_dedup.clear,u_dedup.accept,u_dedup.consume,u_dedup.u_alloc.consume_i,u_dedup.counted,u_dedup.s1_q*

# The claim compare of the drop vector can hold the SAT solver for many minutes, so each
# partition gets two minutes with SAT before SMT takes over.
[strategy simple]
use sat
depth 3
timeout 120

[strategy induction]
use sby
engine smtbmc yices
depth 3
