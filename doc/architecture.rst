Timmins-TTP microarchitecture
=============================

The block runs on one 384 MHz clock (2.60 ns) with one active-low asynchronous reset, released
through ``tt_reset_sync``. Segments flow from the link inputs through the z-channel sorters and the
track finders to the duplicate remover, the fit pipelines and the trigger decision. The formatter sends
the tracks to the sector merger and into the multievent buffer, which also holds the raw words and
serves the DAQ.

.. code-block:: text

   link[0..L-1] -> tt_link_input xL -> tt_zsel xLAYERS -> tt_finder x3 -> tt_dedup -> tt_fit xP -> tt_decision -> contribution
        |             | segment store <------------------------------------ hit reads     |
        |             +-> raw words -> tt_meb (segment rings)                                +-> tt_outfmt -> merger stream
        |                                   ^ track ring <------------------------------------------+
   strobes -> tt_event_seq (event queue, tags, busy, close, decision order) -> tt_meb commands -> DAQ stream
   APB -> tt_cfg (direct registers, banked settings) -> table bus -> tt_fit_tables

Units
-----

=================  =========  ======================================================================
unit               instances  job
=================  =========  ======================================================================
``tt_cfg``         1          APB slave, direct registers, counters, banked settings, commit
``tt_event_seq``   1          strobes, event queue, processed decision, busy, close, order
``tt_link_input``  LINKS      framing, parity, timers, segment store, projection (``tt_projection``)
``tt_zsel``        LAYERS     channel lookup and three insertion sorters
``tt_finder``      3          reference lanes walking the sorted streams
``tt_dedup``       1          per-segment claims and candidate slots
``tt_fit``         P          hit reads, line fit and q/pt, one per remover port
``tt_fit_tables``  1          fit and tilt tables behind the table bus
``tt_decision``    1          condition bits, counts, prescalers, contribution word
``tt_outfmt``      1          merger packets, track ring writes, bank release
``tt_meb``         1          slots, segment and track rings, DAQ readout
=================  =========  ======================================================================

Event tags and banks
--------------------

The sequencer answers each pretrigger with a one-cycle ``ev_open`` pulse and a tag (``tt_tag_t``):
queue entry, processed flag, back-end bank, configuration bank and buffer slot. The pulse comes in the
cycle after the pretrigger was sampled. In the same cycle the buffer slot is allocated (``alloc``) and
the configuration bank is acquired.

Two back-end banks hold the state of two processed events: segment store, claims, candidate slots,
fit results and decision state. A processed event keeps its bank until the formatter has copied its
last record (``be_release``). The front end (projection, sorters, finders) serves one processed event
at a time, from its ``ev_open`` until every finder has ended its walk (``fe_done``), and the sorters are
cleared in that cycle.

The open is the AND of the registered pretrigger and a registered queue-full flag. Each exchange
receiver gets the same open, tag and event number from flops of its own in the sequencer
(``xin_open``, ``xin_tag``, ``xin_evnum``), which are set from the next state of the originals. The
synthesis of the whole build keeps the receivers as their own hierarchy and cannot copy a net into
them, so a shared flop would drive the loads of both receivers. The copies carry the ``keep``
attribute, because synthesis would otherwise join them, and assertions check that they follow the
originals. In the same way each zsel takes the configuration bank and its two link enables of the
front-end event at the processed ``ev_open``, instead of reading the sequencer's front-end bank.

Strobe matching
~~~~~~~~~~~~~~~

A strobe takes the entries waiting at its level from the head of the queue up to its oldest match.
The match is the hit and the older entries are rejected as lost. We find these entries with a
parallel prefix OR of the matches around the ring, started from a registered mask of the entries
from the head to the top of the ring, so the strobe states feed back to themselves through
``log2(QUEUE_DEPTH)`` levels of OR and no carry chain.

Buffer commands
~~~~~~~~~~~~~~~

An entry gets a pending buffer command when its L2 accept comes (a readout) or when a slotted event
is rejected or lost (a free). Frees and readouts leave the sequencer on two channels, and each
channel takes the oldest pending entry of its own kind, picked by the same prefix as the strobes and
selected with an AND-OR over the entries.

* ``meb_free`` has no backpressure. The sequencer registers one free per cycle and the buffer applies
  it in the next cycle, to the slot's state alone: a held slot is freed at once, and a slot that is
  still filling is marked and freed once complete.
* ``meb_readout`` is a valid/ready pair through the sequencer's command FIFO into the buffer's
  readout FIFO of ``EVENTS`` entries. It carries every L2 accept, with or without a slot, in event
  order, and it stalls while the DAQ sink does.

A free therefore never waits behind a readout. The two cannot name the same slot, because a slot
belongs to one event from its ``alloc`` until it returns to the pool, and the buffer offers it again
only after that. An entry retires only once its command has left, and one strobe can make up to
``EVENTS - 1`` slotted events lost besides its own, so up to ``EVENTS`` frees can be pending at once.
They leave oldest first, one per cycle. The mark of a free is a level in the slot state, so a free
applied in the cycle of the slot's last ``close`` or ``trk_done`` returns the slot in the next cycle,
and every slot can return in the same cycle as others.

Once the sequencer's command FIFO (4 entries) and the buffer's readout FIFO (``EVENTS``) are full, a
stalled readout holds its own entry, and with in-order retirement every later entry, so a long DAQ
stall fills the event queue and raises ``busy_o`` through ``QUEUE_THRESH``. The rejected events
behind it still return their slots, each at most ``EVENTS + 2`` cycles after the later of its reject
and its completion.

Internal interfaces
-------------------

Every interface below is a pulse or a valid/ready pair with the types of ``tt_pkg``. Latencies are
the contract between units.

==================================  =========================  ============================================================
signal                              from, to                   contract
==================================  =========================  ============================================================
``ev_open``, ``ev_tag``             seq to all                 one cycle after the pretrigger was sampled
``xin_open``, ``xin_tag``           seq to xin                 with ``xin_evnum``, the same cycle and values as ``ev_open``, ``ev_tag`` and ``alloc.evnum``, one copy per receiver, slot fields zero
``alloc``                           seq to meb                 same cycle as ``ev_open`` when the event gets a slot
``close``                           link to seq, meb           once per event and link, and not before the cycle in which the event's last ``proj`` and ``raw`` beat of this link were presented
``raw``                             link to meb                one word per cycle, at least one cycle after ``alloc``
``proj``                            link to zsel               processed events only, one word per cycle and link
``stream``, ``count``               zsel to finder             a ``proj`` word presented in cycle t is in the stream from cycle t+2, stable from ``fe_start`` to ``fe_done`` and empty after ``fe_done``
``fe_start``                        seq to finders             at least one cycle after the last enabled link's ``close`` of the processed event
``walk_done``                       finder to top              one pulse per event, after the finder's last stream read
``cand``                            finder to dedup            valid/ready, one port per lane and channel, one candidate per port and cycle, each port in the order of its reference entries
``event_done``                      finder to dedup            one pulse per event and channel, after the last ``cand`` of every lane of the channel was accepted
``fit_req``                         dedup to fit               one per lane port and cycle, to the fit pipeline of that port, no backpressure
``seg_rd``, ``coef``, ``tilt``      fit to link, tables        data one cycle after the address
``res``                             fit to decision            fixed latency, no backpressure
``live``, ``gen``, ``final``        dedup to decision, outfmt  ``final[b]`` rises when every channel's ``event_done`` of bank b is in and every accepted candidate is settled, and falls at the ``ev_open`` of the next processed event on bank b. ``live[b]`` and ``gen[b]`` are stable while ``final[b]`` is high
``dec_req``                         seq to decision            valid/ready in event order, once the event's input has closed
``dec_done``                        decision to seq            pulse in the cycle of the contribution word
``fmt``                             decision to outfmt         valid/ready in event order, every event
``rec_rd``                          outfmt to decision         record two cycles after the address
``trk_wr``, ``trk_done``            outfmt to meb              one record per cycle, then ``trk_done`` after the last record, for every slotted event
``be_release``                      outfmt to seq              after the last record of a processed event was copied
``meb_free``                        seq to meb                 one free per cycle, no backpressure, on a reject or loss of a slotted event, applied in the next cycle
``meb_readout``                     seq to meb                 valid/ready in event order, on every L2 accept
``bank_acquire``, ``bank_release``  seq to cfg                 acquire with ``ev_open``, release with ``dec_done``
``bank_copy``                       cfg to tables              one-cycle pulse, the shadow takes the active bank's content
==================================  =========================  ============================================================

