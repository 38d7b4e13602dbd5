Design review
=============

We reviewed the architecture plan before design work, with reviewers who had only the requirements
and the plan. Each finding below was worked as a concrete case through the plan, and we fixed the
plan before the RTL was written. A second reading of the plan added the R2 rows. Later readings of
the remover at the lane rate and of its slot allocation added the R3 and R4 rows, a reading of
the two-stage slot allocator added the R5 rows, and a reading of the allocator with registered
prefix sums added the R6 rows, and a reading of the three timing changes that followed the first
synthesis of the whole block on that RTL added the R7 rows. The last column
names the test or run that covers the case. The lifecycle models (``doc/lifecycle_model.rst``)
found four more cases, which are listed there with their rule changes.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-1
     - high
     - A link goes silent in event A and B's pretrigger arrives while A is open, so B's words land in A and B's pretrigger restarts A's timer. The same happens when a commit enables a link whose tail of A is still arriving.
     - Every word belongs to the oldest event its link has not closed, and the timer belongs to that event. A disabled link still closes its events to keep attribution. An event is processed only if the front end is free at its pretrigger.
     - top_dr1_silent_link, top_dr1_mask_change, top_broken_links
   * - DR-2
     - high
     - With every slot taken, strobes matched through slot descriptors apply event 100's strobes to event 101. An L1 arriving while the slot fills was dropped.
     - One event queue holds an entry for every event. Strobes match by event number, and a later number rejects the skipped events as lost. A strobe may precede the decision.
     - top_dr2_buffer_full, top_dr2_early_l1, top_dr2_lost_l2, event_seq
   * - DR-3
     - high
     - A dense event frees its back-end bank at its contribution word, and a one-segment event overwrites its records while the formatter still sends them.
     - An event holds its back-end bank until the formatter has copied its last record.
     - top_dr3_dense_then_single, outfmt_flow
   * - DR-4
     - high
     - 44 six-layer tracks give 132 candidates, over the 128 slots, and which are lost depends on arrival order.
     - Per-segment claims give the survivor rule in any order. There are segments / 4 slots plus a margin, reused with a generation count.
     - top_dr4_dense_tracks, dedup_dense
   * - DR-5
     - high
     - With back-to-back events at 32 segments per link, the second waits for the first walk, near 292 cycles.
     - The front end holds one event at a time. An event is processed only when the previous walk has ended, and busy covers this.
     - top_dr5_back_to_back
   * - DR-6
     - high
     - A non-reference layer puts 61 entries between two reference windows, so the walk reaches 169 cycles at eight layers.
     - Entries below the window are skipped up to eight per cycle while the reference waits. The walk bound is E plus ceil(E/8) per non-reference layer.
     - finder_l6_*, finder_l8_* (walk cycles checked against W), top_dr6_turn
   * - DR-7
     - medium
     - A not-processed event's bank is copied over while one of its links is still open.
     - Each bank counts every event tagged with it, processed or not, until every link has closed it and its contribution word has left.
     - top_dr7_unprocessed_commit, formal job cfg_lock (bounded, depth 10)
   * - DR-8
     - medium
     - The DAQ reads a link's ring while the same link receives 64 words, and the readout drops to half rate.
     - Each ring has even and odd word banks, so a clash costs one cycle.
     - top_dr8_daq_rate, meb_readout_rate
   * - DR-9
     - medium
     - With strict ring-order allocation one held slot blocks every new event.
     - The buffer allocates the next free slot in ring order.
     - top_dr9_oldest_held, meb_alloc_order, formal job meb_slots
   * - DR-10
     - medium
     - Header and trailer for every event while the merger stalls needs unbounded storage.
     - A packet goes out whole or not at all, and the next header counts the dropped packets.
     - top_dr10_merger_stall, outfmt_stall
   * - R2-1
     - high
     - Ranks A > B > C, A and B share s1, B and C share s2. In order A, B, C the dropped B takes no claims, so C survives. A stale claim can also drop an unrelated candidate that reused the slot.
     - Every arriving candidate, dropped or not, takes every claim it outranks. A claim names its holder with the slot generation, and a holder is dropped only when the generation matches.
     - dedup_chain (every arrival order), dedup_random, dedup_reuse
   * - R2-2
     - high
     - A noise segment on a lower lane's reference layer suppresses a five-layer track in both upper lanes while the lower lane finds only three layers.
     - The lane reporting rule is removed. Every lane reports, and the duplicate remover resolves the candidates by rank.
     - top_r2_lane_noise, finder tests against the set without suppression
   * - R2-3
     - high
     - A link that keeps sending words without a marker restarts its inactivity timer forever and hangs the chip.
     - An event limit per link, started when the event becomes the link's oldest open one and never restarted, closes the event with the timeout flag.
     - top_broken_links (babbling link), link_input
   * - R2-4
     - medium
     - Shadow writes between the commit write and the next pretrigger change the committed configuration.
     - The swap happens in the first cycle after the commit write in which the shadow is unlocked. Banked writes wait while a commit is pending.
     - cfg tests, top_reconfig_quick, top_reconfig_acceptance, top_commit_at_pretrigger
   * - R2-5
     - medium
     - Three lanes each reporting every track of a dense channel give 192 candidates, and one candidate per channel per cycle takes 192 cycles of intake alone.
     - The remover takes one candidate per lane and cycle, with one fit pipeline per lane port, so no lane waits on it (section "Duplicate remover" of the microarchitecture).
     - top_r2_dense_lanes and its versions at four, five, seven and eight layers, dedup unit tests
   * - R3-1
     - medium
     - Default build, 192 disjoint live candidates and 27 dead copies in S1 to S3. All nine ports accept in one cycle and their refills find the 228-slot pool empty, because the slots taken in S0 were not counted. The ports stall and the walk bound no longer holds.
     - The pool is ``LINKS * SEGS_PER_LINK / 4 + 5P`` slots (237 at the default build), counting the slots taken in S0. An exhausted pool stalls a port and loses nothing.
     - dedup_exhaust, the pool assertion of the remover
   * - R3-2
     - medium
     - A claim forwarded from S2 carried the held flag, which is the writer's live decision, an AND over all its layers. At eight layers that AND sat in the forward path and in the claim write data.
     - The held flag is gone. A slot's generation is raised on every give-back as well as on every drop, so a claim of a writer that was not live can no longer match its slot.
     - dedup_reuse, dedup_chain
   * - R3-3
     - medium
     - The cost section counted the claims only. With one fit pipeline per port there are 171 multipliers at the default build and 345 at eight layers, and the link stores, fit tables and decision result table get P ports.
     - The cost section lists every unit that scales with P, and synthesis measures each of them.
     - ``make synth-unit-MODULE`` figures in ``syn/README.rst``
   * - R3-4
     - low
     - The sentence on the one-hot forward contradicted itself.
     - The sentence now says that at most one S2 write matches an S1 read.
     - none needed
   * - R3-5
     - low
     - The full rank was given as 37 bits, which the fields of the specification do not give.
     - The full rank is now given as 34 bits with its fields, and the old claim as 54 bits.
     - none needed
   * - R4-1
     - high
     - The section did not say what an unwritten claim holds. Read as rank 0, slot 0 and generation 0, a candidate that takes such a claim on a segment nobody has used would drop the live candidate in slot 0 whenever that slot's generation is 0, for example an isolated first track after reset.
     - Each claim has a valid bit, reset with its bank, and the take of an invalid claim requests no drop. The RTL already had the bit, and the section now describes it.
     - dedup_random, dedup_chain and dedup_reuse at four, six and eight layers, which start from reset and from cleared banks. A copy of the remover that ignores the valid bit fails all three at six layers.
   * - R4-2
     - low
     - The offer-queue version of the slot allocation said the reservation pick was the only part of the allocator that depends on the intake, while the queue shift and the append position depend on the number of entries taken, and it called a select over at most P entries 2P-way.
     - The offer queue was synthesized but missed the clock by more than the refill it replaced (``syn/README.rst``), so it was not kept and its text was withdrawn.
     - none needed
   * - R4-3
     - low
     - The exhausted-pool paragraph described a stall and resume that the slot count rules out, so no test can reach it, and the stall would hold a lane queue against the rule that lanes never wait on the remover.
     - The section says the pool cannot run short within its counts, which an assertion checks, and that the refill-miss branch stays only so that a fault stalls a lane instead of losing a candidate. Its line is excluded from coverage with that reason.
     - the pool assertion of the remover, ``dv/coverage_exclusions.txt``
   * - R5-1
     - medium
     - P = 9 and a pretrigger in the first cycle after reset, with the reset values that the section left out taken as all slots free, 16 per group count (13 in the last) and empty queues. In cycle t0 every port requests bank 0 and gets ranks 0 to 8 of group 0, so count[0] drops to 7. In t1, the clear cycle, the slot stage puts slots 0 to 8 into the queues and the free vector becomes slots 9 to 236. Every port then holds one slot and requests again in t1 and t2, and the group stage refuses both, so the queues are not full at the clear and the ``short`` branch, called unreachable, is taken. Had a refused request kept its pick, the slot stage in t2 would have looked for ranks 0 to 8 of group 0 among its 7 free slots, and the counts loaded in t2 would have given count[0] = 7 while those picks were emptying the group.
     - The group stage takes no request in the clear cycle and the next, so it hands out nothing, sets no pending pick and raises no ``short``, and a refused request keeps no pick. The section gives the reset values. The premise of full queues is replaced by the real bound: a port with an empty queue holds a slot from the fourth cycle after the clear, and the first candidate of an event comes in the eighth cycle after its ``ev_open`` at the earliest, which an assertion in ``tt_top`` checks.
     - dedup_reset_open at four, six and eight layers (``ev_open`` in each of the first four cycles after reset on one bank and one cycle later on the other, then every port busy from the earliest cycle), with the count and ``short`` assertions of the allocator; top_reset_first_cycle at the top
   * - R5-2
     - medium
     - The section said that the bank clear rebuilds the free vector, but not that it empties the live set or what becomes of the generations. A live slot that the clear returns gets no generation raise, so a survivor of event A in slot 50 at generation 7 could be counted again in the next event of the bank, or a stale result of it could match a new candidate in slot 50 at generation 7.
     - The section now states what the clear does. The remover empties the live set and makes every claim of the bank invalid, the decision drops the bank's result flags on the same ``ev_open``, and no fit of the bank is in flight then, because the bank is released only after the decision had every live result. The RTL already did this, so only the text changed. An assertion checks that no slot is both free and live.
     - dedup_back_to_back at four, six and eight layers (slots reused across at least three events per bank, checked by the survivors, fits, live set and generations at every final), dedup_reuse, the free-and-live assertion of the remover
   * - R5-3
     - low
     - One live slot can get several drop requests in one cycle, for example when a taker shares five segments with the holder W. The section did not say that they are merged, and if the group counts added requests instead of slots, count[2] would rise by five against one free bit.
     - Every give-back and drop of a bank in a cycle is ORed into one release vector, and the free bits, the generation raise (by one) and the group-count increments are all derived from it. An assertion checks in every cycle that the free bits of each group number its count plus its picks in the slot stage.
     - the count assertion of the allocator in every remover test, with takers that share several segments with their holder in dedup_chain, dedup_dense and dedup_back_to_back
   * - R5-4
     - low
     - The pool at ``l4s32e8`` was given as 113, while ``8 x 32 / 4 + 5 x 3`` is 79.
     - The section gives 79. The RTL takes the size from the formula.
     - none needed
   * - R6-1
     - medium
     - The interface specification still gave ``LINKS * SEGS_PER_LINK / 4 + 15 * (LAYERS - 3)`` candidate slots, the pool of the two-stage allocator. With the release pipeline the pool needs 7P beyond the live bound. With three ports, a live bound of three and 18 slots, every request of cycle 7 finds no counted slot and every queue is empty in cycle 8 while the lanes offer candidates.
     - The interface specification gives ``LINKS * SEGS_PER_LINK / 4 + 21 * (LAYERS - 3)``, which is the live bound plus 7P. The package takes the pool from the same formula.
     - dedup_exhaust at four, six and eight layers (the live set at its bound, then every port offering in every cycle), with the count and ``short`` assertions of the allocator
   * - R6-2
     - medium
     - The prefix-sum update ``(C >= R ? C - R : 0) + Q`` put a compare, a subtract and an add into the loop of ``C``, against the rule of one operation per loop (C = 200 and R = 9 give 191, then 195 with Q = 4).
     - The update is ``C >= R ? C + D : Q`` with ``D = Q - R``, the difference of two registers, so the loop holds one compare beside one add, and the subtract runs forward into it.
     - the count assertion of the allocator in every remover test, ``make synth-unit-tt_dedup``
   * - R6-3
     - medium
     - The section called the prefix sums eight bits wide. They reach the pool size, which is 617 at the ``large`` build and 361 at eight layers with 64 segments per link, a build of the test sweep.
     - The width is ``ceil(log2(SLOTS + 1))``. The section says which builds have eight bits and that the others have nine or ten.
     - ``make lint`` on the six shipped builds, the top-level tests of the ``large`` build (``dv/tb/l8s128e32``)
   * - R6-4
     - low
     - The loop table listed the pick from the prefix sums into the free vector as a loop, although it writes neither the sums nor the order numbers, and it left out the rank subtract ``k - C[g-1]``, the loop of R1 through the clear set and the shift of the queue entries.
     - The table now lists the loops alone, and the forward paths are listed below it. The rank takes the low two bits of the subtract, which every group computes beside its compare.
     - none needed
   * - R6-5
     - low
     - The clear paragraph said that S2 releases nothing in the clear cycle and then counted slots that S2 released in that cycle into the clear set. Its "not picked in the cycle" term was redundant, because a slot picked in the mark cycle is still free then. With two clears of one bank one cycle apart, the second mark finds the first clear set in R1 and would release it again without the "not in R1" term.
     - The clear set is every slot of the bank that is not free, not queued and not in R1, and the section says why the last term stays.
     - dedup_clear_twice (two clears of one bank one cycle apart) and dedup_clear_after_final (the next event of a bank opened in the cycle after its final flag, with releases still in the pipeline), at four, six and eight layers
   * - R6-6
     - low
     - The pool count had no bullet for the clear set, which sits in R1 to R3 after the clear and was last live in the clear cycle.
     - A bullet covers it. It holds because S2 of the bank is empty from the clear until at least two cycles after the clear mark, which the assertion on the pause after a clear in ``tt_top`` checks.
     - dedup_back_to_back, dedup_reset_open, dedup_clear_twice and dedup_clear_after_final at four, six and eight layers, the pause assertion in every top-level test
   * - R7-1
     - low
     - The remover raises the generation of a released slot one cycle after S2, from a registered copy of the release vector. If the final flag could rise in the cycle after the last candidate left S2, the generations would change while it is high, which the interface forbids.
     - The final flag is registered one cycle after the last S2 cycle of the bank, so it is high two cycles after it, when the raise is done. The section states this. The slot proof holds the copy disjoint from the live slots and from S1 and S2 as an invariant.
     - the stable-while-final assertion of the remover in every remover and top-level test, ``make formal`` (``dedup_slots`` by induction, ``dedup_final``)
   * - R7-2
     - low
     - The same change adds a register, and the gate-level run starts every register at an unknown value.
     - The copy is reset to zero, which the section states. It is the release vector of the previous cycle and holds no state of its own.
     - ``make gls`` (reset check and smoke test from unknown state)
   * - R7-3
     - high
     - With registered stream rows in the finder lane, a row number held in too few bits would wrap past the last row (16 rows at a depth of 128, while the row after the view can reach 19) and alias row 0. A depth that is not a multiple of eight, as planned with the imports (142), leaves the last row short.
     - The row number has the width of the position less three bits, so it does not wrap, and its in-range bit compares the whole number with the row count, as the select from the position did. The depth of the streams with imports is not yet built, and the lane must take a short last row when it is.
     - the finder tests at four, six and eight layers, and an assertion in every lane that the row registers, their in-range bits and the rotation equal what the position gives
   * - R7-4
     - medium
     - Rows loaded once at launch would keep an image of the stream from before its last insert, because the last word can enter the stream one cycle after ``fe_start``.
     - Only the row numbers and the rotation are registers. The entries are read from the stream in every cycle, as before.
     - the same lane assertion, top_smoke and the dense-lane latency tests
   * - R7-5
     - low
     - The fit's read-bank flops must be loaded from stage 0, or the first track after idle reads bank 0, which is hidden whenever the banks are equal.
     - Both flops are loaded from the stage-0 valid and the bank of the request, and reset to 0, so they equal the stage-1 valid AND the bank in every cycle.
     - fit_tables, fit_random and fit_extreme (requests of both banks), top_reconfig_quick (tables rewritten in the shadow bank while events run)

