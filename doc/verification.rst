Timmins-TTP verification
========================

The top-level testbench drives ``tt_top`` at its ports only and checks the three output streams
against a transaction-level reference model. Both were written from the interface specification
(``doc/interface.rst``) without reference to the RTL. The unit testbenches are in ``dv/unit`` beside
the units and are described with them.

Testbench
---------

``dv/tb/tb_top.sv`` instantiates ``tt_top`` with the parameters ``LAYERS``, ``SEGS_PER_LINK`` and
``EVENTS``. The other builds are thin wrappers in folders named after their parameters (for example
``dv/tb/l5s32e8``), because the test runner builds one binary per testbench folder. Inputs are
driven on the falling edge and everything is sampled on the rising edge, so the monitor sees the
values the design sampled.

The testbench contains these models:

* Front-end links that replay per-link word lists with random gaps and odd parity. A link can also
  send a bad parity bit, a wrong marker count, no marker, half an event followed by silence, or a
  long stream without a marker.
* The central trigger processor. It sends pretriggers with increasing event numbers, honours
  ``busy_o`` or ignores it per event, and sends L1 and L2 accepts and rejects in event order after
  random delays. Lost strobes, stray numbers and strobes with accept and reject both high are
  optional.
* Sinks with backpressure on the merger and DAQ streams, and a merger sink that can stall for many
  events.
* An APB master for the run-control host. It writes the configuration, commits it and rewrites parts
  of it while events run, and some commits are placed so that the swap meets a pretrigger or an
  end-of-event marker.

A link tracker in the monitor applies the attribution rule of the specification at the ports. Each
word or marker belongs to the oldest event that its link has not closed, and a link closes an event
at its marker or when the inactivity timer or the event limit expires. The tracker keeps the words
of each event per link, the close cycle and whether a timer closed the event. A word in the expiry
cycle of the inactivity timer belongs to the event and restarts the timer, and a word in the expiry
cycle of the event limit belongs to the event that the limit then closes. The link drivers send no
random word within four cycles of a timer expiry on that link. Only words pinned to a cycle, as in
``top_timer_expiry_word``, are sent there.

Builds
------

The parameters are swept over six builds, which are also the lint builds of the ``Makefile``. The
table gives, for each build, the values of the parameter ranges that it adds to the sweep. A build
of a top-level testbench takes several minutes, so we add one only where it reaches a new value.

=============  ======  =============  ======  ==================================================
folder         LAYERS  SEGS_PER_LINK  EVENTS  values covered
=============  ======  =============  ======  ==================================================
``dv/tb``      6       64             16      6 layers, 64 segments, 16 events
``l4s16e4``    4       16             4       4 layers, 16 segments, 4 events
``l4s32e8``    4       32             8       4 layers at 32 segments, for the dense-lanes case
``l5s32e8``    5       32             8       5 layers, 32 segments, 8 events
``l7s32e8``    7       32             8       7 layers
``l8s128e32``  8       128            32      8 layers, 128 segments, 32 events
=============  ======  =============  ======  ==================================================

Every build runs a smoke test, a random test with backpressure and one generated case file. The
dense-lanes case runs at 4, 5, 6, 7 and 8 layers with 32 segments on each link, which the builds
with 64 and 128 segments send as well.

Reference model
---------------

``dv/model/tt_model_pkg.sv`` holds plain classes (``tt_config``, ``tt_event_input``, ``tt_model``,
``tt_event_result``). For one event the model takes the words attributed to it on each link and the
configuration it ran with. Three facts depend on timing and are taken from the contribution word
and the tracker: whether the event was processed, whether it had a slot, and which links a timer
closed. From these the model computes:

* The framing, parity and capacity errors of each link and the stored words of the readout.
* The projection, the z-channel streams in the total key order, the candidates of every lane, the
  duplicate rule over all candidates and the fit in integer arithmetic.
* The condition bits, with prescale counters that advance over processed events in event order.
* The contribution word (every field except ``late``), the merger packet and the DAQ packet.

The configuration of an event is found from the configuration ID in its contribution word. Every
commit the testbench makes uses a new ID. The testbench records the access cycle of each ``COMMIT``
write and the cycle in which the next banked write completed, which bounds the swap. An event
pretriggered in the access cycle of the commit write or earlier must carry the old configuration.
An event pretriggered later may carry either until the next banked write has completed, because the
swap waits while the shadow is locked.

Scheduled commit
~~~~~~~~~~~~~~~~

The register map of the exchange release (interface specification, section "Segment exchange",
subsection "Registers") is in ``tt_config``, and ``access_kind`` takes the released map or the map
with the exchange registers. Tests with ``+exchange`` use the second. The scheduled commit is
modelled in ``tt_shadow_lock``, which already bounds the swap and copy of each ``COMMIT``. It takes
every pretrigger with its number and every ``COMMIT_AT`` write, and applies these rules:

* A ``COMMIT_AT`` request becomes ready at the first pretrigger after its access cycle whose number
  is at or after N (``(number - N) mod 2^24 < 2^23``). It swaps there, or at the first cycle after
  the copy of the previous swap when that is later.
* A write is late when the last pretrigger sampled since reset, in or before its access cycle, is at
  or after N.
* A ``COMMIT`` or ``COMMIT_AT`` write before the swap of the pending request cancels it and takes
  its place. A ``COMMIT`` in the swap cycle does not, and swaps again after the copy.
* ``STATUS[2]``, ``STATUS[4]``, ``STATUS[5]``, the active bank and event counter 13 follow from the
  requests and swaps.

An event gets ``xchg_error`` from the model when it is processed and either its pretrigger lies
between the ready pretrigger and the swap of a scheduled commit, or a late write whose access cycle
is at or after the event's pretrigger names a number at or before the event's. The flag of a late
write is left open when the contribution word leaves in the access cycle or the two cycles after it.
Where the two lock instances place the swap differently, the flag of an event between their swaps
is left open and counted. In the tests without the lane checks of section "Exchange lanes" these
rules are the only source of ``xchg_error``, because the exchange settings stay at their reset
values and the inputs are idle, so the exchange counters and the ceded-track counter must read zero.

Segment exchange
~~~~~~~~~~~~~~~~

The exchange of the interface specification (section "Segment exchange") is modelled in
``dv/model/tt_xchg_model_pkg.sv``, beside the released model. The top-level testbench uses it in
the tests of section "Exchange lanes". ``tt_xchg_config`` adds the accessors of the exchange
registers to ``tt_config``, which holds their addresses, masks and reset values. The package has
these parts:

* ``edge_marks`` and ``send``, which take the words and markers of one event with their port cycles
  and return the beats of every lane of one output side, the edge words left out with their reason
  and the output counters. Each beat carries the last cycle in which it may leave.
* ``tt_xchg_lane``, one receiver lane stepped cycle by cycle. It matches headers by event number,
  numbers and imports data beats through ``transform``, closes the awaited event at its marker, a
  newer header, a header inside its open exchange event, the first parity error or stray beat
  outside a dropped exchange event or the timeout, compares the ``cfg_id`` of a matching marker with
  the event's ``CFG_ID``, and keeps the twelve receive counters. A beat in the timeout cycle is
  handled before the timeout.
* ``side_status``, ``xchg_error`` and the two helpers that place them in the contribution word and
  the DAQ trailer.
* ``keeps`` and ``cede``, the ownership rule over survivors given the source of each hit layer, with
  the count of ceded tracks.
* ``rank_position``, the position of a candidate's reference in ring order, from its source and its
  forwarding number, index or arrival count.

Tracking with imports (section "Tracking with imports" of the interface specification) is in
``dv/model/tt_track_xchg_model_pkg.sv``, so that the block model of ``tt_model_pkg`` stays as the
top-level testbench uses it. ``tt_track_xchg_model`` extends ``tt_model`` and takes one event with
its exchange side, which is the output of ``send`` on each side, the imports of every receiver lane
and the lane closes. It reuses the close errors, the projection, the key and sharing rules, the fit
arithmetic and the DAQ packet of the released model, and ``local_fate``, ``project``,
``rank_position``, ``keeps``, ``side_status`` and the output helpers of the exchange model. It
computes:

* The streams per layer and channel with the local words used for tracking, less the edge words
  that an output left out, and the imports, which enter with ``y'`` and ``defl'`` through the
  shared projection. A stream entry carries the source (0 to 3) in the half-chamber field, with the
  forwarding side and number of a local word, and its rank position. A stream above
  ``2 * SEGS_PER_LINK + 2 * EDGE_SEGS`` entries is an error.
* The candidates of every lane with the windows of the released model, and segment ids
  ``(source, index)``.
* Duplicate removal with the rank of the specification, where the reference key is replaced by the
  position in ring order. The local words that were not forwarded are numbered in stream key order
  within their stream.
* Ownership over the survivors, the ceded count, and the fit of the kept tracks with ``y'`` for an
  imported hit and its PID in the sum.
* The conditions and the ``tracks`` fields over the kept tracks, records with kind ``2'b00`` and
  the low source bit in bit 21 for an imported reference, ``xchg_error`` from the side status and
  the late-commit flag, and the side status in the DAQ trailer.

The fit arithmetic of ``tt_model`` was split into ``fit_line`` for this, which takes the
tilt-corrected y of every hit layer. The released model gives the same records as before the split
on the physics, saturation and 4- and 8-layer cases.

The top-level tests keep to the released model, whose streams, candidates and fit take local
segments only. ``tt_event_input`` carries the edge words that an enabled output left out,
which the released model drops from tracking but still stores for the readout, and the status of
both sides, which sets ``xchg_error`` and fills bits ``[61:48]`` of the DAQ trailer.

Exchange lanes
~~~~~~~~~~~~~~

The tests named ``top_x*`` set ``xchg_checks`` in the testbench, which then checks both output
sides and both input sides of the block against the exchange model. Without it the lanes are
neither driven nor checked, so the other tests run unchanged on a block whose top still ties the
exchange off.

* A neighbour model on each input sends one exchange event per lane for every pretrigger, as a
  neighbour that processed the event would. By default its links send their last word 16 to 60
  cycles after the pretrigger, every data beat leaves within ``D_FWD`` of the word it stands for,
  the header within three cycles of the pretrigger and the marker within ``D_FWD`` of the last
  word. A test can plan the beats of an event itself. A beat that would overtake the previous
  exchange event of its lane waits behind it, and such an event is left out of the latency check
  below. While the block is in reset the models keep sending.
* A lane monitor on each output keeps the beats of every lane. When an event's contribution word
  leaves, ``send`` gives the beats of both sides from the words the link tracker attributed to the
  event, with their port cycles, and the close of its last enabled link (a timer close counts one
  cycle after the expiry). The monitor compares every beat with them in order (word, half and
  parity) and checks that it leaves by its bound. The bound is ``D_FWD`` after the word or the close
  for data beats and markers and three cycles after the pretrigger for a header, widened by two
  cycles for every earlier exchange event whose marker had not left at the pretrigger and by
  ``EDGE_SEGS`` when one of them carried data. A data beat must also leave after its word. An
  event pretriggered against ``busy_o`` can find a processed event still open on the lane, which
  the specification's bound does not cover. Its header is then only required within three cycles
  of the previous marker, and a marker without data within two cycles of its header.
* The words that ``send`` left out are left out of the model's tracking for the event, so the
  contribution word, the merger packet and the DAQ packet follow the rule of section "Sending".
* One ``tt_xchg_lane`` per input lane takes the beats seen at the port. A processed event whose
  configuration enables the input is awaited from its pretrigger, once its contribution word has
  shown that it was processed. The lanes are then stepped up to the cycle in which all of them have
  closed it, which lies before the contribution word and before the pretrigger of the next processed
  event, so no later event can be missed. The close cycles count as inputs of the event for the late
  flag, and the closes give the status of each side through ``side_status``.
* At the end of the test every beat must be accounted for, and the fifteen exchange counters of
  both sides must equal the model (counters 0 to 10 and 14 from the lanes, 11 to 13 from ``send``).
  Event counter 14 is checked with the other event counters.

Imports are kept out of this block's tracking by construction. Every data beat of a neighbour model
carries pad row 15, which joins no z-channel in the configurations of these tests, so an import
can never be a hit of a local candidate, and a track formed from imports alone would be ceded (L =
0 < M). The expected results are therefore the same with or without tracking with imports. The
ceded-track counter (event counter 12) depends on that tracking and is not checked in these tests.
The lane tests run at the default build only.

Checks
------

=================================  ===============================================================
check                              rule
=================================  ===============================================================
contribution word                  equal to the model except ``late``, one per event, in event order
late flag                          set exactly when the measured latency exceeds ``BUDGET``
latency                            the maximum over events with up to 32 segments per link is at most 192
merger packet                      header, records as a multiset, contribution word and summary
merger drops                       the next header counts the packets missing before it
DAQ packet                         header, link blocks with stored words, records as a multiset,
                                   trailer. An event without a slot gives the header alone, with the
                                   overflow bit, a track count of zero and TLAST
readout order                      one packet per L2-accepted event, in event order
configuration                      the ID in the contribution word, merger header and readout header
                                   agree and name a configuration in force at the pretrigger
pinned commit                      a pretrigger placed in the access cycle of a ``COMMIT`` write
                                   carries the old ID, one placed in the cycle after carries the new
                                   ID (the banked writes before that commit have completed, so the
                                   shadow was unlocked)
held bank                          while an event of the old bank is open after a swap, ``STATUS``
                                   shows the new ID and the shadow locked, banked registers read the
                                   old values, and a banked write completes after the event's
                                   contribution word and at most 32 cycles later
processed                          an event whose pretrigger saw ``busy_o`` low in its own cycle is
                                   processed, and gets a buffer slot unless ``SLOT_THRESH`` is zero
front end                          an event pretriggered before the previous processed event closed
                                   its input is not processed