A link word sampled in cycle t can belong to an event whose pretrigger was sampled in cycle t or
earlier, so the link input delays words until that event's ``ev_open`` has been entered. The segment
store of a link is written with the segment index for processed events, in the event's back-end bank.

Slot completion. A buffer slot is complete when every link (enabled or not) has sent its ``close`` and,
for a processed event, ``trk_done`` has arrived (the formatter sends ``trk_done`` with zero tracks for a
not-processed slotted event too). A readout starts only on a complete slot, and a freed slot returns to
the pool only when complete.

Storage
-------

===============================  =========================================  ==============================================
storage (default build)          size                                       kept in
===============================  =========================================  ==============================================
sorted streams                   18 x 142 entries x 44 bits                 flops
import queues                    6 x 14 entries x 36 bits                   flops
segment store                    12 links x 2 banks x 64 x 25 bits          flops
segment claims                   2 banks x 852 claims of 37 bits and valid  flops
candidate slots                  2 banks x 276                              flops (live bit, generation, owner port)
track records                    2 banks x 276 x 64 bits                    one two-port register file per result port (9)
segment rings                    12 x (16 slots x 64 words x 32 bits)       single-port SRAM, even and odd banks
track ring                       16 slots x 276 x 64 bits                   single-port SRAM, even and odd banks
fit tables                       2 banks x 64 masks x 14 coefficients x 16  flops
merger queue                     217 x 64 bits, with the last flag          two-port register file, flag and head in flops
===============================  =========================================  ==============================================

Merger queue
~~~~~~~~~~~~

The formatter writes a packet into the merger queue only when the whole packet fits, and drops it
otherwise. Because merger backpressure never stalls the trigger path, the queue need not ride out a
stall of any length. It must hold the largest packet, so that no packet is dropped while the merger
takes a beat in every cycle. The depth follows from three figures:

* An event has at most as many track records as the live bound of section "Derived sizes" (213
  at the default build), because every survivor is a live candidate. Survivors share no segment,
  each covers at least four layers, and the segments of an event include the imports of both
  sides.
* Each record is one beat, and the header, contribution word and summary add three beats.
* The room check of the next packet comes in the cycle after the summary beat is written. That beat
  still waits in the head stage and is counted.

The depth is therefore the live bound plus 4 beats (``tt_merger_depth`` in ``tt_pkg``), which gives
217 beats at the default build, 60 at the small build and 532 at the large build. A deeper queue
would only absorb merger stalls, which the specification answers by dropping whole packets. At the
small build the queue holds 3,840 bits, under the flop limit of the RAM wrapper, and is built from
flops. At the default build the data still takes two register files of 128 entries, and the last
flag 217 flops. At ``l7s32e8`` the queue grows from 116 to 133 beats and takes a second register
file.

The depth was first taken from ``LINKS * SEGS_PER_LINK / 4`` records, which leaves out the imports
(196 beats at the default build). The room check then refused every packet of more than 193
records, even into an empty queue, so an event with that many survivors never reached the merger.
``tt_max_tracks`` now returns the live bound with the imports, and ``outfmt_largest`` sends packets
of the full live bound back to back.

Duplicate remover
-----------------

The remover applies the survivor rule of the specification with one claim per segment and bank. A
claim holds the highest rank of any candidate of the event that has used its segment so far. A
candidate is live on arrival when it outranks the claim and every same-cycle peer on each of its
segments. Every arriving candidate, live or not, takes each claim it outranks, and a live holder of
a claim it takes is dropped. At the end the live set is exactly the survivor set, whatever the
arrival order (rows R2-1 and R2-5 of the design review).

Intake width
~~~~~~~~~~~~

Each lane queue of each finder is an intake port of its own, so the remover has
``P = 3 * (LAYERS - 3)`` ports (3, 6, 9, 12 and 15 at four to eight layers). A port takes one
candidate per cycle and is ready whenever it holds a reserved slot for the candidate's bank, which
the slot allocation below guarantees. The lanes never wait on the remover, so the walk bound W of
the finder holds and the finder needs no arbiter between its lanes.

Compact rank
~~~~~~~~~~~~

A lane reports its candidates in the order of its reference entries, and the stream is in strictly
increasing key order, so within one lane the arrival order is the reference key order. The remover
counts arrivals per bank, channel and lane (``seq``, cleared with the bank), and we rank by
``{hits, ~channel, ~lane, ~seq}``. This orders every pair of candidates as the rank of the
specification does, because the reference key is compared only between candidates of the same
channel and lane. The rank is unique within an event. An assertion checks that the reference keys
of one port strictly increase within an event.

A claim holds the compact rank and the writer's slot and slot generation. Each claim also has a
valid bit, which the bank clear resets. A candidate that takes an invalid claim writes it and
requests no drop, because an unwritten claim would otherwise name slot 0 at generation 0 and could
drop a live candidate there. The widths at the default build are listed below, against the full key
and the claim with a held flag that it replaced.

====================  ====  ==========================================================
field                 bits  contents
====================  ====  ==========================================================
compact rank          16    hits 4, channel 2, lane 3, seq 7
full key              25    subchannel 3, yproj 14, half-chamber 1, index 7
full rank             34    hits 4, channel 2, lane 3, full key 25
claim                 35    compact rank 16, slot 8, generation 11
claim with full rank  54    full rank 34, held flag 1, slot 8, generation 11
====================  ====  ==========================================================

Pipeline
~~~~~~~~

==========  =======================================================================================
stage       work
==========  =======================================================================================
S0          accept on every port with a reservation, compute the compact rank, take the reserved slot
S1          read the claim of every hit segment for every port (``P x LAYERS`` reads of the
            ``2 x 2 x SEGS_PER_LINK`` claims of the layer), forward the claims written by S2 in the
            same cycle, compare every pair of S1 candidates (shared segment per layer, rank order)
S2          a port wins a segment when it outranks the claim and every S1 peer that shares the
            segment, and it is live when it wins all of its segments. Write every won claim, drop
            the writer of every claim taken when that writer is live and its generation still
            matches, make the slot live or give it back, and register the fit request of a live
            candidate for the port's own fit pipeline
==========  =======================================================================================

Claim reads and writes per layer and cycle are at most ``P`` each. Forwarding covers every pair of
ports in back-to-back cycles (an S2 write is forwarded into every S1 read of the same bank, layer
and segment) and in the same cycle (the pairwise compare of S1). Candidates two or more cycles apart
see each other through the claim registers. Two ports never write one claim in one cycle, because
the rank rule lets only the highest-ranked of the sharing peers win the segment. So at most one S2
write matches an S1 read, and the forward is a one-hot select.

A stale claim (its writer was dropped on another segment, or was not live on arrival) cannot drop a
later occupant of the slot. A claim carries the writer's generation, and a slot's generation is
raised whenever the slot returns to the pool, on a drop and on a give-back alike (one cycle after
S2, see "Release pipeline" below). A drop request
is applied only when the slot is live and its generation still matches. The generation counts past
the largest number of candidates of one event and does not wrap within an event. It has 11 bits at
the default build and 12 at the ``large`` build, whose events have up to 3,840 candidates. A taker drops a
writer in the same cycle as the taker is made live, so the live set is disjoint at every clock
edge. The claim needs no held flag, which keeps the live decision of a writer (an AND over its
layers) out of the claim data and of the forward path.