Segment exchange
----------------

We reviewed the segment exchange plan before its design, with a reviewer who had only the
requirements, the released specification and microarchitecture, and the plan. The XR rows below are
its findings, and the plan was fixed before the exchange part of the specification was written.
A second reading, with only the requirements, the exchange part of the specification and the
exchange section of the microarchitecture, added rows XR-6 to XR-12, and both documents were fixed
again. The XM rows are the counterexamples of the Murphi models of the exchange, which were run on
that specification before any RTL (section "Segment exchange models" of the event lifecycle model
notes). Each was fixed in the specification. The last column names the tests that exist and pass
in ``make test``, and the directed tests of the plan that are still owed.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - XR-1
     - high
     - Track T has layers 0 to 2 in sector s and 3 to 5 in s+1. Sector s truncates its upper band at eight words, and the word of T on layer 2 is the ninth. Sector s sees three local hits and three upper imports and keeps T on the tie, while s+1 sees three local hits and two imports and keeps T as well. Receive errors, commits that land at different events and a competitor outside the band of s that beats T in s+1 only split T the same way.
     - An edge word that is not forwarded on an enabled output is left out of the sender's own tracking. A commit can name an event number, so every block swaps at the same event. Exactly-once is stated under conditions, and events that miss them carry ``xchg_error`` (sections "Sending", "Exactly once" and "Scheduled commit" of the interface specification).
     - ring_xr1_exactly_once and ring_xr1_exactly_once_plover on three blocks of the four-layer build with scheduled commits on time and held by the lock, truncation in event 3 flagged; top_xsend_full_band (the XR-1 pair truncated, records against the model that leaves the truncated words out); top_xsector_ring on the block with the neighbours' lanes from the case.
   * - XR-2
     - high
     - With one beat per cycle and side, the twelve links of a neighbour put 48 upper-edge words into their last four cycles. The marker arrives about 54 cycles later, and with the imports in the streams (E = 80) the decision leaves about 222 cycles after the last front-end word. At eight layers the budget fails even before forwarding.
     - One lane per layer and side, a forwarding bound of ``5 + EDGE_SEGS`` cycles, and ``EDGE_SEGS`` set per layer count to the largest value whose budget meets 192 cycles from the last front-end word of the block or of either neighbour (section "Segment exchange" of the microarchitecture). It was ``20 - 2 * LAYERS`` with a fit of 14 cycles and is 12, 9, 7, 5 and 4 at four to eight layers with the fit of 18.
     - top_xedge_latency_l4, top_xedge_latency and top_xedge_latency_l8 (full edge bands both ways, neighbours' last edge word at the forwarding bound, 146, 132 and 126 cycles from the last front-end word of three sectors); top_xboth_traffic. Owed: top_xr2_forward_delay (the bound measured at the ports on its own).
   * - XR-3
     - high
     - Sector s drops pretrigger 41 on a full event queue while s+1 opens it and forwards its edge words. Matched by position, the imports of 41 land in event 42 of s without a flag. A neighbour reset in mid-event shifts the imports of every later event by one.
     - Every exchange event starts with a header that holds the 24-bit event number. The receiver matches by number, drops and counts stale, newer and unawaited exchange events before the sorters, and closes a missing one at a newer header or at the timeout with ``xchg_error``.
     - top_xrecv_order (stale and newer headers, a missing event closed by a newer header and by the timeout, unawaited events) and top_xrecv_neighbour_reset, each against the model.
   * - XR-4
     - medium
     - With full edge bands the live candidates reach (768 + 96) / 4 = 216, above the 192 that the 237-slot pool holds besides its margin of 5P. The reference stream holds 144 entries, past the 7-bit arrival count, so candidate 129 of a lane outranks the first one of that lane.
     - Every size that follows from the segment count includes the imports, which are the slot pool, the claim store, the arrival count, the record files, the track ring slot and the merger queue (section "Segment exchange" of the microarchitecture).
     - outfmt_largest sends packets of the live bound with the imports (213 records at the default build) back to back, and every one reaches the merger (passes). dedup_imports, dedup_imports_exhaust and their four- and eight-layer rows (full bands of imports, live bound filled); top_xedge_latency_l4 (packets of 76 tracks, which the old merger queue dropped), top_xedge_latency and top_xedge_latency_l8.
   * - XR-5
     - medium
     - The links of a neighbour start late but legally. Its marker leaves after the receiver's timer, which used the link settings, so a healthy event loses its imports. A timer set past the event limit instead lets one babbling link of a neighbour hold the front ends of three sectors for thousands of cycles.
     - The sender closes its exchange event when its links close or at ``XCHG_DEADLINE`` after the pretrigger, and leaves later edge words out of its own tracking. The receiver times out at the deadline plus the forwarding bound ``D_MAX``.
     - top_xrecv_late_legal (late but legal neighbour), top_xsend_deadline (a babbling link against the deadline), top_xrecv_order (a missing event closed by the timeout), xchg_in_babbling; each against the model. Owed: a dead neighbour over many events at the top level.
   * - XR-6
     - high
     - Six layers, upper transform of s with A = 8000, B = 1, K = 0 and C = 1, its exact inverse on the lower side of s+1, and YPROJ_C[2] = 32. Candidates X and Y share layers 0, 1, 3 and 4 and differ in the layer-2 reference, R_X of s and R_Y of s+1, whose yproj tie at 4000 in s and at -4000 in s+1. The stream key puts the local reference first in each block, so s keeps X (three local hits) and s+1 keeps Y, and the track is reported twice with no flag. A one-unit rounding difference in yproj reverses the order the same way, and the compact rank inherits it through ``seq``.
     - Within a channel and lane the rank compares the position of the reference instead of its stream key. The position takes the references in ring order, lower sector first, and orders forwarded and imported ones by forwarding number, which both blocks hold (section "Tracking with imports" of the interface specification). The compact rank carries the position in place of ``seq``, at the same width, and the position is formed in S0, so no stage is added (section "Rank position" of the microarchitecture).
     - xchg_model_xr6_rank_order on the models of two blocks (this case at the exact tie, reported once; passes). Owed, not yet built: ring_xr6_rank_order (this case at an exact tie and one unit apart, the track reported once), dedup_xr6_position (positions against the model, with imports, forwarded and local references in one lane).
   * - XR-7
     - medium
     - With the transforms of XR-6 and DY[2] = DY[3] = 10, R on layer 2 of s+1 (y = -3990) and E on layer 3 of s (y = 4000) are 10 apart in s+1 and 11 apart in s, because the transform rounds. Sector s+1 finds the four-layer candidate with two local and two lower imports and cedes it, and s finds none, so the track is lost and nothing is flagged.
     - Not fixed, stated as a limit. The window tests of a candidate with hits of both sectors run in each block's own frame. The exactly-once conditions now require every such test to have the same outcome in both frames, competing window entries to come in the same order and no transform to saturate, which holds only away from the window and alpha limits (section "Exactly once" of the interface specification).
     - xchg_model_xr7_window_limit on the models of three blocks (4 of 266 counted boundary tracks lost or doubled, each with a window decided differently in the two frames; passes). top_xsector_window on the block (266 counted, 3 lost and 1 doubled, each explained by a window decided differently in the two frames). Owed: ring_xr7_window_limit, which counts the lost and doubled boundary tracks of events without ``xchg_error``, fails on any that no window test or window order decided differently in the two frames explains, and records the rest as the measured rate.
   * - XR-8
     - medium
     - The host writes ``COMMIT_AT`` = 1000 to block A at cycle 10,000 and to block B at 10,040, and pretrigger 1000 arrives at 10,020. A swaps for event 1000, B has nothing pending then and swaps at 1001 as for a past number. Event 1000 runs on different settings in the two blocks with ``STATUS[5]`` clear, no late commit counted and no ``xchg_error``, and the host cannot read which event B last sampled.
     - The block keeps the number of the last sampled pretrigger, which ``LAST_EVNUM`` reads. A ``COMMIT_AT`` write naming that number or an earlier one is late. It sets ``STATUS[5]``, counts a late commit and sets ``xchg_error`` on every processed event from N that was pretriggered by the write and whose contribution word has not left (section "Scheduled commit" of the interface specification).
     - Owed, not yet built: top_xr8_late_write (writes before, in and after the cycle of pretrigger N, with contribution words near the access cycle, and ``LAST_EVNUM`` after reset), ring_xr8_skewed_commit (this case on two blocks).
   * - XR-9
     - medium
     - ``XCHG_DEADLINE`` = 300, and a layer-4 link sends an upper-edge word at 350 and its marker at 401, while the other links closed by 200. The marker leaves at the deadline with nothing left out yet, so it has no ``deadline`` flag and ``xout_done`` reports a clean output. The word at 350 is withheld and counted, but the receiver has seen a clean marker and the sender's status has already gone to the decision, so neither block flags the event.
     - The ``deadline`` flag now means that the marker left at the deadline while an enabled link was open, which is known when the marker is sent. ``xout_done`` follows the later of the marker and the close of every enabled link, so the output status counts every word left out (sections "Sending" and "Event outputs" of the interface specification, section "Collector" of the microarchitecture).
     - top_xsend_deadline (a link open at the deadline with no later word, a last marker in the deadline cycle).
   * - XR-10
     - low
     - A header with bad parity opens a dropped exchange event, its data and marker are dropped with it, and the lane waits for its timeout (``XCHG_DEADLINE`` + ``D_MAX`` after the pretrigger, past cycle 1,100 at the reset settings) with ``busy_o`` high. A flipped bit 12 in a header or a marker ends the same way, through stray or misnumbered beats.
     - While a lane awaits an event, the first parity error or stray beat outside a dropped exchange event closes the awaited event on the lane with that error, and the rest of that exchange event is dropped (section "Receiving" of the interface specification).
     - top_xrecv_parity (bad parity on a data beat, a header and a marker, bit 12 flipped in a header and in a marker). Owed: top_xr10_bit_error (bad header parity, bit 12 flipped in a header and in a marker, and a parity error inside a stale exchange event, which closes nothing).
   * - XR-11
     - low
     - ``EVENTS`` = 16, and 30 not-processed pretriggers arrive during processed event k. The links of k close at c and its marker leaves by c+13, while the 30 header and marker pairs take until about c+73. Pretrigger k+31 at c+26 is processed, and its edge words reach the collector from about c+29 while 23 older entries still wait, against the stated rule that only the oldest entry has data. Had the data of k itself still waited behind older control beats, the FIFO of ``EDGE_SEGS + 2`` beats would have held two events and overflowed, and a beat of the later event would have waited past ``D_MAX``.
     - The lane FIFO holds the data and marker of a processed event while older control beats leave from the list, and the header leaves from the list ahead of its data. The bank rule lets at most two processed events have data waiting, so the FIFO has ``2 * EDGE_SEGS + 2`` beats and ``D_MAX`` gains an ``EDGE_SEGS`` term, 85 cycles at the default build (section "Collector" of the microarchitecture, section "Forwarding bound" of the interface specification). The latency budget uses ``D_FWD`` and is unchanged.
     - xchg_out_xr11_backlog at unit level (30 not-processed events between two processed ones, passes). Owed, not yet built: top_xr11_backlog (this case, and a processed event whose data waits behind 30 control pairs when the next processed event starts, with the FIFO assertion on and every beat within ``D_MAX``).
   * - XR-12
     - low
     - Three meetings had no stated outcome. A ``COMMIT_AT`` write while an immediate commit is pending. A data beat or a newer header at the port in the lane's timeout cycle, which could be imported or dropped and close the event as missing or as timed out (status bit +1 or +2, counter 8 or 9). An edge word that is both past ``EDGE_SEGS`` and after the deadline (counter 12 or 13, and which marker flag).
     - Three rows in section "Where exchange requests meet" of the interface specification. ``COMMIT_AT`` cancels a pending immediate commit, as ``COMMIT`` cancels a pending scheduled one. A beat at the port in the timeout cycle is handled before the timeout, as row XM-4 settles. A word after the deadline counts as after the deadline only.
     - Owed, not yet built: top_xr12_meetings (one directed case per row, against the model).
   * - XM-1
     - high
     - A processed event with the output enabled still has a link open at the deadline. A word that was at its port in the cycle before the deadline is still in the three cycles of ``edge`` when the collector, comparing the cycle with the deadline itself, queues the marker. The word then reaches a closed exchange event, where it can neither be forwarded nor be left out under a flag, so XR-1 no longer holds.
     - The link input delays the deadline pulse with the edge words, and the collector closes at the deadline only on that pulse. The ``deadline`` flag and output status bit +6 now mean that the exchange event was closed at the deadline (section "Sending" of the interface specification, section "Collector" of the microarchitecture).
     - xchg_out_xm1_deadline_word at unit level (words at the port in the cycle before the deadline and in the deadline cycle, links still open; passes). top_xsend_deadline at the top level (words in the cycle before the deadline cycle and in it, a word past ``EDGE_SEGS`` after the deadline and a last marker in the deadline cycle, checked against the model; passes).
   * - XM-2
     - high
     - The host writes ``COMMIT_AT`` N to sector s, and its write to s+1 arrives after the pretrigger of N. Sector s swaps at N and s+1 at the next pretrigger. Event N closes clean on both sides of the lane on different settings, and neither block sets ``xchg_error``, so a boundary track can be reported twice or by neither.
     - The marker carries the sender's ``CFG_ID`` in bits 20:13. A receiver flags a matching marker with another ID as a configuration mismatch in ``xchg_error``, side status bit +3 and exchange counter 14. The host gives every configuration one ``CFG_ID`` in every block and writes ``COMMIT_AT`` to every block before the pretrigger of N (sections "Receiving" and "Exactly once" of the interface specification).
     - xchg_in_xm2_cfg_id and xchg_out_xm2_cfg_id at unit level (pass). Owed, not yet built: ring_xm2_commit_split (three blocks, ``COMMIT_AT`` reaching the middle one after the pretrigger of N, every event up to its swap flagged on both sides of each lane).
   * - XM-3
     - low
     - A header is at ``xin`` in the cycle of its own pretrigger. It reaches the check stage in the cycle of ``ev_open``, before the awaited register is written, and is dropped as unawaited, against the rule that it matches. Two blocks built to the specification never send a header that early, so only a testbench or a skewed neighbour reaches this case.
     - The check stage takes the awaited number from ``ev_open`` in the cycle in which ``ev_open`` writes the register (section "Receiver" of the microarchitecture).
     - xchg_in_xm3_header_at_pretrigger at unit level (passes).
   * - XM-4
     - medium
     - A matching marker is at ``xin`` in the timeout cycle. The timer of the awaited register fires in that cycle while the check stage still holds the beat of the cycle before, so the event closes with the timeout and the marker is dropped, against the rule that it closes the event without the timeout. A healthy neighbour then gets ``xchg_error`` for nothing.
     - The timer is compared with the port cycle of the beat in the check stage, and the timeout is applied after the beat. A data beat in the timeout cycle is imported (section "Receiving" of the interface specification, section "Receiver" of the microarchitecture).
     - xchg_in_xm4_timeout_cycle at unit level (a marker, a data beat and a newer header in the timeout cycle; passes).
   * - XM-5
     - high
     - A data beat is at ``xin``, and the event closes a few cycles later or in the same cycle, by its marker or by the timeout. The close goes from the check stage to the side AND and ``xin_close`` at once. The sequencer closes the input and raises ``fe_start`` while the import is still in the transform and projection stages, because ``import_idle`` sees only the queue. The import enters the stream during the walk, or after ``fe_done`` in the stream of the next processed event.
     - The close of a lane travels the datapath behind its last import, and the sequencer sees ``xin_close`` eight cycles after the closing beat or the timeout cycle (section "Receiver" of the microarchitecture).
     - xchg_in_xm5_close_behind_import at unit level (the close eight cycles after the closing beat and after the last import; passes). Owed, not yet built: top_xm5_import_at_close, which checks ``fe_start`` against the last import in the top.

Buffer commands
---------------

Frees and readouts left the sequencer on one in-order channel, so a reject's free could wait behind
a readout that the stalled DAQ sink kept out of the buffer. The change to two channels (section
"Buffer commands" of the microarchitecture) was read before its RTL by a reviewer who had only the
requirements, the specification and that section. The BC rows are its findings.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - BC-1
     - high
     - An event without a slot gets its L2 accept while its links still send. Its header-only packet leaves before the links close, and its track count cannot be known then.
     - No RTL change. The specification states that such a header leaves once its L2 accept is taken, without waiting for the links, with a track count of zero (section "DAQ readout"). The model gives zero and the testbench compares the header exactly.
     - top_dr2_buffer_full, top_free_behind_readouts, top_l4_free_behind_readouts (events without a slot read out while the sink stalls)
   * - BC-2
     - high
     - A free reaches a filling slot in the cycle of its last ``close`` or ``trk_done``. If the return were taken on the completion edge alone, the slot would stay marked and held until reset.
     - The mark of a free is a level, and a marked slot returns in any cycle in which it is complete (section "Buffer commands").
     - meb_free_at_completion (free from two cycles before to two cycles after the completion)
   * - BC-3
     - medium
     - The section said the rejected events return their slots within a few cycles. A reject before the slot completes waits for the completion, and one strobe can make up to ``EVENTS - 1`` slotted events lost, whose frees leave one per cycle.
     - The section gives the bound of ``EVENTS + 2`` cycles from the later of the reject and the completion.
     - top_free_behind_readouts (slot free within 40 cycles of its reject with the sink stalled), event_seq (every free within the queue depth plus three cycles of its reject)
   * - BC-4
     - medium
     - The specification did not say when a freed slot can be allocated again, which decides the overflow bit of a pretrigger near a full buffer.
     - The specification gives the cycles in which the slot of a read-out event is free for a pretrigger, from the third-last beat of its packet to its TLAST beat, and the ``FREE`` register within four cycles of a free (sections "Events" and "Access timing"). The testbench takes the overflow bit from the contribution word and requires a slot for every pretrigger that saw ``busy_o`` low, so a slot that returns late is caught through ``SLOT_THRESH``.
     - top_dr2_buffer_full, top_free_behind_readouts
   * - BC-5
     - low
     - The section said a slot belongs to its event until it is freed or read out, while a free of a filling slot returns it only at completion.
     - The section says until it returns to the pool.
     - wording

Unit boundaries
---------------

The unit boundaries that keep a flop on every path from an input to an output of a unit (section
"Unit boundaries" of the microarchitecture) were read before their RTL by a reviewer who had only
the requirements, the specification and that section. The UB rows are its findings. The reviewer
also worked eight cases that hold as written: an acquire in the cycle of a release on the same
bank, the late flag of an entry opened in the cycle of a late write, the bypass of the last
pretrigger number, which only the lateness compare uses, a tag that is valid only in its open
cycle, a slot offer that never names the slot taken in the same cycle, the ready of each bank
from the allocator's flops, the exchange wait of an entry registered at its open, and the remover's
S2 output, which gets half of the period in the remover's own layout.

.. list-table::
   :header-rows: 1
   :widths: 6 6 30 30 28

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - UB-1
     - high
     - The decision captured every request in its holding register and selected and accepted only the held copy. A not-processed request offered to an idle decision was then accepted one cycle later than before, and its contribution word and ``dec_done`` slipped by a cycle.
     - ``dec_req_ready`` is high while the holding register is empty. While it is empty, the select, the readiness of the counts and the accept work on the offered request, and only a request that is not accepted in its first cycle is captured.
     - DEC_TEST; the top-level tests against the model, and the port traces of the block before and after the change (the same in every cycle)
   * - UB-2
     - medium
     - The section said that the ``dec_req`` handshake marks the accept. With the holding register it marks the transfer, and a reader could release the bank or the queue entry on it.
     - The section says that the sequencer's take advances only its request pointer and that the bank and the entry are released on ``dec_done`` as before.
     - wording
   * - UB-3
     - low
     - A request held in the decision keeps the fields it had at the transfer, so a late flag or an exchange status that changed after it would be lost.
     - No change. A request is offered only once its input has closed and both collectors are done, so its fields are final, and the sequencer's assertion keeps an offered request stable. The late flag is read live through ``late_entries`` by the queue index.
     - top_commit_at_late_write, top_commit_at_access_cycle, top_xboth_traffic
   * - UB-4
     - medium
     - The front-end walk mask and the selects of the collectors' bank settings stayed in ``tt_top``, where no unit layout times them.
     - The selectors and the sequencer keep their own copies of the walk mask, and each collector selects its bank settings itself (rows "walk ends" and "bank settings" of the section). ``tt_top`` holds only wiring and the reset synchronizer.
     - layouts of ``tt_zsel_small``, ``tt_event_seq`` and ``tt_xchg_out``; the top assertion that the walk mask copies agree; the top-level tests
   * - UB-5
     - low
     - The section named a file for a fact of the flow notes.
     - The section names the flow notes' section.
     - wording
