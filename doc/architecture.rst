Timmins-TTP microarchitecture
=============================

The block runs on one 384 MHz clock (2.60 ns) with one active-low asynchronous reset, released
through ``tt_reset_sync``. Segments flow from the link inputs through the z-channel sorters and the
track finders to the duplicate remover, the fit pipelines and the trigger decision. The formatter sends
the tracks to the sector merger and into the multievent buffer, which also holds the raw words and
serves the DAQ.

.. code-block:: text

   link[0..L-1] -> tt_link_input xL -> tt_zsel xLAYERS -> tt_finder x3 -> tt_dedup -> tt_fit x3 -> tt_decision -> contribution
        |             | segment store <------------------------------------ hit reads     |
        |             +-> raw words -> tt_meb (segment rings)                                +-> tt_outfmt -> merger stream
        |                                   ^ track ring <------------------------------------------+
   strobes -> tt_event_seq (event queue, tags, busy, close, decision order) -> tt_meb commands -> DAQ stream
   APB -> tt_cfg (direct registers, banked settings) -> table bus -> tt_fit_tables

Units
-----

=================  =========  ============================================================
unit               instances  job
=================  =========  ============================================================
``tt_cfg``         1          APB slave, direct registers, counters, banked settings, commit
``tt_event_seq``   1          strobes, event queue, processed decision, busy, close, order
``tt_link_input``  LINKS      framing, parity, timers, segment store, projection
``tt_zsel``        LAYERS     channel lookup and three insertion sorters
``tt_finder``      3          reference lanes walking the sorted streams
``tt_dedup``       1          per-segment claims and candidate slots
``tt_fit``         3          hit reads, line fit and q/pt
``tt_fit_tables``  1          fit and tilt tables behind the table bus
``tt_decision``    1          condition bits, counts, prescalers, contribution word
``tt_outfmt``      1          merger packets, track ring writes, bank release
``tt_meb``         1          slots, segment and track rings, DAQ readout
=================  =========  ============================================================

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

Internal interfaces
-------------------

Every interface below is a pulse or a valid/ready pair with the types of ``tt_pkg``. Latencies are
the contract between units.

==================================  =========================  ============================================================
signal                              from, to                   contract
==================================  =========================  ============================================================
``ev_open``, ``ev_tag``             seq to all                 one cycle after the pretrigger was sampled
``alloc``                           seq to meb                 same cycle as ``ev_open`` when the event gets a slot
``close``                           link to seq, meb           once per event and link; not before the cycle in which the event's last ``proj`` and ``raw`` beat of this link were presented
``raw``                             link to meb                one word per cycle, at least one cycle after ``alloc``
``proj``                            link to zsel               processed events only; one word per cycle and link
``stream``, ``count``               zsel to finder             a ``proj`` word presented in cycle t is in the stream from cycle t+2; stable from ``fe_start`` to ``fe_done``; empty after ``fe_done``
``fe_start``                        seq to finders             at least one cycle after the last enabled link's ``close`` of the processed event
``walk_done``                       finder to top              one pulse per event, after the finder's last stream read
``cand``                            finder to dedup            valid/ready, one per channel per cycle
``event_done``                      finder to dedup            one pulse per event and channel, after its last ``cand`` was accepted
``fit_req``                         dedup to fit               one per pipeline per cycle, no backpressure
``seg_rd``, ``coef``, ``tilt``      fit to link, tables        data one cycle after the address
``res``                             fit to decision            fixed latency, no backpressure
``live``, ``gen``, ``final``        dedup to decision, outfmt  ``final[b]`` rises when every channel's ``event_done`` of bank b is in and every accepted candidate is settled; ``live[b]`` and ``gen[b]`` are stable while ``final[b]`` is high; ``final[b]`` falls at the ``ev_open`` of the next processed event on bank b
``dec_req``                         seq to decision            valid/ready in event order, once the event's input has closed
``dec_done``                        decision to seq            pulse in the cycle of the contribution word
``fmt``                             decision to outfmt         valid/ready in event order, every event
``rec_rd``                          outfmt to decision         record one cycle after the address
``trk_wr``, ``trk_done``            outfmt to meb              one record per cycle; ``trk_done`` after the last record, for every slotted event
``be_release``                      outfmt to seq              after the last record of a processed event was copied
``meb_cmd``                         seq to meb                 valid/ready; ``MEB_FREE`` on a reject of a slotted event, ``MEB_READOUT`` on every L2 accept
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
sorted streams                   18 x 128 entries x 37 bits                 flops
segment store                    12 links x 2 banks x 64 x 25 bits          flops
segment claims                   2 banks x 768 claims                       flops
candidate slots and fit results  2 banks x 196                              flops
segment rings                    12 x (16 slots x 64 words x 32 bits)       single-port SRAM, even and odd banks
track ring                       16 slots x 196 x 64 bits                   single-port SRAM, even and odd banks
fit tables                       2 banks x 64 masks x 14 coefficients x 16  flops
merger queue                     200 x 64 bits, with the last flag          two-port register file, flag and head in flops
===============================  =========================================  ==============================================

Latency budget
--------------

For events with up to 32 segments per link a stream holds at most E = 64 entries and the walk takes at
most W = E + the sum over non-reference layers of ceil(E/8) cycles (104 at six layers, 120 at eight).

===============================  ======
stage                            cycles
===============================  ======
link input (parity, projection)  4
last insert, close, prefetch     4
finder walk                      104
last candidate into the claims   3
fit pipeline                     14
decision and contribution port   5
total                            134
===============================  ======

The remover takes one candidate per channel per cycle. Every lane reports its candidates, so a
six-layer track gives up to three candidates per channel. An event whose channel reports more
candidates than its walk has cycles finishes its intake after the walk.

Clock budget
------------

Each pipeline stage holds at most one 16x16 multiply or one 32-bit add at the slow corner. The fit
pipeline reads its coefficients one cycle before it needs them and registers them itself, so no
multiply starts from the table read mux, and it takes the q/pt product as two shorter products
that the next stage adds. The loops
that set the clock are the finder lane step, the sorter insert with its broadcast to every entry, and
the claim look-up with its same-cycle conflicts between channels.