Fit issue
~~~~~~~~~

There is one fit pipeline per port, and the fit of every candidate that is live on arrival leaves
S2 in a register. Candidates that are live on arrival and dropped later can outnumber the survivors
many times over, for example when arrivals come in rising rank order. Because every port has its
own pipeline, these fits cost no intake cycles. A fit result carries the slot
and generation of its request, and the decision keeps it only while they still match the slot, so
the result of a dropped candidate is ignored, and so is a late result whose slot was reused.

Each fit pipeline reads one segment per layer from the segment stores, so each link store has
``P`` read ports, and the fit tables have ``P`` read ports. The decision takes ``P`` results per
cycle into its slot table. Its survivor counts run on the live set after ``final``, so neither the fit issue nor the counts limit the remover.

Slot allocation
~~~~~~~~~~~~~~~

Each bank has its own pool of ``SLOTS`` candidate slots and its own allocator. Every port keeps a
reservation queue of up to two slots per bank. The port is ready for a bank when its queue for that
bank is not empty, and an accepted candidate takes the head entry.

The allocator keeps the free slots as a vector and their number as prefix sums over groups of four
consecutive slots. The last group may be shorter (three slots at the default build). The prefix
sums are registers, so a pick compares them with the requester's number and never adds up the
pool. Releases and bank clears reach the vector and the sums through a registered pipeline of three
stages. The registers of one bank are:

=================  ===================  ==========================================================
register           reset value          meaning
=================  ===================  ==========================================================
free vector        all ones             one bit per slot, set while the slot is free or its
                                        release is in stage R2 or R3
prefix sums        the pool up to the   ``C[g]``, the counted free slots of groups 0 to g. A slot
                   end of each group    is counted once its release has left R3
request, per port  0                    the port asks for a slot in this cycle
order, per port    not reset            the number of requesting ports below this one
requests           0                    R, the number of requesting ports
queue, per port    empty                up to two reserved slots, head first
release R1         0                    one bit per slot, the slots released in the cycle before
release R2         0                    per group, partial prefix sums of R1
release R3         0                    per group, the prefix sums ``Q[g]`` of R1's slots
clear mark         0                    kept in the remover, the bank's ``ev_open`` of the cycle
                                        before
=================  ===================  ==========================================================

Request stage. A port requests when its queue count, less the entry it takes in this cycle, plus
its request register is below two. The requests are numbered in port order, and the request bit,
the number and the count R are registered for the next cycle. Nothing is held off around a bank
clear.

Pick stage (one cycle). The requester with number k is served when ``k < C[G-1]``. Its group g is
the first with ``C[g] > k`` and its rank in the group is ``k - C[g-1]``, below four. The rank needs
only the low two bits of that difference, which every group computes beside its compare. The
requester takes the free slot of that rank among the four bits of its group in the free vector. The
slot is written to the tail of the port's queue and its free bit is cleared. Each prefix sum becomes

``C[g] <- C[g] >= R ? C[g] + D[g] : Q[g]``, with ``D[g] = Q[g] - R``

because the first R counted slots in group order were handed out and the slots of R3 are counted
from now on. ``D[g]`` is the difference of two registers, R3 and the request count, so it stays out
of the loop. An unserved request sets no queue entry and raises ``short``, and the port asks again
in the next cycle.

Release pipeline. S2 gives back the slot of every port that is not live and requests drops of live
holders, several of them naming one slot, for example when five candidates each take a claim of
the same holder. All of them are ORed into one release vector, so a slot is returned once however
many requests named it. The generation of each of these slots rises by one at the end of the R1
cycle, from a registered copy of the vector, so the decode of the drop requests does not feed the
generations in the same cycle as the holder check that reads them. By then the slot is no longer
live, so no holder check of that cycle can match it, and it returns to the free vector at the end
of that same cycle, so it reaches S1 again only after the raise. The final flag rises two cycles
after the last candidate of the bank leaves S2, so the generations are stable when the decision
reads them. The copy is reset to zero. The vector is registered in R1, and at the end of the R1 cycle it sets its free bits. R2 counts the released
slots of each group and adds up the first half of the prefix over the groups, and R3 the second
half. The sums of R3 enter the prefix sums at the end of the R3 cycle.

Loops. Every register that feeds itself closes one of the loops below. Each holds at most one add,
subtract or compare, plus muxes and one-hot logic. The prefix sums are ``ceil(log2(SLOTS + 1))``
bits wide. That is nine bits at the default build (276 slots) and at eight layers with 64 segments
per link (377), ten at ``large`` (633), eight at ``l5s32e8`` (144) and ``l7s32e8`` (213), and
seven at ``l4s32e8`` (109) and ``small`` (77).

================  =======================  ================================================================
loop              state                    logic in the loop
================  =======================  ================================================================
prefix sums       ``C[g]``                 one compare (``C[g] >= R``) beside one add (``C[g] + D[g]``), then
                                           a two-way mux
free vector       free bits                the group mux, the rank select among four bits and the slot
                                           decode (muxes and one-hot logic), then an AND-OR
queue count       queue count              a function of four bits (count, take, served request), below
                                           two bits
queue entries     entries                  the shift on take and the tail write (muxes)
R1 at a clear     R1                       the clear set's "not in R1" term (an AND)
================  =======================  ================================================================

The other paths run forward from registers to other registers:

* the pick, from the prefix sums and the order numbers to the queues and the free vector: per group
  one compare (``k < C[g]``) and the low two bits of ``k - C[g-1]`` side by side, then the one-hot
  first group, the muxes and the rank select;
* the request, from the queue count, the request register and the take to the request register: a
  function of four bits (``count - take + request < 2``);
* the numbering of the requests, a prefix count of ``P`` request bits into the order registers and R;
* ``D[g]``, one subtract of the request count from R3, into the prefix-sum add;
* the release pipeline, from S2 to R1 (the OR of the give-backs and drops), from R1 to R2 (a count
  of four bits per group and half of the prefix over the groups) and from R2 to R3 (the other half);
* the clear, from the clear mark, the free vector, the queues and R1 to R1 (AND terms).

Why the picks are distinct. The free bits of group g always number the counted slots of g
(``C[g] - C[g-1]``) plus its slots in R2 and R3, and an assertion checks this in every cycle. The
requests served from group g take distinct ranks below ``C[g] - C[g-1]``, so each rank exists among
the free bits and two picks never take one slot. A slot in R2 or R3 is free and can be picked before
it is counted. That keeps the rule, because the pick clears one free bit and lowers one count, and
the release later raises the count without touching the vector.

Rate. A port that accepts in every cycle holds one queue entry and one request at the start of each
cycle, so it requests again in every cycle, gets its slot in the next and never waits. After a pause
its queue refills to two. ``rsv_valid`` of a port is the non-empty flag of its queue.

Pool size. In the pick stage of cycle t the slots of one bank that are not counted are:

* the live slots and the slots released by S2 in cycles t-3 to t-1, which sit in R1, R2 or R3.
  Every one of them was live in cycle t-3 or entered S2 in one of those three cycles, so together
  they number at most ``LINKS * SEGS_PER_LINK / 4 + 3P``. Live candidates hold disjoint claims on
  at least four layers, and S2 holds at most P candidates a cycle;
* after a bank clear, the slots of the clear set in R1, R2 or R3. They were live in the cycle of
  the clear, and S2 of the bank is empty from that cycle until at least two cycles after the clear
  mark (the pause checked in ``tt_top``, see Bank clear), so they take the place of the live slots
  of the bullet above;
