Design review
=============

We reviewed the architecture plan before design work, with reviewers who had only the requirements
and the plan. Each finding below was worked as a concrete case through the plan, and we fixed the
plan before the RTL was written. A second reading of the plan added the R2 rows. Later readings of
the remover at the lane rate and of its slot allocation added the R3 and R4 rows, and a reading of
the two-stage slot allocator added the R5 rows. The last column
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
     - cfg tests, top_reconfig_quick, top_reconfig_acceptance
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