stream rules                       ``TDATA`` and ``TLAST`` hold and ``TVALID`` stays high while stalled
reset                              outputs at their reset values and ``PREADY`` low while in reset
APB transfer                       wait states as in the interface specification (section "Access
                                   timing"), ``PSLVERR`` on unmapped addresses only, and the read
                                   data of the identity, write-only, ``THRESH``, banked and table
                                   addresses equal to the model
counters                           the twelve event counters equal the testbench's own counts, and
                                   with ``+exchange`` also counters 12 to 14
identity                           ``ID``, ``BUILD`` and ``VERSION`` read as specified
scheduled commit                   an event takes the bank of the last swap at or before its
                                   pretrigger, with the swaps placed by the rules above, and
                                   ``xchg_error`` equals the model's where the bounds decide it
refused write                      a banked or table write while a scheduled commit is pending
                                   completes with ``PSLVERR`` after 1 or 3 wait states and leaves
                                   the shadow as it was
schedule status                    ``STATUS[0]``, ``[2]``, ``[4]`` and ``[5]`` equal the model where
                                   both lock instances agree on the read and the cycles either side
exchange beats                     with ``xchg_checks``, every beat of both outputs equal to
                                   ``send`` and within its bound, and no beat left over
exchange status                    ``xchg_error`` and the DAQ trailer bits ``[61:48]`` equal the
                                   model, with the receiver lanes stepped on the beats at the inputs
exchange counters                  the fifteen counters of both sides equal the model at the end
ring latency                       in ``top_xboth_traffic``, at most 192 cycles from the last link
                                   word of the block or of a neighbour model
=================================  ===============================================================

The latency of an event is counted from the last word or marker on an enabled link, or from the
timer expiry when a timer closed the link, to the cycle of ``contrib_valid_o``. An event with no
link enabled counts from its pretrigger. The late flag is not
checked where a timer closed the event and the latency is within one cycle of ``BUDGET``.

Every test has a cycle watchdog (``+watchdog``, 2,000,000 cycles unless given) that ends the run
with ``$fatal``. At the end of a test the testbench drains the block, waits until no output has
moved for 3,000 cycles and reports every event without a contribution word or readout.

The wait states of every APB transfer are counted at the port. A transfer that was under way while
the block was in reset counts the first cycle after reset as its setup phase. Read data is compared
where it does not move with traffic, so ``STATUS``, ``FREE`` and the counters are left to the tests.

The lock term H of a held write is bounded rather than computed. The specification ties the lock to
port events (the pretrigger, the close of every link and the contribution word) and ends it at most
12 cycles after the later of the last link close and the contribution word (interface specification,
section "Configuration"). ``tt_shadow_lock`` in ``dv/model/tt_model_pkg.sv`` applies the commit,
swap and copy rules twice, once with every release one cycle before the event's end at the ports and
once 12 cycles after it, which is the bound of the specification, with the copy in the next cycle.
H must lie between the two results. With no event of the shadow bank in flight and no commit near,
both are zero and the check is exact. The unit testbench of ``tt_cfg`` uses the same model on the
releases it drives itself, with one cycle either side, and adds the cycles by which its table owner
delays an answer.

At the end of each run the testbench prints summary lines with the maximum latency, at up to 32
segments per link and over all events, and the DAQ rate over packets of 32 beats or more. A ready
cycle of a packet is a cycle from its first beat to its TLAST in which TREADY is high.
``daq_min_rate`` is the lowest rate of one packet in beats per ready cycle, and ``daq_beats`` gives
the beats and the ready cycles summed over these packets. Every top-level test fails an event whose
latency is over 192 cycles with up to 32 segments per link, or over 1,600 cycles with more than 32
segments on a link.

Tests
-----

Seeds are named. ``+seed=<name>`` and the test name are hashed into the seed of ``$urandom``, so a
line of ``dv/tests.txt`` always replays the same stimulus.

==========================  ============================================================  ===========
test                        what it does                                                  review
==========================  ============================================================  ===========
top_smoke                   20 small events with a few straight tracks, no backpressure
top_random_bp               200 events, backpressure on both streams, random strobes
                            with lost and stray ones, some pretriggers ignore busy
top_reconfig_quick          300 events with 10 random rewrites and commits, some with a   DR-7, R2-4
                            pretrigger pinned to the commit
top_reconfig_acceptance     2,000 events with 50 rewrites of windows, coefficients,       DR-7, R2-4
                            conditions and link masks
top_reconfig_pinned         300 events with 30 rewrites, whose seed lands pinned          DR-7, R2-4
                            pretriggers in the access cycle of a commit and the cycle
                            after it
top_broken_links            parity and framing errors, missing markers, silent and        DR-1, R2-3
                            babbling links with short timers
top_dr1_silent_link         a link falls silent in A while B is pretriggered, with B's    DR-1
                            words before and after A's timer
top_dr1_mask_change         a commit enables a link while A's tail still arrives          DR-1, DR-7
top_dr2_buffer_full         all slots wait for L2, later events have no slot, then all    DR-2
                            strobes arrive
top_dr2_early_l1            L1 and L2 strobes before the input of the event closes        DR-2
top_dr2_lost_l2             skipped L1 and L2 strobes and stray numbers                   DR-2
top_dr3_dense_then_single   a dense event followed at once by one-segment events, slow    DR-3
                            merger
top_dr4_dense_tracks        63 tracks crossing all six layers at 32 segments per link     DR-4
top_dr5_back_to_back        two events at 32 segments per link back to back, with and     DR-5
                            without busy
top_dr6_turn                a non-reference layer with 61 entries between two             DR-6
                            consecutive reference windows while two other layers hit
                            every reference entry, 32 segments per link
top_dr7_unprocessed_commit  a not-processed event keeps link 7 open across a commit       DR-7, R2-4
                            while the processed events drain, with a banked write
                            issued during the wait
top_disabled_link_errors    disabled links that stay silent, babble past the event
                            limit, send bad parity, miscount their marker or overrun
                            ``SEGS_PER_LINK``, with L2 before and after they close
top_no_links                12 events with every link disabled, some with silent links
                            closed by their timers. ``BUDGET`` is set from 2 below to 2
                            above the latency of the first event, counted from the
                            pretrigger, so the late flag is set and clear
top_timer_expiry_word       four rounds of two events. A word of A comes in the expiry
                            cycle of its inactivity timer on one link and of its event
                            limit on the other half-chamber, and a word of B in the
                            cycle after A's close on each. A has 1 or 2 words and the
                            timeout on the first link and 10 on the second, and B's
                            marker counts one word
top_dr8_daq_rate            readout of full links while the same links take the next      DR-8
                            event, fails on a ready cycle without a beat in a packet of
                            32 beats or more
top_dr9_oldest_held         the oldest slot waits for L2 while 28 later events are        DR-9
                            rejected and their slots reused
top_dr10_merger_stall       merger stalled across 60 events, then released                DR-10
top_r2_lane_noise           a five-layer track without its lane-0 reference segment and   R2-2
                            a noise segment on that layer
top_r2_dense_lanes          64 clusters in one subchannel, each found by every lane,      R2-5
                            192 candidates in one channel at six layers
top_busy_ignored            pretriggers that ignore busy (not-processed events)
top_busy_next_cycle         four rounds of two pretriggers in consecutive cycles of the
                            idle block. ``busy_o`` must be high in the second cycle
top_busy_thresholds         the last slot above ``SLOT_THRESH`` 1 and 3 and the last
                            queue entry above ``QUEUE_THRESH`` 1 and 4 taken by a
                            pretrigger, with ``busy_o`` high from the next cycle and a
                            second pretrigger sent only if it is low there, then four
                            rounds of traffic that pretriggers in every cycle with
                            ``busy_o`` low, random thresholds and a slow DAQ sink
top_free_behind_readouts    every slot taken and two events without one, ``EVENTS`` + 1
                            readouts waiting behind a DAQ sink that stalls after three
                            beats, then a reject, whose slot must read free in ``FREE``
                            within 40 cycles. Also at four layers
top_pt_saturation           fit tables that saturate q/pt at both charges
top_commit_at_marker        ``COMMIT`` in the same cycle as the end-of-event markers      R2-4
top_commit_at_pretrigger    ten commits between bursts of random events, each with a      R2-4
                            pretrigger pinned to the access cycle of the ``COMMIT``
                            write (even commits) or the cycle after it (odd commits)
top_reset_mid_traffic       three resets in the middle of traffic
top_reset_first_cycle       pretrigger, link word and APB write in the first cycle after
                            reset, APB read started during reset
top_apb_after_reset         reset during a held banked write and during a table read,
                            with events in flight, then a burst of transfers from the
                            first cycle after reset and a few events
top_apb_wait_states         every kind of access of the register map in both directions,
                            unmapped addresses below and inside the tables, a burst
                            without idle cycles across a commit, banked, table and
                            unmapped writes held by an event in flight, and a banked
                            write behind a pending commit
top_late_budget             four batches of events with ``BUDGET`` at 192, 10, 40 and
                            80 cycles, so the late flag is set and clear
top_xchg_registers          reset values, field masks, banking and reset in operation of
                            every new register, ``COMMIT_AT`` before the first
                            pretrigger, refused writes, ``LAST_EVNUM``, the unmapped
                            neighbours of the new ranges. Also at four layers
top_commit_at_on_time       six scheduled commits with the shadow free, on a number and
                            between two numbers, with refused banked and table writes
top_commit_at_late_write    six ``COMMIT_AT`` writes naming a sampled number. In flight
                            are a processed event at or after it (even rounds), or a
                            processed event before it and a not-processed one at it
top_commit_at_locked        three scheduled commits whose number comes up while an event
                            of the old bank keeps a disabled link open
top_commit_at_access_cycle  a pretrigger in the access cycle of ``COMMIT_AT``, on the
                            number (late) and one below it
top_commit_at_interplay     the rows of ``COMMIT`` and ``COMMIT_AT`` meeting in the
                            table of the specification, twice
top_reconfig_commit_at      600 events and up to 60 rewrites, 60% of them by
                            ``COMMIT_AT`` at numbers from 3 below to 8 above the last
                            pretrigger, a quarter of those repeated at once one or two
                            numbers ahead. Every fourth scheduled rewrite holds an
                            event in flight, so that its third ``COMMIT_AT`` comes up
                            with the shadow locked. Rewrites stop when the traffic
                            ends with a scheduled commit pending. Half of the
                            rewrites also change the exchange enables,
                            ``XCHG_DEADLINE`` and the band limits and transform
                            coefficients of some layers, with the lanes checked
                            against the exchange model and both neighbour models
                            sending
top_xsend_bands             four rounds of 15 events with tracks and noise in both edge   XR-1
                            bands, both outputs, each alone and none enabled, some
                            events not processed
top_xsend_full_band         both links of one layer send more than ``EDGE_SEGS`` band     XR-1
                            words in the same cycles, so half-chamber 1 loses the last
                            place. The last round disables the output
top_xsend_deadline          words in the cycle before and in the deadline cycle, a word   XR-9, XM-1
                            past ``EDGE_SEGS`` after the deadline, a last marker in the
                            deadline cycle, a link open at the deadline with no later
                            word, a babbling link and a zero deadline
top_xsend_deadline_status   both outputs with ``XCHG_DEADLINE`` 30, every link but one
                            closing at once and the last one closing by its timer
                            (``TIMEOUT`` 29, 30, 31) or its marker (29, 30 and 31
                            cycles after the pretrigger). The ``deadline`` flag of
                            every marker, trailer bits 54 and 61, ``xchg_error`` and
                            event counter 14 must be set exactly when the link closes
                            after the deadline cycle, an expiry in that cycle included
top_xrecv_clean             30 events of traffic and two rounds with clean exchange
                            events on both inputs, saturating transforms on odd layers
top_xrecv_parity            bad parity on a data beat, a header and a marker, bit 12      XR-10
                            flipped in a header and in a marker
top_xrecv_framing           a stray data beat and a stray marker, a header inside an
                            open exchange event, count errors, capacity
top_xrecv_order             stale and newer headers, a missing event closed by a newer    XR-3
                            header and by the timeout, unawaited events on each disabled
                            input
top_xrecv_flags             markers with ``not_processed``, ``disabled``, ``truncated``   XM-2
                            and ``deadline``, and with another ``cfg_id``
top_xrecv_late_legal        data beats after the block's deadline and the marker two      XR-5, XM-4
                            cycles before the receiver timeout, and a marker, a data
                            beat and a newer header in the timeout cycle
top_xrecv_neighbour_reset   the neighbour stops after two data beats and then sends the   XR-3
                            next header, or nothing
top_xboth_traffic           150 events with both inputs and outputs enabled, clean        XR-2
                            neighbours and backpressure, latency from the last link word
                            here or in a neighbour within 192 cycles
top_xreset_traffic          three rounds of 40 events, each with a reset in the middle
                            of its traffic while the neighbours keep sending and
                            transfers from the first cycle after reset, then 20 events
top_xsector_ring            the three sectors of ``exchange_ring`` replayed through the   XR-1, XR-6
                            block in turn, with the neighbours' lanes from the case
top_xsector_window          the same on ``exchange_ring_window``                          XR-7
top_xsector_noise200        the same on ``exchange_ring_noise200``
top_xsector_noise200_off    ``exchange_ring_noise200`` with the exchange off in every
                            sector, then on, with both efficiencies
top_case_*                  hand-written and generated case files
top_l4_*, top_l8_*          smoke and random tests at LAYERS=4 SEGS_PER_LINK=16 EVENTS=4
                            and LAYERS=8 SEGS_PER_LINK=128 EVENTS=32
top_l4s32_*, top_l5_*,      smoke, random and dense-lanes tests of the builds
top_l7_*                    ``l4s32e8``, ``l5s32e8`` and ``l7s32e8``
top_l8_dr6_turn             the turn pattern at eight layers, 32 segments per link        DR-6
top_l8_r2_dense_lanes       the dense-lanes pattern at eight layers, 320 candidates       R2-5
top_xedge_latency_l4,       12 events with 32 words on every link, full edge bands and    XR-2
top_xedge_latency,          imports at the forwarding bound from both neighbours, at 4,
top_xedge_latency_l8        6 and 8 layers (section "Dense edge latency")
==========================  ============================================================  ===========

R2-1 (claims of dropped candidates) has no directed test at the top level. The random and dense
tests reach it only where their candidates happen to form such a chain.

Directed patterns
-----------------

The directed tests of the review cases load zero projection constants and use pad row 0, which
joins channel 0 with subchannel 0 only. The projected y of a segment is then its y, and its alpha
is its deflection, so every distance in a pattern is exact.

* ``r2_lane_noise`` sets DY = 10 and DA = 2047 on every layer. The track has +3 on the lane-1 and
  lane-2 reference layers and -3 on the other layers, and the noise segment sits at +9 on the
  lane-0 reference layer. The sign is flipped every other event. Lane 0 finds three layers only,
  lanes 1 and 2 find six layers with the noise segment, and the test expects a record that holds
  all five track segments.
* ``r2_dense_lanes`` sets DY = DA = 10 and sends 64 clusters, 60 apart in y, with one segment per
  layer and 32 segments on each link. The reference layers of lanes 0, 1 and 2 sit at (-8, -8),
  (+8, +8) and (-8, +8) in (y, alpha) from the cluster centre, and every other layer at the centre.
  Every lane then finds a candidate for every entry of its reference stream, and each cluster
  leaves one track. At six layers (reference layers 2, 3 and 1) each lane finds four layers, which
  gives 192 candidates and 64 tracks. The candidates number 64 at four layers, 128 at five, 256 at
  seven and 320 at eight. The test checks every event against the model and its latency against
  192 cycles, and ends with the line ``R2-5 max latency <n> cycles``.
* ``dr6_turn`` gives the reference layers alphas 10 apart with DA = 0 on them, so they never hit
  each other, and DA = 30 on the two hitting layers. The turning layer has its entries in the gap
  after the first, the middle or the second-to-last reference entry, one event each. Three
  six-layer tracks beyond the walk give the only candidates.
* ``dr7_unprocessed_commit`` pretriggers the held event two or three cycles after a dense
  processed event, so the front end is busy. Link 7 of the held event pauses after four words,
  and the commit changes ``TIMEOUT`` between 300 and 100. In even rounds the old timeout is 300 and
  the link resumes after 200 cycles with two words and its marker. In odd rounds the old timeout
  is 100 and the timer closes the link, while the next event's words arrive before 300 cycles. An
  event that took the new timeout would move words between events in either case.
* ``commit_at_pretrigger`` sends one to three random events, writes a random subset of the
  windows, projections, conditions, fit tables and link mask with a new ID, and waits until
  ``busy_o`` is low and the pretrigger gap has passed. It then places the setup cycle of the
  ``COMMIT`` write two cycles ahead and sends the pinned event in the access cycle of the write in
  even rounds and in the cycle after it in odd rounds, whatever ``busy_o`` does by then. A round
  fails when the pretrigger or the access lands in another cycle, and the test fails unless every
  pinned event carried the old ID (access cycle) or the new ID (cycle after) and matched the model.
* ``reconfig`` with ``+commit_at`` makes every fourth scheduled rewrite a held rewrite, starting
  with the first (``+held_every``, 4 by default). The rewrite also disables link 7 and is
  committed by ``COMMIT_AT``. Once its swap is done and the shadow is free again, the traffic
  pauses the marker of link 7 in its next event, the holder, by 400 cycles (``+hold_pause``). The
  test raises ``TIMEOUT`` to 1,000 at the start so that no timer closes the link. A second
  ``COMMIT_AT`` lands on time at the event after the holder and leaves the holder's bank as the
  locked shadow, and a third, written as soon as that swap is seen, names the next event again.
  Its number comes up while the holder is in flight, so the swap waits for the holder to drain
  (interface specification, section "Segment exchange", subsection "Scheduled commit").
  Pretriggers are held back from before each number is taken until after the access cycle, so no
  write of the held rewrite is late and the named event is the first one compared. Link 7 is
  disabled in both banks, because an enabled link would keep the front end busy with the holder
  and hold back the pretriggers instead of the swap. A round fails when the early bound of the lock
  model places the third swap at its pretrigger, and the test fails unless at least one round
  reached the locked case. The other reconfiguration tests run without ``+commit_at``, so their
  stimulus is unchanged.

Dense edge latency
------------------

The exchange adds a latency requirement of its own. The contribution word of a block must leave
within 192 cycles of the last front-end word of the event in the block or in either neighbour, with
32 segments per link and ``EDGE_SEGS`` edge words per layer and side (interface specification,
section "Edge capacity"). ``dv/xlat/tb_xlat.sv`` is a testbench for this case alone. It drives
``tt_top`` at its ports, plays both neighbours on the exchange inputs and checks every event
against ``tt_track_xchg_model``, so imports take part in the expected tracking. It reuses the
packages of ``dv/model`` and ``tt_tb_pkg`` for the configuration, and keeps none of the other
top-level tests, which keeps its build small enough for the four- and eight-layer builds.

==========================  ======  =============  ======  ===========
folder                      LAYERS  SEGS_PER_LINK  EVENTS  EDGE_SEGS
==========================  ======  =============  ======  ===========
``dv/xlat/xlat_l4s32e8``    4       32             8       12
``dv/xlat``                 6       64             16      7
``dv/xlat/xlat_l8s32e8``    8       32             8       4
==========================  ======  =============  ======  ===========

The four-layer build has the parameters of the shipped ``l4s32e8`` build and the six-layer build is
the default. The eight-layer build is a testbench build only. It takes 32 segments per link, which
is all the requirement asks for, and needs less memory than the shipped ``large`` parameters.

Events run one at a time, each after ``busy_o`` has been low for three cycles, and each is
accepted at L1 and L2 and read out. The merger and the DAQ stream never stall. Each event has
``64 + 2 * EDGE_SEGS`` clusters with one entry per layer, so every stream of channel 0 holds
``E = 64 + 2 * EDGE_SEGS`` entries, the depth that the walk bound of the latency budget assumes.

* The configuration is that of the directed patterns (pad row 0, zero projection constants) with
  DY = DA = 10 on every layer, random fit tables, tilts and conditions, and both inputs and outputs
  enabled. The transforms move the neighbours' bands onto this sector's own. Their multipliers are
  powers of two, so the testbench can compute the neighbour word that lands on a chosen ``y'``.
* The first and last ``2 * EDGE_SEGS`` clusters lie in the lower and upper edge band. On every
  layer a random half of them takes its entry from the neighbour of that side and the other half
  from a local link. Each layer then forwards exactly ``EDGE_SEGS`` words on each output and
  imports ``EDGE_SEGS`` from each neighbour, and the candidates in the bands hold every mix of
  local and imported hits, so some are kept and some ceded. The other clusters are local.
* As in ``r2_dense_lanes``, the reference layers of lanes 0 to 2 sit at window corners, so every
  lane finds a candidate in every cluster. Clusters are 90 y steps apart, and 7 in events 2, 5, 8
  and 11, which puts several clusters into every window.
* Every link sends its 32 words in random order on consecutive cycles, starting two to four cycles
  after the pretrigger, and then its marker. In odd events one or two middle entries per layer and
  side move into each band, so the outputs cut at ``EDGE_SEGS`` and the words after the cut leave
  this block's tracking.
* Events 1 and 7 of every twelve put the middle entries of the highest layer that is not a
  reference layer into the gap after the first middle cluster, as in ``dr6_turn``.
* Events 4 and 10 keep more tracks. In the lower band half of the clusters are local on every
  layer and the other half imported on every layer, and every upper cluster has as many upper
  imports as local entries. At four layers, where a candidate holds all four layers of its
  cluster, the ownership rule keeps every upper track, which gives 76 tracks, more than the 64 of
  the other events.

Each neighbour model acts as a sector whose last front-end word is at cycle T and whose edge words
were at its ports in the ``EDGE_SEGS`` cycles up to T. The header is sent zero to three cycles after
the pretrigger, the data beats in the ``EDGE_SEGS`` cycles up to ``T + D_FWD`` and the marker in the
next cycle, which is as late as the forwarding bound allows. T equals the last input on the
block's own links in every fourth event. In the others one neighbour ends 7 cycles later, or both
end 12 cycles earlier. The import order on a lane is random.

The latency of an event is counted from the latest of the block's last link input and the T of
both neighbours to the cycle of ``contrib_valid_o``, and it must be at most 192 cycles. Note that
the marker of a neighbour whose last input is T may leave at ``T + D_FWD``, so the marker in the
cycle after makes the test one cycle stricter than the specification. The testbench also checks:

* The contribution word equals the model apart from ``late``, and ``late`` is set exactly when the
  latency from the last link close or lane close exceeds ``BUDGET`` (192).
* The merger packet and the DAQ packet equal the model, with the records as a multiset.
* Every beat of both outputs equals ``send`` and leaves within its bound and after its word, and
  every output lane carries ``EDGE_SEGS`` data beats.
* The receiver lanes of the model import ``EDGE_SEGS`` words on every lane.
* After the last event the fifteen event counters equal the testbench's counts, with the ceded
  tracks of the model in counter 12, and the fifteen exchange counters of both sides equal the
  model.

Each event prints its candidates, tracks, ceded tracks and latency, and the run ends with the line
``latency worst <n> cycles at <layers> layers``.

Remover unit tests
------------------

``dv/unit/dedup`` drives ``tt_dedup`` alone at four, six and eight layers (3, 9 and 15 ports), one
build per run, and checks every event against the testbench's own model of the survivor rule. Every
candidate must be taken once, a fit request must leave for exactly the candidates that are live on
arrival, and at ``final`` the live set must equal the survivor set, with each survivor in the slot
and generation of its fit. Each test runs at the three layer counts (``dedup_l4_*``, ``dedup_*``
and ``dedup_l8_*``).

The model ranks two candidates of one channel and lane by the position of their references, as
section "Tracking with imports" of the interface specification orders them: lower imports by
index, words forwarded to the lower neighbour by forwarding number, the other local words by stream
key, words forwarded to the upper neighbour by number, and upper imports by index. Two candidates
share when a layer holds the same source and index in both. Without imports and forwarded words
this is the order of the reference keys, so the tests before ``imports`` carry local words only and
check the rank of the released block.

In the two import tests every layer of an event holds its local words, ``EDGE_SEGS`` of them
forwarded to each side with shuffled numbers, and ``EDGE_SEGS`` imports from each side. Band words
lie at the ends of the yproj range and the others between them, with random subchannels, so the
arrival order of a lane mixes the five groups. A lane takes its references in stream key order and
each at most once, which is what the remover's assertions on rising keys and distinct positions
expect.

=====================  ===========================================================  ===========
test                   what it does                                                 review
=====================  ===========================================================  ===========
``ports``              two candidates on one segment, on every pair of ports, up    R2-1
                       to four cycles apart
``chain``              three candidates in a chain of shared segments, every        R2-1, R3-2
                       assignment of ranks to ports and every mix of start delays
``random``             60 random events with random gaps on small segment pools,    R2-1, R4-1
                       the next bank opened while the ports still deliver
``banks``              two events interleaved on every port of both banks
``dense``              every port busy in every cycle of a full event               R2-5
``reuse``              a stale claim taken after its slot holds a new survivor      R2-1, R3-2
``exhaust``            the live bound filled, then every port in every cycle        R3-1
``back_to_back``       ten events on alternating banks, each queued behind the      R5-2, R5-3
                       one before, so it starts while that one drains. Every port
                       is busy in every cycle of the first eight and the last two
                       have random gaps. Each bank must have a slot live in three
                       of its events, and no port may wait
``reset_open``         a reset, then bank 0 opened in cycle 0, 1, 2 or 3 after it   R5-1
                       and bank 1 in the next cycle, with every port busy from
                       the earliest cycle. No port may wait, and the first
                       candidate must be taken in the cycle it is offered
``clear_twice``        an event at the live bound on each bank, then two clears     R6-5, R6-6
                       of one bank. In two rounds the two ``ev_open`` come one
                       cycle apart, and in two the event between them is empty,
                       closed at once, and the second comes in the cycle after
                       its ``final``. The other bank is cleared in the same way.
                       A full event at the live bound follows on each bank. No
                       port may wait, and the first candidate must be taken in
                       the cycle it is offered
``clear_after_final``  four events at the live bound on one bank, each opened in    R6-5, R6-6
                       the cycle after the ``final`` of the one before. Every
                       candidate of their last cycle gives its slot back or
                       drops a holder, and both must occur. ``final`` must rise
                       while those returns are still in R1 to R3. Short dense
                       events of the other bank run between them and are
                       reopened in the same way. Each bank is tested in one
                       pass
``imports``            30 events with full edge bands on alternating banks, with
                       random gaps and hit pools of the band segments alone, with
                       a quarter of the link segments or with all of them. Four
                       more in which every port takes every entry of its
                       reference stream in consecutive cycles, two of them at
                       the full stream depth. No port may wait
``imports_exhaust``    the live bound with imports filled by disjoint
                       candidates over every segment of the links and bands,
                       then copies on every port in every cycle, each port up
                       to a full stream of distinct references. No port may wait
=====================  ===========================================================  ===========

The tests from ``back_to_back`` to ``clear_after_final``, the busy rounds of ``imports`` and
``imports_exhaust`` offer the first candidate of an event no sooner than the eighth cycle after
its ``ev_open``, as the front end does (microarchitecture, section "Slot allocation"). The other
tests offer it from the second cycle, and a port whose queue is still empty then waits.

Selector unit tests
-------------------

``dv/unit/zsel`` drives one ``tt_zsel`` at four, six and eight layers (16, 64 and 128 segments per
link), one build per run, with link words, their closes and the imports of both sides. Its model
keeps the import queue and the closed bits of section "Insertion of imports" of the
microarchitecture, and it compares the three streams, their counts and ``import_idle`` in every
cycle.

Each event is opened with a queue entry and a configuration bank, and closes of other entries
arrive beside the event's own. Both banks are written again before every open, and the front-end
bank input follows the bank of the processed open one cycle later, as the sequencer's does.
A link is disabled now and then, and a disabled link may never close. The yproj range is at times
only a few units wide, so imports and link words meet with equal subchannel and yproj. Every fifth
event keeps both links busy in every cycle while both sides send all ``EDGE_SEGS`` imports at once,
so the queue fills to ``2 * EDGE_SEGS`` and drains at two per cycle after the closes. Some events
are cleared with imports still queued. A run fails unless it has seen equal keys, equal yproj
beside an import, a cycle with two imports, an import beside a link word, a full queue and a clear
with imports queued.

==============================================  ==================================================
tests                                           build
==============================================  ==================================================
``zsel_oak``, ``zsel_birch``, ``zsel_cedar``    default build, layer 2
``zsel_l4_oak``, ``zsel_l4_birch``              4 layers, 16 segments per link, layer 1
``zsel_l8_oak``, ``zsel_l8_birch``              8 layers, 128 segments per link, layer 7
==============================================  ==================================================

Multiplier unit test
--------------------

``dv/unit/mult_csa`` (test ``mult_csa``) checks ``tt_mult_csa``, the multiplier that leaves its
product and an addend as a sum and a carry vector. For every input the testbench adds the two
vectors and compares the result with the simulator's own signed product plus the addend in 64
bits, cut to the output width. Seven widths are checked:

=====================  ==========  ===============================================================
operands, output       inputs      purpose
=====================  ==========  ===============================================================
6 x 6, 12 bits         all pairs   even widths
5 x 7, 12 bits         all pairs   an odd Booth operand, whose top digit is sign-extended
7 x 2, 6 bits          all pairs   one Booth digit and an output narrower than the product
8 x 8, 16 bits         all pairs   a full byte
16 x 14, 30 bits       random      the line fit (coefficient by corrected position)
13 x 16, 30 bits       random      the receiver's transform (y by ``B``, with ``A << K``)
16 x 16, 32 bits       random      the widest product of the clock budget
=====================  ==========  ===============================================================

Every pair is taken with the addends zero and all ones and with two random addends. Each width is
also taken at every combination of seven corner values of each input (zero, one, minus one, the
largest and smallest value and the two alternating patterns), and the random widths at 200,000
random triples. The run checks 899,361 products. A fault that dropped one majority term of the
tree, one that shifted the double multiple by two and one that dropped the lowest negation bit,
each applied to a copy, were caught. A SAT proof of the 8 x 8 case with Yosys did not finish in
two minutes, so the multiplier has no formal proof.

Cover points
------------

The cover points of the test plan are covergroups in ``dv/tb/tb_cover.svh``. Verilator records them
when the testbench is built with ``--coverage-user`` (``run_tests.py --coverage``), and their bins are
read from the coverage database, because ``get_coverage()`` returns zero in Verilator. A point that is
a property of the stimulus is computed from the words the link tracker gave the event, its
configuration and the model's result, never from signals inside the design.

======================================  ================================================  ==========================
covergroup and coverpoint               where sampled and bins                            tests that hit it
======================================  ================================================  ==========================
``corner_cg.zchannel_overlap``          processed event, a segment joins two or more      top_smoke, top_random_bp,
                                        z-channels                                        top_broken_links
``corner_cg.equal_yproj_layers``        processed event, segments of two layers with      top_smoke, top_random_bp,
                                        equal projected y in one channel and subchannel   top_broken_links
``corner_cg.half_chamber_boundary``     processed event, a surviving track of the model   top_smoke, top_random_bp,
                                        with hits on both half-chambers                   top_broken_links
``commit_cg.commit_on_marker``          APB and link ports, a marker in the access cycle  top_commit_at_marker
                                        of a ``COMMIT`` write
``commit_cg.commit_meets_pretrigger``   APB and pretrigger ports, a pretrigger in the     top_commit_at_pretrigger,
                                        access cycle of a ``COMMIT`` write                top_reconfig_pinned
                                        (``access_cycle``) or the cycle after it
                                        (``cycle_after``)
``saturation_cg.qpt_saturated``         merger port, q/pt of a track record at 32767      top_pt_saturation
                                        (``positive``) or -32768 (``negative``)
``contrib_cg.trigger``                  contribution port                                 top_smoke and most others
``contrib_cg.late``                     contribution port                                 top_late_budget,
                                                                                          top_r2_dense_lanes
``contrib_cg.link_error``               contribution port                                 top_broken_links
``contrib_cg.timeout``                  contribution port                                 top_broken_links
``contrib_cg.overflow``                 contribution port                                 top_dr2_buffer_full,
                                                                                          top_busy_ignored
``contrib_cg.not_processed``            contribution port                                 top_busy_ignored,
                                                                                          top_random_bp
``contrib_cg.buffer_overflow``          contribution port, no buffer slot for a           top_dr2_buffer_full,
                                        processed (``processed``) and for a               top_busy_ignored
                                        not-processed event (``not_processed``)
``daq_cg.packet_form``                  DAQ port, header beat of a full packet            top_smoke and most others
                                        (``full``)
``daq_cg.packet_form``                  DAQ port, header beat with the overflow bit and   top_dr2_buffer_full,
                                        TLAST (``overflow_header``)                       top_busy_ignored
``daq_cg.packet_form``                  DAQ port, header beat with the not-processed bit  top_busy_ignored,
                                        (``not_processed``)                               top_random_bp
``merger_cg.merger_drop``               merger port, header beat with a non-zero count    top_dr10_merger_stall
                                        of dropped packets
``xchg_close_cg``                       lane close of an awaited event in the exchange    top_xrecv_*
                                        model, one point per status bit and ``clean``
``xchg_send_cg.truncation``             an output of the model left out words past        top_xsend_bands,
                                        ``EDGE_SEGS``                                     top_xsend_full_band
``xchg_send_cg.deadline_close``         an output of the model closed its exchange event  top_xsend_deadline
                                        at the deadline
``ownership_cg.ceded_track``            a survivor of the tracking model with imported    top_xsector_*
                                        hits that is ceded
``ownership_cg.tie``                    such a survivor with as many local as imported    top_xsector_*
                                        hits, ``kept`` (every import from the upper
                                        side) or ``ceded``
``schedule_cg.landing``                 end of run, every scheduled commit of the lock    top_commit_at_on_time,
                                        model that swapped, ``on_time`` or ``late``       top_commit_at_late_write
``strobe_cg.level_fate``                strobe ports, as the testbench's event queue      top_random_bp
                                        matches them, ``l1`` and ``l2`` crossed with
                                        ``matched``, ``lost`` and ``stray``
======================================  ================================================  ==========================

The segments of the corner points are those the finder may use. They are on a link enabled in the
event's configuration, before the marker, within ``SEGS_PER_LINK`` and with good parity.

Case files
----------

The test ``case`` reads a case file (``+case=<path>``) in the format written by
``dv/gen/tt_gen.py``. It checks the ``build`` line against the parameters, applies the ``apb`` lines
and a commit, and sends the ``w`` lines of each event in order with random gaps. With
``+results=<file>`` the testbench writes one ``trk`` line per surviving track that matched the model
and one ``ev`` line per event. With ``+occupancy=N`` the test fails unless a processed event carries
N words or more on every enabled link, and ``top_case_occupancy_128`` sets N to 128.
``dv/gen/tt_physics.py`` checks the latency of every ``ev`` line against the two limits above. It
does not check the late flag, because the results file does not carry ``BUDGET``.

Three-sector case
~~~~~~~~~~~~~~~~~

The segment exchange is specified but not built, so its first case serves the reference model alone.
``dv/gen/tt_ring.py`` writes ``dv/tests/cases/exchange_ring.txt`` for sectors s-1, s and s+1,
numbered 0, 1 and 2, with event numbers from 11259902 (0xABCFFE) so that they cross a multiple of
4096. Their frames are turned by the generator's sector width of 0.34 rad, and every chamber ends at
the radial line of its sector boundary, so a track has at most one hit per layer over the three
sectors. Besides tracks and noise in every sector, each event has three tracks across each boundary
of sector 1, crossing between layers.

Every sector holds the link words with their port cycles, the expected beats of each output lane,
the edge words it leaves out, the imports and lane closes it should see, its side status and the
truth tracks with the sectors that keep them under the ownership rule. The format is described in
the generator. The settings are:

==========  ==========================================================================
setting     value
==========  ==========================================================================
bands       800 y steps inside the sector boundary of each layer, on both sides
deadline    160 cycles, pretriggers 400 cycles apart
enables     sector 0 has no lower input, sector 2 has no upper input and no upper output
==========  ==========================================================================

Six of the seven events carry planned cases. In the first, every sector has words on both band limits of layer
1, one step inside them and a band word with bad parity, and the upper link of layer 1 in sector 1
sends two band words past ``SEGS_PER_LINK``. In the third, the upper band of layer 2 in sector 1
holds more than ``EDGE_SEGS`` words, and a word on the half-chamber 0 link takes the last place in
the cycle of a half-chamber 1 word, which is truncated. In the fourth, sector 0 does not process the
event. In the fifth, the half-chamber 0 link of layer 3 in sector 1 sends its band words from the
deadline cycle on. In the sixth, the half-chamber 1 link of layer 3 in sector 1 sends its marker in
the deadline cycle, so no marker has the ``deadline`` flag. In the seventh, the same link stays open
30 cycles past the deadline with no word after it, so every marker of sector 1 leaves at the
deadline with the flag and nothing left out. Six receiver lane cases follow the events, with beats
placed by hand for stale, newer, missing and unawaited exchange events, header numbers 2^23 and
2^23 - 1 ahead of the awaited one, framing, count, parity and capacity errors, a parity error on a
data beat and a stray beat that close the awaited event at once, bit 12 flipped in a header and in a
marker, a parity error inside a stale exchange event, the timeout, a marker, a data beat and a newer
header in the timeout cycle, a marker of another configuration, the ``disabled`` and
``not_processed`` flags and transform saturation at both ends.

``dv/gen/test_gen.py`` regenerates the case from its first line and checks it against the rules of
the interface specification (section "Segment exchange"). Every edge word of an enabled output
appears once, either as a data beat of its lane in port order or as a left-out word with the right
reason. Markers, headers, parity and the forwarding bound of every beat are checked, the imports are
computed again from the registers, and the owners of every truth track are derived again from its
hits. A track in an event that meets the exactly-once conditions must have one owner. The check
fails when the case no longer reaches a word on a band limit, an edge word with bad parity or past
the capacity, truncation, a word cut in the deadline cycle, the same-cycle pair at the last place,
a ``deadline`` flag with nothing left out after the deadline, a last link marker in the deadline
cycle, both marker flags, both owners at both boundaries or a track with as many imported as local hits.

The unit test ``xchg_model_ring`` (``dv/unit/xchg_model``) runs the model on the case and compares
every output with the generator, which is the second implementation of the same rules. It sends each
sector's events on both sides, checks the beats, the left-out words and that the generator's beat
cycles are within the model's bounds, feeds each output lane to the neighbour's receiver at those
cycles and checks imports, closes, side status and all fifteen counters. It then derives the owners
of every truth track and the ceded count of every sector from the model's forwarding and imports,
and runs the lane cases with their own closes, imports, counters and status bits.

With ``+tracking`` the same testbench then runs three block models of ``tt_track_xchg_model``, one
per sector, on every event of the case, once with the exchange on and once with ``XCHG_ENABLE``
cleared in every sector. The exchange side of each block is what the model's own sending and
receiving gave above, so each block imports exactly the words that its neighbours' sending rule
forwards. The testbench checks ``xchg_error`` and the trailer status of every block against the
case, and the kind, source bit and index of every record against the reference. A segment of a
block is traced to its word in the sending sector through the forwarding number of the lane, so
that a track of any block can be compared with the truth.

A reported track holds a truth track when it has at least four of its segments and at most one
other segment, the rule of the top-level physics check. The testbench prints the efficiency for
truth tracks with pt of at least 3 GeV/c that cross five or more layers of the three sectors, with
the exchange off and on, and every track missed. A miss names the candidate of each sector that
holds most of its segments, with its fate (kept, ceded, or removed and by which candidate).

The exactly-once check counts boundary tracks, which have hits in two adjacent sectors. A track is
counted when both blocks processed the event, neither model sets ``xchg_error`` and the generator
marks the track as meeting the conditions that the truth can show (every hit in the two bands). Of
these, a track is reported once, lost (some block has a survivor that holds it, and neither keeps
one), doubled (both keep one) or found by neither block. For every lost or doubled track, the
testbench collects the references of every candidate of either block that shares a segment with
the track, and the track's own segments. For each of them, in each channel and lane where it is a
reference in both blocks, it compares the hit that the windows select on every other layer. A
track is explained when some hit differs between the frames and every window entry that decides it
is a band word of the two sectors. It is outside the conditions when a candidate that shares a
segment with it holds a word outside the bands or a saturated import, or when the decision
involves a word that one block does not track. Any other lost or doubled track fails the test.
The counts are printed with the rate of lost and doubled tracks, and each explained track with the
differing window.

``tb_track_released`` (test ``xchg_model_released_rank``) runs the released model and the
tracking model with nothing exchanged on the twelve top-level case files of ``dv/tests/cases``,
once with the exchange registers at reset and once with every input and output enabled and the
bands empty, so that ``send`` runs and forwards nothing. Every event is processed. The contribution
word, the merger header and summary, the DAQ packet, the candidate count and every record with its
hits must be equal, and no track may be ceded.

More ring cases are generated for the tracking check, each named after its seed. They have none
of the planned cases, and their options are in ``dv/gen/physics.mk``. The last four serve the
collector study of section "Collector policies" and are written by ``make ring-cases`` like the
others.

============================  ===========================================================================
case                          contents
============================  ===========================================================================
``exchange_ring_window``      40 events with 3 tracks and 40 noise segments per sector, and six tracks
                              across each boundary of sector 1, with event numbers that wrap at 2^24
``exchange_ring_noise200``    24 events with 10 tracks and 200 noise segments per sector, pt from
                              2 GeV/c with a spectrum falling as pt^-1.5, and two tracks across each
                              boundary of sector 1
``ring_noise200_wren``        the same options with another seed
``ring_noise200_l4_finch``    the same at four layers, with 64 segments per link and ``EVENTS`` 16
``ring_noise200_l8_robin``    the same at eight layers, with ``EVENTS`` 16
``ring_crossing8_lark``       six layers, 200 noise segments per sector and eight tracks across each
                              boundary of sector 1
``ring_loaded_dunlin``        the loaded ring test of section "Ring of three blocks": 48 events at the
                              ``small`` build with the options of ``exchange_ring_noise200``, outer
                              neighbours, thinned noise between the bands and a scheduled commit
============================  ===========================================================================

Three options of the generator serve the loaded ring test:

* ``--outer`` adds two more sectors, -1 below sector 0 and 3 above sector 2, made like the others
  (tracks around them, noise, and tracks across the outer boundaries) and written as ``outer``
  blocks with their words and the beats of the side that faces the ring. Every input and output of
  the three sectors is then enabled. The truth keeps the tracks with a hit in the three sectors,
  with their hits in the neighbours, and its layer count covers the three sectors only.
* ``--thin-inner`` drops noise words between the bands, at random, until every link holds at most
  ``SEGS_PER_LINK`` words. Band noise is dropped only where that is not enough.
* ``--commit-event N`` writes a ``commit`` block: from event N on, every sector and neighbour takes
  ``CFG_ID`` plus one, bands narrower by ``--commit-band`` (100) y steps and a tilt table of layer 1
  changed by 3. The generator computes the beats, imports and owners of those events on the new
  settings.

The model testbench reads the outer blocks and the commit block. It sends the neighbours' beats
into the outer lanes of sectors 0 and 2, compares them with the case like the others and gives
every sector and neighbour the settings of each event. Tracks across the outer boundaries are left
out of the exactly-once counts, because the neighbours report nothing.

At eight layers the case is built with ``EVENTS`` 16 rather than the default 32. With 32 the lane
timeout (``XCHG_DEADLINE + D_MAX`` = 301 cycles) reaches past the next planned beats of the lane
case ``loss``, whose beats are then no longer in cycle order, and the model and the generator close
that lane differently. The lane cases of the generator hold only while the timeout stays below about
300 cycles.

===========================  ========================================================================  ==========
test                         what it does                                                              review
===========================  ========================================================================  ==========
xchg_model_released_rank     tracking model against the released model with nothing exchanged          XR-6
xchg_model_ring_tracking     tracking with imports on ``exchange_ring``, with its planned cases
xchg_model_xr7_window_limit  exactly-once counts on ``exchange_ring_window``                           XR-7
xchg_model_ring_noise200     efficiency with the exchange off and on at 200 noise segments per sector
xchg_model_noise200_*        the other collector policies on ``exchange_ring_noise200``
xchg_model_<case>_*          the present collector (``arrival``, compared with the case), every band
                             word (``all``) and the cut rule with its two ownership rules (``cut``,
                             ``cut_seen``) on the four cases of the collector study, and
                             ``xchg_model_lark_cut_unflagged``
xchg_model_dunlin_*          the present collector, compared with the case, and the cut rule with
                             seen-hit ownership on ``ring_loaded_dunlin``
===========================  ========================================================================  ==========

Sector replay
~~~~~~~~~~~~~

The test ``xsector_ring`` of ``dv/tb`` (``+case=<path>``) runs the three sectors of a ring case
through one block, with a reset between sectors. Each sector gets the common settings, its own
exchange settings and an immediate commit, which is safe here because no other block shares the
events. Every link word and marker is pinned to its cycle after the pretrigger, and the
pretriggers keep the case's spacing. The inputs carry the beats of the neighbours' output lanes as
the case lists them, at their cycles after the pretrigger, so they are what the neighbours'
collectors send under the case's own rules and never what the block sent. A sector without a
neighbour on a side gets nothing on that input.

The testbench checks the block as in the other exchange tests. Its lanes and exchange counters are
compared with the exchange model, and its contribution words, merger records, DAQ packets and
event counters, the ceded-track counter included, with ``tt_track_xchg_model``. Besides this, every
output beat is compared with the case's beat of the same lane and event, and the model's imports,
``xchg_error`` and side status with the case's. These comparisons are made only where the block
processed the event as the case's sector did. Sector 0 leaves the fourth event of ``exchange_ring``
unprocessed in the case because it was busy, which a block alone with 400 cycles between
pretriggers never is, so the block processes it and that event of sector 0 is checked against the
models only. Its neighbour still receives the ``not_processed`` markers of the case.

Once all three sectors have run, the figures are computed from what the blocks sent. A merger
record of a block is matched with the equal record of the model, whose candidate then gives the
segments of the reported track. The efficiency and the exactly-once counts follow the rules of the
unit test ``xchg_model_ring_tracking``, with the blocks' records in place of the models' kept tracks
and the blocks' contribution words deciding which events carry ``xchg_error``. The survivors that are
ceded, the window comparison of a lost or doubled track and the candidate named for a miss still
come from the model. The test fails on a mismatch with either model and on a lost or doubled
boundary track that the windows of the two frames do not explain. An efficiency below the 95%
target is reported and does not fail the test. With ``+modes=off`` every sector runs with
``XCHG_ENABLE`` zero, and the neighbours send the disabled exchange events that the sending model
gives. ``+modes=both`` runs the exchange off and then on, and prints both efficiencies together.

Every figure is also printed as a ``SUMMARY ring`` line with ``key=value`` fields, one per sector,
one per efficiency, one for the exactly-once counts and one for the ownership cover points. The
efficiency line reads::

    SUMMARY ring case=NAME exchange=on efficiency=PERCENT found=N eligible=N ceded=N unmatched_records=N

The collector ``tt_xchg_out`` is built as a unit and not yet instantiated by the top. Its directed
test ``xchg_out_smoke`` (``dv/unit/xchg_out_smoke``) drives the sequencer and link side of one
collector and compares every lane beat with a list written by hand from section "Sending" of the
interface specification. The events are:

* a not-processed event, which sends a header and a marker on every lane;
* a processed event with more than ``EDGE_SEGS`` band words of layer 0 from both half-chambers in
  the same cycles, and words of layer 1 inside and outside the band;
* a processed event closed at the deadline with two links open, with a word from the cycle before
  the deadline, which leaves ahead of the marker, and one from the deadline cycle, which is left out;
* a processed event whose last links close in the deadline cycle, so the marker has no flag;
* a word that arrives together with the close of its link and leaves ahead of the marker;
* 25 not-processed events ahead of two processed events, whose data then wait in the lane FIFO
  together and fill all of its ``2 * EDGE_SEGS + 2`` places;
* a processed event whose output is disabled, where no word is withheld.

It also checks the parity of every beat, the cycle of the two markers at the deadline, the withhold
and forwarding replies to the links, the output status of every event and the counter increments.

The random test ``xchg_out_random`` (``dv/unit/xchg_out_random``, seeds ``pebble`` and ``slate``)
opens 400 events, processed or not at random, with random link enables, output enables,
deadlines up to 60 cycles and up to ten edge words per link. Each link closes its events in order
at random times, and a processed event opens only after the deadline pulse of the one before. The
testbench derives every lane from the rules of section "Sending" (half-chamber 0 first, at most
``EDGE_SEGS`` words per layer, none after the deadline, the marker when every enabled link has
closed or at the deadline pulse) and checks the beats, the markers, the output status of every
event and the three counters.

Exchange units
~~~~~~~~~~~~~~

``tt_xchg_in`` and ``tt_xchg_out`` are tested alone, each side by its own instance on the same
stimulus. Each testbench holds the unit at four, six and eight layers and runs one of them, chosen
by ``+build=l4``, ``l6`` (the default) or ``l8``. The four-layer build is ``l4s32e8`` and the
eight-layer build is ``large``, so ``EDGE_SEGS`` is 12, 7 and 4. At four layers the random events
of the collector send up to 15 words per link, so that a lane can pass ``EDGE_SEGS``. At eight
layers the receiver's random lanes draw fewer errors each, so that an event sees about as many as
at six layers and some events still close clean. Expected values come from the exchange model, and
the testbenches never read the designs' internals. A test lists the cover points it must reach, such
as a close with each receive error or a truncated word, and fails when one is missing.

Only the clean, full-band and random tests run at four and eight layers. The directed tests are
written for six layers, and two of them do not fit the four-layer build. The backlog test opens 30
not-processed events at once, more than the event queue of 16 entries at ``EVENTS = 8`` holds,
which trips the collector's event-list assertion. The late markers of ``late_legal`` come at or
after the shorter timeout of that build, so its events never close clean.

The receiver testbench (``dv/unit/xchg_in``) steps one ``tt_xchg_lane`` per lane and side through
the beats of a plan. It checks every import (source, index, pad row, yproj and alpha through the
shared projection), every ``xin_close`` with its queue entry and status eight cycles after the
closing beat or timeout cycle and after the event's last import, and the totals of exchange
counters 0 to 10 and 14. The collector testbench (``dv/unit/xchg_out``) drives link words and
closes three cycles after their port cycles, with the deadline pulse, and checks every lane beat
and its bound, ``withhold`` and the forwarding number of each edge word, ``xout_done`` with the
output status, and counters 11 to 13. The bound of a beat is ``D_FWD`` from the model, widened to
``D_MAX`` in the backlog test. A link can also close by its timer, and such a close is on time
only when the timer expires before the deadline cycle. The model then takes the link as closed one
cycle after the expiry.

The edge path of the link input has two testbenches. The exchange test of ``dv/unit/link_input``
checks the edge word, its marks and deadline flag, the deadline pulse and the on-time bit of every
close in their exact cycles against the testbench's model of the link rules, and answers each edge
word as a collector would (withhold, or a side and forwarding number) to check ``proj`` and the raw
words. The pair testbench (``dv/unit/xchg_link``) connects the two link inputs of layer 1 to both
collectors at four to eight layers in one run, drives link words, markers and ``ev_open`` from a
plan, and checks every lane beat and its bound, ``xout_done`` with the output status, counters 11
to 13 and every projected segment of both links against the exchange model. The model's
``local_fate`` tells for each word which side forwarded it with which number or left it out, and a
word that was left out must be missing from ``proj`` but still be counted as a raw word.

==================================  =====================================================================  ==========
test                                what it does                                                           review
==================================  =====================================================================  ==========
xchg_in_clean, xchg_in_full_bands   well-formed exchange events, up to ``EDGE_SEGS`` beats per lane
xchg_in_parity_header               bad parity on a header, and bit 12 flipped in another                  XR-10
xchg_in_parity_data                 a data beat with bad parity closes the lane at once                    XR-10
xchg_in_parity_marker               bad marker parity, and bit 12 flipped in a marker                      XR-10
xchg_in_framing                     a header inside an open event, a stray data beat and a stray marker
xchg_in_count, xchg_in_capacity     marker counts off by one, beats past ``EDGE_SEGS``
xchg_in_stale_newer                 stale events (one with a parity error), newer headers, 2^23 - 1 ahead  XR-3
xchg_in_missing                     an event the neighbour never opens, closed by a newer header and by    XR-3
                                    the timeout
xchg_in_xm4_timeout_cycle           a marker, a data beat and a newer header in the timeout cycle          XM-4
xchg_in_xm2_cfg_id                  markers of another configuration                                       XM-2
xchg_in_xm3_header_at_pretrigger    headers in the cycle of their own pretrigger                           XM-3
xchg_in_xm5_close_behind_import     the marker right behind the last data beat, a data beat at timeout     XM-5
xchg_in_late_legal                  markers and data as late as the timeout allows                         XR-5
xchg_in_disabled                    a disabled input, not-processed events, flagged markers
xchg_in_neighbour_reset             the neighbour stops in mid-event, by timeout and by the next header    XR-3
xchg_in_babbling                    the neighbour sends data beats past the timeout                        XR-5
xchg_in_saturation                  transforms that saturate y' and defl'
xchg_in_reset_mid_traffic           reset in mid-event, a beat in the first cycle after it
xchg_in_random_*                    24 events with every error at a low rate
xchg_in_smoke                       one event with another outcome per lane, a marker in the timeout
                                    cycle and a saturating transform, against hand-worked values
xchg_in_l4_*, xchg_in_l8_*          clean, full-band and random tests at four and eight layers
xchg_out_clean                      edge words in both bands on every link
xchg_out_full_bands                 both links of every layer past ``EDGE_SEGS`` in the same cycles        XR-1
xchg_out_xm1_deadline_word          words before, in and after the deadline cycle, past ``EDGE_SEGS`` and  XM-1, XR-9
                                    after the deadline, a link open with no later word, a last marker in
                                    the deadline cycle
xchg_out_not_processed              not-processed events three cycles apart between processed ones
xchg_out_disabled                   every combination of the two output enables
xchg_out_xr11_backlog               30 not-processed events between two processed ones                     XR-11
xchg_out_reset_mid_traffic          reset in mid-event, ``ev_open`` in the first cycle after it
xchg_out_xm2_cfg_id                 markers carry a ``CFG_ID`` other than zero                             XM-2
xchg_out_timer_deadline             the last link's timer expires in the deadline cycle, one cycle before  XM-1
                                    and one after it, together with another link's marker, with words
                                    past ``EDGE_SEGS`` and with one output disabled
xchg_out_random_*                   20 events with random enables, deadlines and disabled links
xchg_out_l4_*, xchg_out_l8_*        clean, full-band, random and timer tests at four and eight layers
link_input_exchange*                band limits at ``EDGE_LO`` and ``EDGE_HI``, y of 0 and -1 with limits
                                    across zero, words, markers and timers in and before the deadline
                                    cycle, a zero deadline, collector replies, random events
xchg_link_truncation                two words of a layer in one cycle at the last forward place            XR-1
xchg_link_deadline                  words before, in and after the deadline cycle, a last marker in the    XM-1
                                    deadline cycle, a zero deadline
xchg_link_disabled                  every combination of the two output enables, a disabled link
xchg_link_not_processed             three not-processed events between two processed ones
xchg_link_random_*                  24 events with random enables, deadlines, bands and parity errors
==================================  =====================================================================  ==========

After a reset both testbenches drop what the model expected of the events opened before it and
compare the counters from the reset on, because the counters are reset with the block. The
receiver testbench reads every import back from the import store after its event's close, on read
port 0 for the lower side and 1 for the upper side, and checks y', pad row and PID.

Exchange registers and scheduled commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbenches of ``tt_cfg``, ``tt_event_seq`` and ``tt_decision`` check the exchange
registers and the scheduled commit before the exchange units are in the top. Their expected values
come from section "Segment exchange" of the specification and from the internal interfaces of the
microarchitecture (``commit_at``, ``commit_due``, ``last_evnum``, ``commit_late`` and
``late_entries``).

The ``tt_cfg`` testbench drives a pretrigger port of its own with the sequencer's compare, so that
a pretrigger opens its event in the next cycle on the bank active there. Its wait-state monitor
takes the landing cycle of a scheduled commit from the block, because the lock model knows only
immediate commits, and it expects no held cycles for a banked write while ``STATUS[4]`` is high.
The landing cycles themselves are checked against the specification by the directed steps of
``cfg_schedule``.

========================  ==========================================================================
test                      what it does
========================  ==========================================================================
cfg_reset                 reset values of every address below ``0x2000``, the new registers included
cfg_access_*              random writes and read-back through the field masks, exchange settings in
                          the shadow bank only, layers beyond the build reading zero, ``COMMIT_AT``
                          keeping 24 bits
cfg_counters              random increments of event counters 0 to 14 and of both sides' exchange
                          counters, then ``CNT_CLEAR``
cfg_schedule              on time, late at the lock (the copy and swap cycles after the release),
                          late write with the pretrigger of the access cycle, a dropped pretrigger
                          at N, ``LAST_EVNUM`` in the cycle of a pretrigger, refused banked and table
                          writes, and the four rows of ``COMMIT`` and ``COMMIT_AT`` meeting
event_seq, event_seq_*    ``commit_due`` on the port for every pretrigger, with N at 0xFFFFF0 across
                          the wrap and dropped pretriggers, ``last_evnum`` with its bypass, and the
                          late bit of every entry that waits for its decision
decision_*                ``xchg_error`` from ``xchg_fault`` and from the late bit of the entry one
                          cycle before the word, zero for a not-processed event, and the counter
                          pulse
========================  ==========================================================================

The 32-bit wrap of the exchange counters is not reached in simulation, which would take 2^32
increments.

Sequencer close rule
~~~~~~~~~~~~~~~~~~~~

The ``tt_event_seq`` testbench drives the exchange side of the sequencer as the microarchitecture's
internal interfaces describe it (section "Segment exchange", subsections "Internal interfaces" and
"Close rule"). Its receivers close each awaited event once per side, in event order and no earlier
than eight cycles after the pretrigger, and its collectors report every opened event once per side
in event order. ``import_idle`` drops at random or is held low on one layer. At every open the
testbench also checks the open, tag and event number of each receiver against those of the event,
with the slot fields zero.

The model awaits an input side when the event is processed and the side's input is enabled in its
bank. It takes a receiver close as an input of the event eight cycles before its arrival, when
that is later than the last input so far. Every decision request must come after the input close
and both collector reports and carry the status of each side, masked by the bank's enables and
zero for a not-processed event. Every bank release must come after both reports, and the queue must
hold an entry for every event from the oldest one without both reports. The front end must start
in the second cycle after the input close when every import queue was idle in the cycle before,
and never while one held imports.

======================  ================================================================================
test                    what it does
======================  ================================================================================
event_seq_xchg,         an input held by each enabled side in turn, a disabled side and the outputs
event_seq_xchg_basalt   not awaited, a not-processed event with both inputs enabled, decision requests
                        held by each collector, a late upper report holding the bank and two entries,
                        status with every bit set under complementary enables, the front end held by one
                        import queue, a receiver close after and just behind the last link close, then
                        random traffic with both banks' exchange enabled
event_seq, event_seq_*  the same steps after the sequencer tests above
======================  ================================================================================

Tracking with imports
~~~~~~~~~~~~~~~~~~~~~

The unit testbenches of ``tt_fit``, ``tt_decision`` and ``tt_outfmt`` test the back end with
imports before the receivers are in the top. Their expected values come from the subsections
"Tracking with imports" and "Event outputs" of section "Segment exchange" of the specification,
through each testbench's own model.

The fit testbench models the import store of each side with both banks, an entry of ``y'``, pad
row and PID per layer and index, and answers every read one cycle after the address, as its link
store model does. Its fit model takes ``y'`` as ``y_i`` of an imported hit, wraps ``yp_i`` to 14
bits and adds the PID. It expects kind ``2'b00`` for an imported reference, with the low bit of the
source in bit 21 and the import index in ``ref_index``, and the ceded bit of the result from the
ownership rule. It also checks that an import read is marked valid for exactly the hit layers of
its side, with the request's bank and index. Without imported hits the requests, and the results
expected of them, are those of the released testbench.

The decision and formatter testbenches give the ceded bit of each result or slot directly, because
the rule itself is the fit's. A ceded survivor must be left out of the condition counts, the
``tracks`` field, the formatter's track count, the merger packet and the track ring, and the
decision's ``ceded`` pulse in the cycle of the word must give the event's live ceded slots.

====================================  ==========================================================================
test                                  what it does
====================================  ==========================================================================
fit_imports                           6,750 requests with 45, 100 and 20 percent imported hits, on moderate and
                                      full-range tables, with ``y'`` at and next to -8192 and 8191 in the second
                                      half. It fails unless it issues a track without imports, one with more
                                      local hits, a tie with upper imports only (kept), a tie with a lower
                                      import (ceded), one with more imported hits, and references from both sides
decision_ceded, decision_ceded_chalk  events that cede none, all or 10 to 90 percent of their survivors, some
                                      with over 300 survivors, records of both kinds, and ceded results on stale
                                      generations and idle slots. Every word, formatter request, ceded pulse,
                                      record and the ceded bit of every live slot is checked
outfmt_ceded                          ceded bits on live and idle slots, events that cede none or all of their
                                      survivors, records of both kinds and a merger that stalls at random
====================================  ==========================================================================

The existing tests of the three testbenches give no result a ceded bit and draw their stimulus as
before, so they also check that a block without imports keeps every track.

Ring of three blocks
~~~~~~~~~~~~~~~~~~~~

``dv/ring/tb_ring.sv`` places three ``tt_top`` blocks of the build ``l4s16e4`` side by side as
sectors 0, 1 and 2. ``xout_hi`` of each sector drives ``xin_lo`` of the next one, and ``xout_lo`` of
the next one drives its ``xin_hi``. All three see the same pretriggers and L1 and L2 accepts, and
each takes its own link words from a ring case (``ring_heron``, ``ring_plover`` or
``ring_loaded_dunlin`` in ``dv/tests/cases``), which ``dv/gen/tt_ring.py`` writes with the options
in ``dv/gen/physics.mk``. The two light cases disable the lower input of sector 0 and the upper
input of sector 2. Their neighbour models send a header and a marker with the ``disabled`` flag for
every event, which the blocks count as unawaited. Each block is configured over its own APB port
from the case and committed before the first pretrigger.

Every block has its own models: the exchange model for both outputs and all receiver lanes, the
tracking model with imports, and the two bounds of the shadow lock used in ``dv/tb``. The outputs
are computed from the words that the link tracker gives the event, and the receiver lanes of the
model take the beats seen at the block's inputs, so each inner lane is checked at both of its ends.
For every event and block the testbench checks the lane beats against their bounds, the
contribution word (the late bit against the block's last input, lane closes included), the
merger packet with its records and the DAQ packet with the side status in its trailer. At the end
it reads every event, link and exchange counter.

Three scheduled commits go to all three blocks:

* Before event 9, a new ``CFG_ID``, bands 100 y steps narrower on every layer and a ``TILT`` table
  of layer 1 changed by 3. It lands on time at event 9, which is processed.
* Event 10 sends its link markers 140 cycles after its pretrigger in every sector, and a filler
  event with markers only follows four cycles after it, so no block processes the filler. A commit
  with another ``CFG_ID`` and the bands and tilts of the case lands on time at the filler.
* ``COMMIT_AT`` of event 12 is written after the filler's pretrigger, and event 12 is pretriggered
  as soon as ``busy_o`` is low in all three blocks. Event 10 still holds the old bank there, so the
  commit is late on the lock, and event 12 is processed on the old bank with ``xchg_error``. This
  commit cannot change a setting, because banked writes wait while the shadow is locked and the copy
  then makes the shadow equal to the active bank.

The test fails unless every block ends with one late commit, and unless events 9, 11 and 12 carry
the expected ``CFG_ID``, processed state and ``xchg_error``.

The exactly-once check takes every truth track with hits on four layers of two adjacent sectors, in
an event that both blocks processed without ``xchg_error``, with every hit in the bands of the
event's settings. A found track holds the truth track when it has three of its four hits and at
most one other, because at four layers the rule of the physics check (four and one) would count a
track that took one other word as lost. A truth track that no survivor of either model holds is
counted as found by neither block and left out. For every other track the test counts the blocks
whose merger packet matched the model and holds a kept track of it. That count must equal the count
of the two models. A track that is not reported exactly once must, as in
``xchg_model_xr7_window_limit``, have a window that the two frames decide differently, or a
candidate sharing its segments with a hit outside the bands or a saturated import, or the test
fails.

Every decision is printed on a line ``RING LATENCY event=... sector=... latency=...`` with its
latency from the last word or marker of the event on an enabled link of any of the three sectors,
and the run ends with the worst one. A latency above 192 cycles fails the test.

Verilator first stopped at elaboration with two ``tt_top`` instances of one parameter set,
because the finder lane's assertions reached into another generate block by a hierarchical name.
Those assertions now sit inside the layer's own block, and both simulators build the ring.

The loaded test ``ring_xr1_loaded`` runs ``ring_loaded_dunlin`` with ``+in_flight``. The case has
48 events with 10 tracks and 200 noise segments per sector, pt from 2 GeV/c on a spectrum falling
as pt^-1.5, two tracks across every boundary and the 800-step bands of the other ring cases. The
``small`` build takes 16 words per link, 128 per sector, so the generator thins the noise between
the bands until every link holds 16 words, and the bands keep the occupancy of 200 noise segments
per sector. A band then holds 7.2 words per layer and side on average, 11 at the 95th percentile,
and more than ``EDGE_SEGS`` (12) in 2.1% of them. Every input and output of the three blocks is
enabled.

* Outer neighbours. The lower input of sector 0 and the upper input of sector 2 are driven by
  models of sectors -1 and 3 of the case. For every event a model places its sector's words at
  their offsets from the pretrigger, and ``send`` gives the beats of the side that faces the ring.
  The header leaves two cycles after the pretrigger, a data beat one to five cycles after its word
  and the marker one to five cycles after the earlier of the last link close and the deadline,
  each behind the beats already planned on the lane. A beat planned after its bound (``D_FWD``,
  widened as in the lane monitor for exchange events still queued at the pretrigger) fails the
  test. A neighbour processes an event when the blocks would, and it takes the scheduled commit at
  the same event. The outer outputs are checked by the lane monitors like the inner ones, and the
  beats at the outer inputs feed the model lanes of sectors 0 and 2.
* Events in flight. Each event is pretriggered once every block has had ``busy_o`` low for three
  cycles, and 6 to 14 cycles after the previous pretrigger at the earliest, so the front end of an
  event runs while the back end of the one before is still at work. The test counts the events
  pretriggered before some block has sent the previous contribution word, and fails when there is
  none.
* Scheduled commit. The case names its event 24 (12304). While 12301 to 12303 run, every block
  gets the ``CFG_ID``, band and tilt writes of the case and then ``COMMIT_AT`` 12304, and the
  pretrigger of 12304 waits until every ``COMMIT_AT`` write has completed. The models take the
  settings of each event from the lock models, as in the light tests. The test fails unless 12304
  is processed on the new ``CFG_ID`` in every block while 12303 keeps the old one, and unless no
  late commit is counted.
* Exactly once and efficiency. The exactly-once check is the one above, on every boundary track
  between two blocks in an event that both processed without ``xchg_error``. Tracks across the
  outer boundaries are not counted, because the neighbours report nothing. Two unflagged
  neighbours on different ``CFG_ID`` fail the test. The test prints the efficiency for truth tracks
  with pt of at least 3 GeV/c on five or more layers of the three sectors, or on all four at four
  layers, found by some block with three of their hits and at most one other, the share of
  processed sector events with ``xchg_error`` and the lanes that carried ``EDGE_SEGS`` data beats.
  It fails when no lane did, or when no import arrived at the outer inputs.

The collector and the ownership rule of every model of the testbench, the neighbour models
included, are set by ``+collector`` (``arrival``, ``all``, ``nearest`` or ``cut``), ``+need`` and
``+count_seen``, as in the model testbench. The line of ``ring_xr1_loaded`` names
``+collector=arrival``, the collector of the specification. When the specification adopts the
cut-distance collector, the line takes ``+collector=cut +need=none +count_seen`` instead, and a
band word behind a cut then counts as outside the bands for exactly-once.

============================  ============================================================  ==========
test                          what it does                                                  review
============================  ============================================================  ==========
ring_xr1_exactly_once         ``ring_heron`` on three blocks with three scheduled commits,  XR-1
                              one of them held by the lock, exactly-once, counters and
                              ring latency
ring_xr1_exactly_once_plover  the same on ``ring_plover``                                   XR-1
ring_xr1_loaded               ``ring_loaded_dunlin`` with outer neighbours, events in        XR-1
                              flight and a scheduled commit, exactly-once, efficiency,
                              counters and ring latency
============================  ============================================================  ==========

Rules the checks rely on
------------------------

Several checks rest on rules that the interface specification states in a sentence or a table row.
The testbench and the models read them as follows, and the section named in each bullet is the one
of the specification that holds the rule.

* A DAQ packet of an event with a slot is checked once every link has closed the event, against the
  close errors of every link ("DAQ readout"). The header of an event without a slot has a track
  count of zero there, while the model gives it the survivor count, so the check accepts either
  value.
* The error bits of a link block and of a summary field are checked bit by bit against the tables of
  "DAQ readout" and "Merger stream".
* A parity error on a word past ``SEGS_PER_LINK`` sets the parity flag, and a marker with bad parity
  sets none ("Events").
* ``yp_i`` of the fit wraps to 14 bits, and ``PRESCALE`` 0 passes every event as 1 does
  ("Arithmetic").
* The testbench never sends the L2 strobe of an event in the cycle of its own L1 accept. Such an L2
  is stray ("Where requests meet"), and no check covers it.
* Queue entries are freed in event order ("busy"), so an event held at L2 blocks new pretriggers
  after ``2 * EVENTS`` events even with free slots. DR-9 is tested below that depth.

Scheduled commit ("Scheduled commit"):

* ``STATUS[5]`` of a commit that the lock made late is set at the end of the cycle of the ready
  pretrigger, and a late write sets it at the end of its access cycle. The testbench checks the first case
  only after the swap.
* A refused write has the wait states of its kind without H, 3 for a table entry and 1 for a banked
  register.
* A late write counts one late commit even when a later write cancels it. No test cancels one.
* ``LAST_EVNUM`` shows a pretrigger from the next cycle on. For a pretrigger in the cycle before, in
  or after the first cycle of the access phase of a ``LAST_EVNUM`` or ``STATUS`` read, the
  testbench accepts either value.
* ``BUILD[27:24]`` is checked against ``EDGE_SEGS`` of 12, 9, 7, 5 and 4 at 4 to 8 layers
  ("Edge capacity").
* A test of the released map acts as software of minor number 0, which a block of a higher minor
  number must serve as well ("Register map"), so it leaves ``BUILD[27:24]`` unchecked. Every test
  requires ``VERSION`` 1.1.0, and the tests with ``+exchange`` require ``EDGE_SEGS`` as well. The
  unmapped addresses of ``top_apb_wait_states`` are unmapped in both maps.

Segment exchange, in the model and the generator alike:

* A word at or after the deadline that would also be past ``EDGE_SEGS`` is left out for the deadline
  ("Where exchange requests meet").
* The ``truncated`` flag of a marker covers its own layer, the ``deadline`` flag is the same on every
  lane of a side, and a not-processed event whose output is disabled sends both of its flags
  ("Beats").
* Every beat counts as received and every beat with bad parity as a parity error, stray beats
  included, and bits 12 and 31 of a control beat are trusted ("Receiving").
* A data beat numbered ``EDGE_SEGS`` or more is a capacity drop, and with bad parity it also closes
  the awaited event with the parity error. A stray beat with bad parity closes it with both the
  framing and the parity error, and a header with bad parity while the lane awaits no event is not
  counted as unawaited ("Receiving").
* An import whose ``y'`` or ``defl'`` saturates counts once ("Transform and projection").
* The input bits of a side status are zero when its input is disabled, and the output bits when its
  output is disabled ("Event outputs").
* The header of a not-processed or disabled exchange event leaves within three cycles of the
  pretrigger and its marker in the next cycle ("Sending").

Tracking with imports, in the tracking model and the ring check:

* A local word that was not forwarded takes its position from its place among the words of its
  stream that were not forwarded, counted per channel, which orders them by stream key ("Tracking
  with imports").
* ``yp_i`` of an imported hit wraps to 14 bits, as for a local hit ("Tracking with imports").
* A lost track is one that neither block reports although a survivor of some block holds it
  ("Exactly once"). A boundary track that no block finds at all is counted as found by neither, and
  shows in the efficiency instead.
* A window test between two imports of one sector, made in the other block's frame through two
  transforms, is one of the tests of the exactly-once conditions ("Exactly once"). The check counts
  the tracks that it explains apart.

Running
-------

The runner builds each testbench folder once and runs the lines of ``dv/tests.txt``::

    python3 dv/run_tests.py --filter '^top_'

``make test`` runs CI's tier the same way, with coverage counters (``doc/coverage.rst``): every line
of ``dv/tests.txt`` except the 21 tagged ``@regress``, which ``make test TIER=all`` and ``make
regress`` run as well. README.md, section "CI and regress", names them and gives the reasons. Both
tiers build the same binaries, and the seeds are fixed by the test names, so a test runs the same
stimulus in either tier.

Each top-level test is a task that Verilator does not inline (``no_inline_task``), so its C++ is a
function of its own in files of its own. The five sweep builds define ``TB_SELECTED_TESTS`` in their
file lists, and the runner then defines ``TB_TEST_<name>`` for the ``+test=`` value of each of their
lines (every tier), so a sweep build compiles only the four or five tests that it runs. The default
build ``dv/tb`` compiles every test.

Port trace
~~~~~~~~~~

A register that moves across a unit boundary must leave the ports of ``tt_top`` exactly as they were
in every cycle (``doc/architecture.rst``, "Unit boundaries"). We check this by comparing port traces
of the same tests on two versions of the RTL.

With ``+port_trace=PATH`` the top-level testbench writes every output port of the block to a text
file. The first line names the fields in a fixed order, ``cycle`` and then ``busy_o`` to
``xout_hi_parity_o`` as in the port list. Every further line holds the cycle number in decimal and
each output in hex, for each cycle in which any output changed. The ports are sampled at the rising
edge, as the monitor samples them. Cycle 0 is the first rising edge with ``rst_ni`` high, and the
count runs on through later resets. Without the plusarg the testbench does not sample the ports for
the trace. Every build shares ``tb_top.sv``, so every top-level test can write a trace.

``dv/port_trace.py`` takes the RTL of a reference commit with ``git archive``, and runs the chosen
tests once on it and once on the work tree's RTL through ``dv/run_tests.py``. Each version is a tree
of its own under ``build/port_trace`` with a copy of the work tree's ``dv/``, so both versions build
the same testbench and run the same seeds, and the stimulus stays the same as long as the outputs
do. The script prints one line per test, either equal or the first cycle in which the traces differ
with the port and both values, and the runs of both versions with their times. It fails when any
trace differs, or when a test fails, crashes, times out or writes no trace in either version.

::

    make port-trace
    python3 dv/port_trace.py --ref REF [--rtl DIR] [TEST ...]

The reference is the merge base with ``main`` unless ``--ref`` names another commit, and ``--rtl``
compares another RTL folder, such as a scratch copy, with it. Note that the data ports of the
contribution, the two streams and the exchange outputs are compared only from the first cycle in
which their valid is high. Before that cycle they hold the initial value of a register without
reset. The simulator draws that value from the register's name, so a register that moved into
another unit starts with another value. ``--strict`` compares them from cycle 0 as well.

Without test names the script runs the list below. At two jobs it takes about 15 minutes from an
empty build folder, most of it in the builds of ``dv/tb`` and ``dv/tb/l8s128e32``, and about 4
minutes when neither version's sources have changed since the last run.

================================  ==================================================================
test                              exercises
================================  ==================================================================
``top_reconfig_pinned``           30 rewrites under traffic, with pretriggers in and after the
                                  access cycle of a commit
``top_commit_at_marker``          ``COMMIT`` in the cycle of every end-of-event marker of an event
``top_commit_at_pretrigger``      a pretrigger in the access cycle of a commit and in the cycle
                                  after it
``top_commit_at_locked``          a scheduled commit whose pretrigger finds the shadow locked
``top_dr7_unprocessed_commit``    a not-processed event that keeps its bank while one of its links
                                  stays open across a commit
``top_busy_thresholds``           the slot and queue thresholds, and pretriggers whenever busy is
                                  low
``top_dr2_buffer_full``           every slot held at L2, then events without a slot
``top_busy_ignored``              pretriggers that ignore busy, so that some events are not
                                  processed
``top_reset_mid_traffic``         three resets in the middle of traffic
``top_reset_first_cycle``         a pretrigger, a link word and an APB access in the first cycle
                                  after reset, and a read started in reset
``top_xreset_traffic``            resets in exchange traffic
``top_xboth_traffic``             both exchange sides under traffic
``top_xsend_deadline``            edge words around the exchange deadline
``top_random_bp``                 random traffic with backpressure on the merger and DAQ streams
``top_free_behind_readouts``      a stalled DAQ sink with every slot taken, and a reject behind it
``top_dr10_merger_stall``         a merger stall across many events
``top_late_budget``               budgets that set and clear the late flag
``top_case_occupancy_128``        events with 128 segments on every link (``l8s128e32``)
``top_l4_random_bp``              random traffic with four buffer slots (``l4s16e4``)
``top_l4_free_behind_readouts``   the DAQ stall with four buffer slots (``l4s16e4``)
================================  ==================================================================

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults, each with its old and new
text and the unit tests that must catch it. ``dv/mutants/run.py`` applies a row to a copy of the tree
under ``build/``, builds the named testbenches and runs their tests, and stops at the first failing
test. A failing check, an assertion or the cycle watchdog of a testbench counts as a kill. A build
error or a test stopped by the wall clock does not. A surviving row must be proved equivalent by an
eqy job, which the runner repeats on every run, or carry a written waiver, and the table holds at
most two waivers (m03 and m29).

The copies are built with the flags of the test step, coverage counters included, into the same
relative folder (``build/cov``), and every build compiles through ccache into ``build/ccache``. A
mutant therefore compiles only the files of its testbench that its fault changed, and finds the
others in the cache that the test step filled. The baseline, every named test on the unchanged
RTL, is taken from the test step's run when that run was on the same sources, and only the tests it
did not run are run again.

``make regress`` runs the whole table at the tier ``all``: every named test of a row, fastest first,
until one kills it, and every proof again. It records the killing test of each row in
``dv/mutants/kills.tsv``. CI runs every row at the tier ``ci``:

* A row with a recorded killing test runs that test alone first, on the row's testbench. Only when
  it does not kill does the row run its other tests, fastest first, so a row is never reported
  killed by a test that does not kill it, and never left untested.
* A row with a proof whose eqy job, harness, proof script, the RTL files that the job reads and the
  assertion stripping of ``formal/run.py`` are all unchanged since the commit on which the proof
  last passed keeps that proof without a run, because the proof would read the same files.
  ``dv/mutants/proofs.tsv`` names that commit per row, and ``--record-kills`` writes it for every
  proof that passes on committed files. A row without a line there uses the reference commit of
  ``dv/mutants/reference.txt`` (the release 1.1 commit). Otherwise the row runs its tests and its
  proof as in ``make regress``. A proof that does not finish within its limit of 1,800 s fails the
  step, so a change to the files of a proof must be proved before it lands and its commit entered
  in ``dv/mutants/proofs.tsv``.
* A waived row runs all its tests.

``dv/mutants/run.py --rows changed`` runs only the rows whose testbench sources differ from the
reference commit. CI does not use it, because the whole table fits its time (README.md, "CI and
regress").

Exchange rows
~~~~~~~~~~~~~

We drew rows m41 to m56 with ``draw.py --add --total 52 --seed kestrel`` from the files of the
receiver, the collector and the projection, and from the sorter, remover, sequencer, configuration,
link input, fit and decision files that the exchange changed. The draw takes lines from the whole
file, and of the eleven rows in the changed files only m54 (the import claims of the remover) sits on
logic of the exchange. The exchange parts of the sequencer, the configuration, the link input, the
sorter, the fit and the decision had no row of their own until m58 to m67 (next subsection). The
draw script counts eight of the rows as control logic. Four of the rows it counts as data path
(m44, m50, m54, m56) also drive control state: a sequence counter, the write block, a claim write
enable and the opening of a queue entry.

The draw named every test of the unit's own testbench. Row m54 now names the six import tests of
the remover testbench only, because its line writes import claims, which no other remover test
reaches. No row needs the top-level testbench. The table was committed before the run.

We ran the rows with ``python3 dv/mutants/run.py --ids m41,...,m56 -j 1 --build-jobs 2``. The
machine was shared with a whole-block synthesis at the time, so only one simulator build could run
at once and the mutants ran one after the other. The run took 4,285 s: 2,825 s for the ten testbenches
and the 108 baseline tests on the unchanged RTL, built from an empty cache, and 1,460 s for the 16
mutants. Fourteen rows were killed and two survived.

====  ==========  ========  ==========================================  ========  ==================================
row   unit        kind      fault                                       result    killing test or proof
====  ==========  ========  ==========================================  ========  ==================================
m41   xchg_in     control   the marker of a matching event no longer    killed    ``xchg_in_clean`` (close status)
                            closes the lane
m42   fit         data      one stage of ``b2_q`` inverted              killed    ``fit_extreme``
m43   zsel        control   word A first also when word B goes first    killed    ``zsel_l4_oak``
m44   dedup       data      ``seq_q`` reset to all ones                 proved    ``dv/mutants/m44.eqy``
m45   projection  control   ``sum_valid_q`` reset to one                killed    ``projection``
m46   event_seq   data      back-end configuration bank inverted        killed    ``event_seq_xchg_basalt``
m47   decision    control   request stage loaded when no request is     killed    ``decision_ceded_chalk``
                            accepted
m48   xchg_out    data      ``withhold_o`` reset to ones                killed    ``xchg_out_reset_mid_traffic``
m49   link_input  control   ``in_valid_q`` reset to one                 killed    ``link_input`` (word counter)
m50   cfg         data      writes blocked while the shadow is free     killed    ``cfg_commit`` (watchdog)
m51   xchg_in     control   newer-header counter counts every cycle     killed    ``xchg_in_clean`` (counter 6)
m52   fit         control   coefficients also loaded for term LAYERS    proved    ``dv/mutants/m52.eqy``
m53   zsel        control   ``used_d`` defaults to the inverted flags   killed    ``zsel_l4_oak`` (fill mask assertion)
m54   dedup       data      import claims written in every cycle        killed    ``dedup_l4_imports_exhaust``
m55   projection  data      deflection inverted                         killed    ``projection``
m56   event_seq   data      every entry opened on any open, or the      killed    ``event_seq_xchg_basalt`` (queue
                            tail entry in every cycle                             count assertion)
====  ==========  ========  ==========================================  ========  ==================================

Two kills come from assertions in the RTL of the mutated unit itself, not from the testbench
checks: the fill mask check of the sorter (m53) and the queue count check of the sequencer (m56).
The testbench checks would also have to catch these faults if the assertions were removed, which
we did not try.

Neither survivor can be seen at the ports, so no testbench was changed:

* m52 adds term ``LAYERS`` to the coefficient stage of the fit. A multiplier of the line fit is
  built only for terms below ``LAYERS``, and the extra write of the corrected position falls
  outside its array. The eqy job proves the fit equal at the default build. At eight layers the
  two conditions select the same terms. With the multipliers of ``tt_mult_csa`` the job marks the
  flops of the two copies of the corrected position to be kept, because the merge of identical
  flops kept copy 0 in one design and copy 1 in the other, and 96 partitions then failed on names
  that no longer matched.
* m44 changes only the reset value of the remover's arrival count. Every processed ``ev_open``
  clears the count of its bank, and a bank takes candidates only after its ``ev_open``
  (microarchitecture, sections "Event tags and banks" and "Compact rank"). The eqy job wraps the
  remover in a harness that offers candidates of a bank only once the bank has opened since reset
  and compares the count of each opened bank as an extra output. It runs at a reduced build of four
  layers, two segments per link and one import per layer and side, because the partitioning of the
  default build had not finished after 24 minutes.

The m44 job needs two measures that the other jobs do not. The count, the position and the rank
formed from it are left unmatched, and the intake stage that stores the rank is kept in one
partition with the open flags, the clear, the accept and the candidate inputs. Split at these
signals, the partition would take the accept as free of the open flags. The compare of the drop
vector held the SAT solver for over ten minutes, so SAT gets two minutes per partition and SMT
(yices) proves what is left. The proof took 616 s of process time.

The rows were then rerun one at a time with their proofs (``run.py --ids m52``, then
``run.py --ids m44 -j 2 --build-jobs 2``). m52 passed its four fit tests and was proved in 148 s.
m44 passed its 39 remover tests and was proved in 1,283 s, of which the eqy job took 697 s of process
time. With these two proofs every one of the 16 rows is killed or proved, and no waiver was added.
The whole table of 52 rows has not been run together since the draw.

After the products of the fit and of the receiver moved to carry-save form, we ran the seven rows
of the two files again with ``make mutants MUTANT_ARGS='--units fit,xchg_in -j 1 --build-jobs 2'``
(1,302 s). Every row still found its line. m05 and m42 were killed by ``fit_extreme``, m37, m40,
m41 and m51 by ``xchg_in_clean``, and m52 passed its four fit tests but was not proved, with 96 of
19,049 partitions failing on the copies of the corrected position. With the copies kept apart in its job,
``dv/mutants/prove.py --id m52`` proved it in 981 s, and ``make mutants MUTANT_ARGS='--ids m52 -j 1
--build-jobs 2'`` then passed its four fit tests and proved it in 796 s.

Rows on the exchange logic
~~~~~~~~~~~~~~~~~~~~~~~~~~

The draw of m41 to m56 took its lines from whole files, so the exchange logic of the register file,
the sequencer, the link input, the selector, the fit and the decision got no row from it. ``draw.py
--exchange`` now takes lines from that logic only, and ``draw.py --list-exchange`` prints them per
file with the words that selected them. The script's help states the rule, which reads the RTL
only and never the tests or their coverage:

* A line carries exchange logic when its code, without comments, names a signal, field or constant
  one of whose words is ``xin``, ``xout``, ``xchg``, ``xcfg``, ``xform``, ``xstatus``, ``xside``,
  ``xidx``, ``imp``, ``import``, ``imports``, ``imported``, ``local``, ``fwd``, ``withhold``,
  ``edge``, ``edges``, ``deadline``, ``ceded``, ``source``, ``position``, ``scheduled``,
  ``overdue`` or ``late``. Names are split into words at underscores and dots, and trailing digits
  are dropped (``ceded1_q``).
* A name that contains ``commit_at``, ``commit_due`` or ``last_evnum`` counts as well.
* So does every line of a section whose heading in capitals names ``IMPORT``, ``EDGE``,
  ``DEADLINE``, ``COLLECTOR``, ``RECEIVER``, ``SCHEDULED``, ``LATE COMMIT`` or ``EXCHANGE``.
* The names ``late`` and ``late_o`` alone are the budget flag of the contribution word, which
  release 1.0 already had, and do not count.

The draw takes only lines to which a fault applies, and of those the rule selects these:

=================  ==============================  ==========================================
file               exchange lines of candidates    what they are
=================  ==============================  ==========================================
``tt_cfg``         60 of 187                       exchange registers and their read mux,
                                                   scheduled and late commit, ``LAST_EVNUM``,
                                                   exchange counters, counter 12
``tt_event_seq``   51 of 263                       scheduled commit, late flags of the
                                                   entries, receiver opens, exchange closes
                                                   and side status
``tt_link_input``  34 of 125                       deadline, edge marks, collector reply,
                                                   source of the projected word
``tt_zsel``        27 of 77                        import queue and the insertion ports
``tt_fit``         9 of 82                         ownership, import reads, kind and half of
                                                   the record
``tt_decision``    11 of 103                       ceded counts, ``xchg_error``, side status
=================  ==============================  ==========================================

We read the listed lines of each file with ``python3 dv/mutants/draw.py --list-exchange --files
tt_cfg.sv,tt_event_seq.sv,tt_link_input.sv,tt_zsel.sv,tt_fit.sv,tt_decision.sv``. Every one of them
serves the exchange, and two touch released logic as well: the bank swap of the register file,
which the scheduled commit also drives, and the reset of the projection valid, which lies in the
collector reply section of the link input. The rule misses lines whose signals serve the exchange
under a neutral name, such as the link closes that the selector's import queue waits for
(``closed_q``, ``link_enabled_q``). Under this rule m57, drawn earlier from the whole register
file, already lay on the scheduled commit.

We drew the rows and committed the table (commit ``6731822``) before any run:

* ``python3 dv/mutants/draw.py --add --total 62 --seed heron --exchange --files
  tt_cfg.sv,tt_event_seq.sv,tt_link_input.sv,tt_zsel.sv,tt_fit.sv,tt_decision.sv`` drew m58 to m67
  in 29 s, five of them control and five data path. It skipped two bit-index faults that did not
  lint (link input line 420, fit line 169). The round robin over the files gave one row to the
  register file and one to the fit, and two to each of the other four.
* ``TOTAL`` of ``dv/mutants/mutant_table.py`` went from 52 to 62, so the mutant step now fails on a
  table that does not hold 62 rows.

We then ran ``taskset -c 0,1 python3 dv/mutants/run.py --ids m58,m59,m60,m61,m62,m63,m64,m65,m66,m67
-j 2 --build-jobs 2 --tier all --record-kills`` on the two cores. The first run took 1,184 s of
wall time, of which 920 s went into the baseline of 36 tests, whose six unit testbenches were
built from a nearly empty cache on a machine shared with other jobs. Nine rows were killed and m66
survived. After the proof of m66 and the check described below, the same
command took 508 s, and its killing tests are the ones recorded in ``dv/mutants/kills.tsv``.

====  ==========  ========  ============================================  ========  ==============================
row   unit        kind      fault                                         result    killing test or proof
====  ==========  ========  ============================================  ========  ==============================
m58   event_seq   control   the late-commit flag of an entry is set in    killed    ``event_seq_xchg`` (late bit)
                            every cycle in which no late write covers it
m59   fit         data      a track with a lower import is kept on a tie  killed    ``fit_imports``
m60   decision    control   the ceded count takes every live slot and     killed    ``decision_ceded_chalk``
                            every ceded one                                         (ceded count)
m61   link_input  control   a close sets the deadline wait instead of     killed    ``link_input_exchange``
                            ending it, so a closed link sends the pulse             (deadline pulse)
m62   zsel        control   port 1 takes an import only while link 0 is   killed    ``zsel_l4_oak`` (stream count)
                            free
m63   cfg         data      ``overdue_q`` reset to one                    killed    ``cfg_commit`` (overdue
                                                                                    assertion of the register file)
m64   event_seq   control   ``LAST_EVNUM`` valid only in a pretrigger     killed    ``event_seq_xchg``
                            cycle after the first pretrigger                        (``last_evnum``)
m65   decision    data      ``xchg_error`` of the word inverted           killed    ``decision_ceded_chalk``
m66   link_input  data      ``deadline_qidx_q`` reset to all ones         proved    ``dv/mutants/m66.eqy``
m67   zsel        data      a take of two imports clears the imports      killed    ``zsel_l4_oak`` (stream count)
                            queued behind them
====  ==========  ========  ============================================  ========  ==============================

In the first run the killing tests of m58 and m64 were ``event_seq_xchg_basalt`` and those of m60
and m65 were ``decision_late``. The runner orders a row's tests by their baseline times, which
differed between the two runs, and either test kills these rows.

m66 cannot be seen at the ports. The entry is loaded at every processed ``ev_open``, and it is read
only to end ``deadline_wait_q``, which only such an open sets, so its reset value is never read. Its
job follows m44. The harness brings the entry out as ``deadline_seen_o`` while the link waits, the
entry is left unmatched and kept in one partition with the wait flag and that output, and the
induction then finds the entry equal whenever the close compares it. Notes on the proof:

* At the default build ``dv/mutants/prove.py --id m66`` was stopped by its limit of 1,800 s with
  5,764 of 8,059 partitions proved, the deadline partition among them. 6,648 partitions were the
  bits of the link's two configuration ports, which are the harness inputs under another name,
  and the 384 partitions of the segment store came at about one every 4.5 s.
* The job therefore runs at a reduced build of four layers, two segments per link and one store
  read port, and leaves the two configuration ports of the link unmatched. The deadline logic does
  not depend on these parameters. The proof took 62 s with 937 partitions, and the whole row 121
  s with its five tests.
* The same job fails in the deadline partition, and only there, when the wait flag of both trees
  is reset to one, where the reset value of the entry is read. The proof is therefore not vacuous.
* The time limit of ``prove.py`` stops eqy but not the make of its strategies, which kept running
  after the first proof until we stopped it. We left the script as it is, because a change of it
  makes CI run every proof again (m44 alone took 1,283 s).

m63 is killed by the assertion of ``tt_cfg`` that ``overdue_q`` implies a pending scheduled
commit. On a copy with the assertions removed only ``cfg_reset`` failed, at the wait states of a
banked write held by the copy that follows the extra swap. Its read of ``STATUS`` after reset did
not fail, because the expected value takes bit 0 from the block's own ``active_bank_o``. The reset
test now also checks that ``STATUS[0]`` reads 0, its reset value in the register map, and on the
copy without assertions ``cfg_reset`` then fails at that read. The eight ``cfg_*`` tests pass on
the product RTL (``python3 dv/run_tests.py --filter '^cfg_' -j 2``, 36 s). No test was added to
``dv/tests.txt``.

The killing tests are short, so the rows add little to CI. At the tier ``ci`` (``run.py --ids
m58,...,m67 -j 2 --build-jobs 2 --tier ci``) the nine killed rows took 2 to 36 s each and the ten
rows 221 s. m66 took 132 s with its proof, which CI runs on every run until
``dv/mutants/reference.txt`` names a commit that holds the job. ``--record-kills`` wrote the
header of ``dv/mutants/kills.tsv`` with commit ``1596051`` and the tier ``all``, although rows m01
to m56 keep the tests of the two-core CI run of commit ``22fa2d4``. It dropped the line of m14,
which left the table with m57. m57 has no recorded test, so CI runs all of its tests.

Results
-------

Failing tests stay in ``dv/tests.txt``, and ``dv/known_failures.txt`` names those that wait for a
design change. A failed build of a testbench whose selected tests are all known failures is
reported and does not fail the run.

Release run
~~~~~~~~~~~

The released tree passed every test in both simulators, with ``dv/known_failures.txt`` empty:

==============================================  ========================  ==========================
run                                             result                    target
==============================================  ========================  ==========================
Verilator with coverage counters, clean clone   131 of 131 in 1,853 s     ``make test``
four-state simulator, two jobs                  130 of 130 in 2,123 s     ``make sim-alt``
==============================================  ========================  ==========================

The four-state run came before ``top_reconfig_pinned`` and ``top_commit_at_pretrigger`` were
added. The coverage figures of the Verilator run are in ``doc/coverage.rst``.

Exchange registers and scheduled commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the merge, the new tests were run against the released RTL and against the first RTL with
the exchange registers, the exchange counters and the scheduled commit, with ``python3 dv/run_tests.py --filter
REGEX -j 2``. On the released RTL every new test fails on the identity and on every access to a
new register, as it should, and the existing tests pass with the new model.

On the RTL with the new registers, every check of the scheduled commit passed. Each new test failed
only on the identity of the block, which the merge settled (the table of ``EDGE_SEGS`` in the RTL,
and 1.0.0 expected until the whole exchange is built):

* ``VERSION`` reads 1.0.0, where the exchange release reads 1.1.0 (interface specification, section
  "Segment exchange", subsection "Registers").
* ``BUILD[27:24]`` reads 8 at six layers, which is ``20 - 2 * LAYERS``, where the table of
  ``EDGE_SEGS`` gives 7. At four layers both give 12, so ``top_l4_xchg_registers`` fails on
  ``VERSION`` alone.

==========================  ==============  ===================================================
run                         result          notes
==========================  ==============  ===================================================
released RTL, ``dv/tb``,    44 of 52 pass   the 44 existing tests pass. The eight new tests
``l4s16e4``, ``l4s32e8``                    fail, as the registers are not there
register RTL, ``dv/tb``,    44 of 52 pass   the 44 existing tests of ``dv/tb``, ``l4s16e4`` and
``l4s16e4``, ``l4s32e8``                    ``l4s32e8`` pass. The eight new tests fail on
                                            ``VERSION`` and ``BUILD`` only
``top_reconfig_commit_at``  fail            also misses its target of a scheduled commit held
                                            by the lock. Of its 10 scheduled rewrites 3 were
                                            late writes, and one event carried ``xchg_error``
==========================  ==============  ===================================================

The tests of ``l5s32e8``, ``l7s32e8`` and ``l8s128e32`` were not run on either RTL in this round,
because their builds did not finish in the time available on a loaded machine.

Pinned commits and the model helpers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the model got one helper for the summary bits of a link and one for the DAQ packet, we ran
``top_smoke``, ``top_random_bp``, ``top_broken_links``, ``top_disabled_link_errors``, both
reconfiguration tests with 300 events, ``top_commit_at_marker`` and the two physics cases with
``python3 dv/run_tests.py --coverage -j 2``. All passed, and their summary lines were the same as
before the change.

``top_commit_at_pretrigger`` passed in the same run. Every one of its ten pinned pretriggers landed
in its planned cycle, five in the access cycle of the ``COMMIT`` write and five in the cycle after,
and both bins of ``commit_cg.commit_meets_pretrigger`` were hit five times. Run by hand with the
seeds ``cypress`` and ``hemlock``, it passed with the same counts. In the four-state simulator
(``make sim-alt`` with a filter) it passed with the same counts as well, and so did
``top_disabled_link_errors``, which calls the model's readout again for each DAQ packet.

Close errors of disabled links
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the model gave disabled links their close errors in the readout blocks and the DAQ trailer,
we ran ``top_disabled_link_errors``, ``top_smoke``, ``top_broken_links``, the ``top_dr1_*`` tests,
``top_dr7_unprocessed_commit``, ``top_dr10_merger_stall``, both reconfiguration tests,
``top_random_bp``, ``top_commit_at_marker``, ``top_reset_mid_traffic`` and
``top_case_hand_small`` with ``python3 dv/run_tests.py``. All 13 passed.

In ``top_disabled_link_errors`` every DAQ packet held the timeout, framing and parity flags of the
disabled links, and no merger summary or contribution word held them. The timeout flag of a silent
disabled link was in the packet also in the rounds whose L2 came at least 60 cycles before the
link's timer expired. A disabled link that sent 67 words with a correct marker had no error.

Suite with the remover at the lane rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the remover took one port per finder lane, the whole suite ran once in Verilator with
coverage counters, in a clean-clone run of ``.ci/run`` (``make test``). Of 128 tests, 127 passed.

==============================  ==============================================================
item                            result
==============================  ==============================================================
dense-lanes tests               pass at 97 cycles at 4 to 8 layers, against 225 to 351 cycles
                                before. The three dense-lanes tests left
                                ``dv/known_failures.txt``
largest latency, 32 segments    104 cycles over the other top-level tests with up to 32
                                segments per link (``top_dr6_turn``, ``top_l8_dr6_turn``)
largest latency, 128 segments   288 cycles
``top_dr10_merger_stall``       fail on its own target, see below
cover points                    30 of 31 hit. The one not hit is the reported merger drop,
                                which only ``top_dr10_merger_stall`` reaches
==============================  ==============================================================

``top_dr10_merger_stall`` dropped no packet, because the 60 events it sent during the merger stall
fitted in the merger queue. Every packet still matched the model, and the same happened with five
other seeds. The test now sends 120 events during the stall, and each packet has at least three
beats, which overflows the queue whatever the track counts. Run alone after the change, it dropped
55 packets and passed.

Exchange lanes at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``top_x*`` tests were run on the block with the collectors and receivers in the top and the
sequencer's close rule (the merge of those branches before the fit read the import store), with
``python3 dv/run_tests.py --filter '^top_x' -j 2``. In the first run ``top_smoke`` and
``top_commit_at_on_time`` ran beside them, and both passed. The second run followed the changes
noted below.

==========================  ======  ======  ==========================================================
test                        first   second  notes
==========================  ======  ======  ==========================================================
top_xsend_bands             fail    pass    2,676 beats compared in the second run, 92 tracks, 9 words
                                            truncated
top_xsend_full_band         pass    pass    77 words truncated, every enabled round with the XR-1 pair
top_xsend_deadline          pass    pass    15 words left out after the deadline, 17 truncated
top_xrecv_clean             pass    pass
top_xrecv_parity            pass    pass
top_xrecv_framing           pass    pass
top_xrecv_order             pass    pass
top_xrecv_flags             pass    pass
top_xrecv_late_legal        pass    pass    the timeout-cycle rounds were added for the second run
top_xrecv_neighbour_reset   pass    pass
top_xboth_traffic           pass    pass    latency at most 75 cycles over 138 processed events
top_xreset_traffic          pass    fail    exchange counters 0 and 2 of both sides one below the model
top_xchg_registers          pass    pass
==========================  ======  ======  ==========================================================

In the first run no track formed in any of the sending tests. The generated configuration has
``ALPHA_C`` up to 100 in magnitude, which moves alpha by up to 93 at a y near 3,800, while the
generator looks for a deflection within 12 of the track's alpha. ``top_xsend_bands`` failed on its
own target for that reason, and the sending tests now load ``ALPHA_C`` within 8 of zero.

The first run of ``top_xreset_traffic`` reset the block only once in its traffic. The test now
resets it in each of three rounds, and the second run found a fault of the testbench. The monitor
already runs at the second edge after the reset pin rises, where the block leaves reset, and the
neighbour models keep sending, so the model counted a beat at that edge that the block ignores as
it should. The monitor now leaves such beats out.

A third run, after the fit was connected to the import store and the ceded tracks to event counter
12, passed all 13 tests, ``top_xreset_traffic`` included.

First run
~~~~~~~~~

The first run covered every ``top_*`` line on the RTL as it stood when the testbenches were built,
with the binaries of the runner (``python3 dv/run_tests.py --filter '^top_'``) and the plusargs and
seeds of ``dv/tests.txt``.

==========================  =======  ========================================================
test                        result   notes
==========================  =======  ========================================================
top_smoke                   pass
top_random_bp               pass
top_reconfig_quick          pass     seven pretriggers pinned to a commit, two in the access
                                     cycle (old ID) and five in the cycle after (new ID)
top_reconfig_acceptance     pass
top_broken_links            pass
top_dr1_silent_link         pass
top_dr1_mask_change         pass
top_dr2_buffer_full         pass
top_dr2_early_l1            pass
top_dr2_lost_l2             pass
top_dr3_dense_then_single   pass
top_dr4_dense_tracks        fail     ``tt_ram_1r1w`` assertion "read address out of range" in
                                     the formatter's output FIFO at the first clock edge in
                                     reset, before any stimulus
top_dr5_back_to_back        fail     the same assertion at the first clock edge
top_dr6_turn                pass     latency 111 cycles for each of the three turn positions
top_dr7_unprocessed_commit  pass     after a testbench fix, on a later build of the RTL. The
                                     banked write waited 85 to 189 cycles and completed three
                                     cycles after the held event's contribution word
top_dr8_daq_rate            pass
top_dr9_oldest_held         pass
top_dr10_merger_stall       pass
top_r2_lane_noise           pass
top_r2_dense_lanes          known    192 candidates and 64 tracks as in the model, latency
                                     225 cycles against 192
top_busy_ignored            fail     the same assertion at the first clock edge
top_pt_saturation           pass
top_commit_at_marker        pass
top_reset_mid_traffic       pass
top_reset_first_cycle       pass
top_case_*                  pass     hand-written and generated case files at the default
                                     build and at four layers
top_l4_*                    pass
top_l8_smoke                pass
top_l8_random_bp            pass
top_case_layers8            pass
top_case_occupancy_128      pass
top_l8_dr6_turn             fail     the same assertion at the first clock edge. With the
                                     Verilator seeds 2 and 3 it passed at 117 cycles, and seed 1
                                     hit the write address check of the same FIFO
==========================  =======  ========================================================

The assertion at the first edge depends on the random initial state that the seed gives the
registers, which is why it hit only four tests. It fires while reset is held, so it points at the
formatter (``tt_outfmt``), whose output FIFO is addressed before its registers have taken their
reset values (interface specification, section "Reset").

The first run of ``top_dr7_unprocessed_commit`` failed in its even rounds with stray words on link
7. The testbench had delayed the next event's first word on that link by 110 cycles in every round,
so with the new timeout of 100 that event's own timer closed the link first. The delay is now
applied only in the odd rounds. The design agreed with the link tracker throughout.

The largest latency at up to 32 segments per link was 225 cycles, in ``top_r2_dense_lanes`` (R2-5,
192 candidates in one channel). Without that pattern the largest was 117 cycles in
``top_l8_dr6_turn`` at eight layers and 111 cycles in ``top_dr6_turn`` at six layers, against the
limit of 192.

Sweep builds in the second simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of the sweep builds, ``top_late_budget`` and the dense-lanes tests ran in the second
simulator through the runner (``make sim-alt`` with ``TEST_ARGS='--filter ...'``), with the seeds
of ``dv/tests.txt``. The Verilator builds with coverage of the six testbenches had not finished
when these results were taken.

==========================  =======  ========================================================
test                        result   notes
==========================  =======  ========================================================
top_l4s32_smoke             pass
top_l4s32_random_bp         pass
top_l4s32_r2_dense_lanes    pass     64 candidates and 64 tracks, latency 98 cycles
top_case_layers4_s32        pass
top_l5_smoke                pass
top_l5_random_bp            pass
top_l5_r2_dense_lanes       pass     128 candidates and 64 tracks, latency 161 cycles
top_case_layers5            pass
top_l7_smoke                pass
top_l7_random_bp            pass
top_l7_r2_dense_lanes       known    256 candidates and 64 tracks, latency 288 cycles
top_case_layers7            pass
top_l8_r2_dense_lanes       known    320 candidates and 64 tracks, latency 351 cycles
top_r2_dense_lanes          known    192 candidates and 64 tracks, latency 225 cycles
top_late_budget             pass     late flag set on the 30 processed events under a budget
                                     of 10 cycles and clear on the other 90 (latency at most
                                     42 cycles)
==========================  =======  ========================================================

Every dense-lanes event matched the model, and only its latency failed. The latency was the number
of candidates in the channel plus 31 to 34 cycles, as expected from a remover that took one
candidate per channel per cycle. The dense pattern therefore met 192 cycles at four and five layers
and missed it from six layers up.

The existing ``top_*`` tests were rerun in the same way after the covergroups were added, except
``top_reconfig_acceptance``. Two failed on an event counter, ``top_dr2_lost_l2`` (stray L1 read
152, expected 153) and ``top_l4_random_bp`` (stray L2 read 116, expected 117). In both a stray
strobe arrived in the access cycle of the counter's read, and the monitor counted it ahead of the
design. The testbench now stops stray strobes two cycles before it reads the counters, and both
tests pass. The covergroup objects had moved the random streams of the drivers in the second
simulator, which is how the race came to light.

The tests listed in the cover point table were found to hit their bins in runs of the same tests
in the second simulator, with a copy of the testbench that reported each bin at the end of the run.
The Verilator coverage database with these covergroups had not been produced at that time.

Tracking with imports
~~~~~~~~~~~~~~~~~~~~~

The model tests were run with ``python3 dv/run_tests.py --filter '^xchg_model' -j 2``. All six
pass, the build takes about 2.5 minutes and the longest test 13 seconds. There is no RTL of the
tracking with imports yet, so these figures are those of the model.

===========================  ===============  ==============  ===============================================
test                         efficiency off   efficiency on   exactly once
===========================  ===============  ==============  ===============================================
xchg_model_ring_tracking     45 of 51         47 of 51        12 counted, 10 once, 2 found by neither, 29 in
                             (88.2%)          (92.2%)         flagged events
xchg_model_xr7_window_limit  255 of 341       298 of 341      266 counted, 208 once, 3 lost, 1 doubled, 54
                             (74.8%)          (87.4%)         found by neither, 20 in flagged events
xchg_model_ring_noise200     521 of 568       529 of 568      none counted, 102 in flagged events
                             (91.7%)          (93.1%)
===========================  ===============  ==============  ===============================================

The efficiency counts truth tracks with pt of at least 3 GeV/c on five or more layers. We note the
following:

* The four lost and doubled tracks of ``exchange_ring_window`` (1.5% of the counted tracks) each
  have a window decision between segments of the two sectors that the frames take differently, so
  the test passes. None was explained by a test between two segments of one sector only.
* At 200 noise segments per sector the 800-step bands hold more than ``EDGE_SEGS`` (7) words on
  some layer in 68 of the 72 sector events, so nearly every event carries ``xchg_error`` and no
  boundary track falls under the exactly-once conditions. The words left out are missing from the
  tracking of both sectors, which the efficiency with the exchange on includes.
* With the exchange on, ``exchange_ring_noise200`` misses 14 tracks that it finds with the
  exchange off, and finds 22 that it misses without it. Nine of the 14 have no candidate in any
  sector. Their words lie in a band that holds more than ``EDGE_SEGS`` words, so the sender left
  them out of its own tracking, as section "Sending" of the interface specification requires.
* Most other misses are tracks whose best candidate is removed by a higher-ranked candidate that
  shares a segment with it and does not count as the track. This holds for all 43 misses of
  ``exchange_ring_window`` with the exchange on, whose six tracks across each boundary crowd the
  bands, and for 27 of the 39 misses of ``exchange_ring_noise200``.
* The generated cases do not exercise the rank position. With the position replaced by the stream
  order, ``xchg_model_xr7_window_limit`` and ``xchg_model_ring_tracking`` still passed with the
  same lost and doubled counts, because the transforms keep the order of yproj apart from ties.
  ``xchg_model_xr6_rank_order`` failed with the track kept by both blocks, as it should. Keeping
  every survivor without the ownership rule failed ``xchg_model_xr7_window_limit``, and reversing
  the position order failed ``xchg_model_released_rank``.

Tracking with imports in the back end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the change, the six ``decision_*`` tests failed on the first formatter request of their run,
because the testbench did not expect the exchange status that the decision passes on with each
formatter request. The testbench now expects it, and they pass.

After the fit took imported hits and the decision and the formatter took the ceded bit, we ran
these with ``python3 dv/run_tests.py -j 2`` and a filter, and ``make lint`` and ``make elab``:

==========================================  ============  ==================================================
run                                         result        notes
==========================================  ============  ==================================================
``^(fit|decision|outfmt)``                  18 of 18      the existing tests and the four new ones
``make lint``, ``make elab``                clean         the six lint builds, and the top at the default
                                                          build
top_smoke, top_random_bp,                   4 of 4        ``dv/tb`` only, where no event has imports
top_case_physics_noise200,
top_case_physics_accuracy
==========================================  ============  ==================================================

``fit_imports`` issued 1,353 tracks without imports, 2,580 with more local hits, 276 ties kept,
821 ties ceded and 1,720 tracks with more imported hits, and 1,299 and 1,358 references from the
lower and upper import stores. A copy of the fit that kept a tie with a lower import instead of one
with upper imports only failed the test at its first such result. The equivalence job of mutant
m09 proved again with the formatter's new input in its port wrapper.

The other builds, the rest of the suite, coverage and synthesis were not run for this change. The
top does not connect the import stores yet, so imported hits are tested in the unit testbenches only.

Ring of three blocks
~~~~~~~~~~~~~~~~~~~~

``make sim-alt TEST_ARGS='--filter ring_xr1'`` passed both tests, in about 70 s each with the two
running side by side, and about 6,200 cycles each. Every lane beat, contribution word, merger and
DAQ packet (13 of each per block) and counter of the three blocks matched their models.

===============================  =================================  =================================
item                             ``ring_heron``                     ``ring_plover``
===============================  =================================  =================================
lane beats, track records        903, 52                            902, 50
``xchg_error``                   events 3, 5, 7 and 12 in sectors   the same events
                                 1 and 2, events 5, 7 and 12 in
                                 sector 0
scheduled commits                on time at events 9 and 11, late   the same
                                 on the lock at event 12, in every
                                 block
exactly once                     15 counted, 15 reported once       12 counted, 12 reported once,
                                                                    2 found by neither block
not counted                      7 in events with ``xchg_error``    11 in events with ``xchg_error``
                                                                    or not processed
ring latency, worst              55 cycles                          55 cycles
===============================  =================================  =================================

The flags come from truncation (event 3), words after the deadline (event 5), links open at the
deadline (event 7) and the late commit (event 12). Before the matching rule took three of four hits,
track 90 of ``ring_heron`` counted as lost. Both blocks had formed the same candidate, which had
taken another word on layer 2, and sector 1 kept it while sector 0 ceded it. With a header bit
flipped in one expected beat and one ceded track added to the expected counter of sector 1, the
test failed on exactly these two checks, and with one status bit flipped in an expected DAQ trailer
it failed on that packet.

``python3 dv/run_tests.py --filter '^ring_'`` passes both tests in Verilator (build 285 s, about
5 s each). The latencies
stay far below 192 cycles at this occupancy, so the full bands of XR-2 are not reached.

We ran the loaded test with ``taskset -c 2,3 python3 dv/run_tests.py --filter '^(ring_|xchg_model_)'
-j 2``, and all 32 tests passed in 454 s, 438 s of it the build of ``dv/ring``. On the final
testbench, ``--filter '^ring_'`` built ``dv/ring`` in 254 s (verilating 78 s, compiling 176 s, 348 s
of CPU time, 849 MB at most), and ``ring_xr1_loaded`` ran 6,318 cycles in 5.8 s. ``make sim-alt
TEST_ARGS="--filter '^ring_' -j 2"`` passed the three ring tests in the second simulator,
``ring_xr1_loaded`` in 18 s with the same figures. Every lane beat, contribution word, merger and
DAQ packet (48 of each per block) and counter of the three blocks matched their models.

=================================  ====================================================================
item                               ``ring_loaded_dunlin``
=================================  ====================================================================
events in flight                   47 of 48 pretriggered before some block had sent the contribution
                                   word of the event before
lane beats, track records          10,813, 1,183
outer neighbours                   3,634 beats sent, 2,866 of them imported by sectors 0 and 2
full bands                         56 lanes with 12 data beats, 38 edge words truncated
``xchg_error``                     41 of 144 processed sector events (28.5%)
scheduled commit                   on time at 12304 in every block, no late commit
exactly once                       84 counted, 83 reported once, 1 doubled, 10 found by neither block
not counted                        42 in events with ``xchg_error``, 153 across the outer boundaries
efficiency                         906 of 941 (96.28%)
ring latency, worst                71 cycles
=================================  ====================================================================

We note the following:

* The doubled track (event 12283, track 204, pt 10.3 GeV/c) has a window decided differently in
  the two frames, the limit that the specification states, so the test passes.
* Every flag comes from truncation at the block's own outputs or the neighbours'. The share is
  lower than the 68 of 72 of ``exchange_ring_noise200``, because ``EDGE_SEGS`` is 12 at four layers
  while a band holds 7.2 words on average.
* The efficiency cannot be compared with the 93.1% of the six-layer case. A track needs all four
  layers here and is found with three of its hits, and the noise between the bands is thinned.
  Of the 35 misses, 16 have no candidate in any sector, 14 have their best candidate removed by
  the duplicate remover and 5 have a candidate that holds only one or two of their hits.
* No header found an earlier exchange event still queued on its lane. With pretriggers held while
  ``busy_o`` is high, every lane has sent its markers before the front end is free again, as
  section "Forwarding bound" of the specification says, so the longer bound of a queued lane is not
  reached.
* With ``+collector=cut +need=none +count_seen`` on the present block, the test fails from the
  first data beat of a band on, which the block sends in arrival order and the model nearest the
  boundary first.

The model testbench gives the figures of the case alone, on the case's own cycles and with the same
commit. Its exactly-once counts take every boundary track, also those with three hits, which a
four-layer block finds only with a fourth word, so they are larger than those of the ring test.
Counted tracks read as once / lost / doubled / found by neither.

========================  ==============================  ==============  ==========  ================
collector                 test                            efficiency      flagged     boundary tracks
========================  ==============================  ==============  ==========  ================
present                   ``xchg_model_dunlin_arrival``   906/941 96.28%  41 of 144   117: 85/0/1/31
cut, seen-hit ownership   ``xchg_model_dunlin_cut_seen``  910/941 96.71%  0 of 144    186: 126/2/1/57
========================  ==============================  ==============  ==========  ================

With the cut rule 23 sector events cut 26 bands and keep 38 band words behind the cuts. No event
is flagged, no boundary track has a hit behind a cut, and the two lost tracks and the doubled one
each have a window decided differently in the two frames. The ring test should give the same
efficiency and flagged share once the block has the cut collector and its line takes the cut rule.

Dense edge latency
~~~~~~~~~~~~~~~~~~

The three ``top_xedge_latency*`` tests ran on the block with the import insertion in the top, one
build at a time, with ``python3 dv/run_tests.py --filter ... -j 2 --build-dir build/xlat`` under
``/usr/bin/time -v``. The peak memory is that of the largest process of the build and run, which
is always a compile step. The seeds are those of ``dv/tests.txt``.

=====================  ======  =====  ==========  =============  =========================  ===========
test                   layers  worst  last close  tracks, ceded  build (verilate, compile)   peak memory
=====================  ======  =====  ==========  =============  =========================  ===========
top_xedge_latency_l4   4       146    129         505, 193       225 s (32 s, 193 s)         0.38 GB
top_xedge_latency      6       132    121         552, 145       410 s (120 s, 290 s)        1.03 GB
top_xedge_latency_l8   8       126    117         627, 77        564 s (128 s, 436 s)        1.34 GB
=====================  ======  =====  ==========  =============  =========================  ===========

The worst latency is in cycles from the last front-end word of the three sectors, against 192. The
last close column gives the largest latency from the last link or lane close, which the late flag
uses. Tracks and ceded tracks are summed over the 12 events. No build came near the 6 GB limit,
against 5.4 GB for the process of ``dv/tb/l8s128e32``.

The worst case at every layer count is an event with the neighbours' T at the block's own last
input or one neighbour 7 cycles later. The marker of the last import then arrives ``D_FWD + 1``
cycles after T (18, 13 and 10 cycles), and the block takes 128, 119 and 116 cycles from there. The
margin to 192 cycles is 46 at four layers, 60 at six and 66 at eight. The sums of the latency
budget in the microarchitecture (section "Segment exchange"), 192, 189 and 190 cycles, lie 46, 57
and 64 cycles above the measured figures.

``top_xedge_latency_l4`` first failed. The merger packets of events 212 and 230, which keep 76
tracks (79 beats), were never sent although the merger took a beat in every cycle, and the next
header counted them as dropped. The merger queue then held ``LINKS * SEGS_PER_LINK / 4 + 4`` beats
(68 at this build), the depth of the released block, below the largest packet with imports. With
the queue sized from the live bound with imports (92 beats at this build, 217 at the default) the
test passes with the same worst latency of 146 cycles (event 200).

In the second simulator (the runner's ``--sim-command`` with the command of ``make sim-alt``) the
six- and eight-layer tests passed with a worst latency of 133 and 124 cycles, and the four-layer
test failed on the same two events with a worst latency of 146 cycles. Its stimulus differs a
little, because the random streams of the drivers follow another order there. The runs took 15,
72 and 117 seconds with a peak of 0.70, 1.85 and 2.04 GB.

Sector replay
~~~~~~~~~~~~~

The four replay tests were run at the default build with ``python3 dv/run_tests.py --filter
'^top_xsector' -j 2 --build-dir build/xdefault``. The build took 31 minutes on the shared machine
(verilating 816 s, compiling 1,045 s). All four pass. Every lane beat, contribution word, merger
record, DAQ packet and counter of the blocks matched the models, every record of a block had an
equal record in the model, and every beat that the case lists for an output was sent.

========================  ======  =================  =================  ============================================
test                      time    efficiency off     efficiency on      exactly once
========================  ======  =================  =================  ============================================
top_xsector_ring          22 s                       48 of 51 (94.1%)   12 counted, 10 once, 2 found by neither, 29
                                                                        in flagged events
top_xsector_window        62 s                       298 of 341         266 counted, 208 once, 3 lost, 1 doubled, 54
                                                     (87.4%)            found by neither, 20 in flagged events
top_xsector_noise200      39 s                       529 of 568         none counted, 102 in flagged events
                                                     (93.1%)
top_xsector_noise200_off  100 s   521 of 568         529 of 568         as above
                                  (91.7%)            (93.1%)
========================  ======  =================  =================  ============================================

We note the following:

* The figures of the window and noise cases are those of the model tests in section "Tracking
  with imports". The ring case reports 48 tracks where ``xchg_model_ring_tracking`` reports 47.
  The only input that differs is the fourth event of sector 0, which the block processes here.
  We have not traced which track it adds.
* The four lost and doubled tracks of ``exchange_ring_window`` each have a window decision between
  segments of the two sectors that the frames take differently, as in the model test, so the test
  passes.
* Every efficiency is below the 95% target. The tests report this and pass, because the blocks
  agree with the model.
* The ownership cover points were hit by all three cases with the exchange on: 39 ceded survivors
  with 5 ties kept and 4 ceded in ``exchange_ring``, 277 with 44 and 41 in ``exchange_ring_window``
  and 164 with 14 and 13 in ``exchange_ring_noise200``. These counts come from the test's own
  tally, as the coverage database was not built.

The existing exchange tests now take the model of tracking with imports. ``top_xchg_registers``,
the three ``top_xsend_*`` tests, the seven ``top_xrecv_*`` tests, ``top_xboth_traffic`` and
``top_xreset_traffic`` were run on the same build with their seeds from ``dv/tests.txt``, two at
a time. All pass, with the ceded-track counter checked. No event of theirs tracks an import,
because their imports are placed on pad row 15, which joins no z-channel. The other builds, coverage and the rest of the suite
were not run for this change. ``top_l4_smoke`` and ``top_l4_xchg_registers`` pass on the
``l4s16e4`` testbench, which compiles the replay package without the lane tests.

Merger queue with imports
~~~~~~~~~~~~~~~~~~~~~~~~~

``outfmt_largest`` now sends packets of the live bound with the imports, 213 records at the default
build, where it sent 192 before. Its limit comes from the edge capacity table of the interface
specification, not from the package. On the formatter with the old merger queue of 196 beats, all
300 of its packets were dropped with the merger always ready, and the test failed. With the queue
sized from the live bound (217 beats) it passes. The testbench also read the record of a slot above
255 from the wrong slot, because its record model took an 8-bit slot index, and it now takes the
full index.

We ran the formatter, decision and remover unit tests on the change with ``python3
dv/run_tests.py`` and a filter, and they passed 6 of 6, 8 of 8 and 39 of 39. The other builds, the
top-level tests and synthesis were not run for this change.

Collector policies
~~~~~~~~~~~~~~~~~~

The model testbench takes ``+collector=arrival``, ``all``, ``nearest`` or ``cut``, and without it
runs the collector of the specification (``arrival``). With ``all`` every band word is forwarded and
imported, with no capacity. With ``nearest`` each output keeps, per layer, the ``EDGE_SEGS`` words
that lie nearest the boundary, ties broken by half-chamber 0 first and then by arrival, and sends
them after the deadline cycle in that order. The words it leaves out are left out of tracking in
both sectors, and the marker rule is unchanged, so a cut still flags the event. ``cut`` is the
cut-distance collector of the subsection "Cut-distance collector (proposed, not built)" below. It
needs ``+need=<|y| per layer>`` or ``+need=none``, and ``+count_seen`` selects its second ownership
rule. The other policies are not compared with the case, which holds the beats of the present
collector, so only the tracking checks and the figures apply to them.

All figures are from ``python3 dv/run_tests.py -j 2 --filter '^xchg_model'`` on
``exchange_ring_noise200`` (24 events, 72 sector events, 568 truth tracks with pt of at least
3 GeV/c on five or more layers, six layers). All 27 tests pass.

===================================  =================================  ===============  ==============  ===================================
collector                            test                               efficiency       flagged events  boundary tracks of unflagged events
===================================  =================================  ===============  ==============  ===================================
exchange off                         ``xchg_model_ring_noise200``       521 (91.7%)      0 of 72         not analysed
first ``EDGE_SEGS`` by arrival       ``xchg_model_ring_noise200``       529 (93.1%)      68 of 72        none counted, 102 in flagged events
every band word                      ``xchg_model_noise200_all``        543 (95.6%)      0 of 72         102 counted, 93 once, 0 lost,
                                                                                                         0 doubled, 9 found by neither
nearest ``EDGE_SEGS``                ``xchg_model_noise200_nearest``    536 (94.4%)      68 of 72        none counted, 102 in flagged events
cut, flag inside the needed width    ``xchg_model_noise200_cut``        544 (95.8%)      4 of 72         93 counted, 84 once, 0 lost,
                                                                                         (5.6%)          0 doubled, 9 found by neither
cut, seen-hit ownership, no flag     ``xchg_model_noise200_cut_seen``   544 (95.8%)      0 of 72         102 counted, 93 once, 0 lost,
                                                                                                         0 doubled, 9 found by neither
===================================  =================================  ===============  ==============  ===================================

With every band word forwarded the efficiency passes the 95% target, and no boundary track of the
case is lost or doubled. Each of the 25 tracks that it still misses has its best candidate
removed in every sector by a higher-ranked candidate with five or six layers that shares a
segment with it, so the remaining losses come from the duplicate remover at this noise and not
from the exchange. The nearest-first collector recovers 7 of the 14 tracks between the present
collector and the unbounded band, but under the present marker rule it flags as many events.
The cut collector keeps the words behind a cut in the sending sector's tracking and finds one
track more than the unbounded band. Its 24 misses are all of the same kind, every one with its best
candidate removed in every sector.

Band width and occupancy
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gen/tt_band.py`` (``make band-width``) measures how wide a band must be for boundary tracks
and how many words such a band holds. It uses the geometry, the track model and the ring settings
of ``dv/gen/tt_ring.py``:

* The needed width is taken from 20,000 tracks made as the generator makes its crossing tracks,
  with pt from 3 GeV/c on the spectrum of the noise case. A track counts when it has hits in two
  sectors and on at least five layers (all four at four layers). For every hit we take its distance
  from the sector boundary, ``boundary_y - |y|`` in y steps, in its own sector's frame. The width of
  a layer is the largest distance, rounded up to 10 steps. The neighbour's candidates need every
  hit of the track to form the same candidate, so this is the width that keeps every segment of
  such a track in the band.
* The occupancy counts, in 500 ring events with the options of ``exchange_ring_noise200`` (whose
  first 24 events are the case's own), the words within that width of the boundary on every layer
  of the four bands that face a neighbour. A layer and side whose count exceeds ``EDGE_SEGS`` has its
  cut inside the needed width, and the flagged share counts the sector events that such a cut
  flags, with the enables of the case (sector 0 also flags on its enabled lower output).

Run on the 24 events of a case (``python3 dv/gen/tt_band.py --band-layers L --occupancy-events 24``
with the seed name and generator options of the case), the script gives the same flagged counts as
the model's cut collector: 4, 4, 63 and 56 of 72 on ``exchange_ring_noise200``,
``ring_noise200_wren``, ``ring_noise200_l8_robin`` and ``ring_crossing8_lark``. This is an
independent check of the flag rule in the model.

Needed width in y steps from the boundary, per layer:

======  ===========  =========================================  ======================================
layers  EDGE_SEGS    needed width, layer 0 upwards               largest distance seen, layer 0 upwards
======  ===========  =========================================  ======================================
4       12           190, 130, 130, 210                          184, 127, 130, 205
6       7            310, 260, 200, 210, 280, 370                307, 256, 199, 205, 271, 361
8       4            430, 380, 330, 280, 290, 370, 450, 540      421, 375, 330, 270, 283, 365, 441, 539
======  ===========  =========================================  ======================================

The width is largest on the outer layers, because a track that crosses the boundary near one end
of the layer stack puts its farthest hit on the other end. In the case's frames these widths give
the ``+need`` limits of the tests: 2921, 3118, 3254, 3310 at four layers, 2801, 2988, 3184, 3310,
3376, 3423 at six and 2681, 2868, 3054, 3240, 3366, 3423, 3479, 3525 at eight.

Words per layer and side within the needed width, at 200 noise segments per sector:

======  ====  ====  ============================  ====================  ==============================
layers  mean  p95   mean per layer                above ``EDGE_SEGS``   sector events flagged by a cut
======  ====  ====  ============================  ====================  ==============================
4       2.31  5     2.68 2.00 1.97 2.60           0.00%                 0 of 1500 (0.0%)
6       2.54  5     2.90 2.59 2.13 2.18 2.46      0.41%                 93 of 1500 (6.2%)
                    2.94
8       2.67  5     3.17 2.83 2.50 2.20 2.19      12.29%                1340 of 1500 (89.3%)
                    2.52 2.82 3.10
======  ====  ====  ============================  ====================  ==============================

The 95th percentile per layer is 4 to 6 words at every layer count. For comparison, the full
800-step band holds 8.01, 5.81 and 4.71 words on average (95th percentile 13, 10 and 8) and flags
46.0%, 96.3% and 99.9% of the sector events at four, six and eight layers. A band widened by the
window ``DY[i]`` for candidates that share a segment with the track flags 0.0%, 18.1% and 97.9%.

Cut rule on the noise cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured the cut collector with two rules on five cases. The first rule flags an event when a
cut lies inside the needed width and keeps the ownership rule of the specification. It meets both
targets at four layers, passes the efficiency target at six but flags 5.6% of the sector events of
both six-layer seeds (6.2% over 500 events), and flags nearly every event at eight layers. The
reason is the occupancy above. At six layers 0.41% of the layer sides hold more than seven words
within the needed width, and the flag of a sector event depends on 12 to 24 layer sides, its own
outputs and the neighbours' bands that face it.
At eight layers ``EDGE_SEGS`` is 4 while the needed width is up to 540 steps, and the 95th
percentile of its occupancy is 5 to 6.

The second rule drops the flag and changes ownership instead, so that a track that has a hit behind
a cut is still reported once (subsection below). It flags no event on any case. No boundary track
is doubled, and the only lost ones have a window test that the two frames decide differently,
which is the limit the specification already states. The crossing case tests it hardest, with
eight tracks across each boundary. There, 32 boundary tracks have a hit behind a cut. With the
rule of the specification and no flag (``xchg_model_lark_cut_unflagged``) one of them (pt
2.65 GeV/c) is reported by both sectors, and with the second rule none is.

Every figure is from ``python3 dv/run_tests.py -j 2 --filter '^xchg_model'``. Efficiency counts
tracks with pt of at least 3 GeV/c on five or more layers (all four at four layers, where a found
track must hold three of its hits as in the ring test). The boundary tracks are counted in unflagged
events with every hit in the bands as cut. "Across a cut" counts the boundary tracks of the second
rule that have every hit in the uncut bands and one behind a cut. Counted tracks read as once / lost
/ doubled / found by neither.

====================  ==============  ==============  ==========  =========================  ===================
case, layers          collector       efficiency      flagged     boundary tracks            across a cut
====================  ==============  ==============  ==========  =========================  ===================
noise200, 6           off             521/568 91.7%
                      arrival         529/568 93.1%   68 of 72    none counted
                      all             543/568 95.6%   0 of 72     102: 93/0/0/9
                      cut, flag       544/568 95.8%   4 of 72     93: 84/0/0/9
                      cut, seen       544/568 95.8%   0 of 72     102: 93/0/0/9              none
wren, 6               off             500/546 91.6%
                      arrival         522/546 95.6%   72 of 72    none counted
                      all             530/546 97.1%   0 of 72     105: 96/2/0/7
                      cut, flag       530/546 97.1%   4 of 72     96: 88/1/0/7
                      cut, seen       530/546 97.1%   0 of 72     104: 95/2/0/7              1: 1/0/0/0
finch, 4              off             360/441 81.6%
                      arrival         410/441 93.0%   37 of 72    26: 20/0/0/6
                      all             417/441 94.6%   0 of 72     94: 70/0/0/24
                      cut, flag       419/441 95.0%   0 of 72     94: 73/0/0/21
                      cut, seen       419/441 95.0%   0 of 72     94: 73/0/0/21              none
robin, 8              off             548/582 94.2%
                      arrival         523/582 89.9%   72 of 72    none counted
                      all             550/582 94.5%   0 of 72     107: 98/1/0/8
                      cut, flag       550/582 94.5%   63 of 72    4: 4/0/0/0
                      cut, seen       550/582 94.5%   0 of 72     90: 83/1/0/6               17: 15/0/0/2
lark, 6               off             577/765 75.4%
                      arrival         571/765 74.6%   72 of 72    none counted
                      all             651/765 85.1%   0 of 72     365: 250/3/0/112
                      cut, flag       649/765 84.8%   56 of 72    43: 36/0/0/7
                      cut, unflagged  649/765 84.8%   0 of 72     333: 226/2/0/105           32: 21/0/1/10
                      cut, seen       649/765 84.8%   0 of 72     333: 226/2/0/105           32: 22/0/0/10
====================  ==============  ==============  ==========  =========================  ===================

Every lost track in the table has a window that the two frames decide differently, and none is
unexplained. Both cut rules track the same segments, so their efficiency is the same. Notes on
the other figures:

* At eight layers no collector reaches 95%. Every band word gives 94.5%, only 0.3 points above the
  exchange off, and 30 of the 32 misses of the second rule have their best candidate removed by the
  duplicate remover in every sector. The loss at eight layers lies in the remover and not in the
  exchange, as it does for the 24 misses at six layers.
* At four layers the cut collector reaches 95.0% with no margin (419 of 441, where 418 would fail),
  and 10 of its 22 misses leave no candidate that holds any of their hits.
* The crossing case is a stress case with 16 crossing tracks from 2 GeV/c per event and far below
  the target with every collector. About a third of its counted boundary tracks are found by
  neither sector, with every collector.

The redesign aims at 95% efficiency and at most 5% of sector events flagged. With the first rule
the flagged target is not met at six layers and fails by far at eight. The second rule meets the
flagged target on every case, and the efficiency target on the noise cases at four and six layers
but not at eight, where the remover loses the tracks. We recommend the second rule for the
redesign.

What is now done and what is still not:

* Done: the needed band width and its occupancy at 4, 6 and 8 layers, the cut collector with both
  rules in the model, the four new cases (a second six-layer seed, four and eight layers, and the
  crossing case) and the measurements above.
* Not done: neither rule is in the RTL, and no top-level, replay or ring test runs it. The
  latency argument of the next subsection is not measured. The eight-layer efficiency is below
  target because of the duplicate remover, which this study did not change. The needed width is
  the largest distance of 20,000 tracks, not a bound, so a rarer track can lie beyond it. The
  exactly-once check counts only the tracks of the generator, so a candidate of noise that spans a
  cut is not checked.

Cut-distance collector (proposed, not built)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the collector that the model runs with ``+collector=cut``. The RTL does not do this yet, and
the interface specification still describes the present collector. The rule is defined in
``send`` of ``dv/model/tt_xchg_model_pkg.sv`` and the ownership in ``keeps`` of the same package.

Collecting. Each output keeps, per layer, a buffer of up to ``EDGE_SEGS + 1`` band words ordered by
distance from the boundary, nearest first. The last place only tells where the cut lies. Larger ``|y|`` is nearer, and ties go to half-chamber 0
and then to the earlier word. Both links of the layer can insert a word in the same cycle. The
sending conditions of the specification stay, except the one on ``EDGE_SEGS`` (processed event,
enabled output, word used for tracking, at its port before the deadline). The buffer is sent once
both links of the layer have closed the event or at the deadline, and the marker follows when every
enabled link has closed or at the deadline, as now. The model checks the content and order of the
beats only, and gives every beat of the event the bound of its marker.

The cut. When the layer has more than ``EDGE_SEGS`` such words, the cut lies at the
``(EDGE_SEGS + 1)``-th nearest, and every word at its ``|y|`` or farther from the boundary stays
behind, so that fewer than ``EDGE_SEGS`` words are sent when words tie at the cut. For the event,
the band of that layer and side is cut there in both sectors:

* The sender keeps every word behind the cut in its own tracking and readout, as a local word that
  is not forwarded (rank group three, by stream key). It is no longer an edge word left out, so
  ``EDGE_SEGS`` alone never takes a word out of tracking.
* The receiver imports what came, as now.
* A reference in the band as cut has the same sending sector and forwarding number in both blocks,
  so the rank of the specification orders every pair of such candidates alike. A candidate whose
  reference lies behind the cut exists in the sender only.

Marker. Count, flags and ``cfg_id`` keep their places. The ten zero bits ``[26:21]`` and
``[11:8]`` carry the cut as ``|y| >> 2`` of the nearest word behind it (bits 9:4 and 3:0), 1 at
least, and 0 when nothing was cut. With the first rule ``truncated`` means a cut inside the needed
width, and with the second rule it is never set for a cut.

First rule, flag inside the needed width. A new banked register per layer, laid out like ``EDGE``,
gives the ``|y|`` from which on a band word is needed. The needed widths of section "Band width and
occupancy" give its value. A cut whose ``|y|`` is at least this value sets ``truncated`` in the marker and
output status bit +5, so both sectors flag the event. A cut nearer the band limit flags nothing.
The exactly-once conditions then read "in the bands as cut" for "in the bands". Side status bit +5
and counter 12 count cuts inside the needed width instead of truncated words.

Second rule, seen-hit ownership and no flag. No cut flags the event. The ownership rule counts a
local hit behind a cut toward the side of the survivor's imports as neither local nor imported,
because the neighbour does not see it and forms the same candidate without it. Both blocks then
compare the same two counts, and the tie rule decides as before. If the hits the neighbour sees (the
other local hits and the imports) are fewer than four, the neighbour cannot form the candidate, and
the hit counts as local again, so the track stays with the sender. For a track with ``a`` hits in
the sender, ``c`` of them behind the cut, and ``b`` in the receiver, the sender compares
``a - c`` with ``b`` and the receiver ``b`` with ``a - c``. Under the present rule the sender
compares ``a`` with ``b``, and with ``a = b = 3`` and ``c = 1`` both sectors keep the track. This
needs, at the ownership stage, the cut ``|y|`` of every layer and side from the collector (``2 *
LAYERS`` values of 13 bits) and one comparison per local hit. The receiver needs nothing new, and
the marker field only informs the readout. The exactly-once conditions gain one term: on the layer
of a hit behind the cut, the receiver's window must not select another word in its place. Nothing
in the cases above broke it, but no test aims at it.

Forwarding bound and latency. Data beats no longer leave within ``D_FWD`` of their own word,
because a word can only be sent once its layer is complete. Their bound becomes ``D_FWD = 5 +
EDGE_SEGS`` after the earlier of the deadline cycle and the close of the layer's last link, and the
marker keeps its bound after the close of the last enabled link. If the buffer sends its first beat
at most four cycles after the close, the ``EDGE_SEGS`` data beats and the marker of the layer that
closes last leave one per cycle within ``D_FWD``. The budget of the specification already counts the
forwarding bound from the last link close, an insertion tail of ``EDGE_SEGS`` cycles and a lane FIFO
of ``2 * EDGE_SEGS + 2`` beats, so the terms and the figures of the table in section "Edge capacity"
(189 cycles at six layers) stay as they are, and ``EDGE_SEGS`` keeps its values. This is an
argument, not a measurement. The dense-edge latency tests and the lane checks of the top-level
testbench must be rerun on the new collector at 4 to 8 layers, with the bound of each data beat
changed as above. The buffer adds per layer and side ``EDGE_SEGS + 1`` entries of a 32-bit word and
its half, about 3.2 kbit of registers at six layers, and a comparator per entry for each of the two
inserts in a cycle.

Record read path
~~~~~~~~~~~~~~~~

The decision now returns a record two cycles after its address, and the formatter sends the address
in the cycle of the emit (microarchitecture, section "Clock budget"). The decision testbench sends
the addresses of the live slots back to back, one per cycle as the formatter does, and checks each
record two cycles later, where it read one record at a time before. The record model of the
formatter testbench answers two cycles after the address. The register file decodes the APB address
in the setup phase, and its testbench gained only the check after a cancelled scheduled commit
described below.

We ran these tests on the change, each with ``python3 dv/run_tests.py -j 2 --filter REGEX``:

========================================================  ========  ==========================================
tests                                                     result    note
========================================================  ========  ==========================================
``decision_*``, ``outfmt_*``, ``cfg_*``                   22 of 22
the 60 tests of ``dv/tb`` (default build)                 59 of 60  ``top_reconfig_commit_at`` failed as listed
                                                                    in ``dv/known_failures.txt``, and
                                                                    ``top_dr8_daq_rate`` gave ``daq_min_rate=1.00``
``top_xedge_latency``                                     passed    worst latency 132 cycles, as before
``top_xedge_latency_l4``                                  passed    worst latency 146 cycles, as before
``top_xedge_latency_l8``                                  passed    worst latency 126 cycles, as before
========================================================  ========  ==========================================

The formal job ``cfg_lock`` passed (``python3 formal/run.py --filter cfg``). The top-level tests
of the other builds, the ring, coverage and the second simulator were not run for this change.

Each copy carries an assertion that it follows its original, and two probes on a scratch copy of
the tree showed that they fire. A decision whose address copy of port 3 reads slot 6 for slot 5
failed ``decision_mixed`` and ``decision_dense`` at the copy assertion, and a formatter that sends
the address one cycle after the emit, as before the change, failed ``outfmt_flow`` and
``outfmt_dense`` at the address assertion.

Mutant m14 set the default of the single-word banked read to all ones, and that line left the read
mux with the decode. ``draw.py --add --seed decode --files tt_cfg.sv`` replaced it by m57, which
sets ``scheduled_any_q`` when a ``COMMIT`` write cancels a scheduled commit. m57 first survived
every ``cfg_*`` test, because the testbench checked only the pending and overdue bits after the
cancel. It now checks that none of the three flags is left, and ``cfg_schedule`` kills m57. The rows
of the changed lines that moved (m09, m27, m50) were run again with ``dv/mutants/run.py --ids``,
and m09 was proved again while m27 and m50 were killed.

Scheduled commit held in the reconfiguration run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_reconfig_commit_at`` missed its own target of a scheduled commit held by the lock, because
its random numbers never came up while an old bank was still in flight. It now reaches that case
with its held rewrites (section "Directed patterns"), on the same seed and plusargs. A first
version paused an enabled link, and the holder then kept the front end busy, so the pretriggers
waited instead of the swap and no round reached the case. The held link is now disabled.

We ran ``python3 dv/run_tests.py -j 2`` with the filter ``'^top_reconfig_'`` on the tree before
the change and ``'^top_(reconfig_|commit_at_)'`` after it. The three other reconfiguration tests
printed the same lines, summaries included, in both runs, which shows that their stimulus is
unchanged.

==========================  ======  ======  =======================================================
test                        before  after   notes
==========================  ======  ======  =======================================================
top_reconfig_commit_at      fail    pass    23 ``COMMIT_AT`` writes, 5 late writes, 8 late commits,
                                            84 events with ``xchg_error``. Of 4 held rewrites 3
                                            completed and all 3 were held by the lock. The fourth
                                            was cut off by the end of the traffic
top_reconfig_quick          pass    pass    same output
top_reconfig_pinned         pass    pass    same output
top_reconfig_acceptance     pass    pass    same output
top_commit_at_*             not     pass    all seven
                            run
==========================  ======  ======  =======================================================

Run by hand with the seeds ``juniper`` and ``sassafras``, the test passed with 4 of 4 and 5 of 5
held rewrites held by the lock. In every held round the swap waited for the holder, and every event
between the ready pretrigger and the swap matched the model in its bank and ``xchg_error``, so the
design agreed with the specification on this case. The test has left ``dv/known_failures.txt``.