* the slots in S1 and S2, at most ``2P``;
* per port, the queue entries and the request of the cycle, at most two together by the request
  rule, so at most ``2P``. The slot that S0 takes in cycle t is still a queue entry in that cycle.

Every request of the cycle therefore finds a counted slot when

``SLOTS = (LINKS * SEGS_PER_LINK + 2 * LAYERS * EDGE_SEGS) / 4 + 7P``

where the first term is the live bound with the imports of section "Derived sizes" below. That is
276 at the default build (``P = 9``), 109 at ``l4s32e8`` (``P = 3``), 77 at the ``small`` build and
633 at the ``large`` build (``P = 15``). The decision's record files hold ``2 x SLOTS`` entries, 552
at the default build, in five register files of 128 entries per port, and the track ring keeps
``SLOTS`` rounded up to even per event (276).

Bank clear. The clear comes with the bank's next processed ``ev_open``. No candidate of the bank is
then in S0, S1 or S2 and none is released in that cycle, which an assertion checks. In the clear
cycle the remover empties the live set of the bank, makes every claim of the bank invalid and keeps
the generations. The allocator sees the clear one cycle later, from the remover's clear mark. In
that cycle it puts into R1 every slot of the bank that is not free, not in a reservation queue and
not already in R1. Because S1 and S2 of the bank are empty, these are exactly the live slots of the
previous event. They return through the release pipeline like any other release, so the prefix sums
are never reloaded and no request is held off. The "not in R1" term matters when two clears of a
bank come one cycle apart, where the second clear mark finds the first clear set in R1. A live slot
returns to the pool at the clear without a generation raise.

That is safe because nothing that names a slot and generation of the previous event outlives the
clear. The claims of the bank are invalid, and the decision drops the result flags of the bank on
the same ``ev_open``. No fit of the bank is in flight either, because the bank is released only
after the decision has the result of every live candidate, and every other fit of the event was
issued no later than the last live one. An assertion checks that no slot is both free and live.

After reset every port requests in the first cycle and holds a reservation from the third. An
assertion in ``tt_top`` checks that no candidate of a bank is offered in the clear cycle or the
seven cycles after it. The remover's own clear needs that pause, and the pool count after a clear
relies on it as well.

Faults. An assertion checks in every cycle that the prefix sums cover the requests. A request that
finds no counted slot is not served and raises ``short``, and the port requests again in the next
cycle because its queue count is unchanged. A fault in the counts then stalls a lane instead of
losing a candidate. The pool size rules this out, no test can reach it, and its line is excluded
from coverage.

Latency bound
~~~~~~~~~~~~~

With the intake at the lane rate, the last candidate of a channel enters S0 one cycle after the
lane's queue received it, and its fit result leaves the fit pipeline 4 + F cycles later, where F is
the fit latency. At 32 segments per link a stream holds at most E = 64 entries, and the finder walk
takes at most W = E + (LAYERS - 1) * ceil(E/8) cycles, because entries below a window are skipped up
to eight per cycle on each non-reference layer. The bound is the sum of the measured stages and W.

=======  ====  ==================================================================
layers   W     latency bound (link input 5, close and prefetch 4, queue 1, remover 4, fit F, decision 8)
=======  ====  ==================================================================
4        88    110 + F
5        96    118 + F
6        104   126 + F
7        112   134 + F
8        120   142 + F
=======  ====  ==================================================================

The fit latency is F = 18 (section "Clock budget"), so the bound runs from 128 cycles at four layers
to 160 at eight and every row is below 192. ``top_r2_dense_lanes`` and its four-, five-, seven- and
eight-layer versions measure it.

Cost and clock
~~~~~~~~~~~~~~

The claim registers shrink from 54 to 35 bits each, but the reads grow from 3 to P per layer. At
the default build that is 54 reads of 256 claims of 35 bits, against 18 reads of 54 bits. The drop
requests grow to ``P x LAYERS`` per cycle, each checked against the live bit and generation of its
slot.

Around the remover, P sets the size of four more units:

* ``P`` fit pipelines, each with three 16x16 multiplies, ``2 x LAYERS`` products of 16 by 14 bits
  in carry-save form (12 at six layers, 16 at eight) and eight products of 16 by 8 or 9 bits. That
  is 27, 108 and 72 at the default build, and 45, 240 and 120 at eight layers.
* ``P`` read ports on each of the link segment stores (12 stores of 2 x 64 x 25 bits at the default
  build).
* ``P`` read ports on the fit tables (``2^LAYERS x (2 x LAYERS + 2) x 16`` bits per bank, 28,672
  bits in both banks at six layers, 147,456 at eight). We keep them in flops because a macro has
  one read port.
* ``P`` result writes per cycle into the decision's track records, one register file per port.

The cells and registers of ``tt_dedup``, ``tt_fit``, ``tt_fit_tables``, ``tt_link_input`` and
``tt_decision`` are measured by ``make synth-unit-MODULE`` and recorded in ``syn/README.rst``
beside the earlier figures (``tt_dedup`` 632,000 cells and 92,625 registers).

The widest compare-and-forward path runs from the S2 rank compares through the AND over the sharing
peers (the write enables) to the one-hot forward select into the S1 claim read, and on to the S2
claim registers. At eight layers it ends in a 15-way select per read. The pairwise rank compares of
S1 are registered, so the S2 part of the path is one 16-bit compare, a 15-input AND and the select.
The write data of a claim is the writer's rank, slot and generation, which are all registers.

Latency budget
--------------

The budget below is for the default build and events with up to 32 segments per link. The finder
walk is the bound W of section "Latency bound" above.

===============================  ======
stage                            cycles
===============================  ======
link input (parity, projection)  5
last insert, close, prefetch     4
finder walk                      104
lane queue and remover           5
fit pipeline                     18
decision and contribution port   8
total                            144
===============================  ======

Because the remover never stalls a lane, the last candidate enters the claims a fixed number of
cycles after the walk ends, at every layer count.

Clock budget
------------

Each pipeline stage holds at most one 16x16 multiply or one 32-bit add at the slow corner. The loops
that set the clock are the finder lane step, the sorter insert with its broadcast to every entry,
and the claim look-up with its same-cycle conflicts between channels.

The fit pipeline reads its coefficients one cycle before it needs them and registers them itself, so
no multiply starts from the table read mux. In synthesis of the whole block, whose timing report
loads every wire for the area of the whole block, single-stage products of 16 by 14 and 16 by 16
bits missed the clock by up to 255 ps and the sum of four products by 103 ps, although the unit
alone met it. The pipeline therefore ends its line-fit products in carry-save form (``tt_mult_csa``,
a radix-4 Booth multiplier with a tree of 3:2 adders that leaves a sum and a carry vector), and the
next stage adds the two vectors. The products of the curvature terms and of q/pt are taken as two
products with the signed high byte and the unsigned low byte of one operand, which the next stage
adds. The pipeline adds two words per stage, and only the squares and the slope correction product
stay whole. This gives F = 18:

=====  =====================================================================================
stage  work
=====  =====================================================================================
0      segment and import store reads, hit counts of the ownership rule
1      hit select from four words, tilt and coefficient reads
2      tilt correction (one copy for ``A``, one for ``B``), PID sum, coefficient registers
3      products of ``A`` and ``B`` with the corrected positions, in carry-save form
4      products, the add of each sum and carry vector
5, 6   sums of two and of four products
7      ``a`` and ``b``: last sum, shift and saturation
8      ``a * a`` and ``b * b``
9      ``b2``, half products of ``t1`` and ``aa * b``
10     ``t1`` and ``ab``
11     half products of ``ab * C2``
12     ``t2``
13     ``s = t1 + t2``
14     ``s * (b2 >>> 1)``
15     ``p``
16     half products of ``p * K``
17     ``qpt``
=====  =====================================================================================

In the finder lane, every view entry is compared with the windows of both the reference and the
next reference, and the view, its valid bits and its position are formed for a holding and for a
stepping reference. The step decision then only picks one of the two. These outcomes are kept nets,
because synthesis otherwise shares one compare and one select per entry and drives them from the
step decision, and that loop missed the clock by 228 ps in the whole block. A hit needs an aligned
layer, so the hold decision counts once the layers that have a hit or are not aligned yet.

The two stream rows after the view and the rotation that aligns them are registers of their own.
They are set with the position, from the row of each possible skip, so the row select starts from
flops. Formed from the position, the add and the decode of the row put some 600 ps in front of
the select, and that path missed the clock by 117 ps in the whole block.

Each fit pipeline gives the tables its read banks from flops of their own, one for the
coefficients and one for the tilts, each low between tracks. The bank was the AND of the stage
valid and the event's bank, and that gate drove the bank select of every coefficient word.

The record read address of the formatter reaches the record files of every result port. The
decision registers it once per file and once for the owner look-up, so each copy drives one file
and the decision's input drives only the copies. The look-up runs beside the file read and
registers a one-hot pick of the file. The record is therefore returned two cycles after its
address, one cycle later than before. The formatter makes up the cycle by setting the address from
the next state of its walk, so the address leaves in the cycle of the emit and every record reaches
the formatter in the same cycle of its walk as before. The packet timing, the merger and DAQ rates
and the latency budget above are unchanged.

The register file decodes the APB address in the setup phase into registers (access kind, table
entry kind, link of a link counter, and a one-hot select of each single-word register), so the
read data is an AND-OR selected from flops. The address decode had been the start of the worst
path into the read data in synthesis of the whole block.

Segment exchange
----------------

This section describes the exchange of the interface specification (section "Segment exchange").
The collector, the receiver and ``tt_projection`` are built as units, and the link inputs use
``tt_projection``. The register file and the sequencer carry the exchange registers, the counters
and the scheduled commit. The top places one collector and one receiver per side. The receivers'
imports enter the import queue of each layer's ``tt_zsel``, the fit pipelines read the import
stores, and the sequencer waits for every layer's ``import_idle`` before the front end starts.

.. code-block:: text

   tt_link_input xL --edge--> tt_xchg_out (lo, hi) --> xout lanes
        ^ proj                     |  withhold back to the link
        |                          +--> xout_done --> tt_event_seq
   xin lanes --> tt_xchg_in (lo, hi): checks, transform, tt_projection --> import queue of tt_zsel
                      | import store <-- fit hit reads
                      +--> xin_close --> tt_event_seq

Units
~~~~~

=================  ==========================  ==========================================================
unit               instances                   job
=================  ==========================  ==========================================================
``tt_xchg_out``    2 (lower, upper)            edge words of every layer into its lane, header, marker, cut
``tt_xchg_in``     2 (lower, upper)            lane checks, event matching, timeout, transform, import store
``tt_projection``  LINKS + 2 x LAYERS          projection of one segment, shared by link and receiver lanes
=================  ==========================  ==========================================================

``tt_link_input`` takes its projection from ``tt_projection`` instead of its own lines, and the
receiver lanes instantiate the same module. Local words enter with y and deflection sign-extended
to 14 and 8 bits, so there is one description of the arithmetic and no copy to keep in step.

Internal interfaces
~~~~~~~~~~~~~~~~~~~

=========================  =========================  ==============================================================
signal                     from, to                   contract
=========================  =========================  ==============================================================
``edge``                   link to xchg_out           a word used for tracking in a processed event, with its two edge marks and deadline flag, three cycles after the port, and the deadline pulse three cycles after the deadline cycle
``withhold``               xchg_out to link           one cycle after ``edge``, either the word is left out of tracking and the link drops it from ``proj``, or the side and forwarding number of the word, which the link carries in ``proj``
``close``                  link to xchg_out           as today, through the same three cycles as ``edge``, so words, closes and the deadline pulse reach the collector in port order
``xout_done``              xchg_out to seq            one pulse per event and side once the marker has left and every enabled link has closed the event, with the final output status
``import``                 xchg_in to zsel            per layer and side, one projected import per cycle with source and index
``xin_close``              xchg_in to seq             once per awaited event and side, with the status, when the close of every lane has left the lane's datapath, eight cycles after the closing beat or timeout cycle
``import_idle``            zsel to seq                the layer's import queue is empty
``imp_rd``                 fit to xchg_in             ``P`` read ports per side, data one cycle after the address
``slot_ceded``             decision to outfmt         the ceded bit of the current result of every slot and bank, read by the formatter when it starts an event's walk
``ceded``                  decision to cfg            in the cycle of the contribution word, the live ceded slots of the event, for event counter 12
``commit_at``              cfg to seq                 the scheduled event number, its pending bit, the bit that makes the next pretrigger due after a late write, and the overdue bit while the swap waits for the unlock
``commit_due``             seq to cfg                 a pretrigger sampled in this cycle is at or after the scheduled number
``last_evnum``             seq to cfg                 the number of the last sampled pretrigger and its valid bit, with the pretrigger of the current cycle
``commit_late``            cfg to seq                 one cycle after the access cycle of a late ``COMMIT_AT`` write, a pulse with its number
``late_entries``           seq to decision            the late bit of every queue entry, from a register
``xstatus``                seq to decision to meb     with ``dec_req``, the final status of each side (receive bits from ``xin_close``, send bits from ``xout_done``), cleared for a disabled input or output and for a not-processed event; the decision sets ``xchg_error`` when any bit is set and passes the status with the formatter request and the track-done report to the DAQ trailer
=========================  =========================  ==============================================================

The top connects every interface of the table apart from ``import``, ``import_idle`` and
``imp_rd``, which wait for the insertion of imports.

Collector
~~~~~~~~~

Each collector keeps a list of the events it still has to announce, filled by ``ev_open`` with the
event number, processed flag and the bank's enable bit. The list has ``QUEUE_DEPTH`` entries and
cannot overflow, because the sequencer frees neither the bank nor the queue entry of an event
before both collectors have reported it on ``xout_done``. The list sends every header, and the
marker of every event that is not processed or has the output disabled.

Per layer the collector takes up to two edge words per cycle from the two links, half-chamber 0
first. A counter per layer compares the words forwarded so far with ``EDGE_SEGS``, and the
deadline flag comes from the link input, which compares the port cycle of the word with the
event's deadline. The link input also delays the deadline pulse by the three cycles of ``edge``,
and the collector closes an exchange event at the deadline only on that pulse. A word that was at
its port in the cycle before the deadline is then taken before the close, not after the marker has
been queued. The edge path keeps port order, and the words, the deadline pulse and the link closes
of an event all reach the collector before the first edge word of the next processed event, which
is pretriggered only after the walk. Words that pass go into the lane FIFO of
``2 * EDGE_SEGS + 2`` beats. Words that do not pass raise ``withhold`` in the next cycle, in time
for the link input to clear the word before its projection output register. The lane FIFO sends one
beat per cycle, and the marker joins it behind the last data beat.

The data of a processed event can reach the FIFO while older entries of the list still wait to send
their header and marker, for example after many not-processed pretriggers during the previous
processed event. The FIFO holds the data meanwhile, and the event's header leaves from the list
ahead of it. Data of two processed events can wait at once, when the older one still sits behind
control beats as the next one starts. A third cannot, because a processed event needs a free
back-end bank, and the bank of the first is released only after its ``xout_done``. Each event puts
at most ``EDGE_SEGS`` data beats and its marker into the FIFO, so ``2 * EDGE_SEGS + 2`` beats never
overflow, which an assertion checks. The earlier event's beats are also why ``D_MAX`` has an
``EDGE_SEGS`` term.

The marker is sent once every enabled link has closed the event, or on the deadline pulse if an
enabled link is still open then. The collector sets the ``deadline`` flag in the second case. It
keeps counting the edge words left out after the marker until the last enabled link closes, and
only then reports ``xout_done``, so the output status in the decision is final. This costs no
latency, because the input close waits for the same links.

Link input
~~~~~~~~~~

The edge path taps the link input's own pipeline, so a word of the band costs no extra stage. The
check stage forms the two edge marks from the raw y and the band limits of the head event's bank,
compares the port cycle with the deadline and computes the on-time bit of a close. These are
registered with the first projection stage and reach the collectors together with the word.

=====  ===================================================================================================
cycle  link input
=====  ===================================================================================================
t      word or marker at the port
t+1    input register
t+2    check stage: parity, marker, attribution, edge marks, deadline compare, close, raw and store writes
t+3    ``edge`` word, deadline pulse and close to the collectors, first projection stage
t+4    ``withhold`` or forwarding number from the collectors, second projection stage
t+5    ``proj`` output register, ``close`` to the sequencer
=====  ===================================================================================================

The deadline is a down-counter per link. The processed ``ev_open`` loads it with ``XCHG_DEADLINE``
of the event's bank, and because ``ev_open`` comes one cycle after the pretrigger, it is zero in the
check-stage cycle of the word that was at the port in the deadline cycle. Every word from then on
has the deadline flag. A marker closes in time until the counter has passed zero, and a timer
expiry only before the counter reaches it. One counter per link is enough, because the next
processed event opens only after every enabled link has closed the previous one. A disabled link
can still hold the older event then, but it sends no edge word and the collector does not await
its close.

The deadline pulse is sent only by a link that is enabled in the event and has not closed it
before the deadline cycle. Without that condition an event whose links all closed early would
send its pulse during the collection of a later processed event and close that one at the
deadline.

The link input keeps the valid of the second projection stage itself and clears it when either
collector withholds the word, so the word never reaches the ``proj`` register. The forwarding side
and number are registered into ``proj.fwd`` in the same cycle. The raw word and the segment store
are written from the check stage as before, so a withheld word is still buffered and read out.
With both outputs disabled, which is the reset setting, no word is withheld and every word is
tracked as in the released block.

Receiver
~~~~~~~~

Each lane has an input register, a check stage and a four-stage datapath to the zsel. The check
stage tests parity and bit 12, compares the header number with the awaited number, numbers the
data beats and compares the ``cfg_id`` of a matching marker with the awaited ``CFG_ID``. It also
closes the awaited event of its lane at the first parity error or stray beat outside a dropped
exchange event, and drops the rest of that exchange event. The transform takes two stages (the
16 x 13 product with the addend ``A << K`` in carry-save form and the add of its low 16 bits, then
the add of the high bits, the shift and the saturation), and ``tt_projection`` takes two more.
The import queue of the zsel adds one cycle, so an import is presented to the sorter seven cycles
after its beat was at the port.

The awaited event is held once per side, because every lane of a side awaits the same event. It
holds the number, the ``CFG_ID``, the pretrigger time, the bank and the timeout cycle,
``XCHG_DEADLINE + D_MAX`` after the pretrigger. ``ev_open`` writes it at the end of its cycle, and
the check stage takes the number from ``ev_open`` in that cycle, so a header that was at the port in
the cycle of its own pretrigger matches.

The timer is compared with the port cycle of the beat in the check stage, one cycle behind the
port. The check stage handles the beat first and applies the timeout after it, so a matching marker
that was at the port in the timeout cycle closes the event without the timeout.

A close, whether by a beat or by the timeout, does not go to the side-level AND from the check
stage. It travels down the datapath and through the import queue stage with the lane's last
import, so the side cannot report ``xin_close`` while an import of the event is still on its way to the
sorter. ``import_idle`` alone would not cover this, because it sees the queue and not the stages
before it. Each lane keeps its own close status from the end of its datapath, and the side sends
``xin_close`` in the cycle after every lane has closed. The sequencer therefore sees the close eight
cycles after the closing beat or the timeout cycle, one cycle after a last import that was at the
port in the same cycle. The latency budget does not change, because a marker follows the last data
beat and the insertion tail of at least four cycles follows the last import.

The import store of a side has ``2 banks x LAYERS x EDGE_SEGS`` entries of 26 bits (``y'`` 14, pad
row 4, PID 8), written at the transform output with the event's back-end bank. It has ``P`` read
ports like a link's segment store.

A few details of the receiver as built:

* The awaited register keeps a down-counter in place of the pretrigger time. ``ev_open`` loads it
  with ``XCHG_DEADLINE + D_MAX`` from the event's bank, and it reaches zero in the check-stage cycle
  of a beat that was at the port in the timeout cycle.
* Every lane's datapath has the same length, so the lane closes are gathered into the side-level
  AND at the check stage and the side's close travels the seven stages as one pulse. The sequencer
  sees it in the same cycle as with a delay per lane.
* Only one event is awaited per side, because the front end serves one processed event at a time.
  An assertion checks that no processed ``ev_open`` with the input enabled comes before the
  ``xin_close`` of the previous event.
* The transform and projection coefficients of each lane are copied from the awaited event's bank
  into flops every cycle, so the multipliers start from flops and not from the settings ports. A
  bank does not change while an event holds it.
* The offset is added before the shift, as ``(B * y + (A << K)) >>> K``, which equals
  ``A + ((B * y) >>> K)`` and lets the adder join the product.
* The import store is in flops. Every fit pipeline reads every layer in the same cycle, which no
  RAM macro of the kit serves, and a side holds only 2,184 bits at the default build.

Insertion of imports
~~~~~~~~~~~~~~~~~~~~

Imports of a layer, from both sides, wait in an import queue inside ``tt_zsel`` of
``2 * EDGE_SEGS`` entries, which holds every import of one event and therefore never fills. The
two insertion ports of each channel sorter are fed by the two links. In a cycle in which a link has
no word, the port takes the head of the import queue instead. After both links have closed the
event, both ports take imports, so the queue drains at two per cycle. The channel lookup is the same
for both kinds of word, and the stream entry carries the 2-bit source in place of the half-chamber
bit. A local word also carries its forwarding side and number into the entry, for the rank.

The queue is one register stage, with its head in entry 0. An import at the input in cycle t is in
the queue from cycle t+1, can take a port in that cycle and is in the stream from cycle t+3. When
both sides deliver in one cycle, the lower import is queued first.

A link word always has its port. Until both links have closed the event, a layer takes at most one
import per cycle. The head goes to port 0 when link 0 has no word, and otherwise to port 1 when
link 1 has none. After both links have closed, port 0 takes the head and port 1 the entry behind
it. An import passes the channel lookup register like a link word, with source 2 or 3, its index
and ``FWD_NONE``.

The zsel takes the ``close`` pulses of its two link inputs. It keeps the queue entry, the
configuration bank and the two link enables of the front-end event from the processed ``ev_open``,
and sets a closed bit per link when a close of that entry arrives, so closes of earlier events are
ignored. The bank is locked while the event is in flight, so the enables cannot change while
imports of the event are queued. A bit takes effect in the cycle after its
pulse, because a close can share its cycle with the link's last word. A link that is disabled in
the event's configuration counts as closed, since it sends no words and its close is not awaited.
The clear at ``fe_done`` empties the queue and the closed bits, and an import at the input in the
clear cycle is dropped.

``import_idle`` is a register that is high in every cycle in which the queue holds no import. It
falls in the cycle after an import arrives and rises in the cycle after the last import has taken
its port. The close rule needs no more, because ``xin_close`` reaches the sequencer two cycles
after the last import was at the input of the queue, and a ``fe_start`` registered from
``import_idle`` finds that import in the stream.

Assertions check that the queue never holds more than ``2 * EDGE_SEGS`` imports, that each side
delivers its own source, and that no link word comes after the link's close.

Close rule
~~~~~~~~~~

The sequencer closes the input of a processed event when every enabled link has sent ``close`` and
every enabled side has sent ``xin_close``. It raises ``fe_start`` one cycle after that, once every
layer reports ``import_idle``. It issues ``dec_req`` after the input close and both ``xout_done``,
because the status of the outputs is part of the decision, and it releases the configuration bank
only after both ``xout_done``, because the collectors read the event's settings until the links
have closed.

Each queue entry keeps the exchange state of its event in flops, so the exchange terms of the
close rule, the request and the release start from registers.

================  ====  ==============================================================================
register          bits  content
================  ====  ==============================================================================
``xin_wait``      2     input enables of the event's bank, copied at the open, zero when not processed
``xout_used``     2     output enables, copied and cleared in the same way
``xin_closed``    2     ``xin_close`` seen for the entry, per side
``xout_done``     2     ``xout_done`` seen for the entry, per side
``xstatus``       14    status of both sides, written already masked by ``xin_wait`` and ``xout_used``
================  ====  ==============================================================================

The collectors report in event order, so each side keeps a pointer to the oldest entry it has not
reported yet, and ``xout_done`` marks that entry. The entry retires after its bank release, which
waits for both reports.

For the late flag, a receiver close counts at the cycle eight before its arrival. A stamp register
runs eight cycles behind the cycle counter, and ``last_time`` takes the stamp only when the stamp is
later. A link close replaces ``last_time`` without a compare, because link closes arrive five
cycles after their input and therefore never carry an older time than a receiver close of the same
or an earlier cycle.

The front end keeps the input close of its event in a flag. The entry does not wait for
``fe_start``, so it can retire while the import queues drain, and the start must still follow.

Scheduled commit
~~~~~~~~~~~~~~~~

The register file keeps the number N of the last ``COMMIT_AT`` write and the state of the
scheduled commit. The sequencer compares every pretrigger with N at the port, before its input
register, and raises ``commit_due`` in the same cycle. The register file swaps in that cycle when
the shadow is free, so the event opened in the next cycle already takes the new bank. The compare
is one 24-bit subtraction, and the path from the pretrigger port to the bank register holds no
other arithmetic.

When the shadow is locked at ``commit_due``, the register file sets the overdue bit and raises
``STATUS[5]`` and the late-commit counter. The swap then waits for the unlock like an immediate
commit. The sequencer sets the late bit of every processed event that it opens while the overdue
bit is set, which are exactly the events that take the old bank.

The sequencer also sends ``last_evnum``, its register of the last pretrigger number with a bypass
from the port, so that a ``COMMIT_AT`` write sees the pretrigger of its own access cycle. The
register file keeps its own copy of ``last_evnum`` for ``LAST_EVNUM``, because a read returns the
content of the register in the first cycle of the access phase, without the pretrigger of that
cycle.

A banked write while a scheduled commit is pending is refused in the first cycle of its access
phase. A refused table write goes out on the table bus as a read, so it keeps the timing of a table
access and changes nothing.

Late scheduled commit
~~~~~~~~~~~~~~~~~~~~~

The register file compares the number of a ``COMMIT_AT`` write with ``last_evnum`` in the access
cycle, where a pretrigger sampled in that cycle already counts, and raises ``commit_late`` in the
next cycle. The sequencer then compares the number with the event number of every queue entry
(``QUEUE_DEPTH`` compares of 24 bits, modulo 2^24) and sets a late bit on each processed entry at or
after it, in a register. The decision reads the late bit of its event in the cycle before the
contribution word leaves, so the earliest word that carries the flag leaves three cycles after the
access cycle, as the specification allows. The entry of a pretrigger sampled in the access cycle is
included. Later entries are not, because the swap rule of the specification covers them.

The decision takes the late bits of all entries as ``late_entries`` and selects the bit of its
event in the last stage before the word. It ORs in any bit of ``xstatus``, which the sequencer gives
with the decision request, and clears the result for a not-processed event.

Source through the back end
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A segment id in the candidate becomes ``{source, index}``. The claim of a segment is addressed by
layer, source and index, with ``2 * SEGS_PER_LINK + 2 * EDGE_SEGS`` claims per layer and bank. The
remover keeps the claims of local words and of imports in two arrays, addressed by
``{bank, half, index}`` and ``{bank, side, index}``, and S1 selects between the two reads by the
upper source bit. Neither address needs an add, and the forward compares the bank, source and
index directly. The import array is padded to a power of two per side, and the entries past
``EDGE_SEGS`` read as invalid claims. The fit's hit read takes the source of each layer, reads the link store for sources 0 and 1 and the
import store of the side for 2 and 3, and selects one of four words per layer.

The fit pipeline counts the local and imported hits of the request in stage 0 and carries the
outcome of the ownership rule in its result. The result holds it as a ceded bit, so a result with
the bit clear is kept, which is every result of a block without imports. Stage 0 registers the
source of each layer as a one-hot pick of the four words, and stage 1 selects the hit with an
AND-OR from these flops, so the tilt read address sees one gate level more than with two words.
A local y is sign-extended to the 14 bits of ``y'``. An import read is marked valid only for a hit
layer whose source is that side. The record takes kind ``2'b00`` in stage 0 when its reference is
an import. The latency stays at 18 cycles.

The decision keeps the ceded bit of each slot beside the condition bits of its result. It counts
the live slots that are not ceded for the conditions and the track count, and the live ceded slots
as a third count after ``final``, which leaves as ``ceded`` with the contribution word. The
formatter walks the live slots whose ``slot_ceded`` bit is clear, so the track count of the
header, the records sent to the merger and those written to the track ring agree. The survivor
rule of the remover is unchanged, so a ceded survivor removes what it shares with as before.

Rank position
~~~~~~~~~~~~~

With imports in the streams the arrival order of a lane follows yproj in this sector's frame,
which the neighbour does not share. The compact rank therefore carries the position of the
specification in place of ``seq``, as ``{hits, ~channel, ~lane, ~position}``. S0 forms the position
from the reference entry of the candidate:

==============================  ==============================================
reference                       position
==============================  ==============================================
lower import                    index
local, forwarded lower          ``EDGE_SEGS`` + number
local, not forwarded            ``2 * EDGE_SEGS`` + ``seq``
local, forwarded upper          ``2 * EDGE_SEGS + 2 * SEGS_PER_LINK`` + number
upper import                    ``3 * EDGE_SEGS + 2 * SEGS_PER_LINK`` + index
==============================  ==============================================

``seq`` now counts only the candidates whose reference is a local word that was not forwarded.
These still arrive in stream key order, so ``seq`` orders them as before. The other references are
ordered by numbers that the sender gave them and the receiver keeps as the index, which depend
neither on the frame nor on the arrival order. Both blocks therefore rank every pair of candidates
with references in the bands alike, and a block with nothing forwarded or imported ranks exactly as
the released one.

The position is unique within a lane and event, and its width is given in the table below. At the
default build it has 8 bits, so the compact rank stays at 17 bits and the claim at 37. The add sits
in S0 beside ``seq``, so the remover keeps its stages and the latency budget below stands. The
assertion on the reference keys of a port stays, and a second assertion checks that the positions
of a port are distinct within an event.

Derived sizes
~~~~~~~~~~~~~

Every size that follows from the number of segments of an event counts the imports. Live candidates
hold disjoint claims on at least four layers, and an event has at most
``LINKS * SEGS_PER_LINK + 2 * LAYERS * EDGE_SEGS`` segments, so at most
``(LINKS * SEGS_PER_LINK + 2 * LAYERS * EDGE_SEGS) / 4`` candidates are live. The slot pool is that
live bound plus the in-flight margin of section "Slot allocation", which is ``7P``.

=====================  ========================================================  =========================
size                   value                                                     default build
=====================  ========================================================  =========================
stream depth           ``2 * SEGS_PER_LINK + 2 * EDGE_SEGS``                     142 (128)
stream entry           subchannel, yproj, alpha, source 2, index, forwarding 6   44 bits (37)
live bound             ``(LINKS * SEGS_PER_LINK + 2 * LAYERS * EDGE_SEGS) / 4``  213 (192)
candidate slot pool    live bound plus the in-flight margin                      276 (255)
claim store            ``2 * SEGS_PER_LINK + 2 * EDGE_SEGS`` per layer and bank  2 banks x 852 (768)
arrival count ``seq``  ``ceil(log2(2 * SEGS_PER_LINK))``                         7 bits (7)
rank position          ``ceil(log2(2 * SEGS_PER_LINK + 4 * EDGE_SEGS))``         8 bits (7)
compact rank           hits 4, channel 2, lane 3, position                       17 bits (16)
claim                  compact rank, slot, generation                            37 bits (35)
record files           2 banks x slot pool, one register file per port           2 x 276 x 64 bits
track ring slot        slot pool rounded up to even                              276 records (256)
merger queue           live bound plus 4                                         217 beats (196)
import stores          2 sides x 2 banks x ``LAYERS * EDGE_SEGS`` x 26 bits      2 x 2 x 42 entries
=====================  ========================================================  =========================

Figures in parentheses are those of the released build. The generation counts past ``P`` times the
stream depth and stays at 11 bits at the default build. The merger queue follows the live bound and
not the slot pool, because only survivors reach it (section "Merger queue").

Latency budget
~~~~~~~~~~~~~~

The budget is counted from the last front-end word of the event in the block or either neighbour,
with 32 segments per link and ``EDGE_SEGS`` edge words per layer and side. The worst case is a
neighbour's last edge word. We add the stages, which overstates the bound, because the insertion
tail overlaps the forwarding in practice.

===============================================  ===  ===  ===  ===  ===
stage, at layers                                 4    5    6    7    8
===============================================  ===  ===  ===  ===  ===
``EDGE_SEGS``                                    12   9    7    5    4
forwarding, ``5 + EDGE_SEGS``                    17   14   12   10   9
receiver (checks, transform, projection, queue)  7    7    7    7    7
insertion tail, ``EDGE_SEGS``                    12   9    7    5    4
last insert, close, prefetch                     4    4    4    4    4
finder walk W, ``E = 64 + 2 * EDGE_SEGS``        121  126  128  134  135
lane queue and remover                           5    5    5    5    5
fit pipeline                                     18   18   18   18   18
decision and contribution port                   8    8    8    8    8
total                                            192  191  189  191  190
===============================================  ===  ===  ===  ===  ===

The fit pipeline of 18 cycles (section "Clock budget") set these values. With the 14 cycles it had
before, ``EDGE_SEGS = 20 - 2 * LAYERS`` fitted, and the longer fit took the five-, six- and
seven-layer columns to 195, 193 and 195 cycles. One more edge word per layer and side adds a cycle
each of forwarding and tail and at least two cycles of walk, which takes every column past 192
cycles.

Cost and clock
~~~~~~~~~~~~~~

Each receiver lane has one 16 x 13 multiply for the transform and the two multiplies of
``tt_projection``, which is 36 multipliers at the default build. The sorter depth grows from 128 to
142 entries at the default build, which lengthens the insert broadcast, one of the loops that set
the clock. Synthesized alone at the default build, ``tt_zsel`` with the import queue meets the
clock by 262 ps in the report and by 122 ps in the layout estimate, against 236 and 202 ps with
streams of 128 entries. The estimate's worst path is the insert broadcast (``syn/README.rst``).
The claim read of S1 grows from 256 to 284 claims per layer and must be timed again before the
exchange is built. The import stores add ``P`` read ports per side, and the fit's hit
select grows from two to four words per layer.

Unit boundaries
---------------

Every unit is laid out alone (flow notes, section "Layout by unit"), and its constraints give each
side of an internal interface half of the clock period. A path from an input of a unit to one of
its outputs with no flop between is charged both halves and misses the clock before its first
cell. We therefore keep a flop on every path from an input of a unit to an output of the same
unit. Where the old boundary had such a path, the register moved across the boundary or the logic
moved to the unit that owns its inputs, and every event keeps the cycles it had at the block's
ports. The rule covers every unit of the layout list, and ``tt_top`` holds only wiring between
them and the reset synchronizer, because logic in the top would be timed by no unit layout.

================================  =======================================================================
old path                          new boundary
================================  =======================================================================
active bank, slot offer through   The top assembles ``ev_tag`` and ``xin_tag`` from the sequencer's queue
the sequencer into ``ev_tag``,    entry, processed flag and back-end bank, the register file's active bank
``xin_tag`` and ``alloc``         and the buffer's slot offer. ``alloc`` carries the event number and the
                                  processed flag, and its valid is the open. The buffer takes its own
                                  offered slot on an open while it offers one. The configuration number
                                  of the DAQ header comes from the readout command, which already holds
                                  it.
acquire bank into                 The register file counts an acquire on its own active bank, which is
``bank_copy``                     the bank that the sequencer took in the same cycle.
pretrigger port through the       The register file takes ``pretrigger_i`` and ``pretrigger_evnum_i``
sequencer into ``commit_due``     from the block's ports, compares them with the scheduled number and
and ``last_evnum``                keeps the last pretrigger number with its bypass. The swap still lands
                                  in the cycle of the pretrigger.
link enables into                 The sequencer keeps the link enables of each entry in a register set at
``dec_req_valid``                 the open. The bank of an event is acquired at the open and never
                                  written while the event holds it, so the register equals the bank.
candidate bank into               The remover gives ``cand_ready`` per port and bank. A finder lane
``cand_ready``                    takes the ready of its head candidate's bank.
fit request into the reads        The remover sends the fit request of S2 without a register, and each
                                  fit pipeline registers it and issues its segment and import reads from
                                  that register, in the same cycle as before.
read data into the tilt pad       Each fit pipeline sends the tables the one-hot source of each layer's
row                               hit from a flop. The tables take the pad rows of the four read words
                                  of each layer from the link stores and the import stores, select the
                                  hit's row and register the tilt as before.
request data into                 The decision has a holding register for one request, and
``dec_req_ready``                 ``dec_req_ready`` is high while it is empty. While it is empty, the
                                  counts select, the readiness of the counts and the accept work on the
                                  offered request, and only a request that is not accepted in its first
                                  cycle is captured. While it is full, they work on the held copy. A
                                  request that can be accepted at once, such as a not-processed event,
                                  is therefore not delayed.
walk ends into the selectors'     Each selector and the sequencer keep their own copy of the mask of
clear and ``fe_done``             pending walks, set by ``fe_start`` and cleared by each finder's
                                  ``walk_done``, and form the end of the walk from it in the same cycle
                                  as before.
bank settings into the            Each collector takes the enable bit, the configuration number and the
collectors                        link enables of both banks with the event's bank, and selects them
                                  itself.
================================  =======================================================================

The handshake of ``dec_req`` now marks the transfer of the request into the decision, not its
accept. The sequencer's take advances only its request pointer, and the bank and the queue entry
are released on ``dec_done`` as before.

The fit keeps its 18 cycles from the remover's S2, the tilt still arrives in stage 2, and the
latency budget stands. The decision accepts an event in the same cycle as before. The sequencer
offers the next request in the cycle after the transfer, and it waits while the register is full,
so it is accepted no sooner than before.
