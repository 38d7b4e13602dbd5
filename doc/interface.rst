Timmins-TTP interface specification
===================================

Timmins-TTP is the Level-1 track trigger processor of one sector stack of a drift-chamber tracker.
It takes track segments from two links per layer, rebuilds tracks, reconstructs their transverse
momentum and sends one trigger contribution word per event. It also buffers the raw segments and
tracks of several events for the DAQ. Everything seen at the ports and registers is specified here.
The algorithm follows the thesis "A Track Reconstructing Low-latency Trigger Processor for
High-energy Physics", chapters 5 to 8. Its sections are cited below by number and title.

Build parameters
----------------

The top level ``tt_top`` has three integer parameters. All other sizes follow from them.

=================  =======  =========  =====================================
parameter          default  range      meaning
=================  =======  =========  =====================================
``LAYERS``         6        4 to 8     detector layers, two links each
``SEGS_PER_LINK``  64       16 to 128  segment capacity per link and event
``EVENTS``         16       4 to 32    buffer slots of the multievent buffer
=================  =======  =========  =====================================

The derived sizes are listed below. Link ``2i`` is half-chamber 0 of layer ``i`` and link ``2i+1`` is
half-chamber 1. A track needs at least four layers.

=============================  ==============================================
size                           value
=============================  ==============================================
links                          ``LINKS = 2 * LAYERS``
z-channels                     3
reference lanes per channel    ``LAYERS - 3``
event queue depth              ``2 * EVENTS``
candidate slots                ``LINKS * SEGS_PER_LINK / 4 + 21 * (LAYERS - 3)``
=============================  ==============================================

Ports
-----

All ports are synchronous to ``clk_i`` (384 MHz). Inputs are sampled on the rising edge.

======================  ===  ================  ============================================================
port                    dir  width             description
======================  ===  ================  ============================================================
``clk_i``               in   1                 core clock
``rst_ni``              in   1                 asynchronous reset, active low
``link_valid_i``        in   LINKS             word present on the link
``link_data_i``         in   LINKS x 32        segment word or end-of-event marker
``link_parity_i``       in   LINKS             odd parity over the 32 data bits
``pretrigger_i``        in   1                 pretrigger strobe
``pretrigger_evnum_i``  in   24                event number of the pretrigger
``l1a_i``, ``l1r_i``    in   1                 L1 accept and L1 reject strobes
``l1_evnum_i``          in   24                event number of the L1 strobe
``l2a_i``, ``l2r_i``    in   1                 L2 accept and L2 reject strobes
``l2_evnum_i``          in   24                event number of the L2 strobe
``busy_o``              out  1                 the block asks for no new pretrigger
``contrib_valid_o``     out  1                 contribution word present (one cycle per event)
``contrib_data_o``      out  64                contribution word
``merger_t*``           mix  64 data           AXI4-Stream to the sector merger (TVALID, TREADY, TDATA, TLAST)
``daq_t*``              mix  64 data           AXI4-Stream DAQ readout (TVALID, TREADY, TDATA, TLAST)
``psel_i`` etc.         mix  16 addr, 32 data  APB4 slave (PSEL, PENABLE, PWRITE, PADDR, PWDATA, PSTRB, PPROT, PRDATA, PREADY, PSLVERR)
======================  ===  ================  ============================================================

The links have no backpressure and the contribution port has no handshake. Both AXI4-Stream ports
follow the AXI4-Stream rules (TVALID never waits for TREADY, TDATA and TLAST stay stable while TVALID is
high and TREADY low). ``PSTRB`` and ``PPROT`` are ignored, and every write is a full word.

Reset
-----

``rst_ni`` resets the whole block, which has a single clock domain. Assertion is asynchronous. The
release is synchronized, so the block leaves reset on the second rising edge of ``clk_i`` after
``rst_ni`` rises. While in reset:

* ``busy_o`` is high, and ``contrib_valid_o``, ``merger_tvalid_o`` and ``daq_tvalid_o`` are low.
* Link words, markers and strobes are ignored and not counted.
* ``pready_o`` is low, so an APB transfer started during reset waits and completes after reset.

Every register, table and counter takes its reset value. The first cycle after reset is an ordinary
cycle, and a pretrigger, a link word or an APB access in that cycle is accepted. A reset in the
middle of traffic discards every event in flight without a contribution word or readout.

Segment word and marker
-----------------------

=====  ======  ==========================================
bits   field   meaning
=====  ======  ==========================================
31:24  pid     front-end PID value, unsigned
23:20  padrow  pad row (0 to 15)
19:13  defl    deflection, two's complement, 140 um steps
12:0   y       position, two's complement, 160 um steps
=====  ======  ==========================================

A word whose y field is ``0x1000`` (-4096) is the end-of-event marker. Its bits 31:16 hold the number
of words the link sent for the event (bits 31:24 must be zero for counts up to 255). The parity bit
makes the number of ones in ``{parity, data}`` odd.

Events
------

Each pretrigger opens an event and gives it an entry in the event queue, in pretrigger order. Event
numbers are taken as given. At the pretrigger the event samples the active configuration bank (and
with it the configuration ID), gets a buffer slot if one is free, and is marked processed when the
front end is free (the previous processed event's track finding has ended) and one of the two
back-end banks is free. An event that is not processed gets a contribution word with the not-processed
flag and no tracks, and its words are buffered if it has a slot.

Every word and marker on a link belongs to the oldest event that the link has not closed. A link
closes an event at the marker, when its inactivity timer expires (``TIMEOUT`` cycles without a word
of this event, counted from when the event became the link's oldest open event or from its last
word), or when its event limit expires (``EVENT_LIMIT`` cycles from when the event became the link's
oldest open event, whatever arrives). Both timers are disabled when set to zero. A marker in the
expiry cycle of either timer closes the event without the timeout flag. A word in the expiry cycle
of the inactivity timer belongs to the event and restarts the timer, and a word in the expiry cycle
of the event limit still belongs to the event. Words arriving while a link has no open event are
dropped and counted. The input of an event is closed when every link enabled in the event's
configuration has closed it. A link disabled in the event's configuration still closes the event at
its marker or timers, so that later words are attributed correctly, but its words are dropped
(counted as words, neither buffered nor used) and its close is not awaited.

Per link and event, the accepted words are numbered from zero in arrival order (the segment index).
A word with a parity error is buffered but not used for tracking. A marker with a parity error still
closes the event and is counted by the parity counter, but it sets no parity flag of the event.
Words past ``SEGS_PER_LINK`` are dropped from tracking and from the buffer and flag a capacity
error, and a parity error among them still flags a parity error. A marker whose count differs from
the number of words the link received for the event (accepted or not, parity errors included) flags
a framing error.

busy
~~~~

``busy_o`` is asserted during reset, while the front end is busy with a processed event (from its
pretrigger until its track finding has ended), while no back-end bank is free, while fewer buffer slots
are free than ``SLOT_THRESH`` and while fewer event queue entries are free than ``QUEUE_THRESH``.
``busy_o`` reflects a pretrigger from the next cycle on. A pretrigger that arrives while busy is
still taken (not processed, or processed if the front end and a bank happen to be free). A
pretrigger with a full event queue is dropped and counted in ``CNT_QUEUE_FULL``.

Queue entries are freed in event order. An entry is freed once every link has closed the event, its
contribution word and exchange markers have left, its L2 accept, a reject or a loss has come, and
its readout or free request, if it has one, has been passed to the buffer. The DAQ sink may stall
for any time. Readout requests beyond the few that the buffer holds wait in the event queue in
event order, so a long stall fills the queue and raises ``busy_o`` through ``QUEUE_THRESH``, and
pretriggers are dropped once it is full. The contribution words of the queued events still leave.

Trigger strobes
~~~~~~~~~~~~~~~

L1 and L2 strobes are matched to the event queue by event number. An event waits for L1 from its
pretrigger, and for L2 after an L1 accept. A strobe whose number matches the oldest event waiting at
its level applies to that event. A strobe whose number matches a later event waiting at that level
applies to it, and every older event waiting at that level is rejected as lost and counted in
``CNT_LOST_L1`` or ``CNT_LOST_L2``. A strobe whose number matches no event waiting at its level, or
with accept and reject both high, is counted in ``CNT_STRAY_L1`` or ``CNT_STRAY_L2`` and ignored. A
strobe may arrive before the event's contribution word or before its input has closed.

L1 and L2 rejects free the event's buffer slot once all of its writes are done, whatever the state
of the DAQ readout. An L2 accept requests the event's readout. Readouts leave in event order. The
slot of a read-out event is freed when its trailer beat enters the two-beat DAQ output register. A
pretrigger finds it free at the earliest in the cycle after the third-last beat of the packet is
taken, and at the latest in the cycle before the TLAST beat is taken.

Contribution word
~~~~~~~~~~~~~~~~~

Exactly one contribution word leaves per event, in event order, as a one-cycle pulse of
``contrib_valid_o``.

=====  =============  ============================================================
bits   field          meaning
=====  =============  ============================================================
23:0   evnum          event number
31:24  cfg_id         configuration ID of the event
39:32  raw            condition bits before prescaling
47:40  prescaled      condition bits after prescaling
48     trigger        OR of the prescaled bits
49     late           the word left more than ``BUDGET`` cycles after the last input
50     link_error     parity, framing or capacity error on an enabled link
51     timeout        an enabled link closed the event by a timer
52     overflow       the event got no buffer slot
53     not_processed  the event was not processed (no tracks, condition bits zero)
54     xchg_error     exchange error (section "Event outputs")
55     reserved       zero
63:56  tracks         surviving tracks, saturating at 255
=====  =============  ============================================================

The latency of an event is the number of cycles from the last word or marker of the event on an
enabled link (the cycle in which it was present at the port) to the cycle in which ``contrib_valid_o``
is high. For an event closed by a timer, the expiry cycle counts as its last input, and for an event
with no link enabled the pretrigger cycle does. The late flag is set when the latency exceeds
``BUDGET``. Not-processed events carry no tracks, and their condition bits and prescaler counters
are untouched.

With up to 32 segments per link, the contribution word leaves within 192 cycles of the later of the
event's last input and the previous contribution word. Words leave in event order, so an event
decided behind one that closed late can leave later than ``BUDGET`` after its own last input, and
its late flag is then set.

Configuration
-------------

Every per-event setting exists twice, in the active bank and in the shadow bank. Software writes and
reads the shadow bank. Writing ``COMMIT`` requests a swap. The swap happens in the first cycle after
the commit write in which the shadow is unlocked, without waiting for a pretrigger. An event takes
the bank that is active in the cycle after its pretrigger. So an event pretriggered in the access
cycle of the commit write or earlier keeps the old bank, and when the shadow is unlocked every event
pretriggered after that cycle uses the new one. When the shadow is locked, the swap follows the
unlock, and the first banked write that completes after the commit is later than the swap.

A bank is locked while any event tagged with it is in flight, from its pretrigger until every link,
enabled or not, has closed the event and its contribution word has left. The lock of an event ends
at most 12 cycles after the later of the two. Banks are released in event order. After a swap the
old active bank, now the shadow, stays locked until its events have drained. Then the new active
bank is copied into it in one cycle, so the shadow again equals the committed configuration and
software edits accumulate. An APB write to a banked register or table waits with ``PREADY`` low
while the shadow is locked, while the copy is pending or while a commit is pending. The wait is
bounded by the longest event in flight. Reads are never held by the lock. A commit in the same cycle
as an end-of-event marker has no special effect, because the marker's event already holds its bank.

Arithmetic
----------

All shifts are arithmetic (floor). ``sat16(x)`` clamps to -32768..32767, ``sat12`` to -2048..2047.

Projection (sections 7.2.1 "Projecting the Y Coordinate" and 7.2.2 "Computing the Deflection
Angle" of the thesis), per segment of layer ``i``::

    yproj = y + ((YPROJ_C[i] * defl + 32) >>> 6)              14-bit signed, cannot overflow
    alpha = sat12(defl + ((ALPHA_C[i] * y + 2048) >>> 12))   12-bit signed

``YPROJ_C`` and ``ALPHA_C`` are 12-bit signed per layer.

Z-channels (section 7.3 "Matching by Selecting: The Z-Channels"). The table ``ZSEL[i][padrow][c]``
holds a member bit and a 3-bit subchannel. A segment of layer ``i`` joins the stream of channel
``c`` with that subchannel when the member bit is set, so it can join up to three channels. Within a
stream the order is by the key ``{subchannel, yproj, half-chamber, segment index}`` (yproj compared
as signed), which is total.

Track finding (section 7.4 "Finding Tracks in Streams of Track Segments"). The reference layer of
lane ``l`` is the ``l``-th layer in the order of increasing distance from the middle layer, lower
layer first on a tie (6 layers: 2, 3, 1; 4 layers: 1; 5 layers: 2, 1; 7 layers: 3, 2, 4, 1; 8
layers: 3, 4, 2, 5, 1). For channel ``c``, lane ``l`` with reference layer ``r`` and every entry
``R`` of the stream of layer ``r``, with ``DY`` and ``DA`` unsigned:

* For every other layer ``i``, the window holds the entries ``E`` of layer ``i`` with the same
  subchannel and ``|E.yproj - R.yproj| <= DY[i]``, in stream order.
* The hit on layer ``i`` is the first of the first two window entries with
  ``|E.alpha - R.alpha| <= DA[i]``, if any.
* ``R`` yields a candidate when ``R`` and its hits cover at least four layers.

Every lane reports all of its candidates. A candidate holds its channel, lane, layer mask, one segment
id (half-chamber, index) per layer and R's subchannel and yproj. This set does not depend on timing.

Duplicate removal. Two candidates of an event share when some layer holds the same segment id in
both. Rank order is more layers, then lower channel, then lower lane, then lower reference key
``{subchannel, yproj, half-chamber, index}`` of ``R``. A candidate survives when no higher-ranked
candidate of its event shares a segment with it, whether that candidate survives or not.

Fit (sections 7.2.3 "Precomputing Reconstruction Parameters", 8.1 "Fitting a Straight Line to the
Track Segments" and 8.2.1 "Optimizing the Computation for Online Processing"). For a survivor with
layer mask ``m`` and hits ``(y_i, padrow_i, pid_i)``::

    yp_i  = y_i + TILT[i][padrow_i]                      14-bit signed, wrapping
    a     = sat16((sum_i A[m][i] * yp_i) >>> 11)         sum over the hit layers
    b     = sat16((sum_i B[m][i] * yp_i) >>> 10)
    b2    = min((b * b) >>> 15, 32767)
    t1    = sat16((a * (b2 - 32768)) >>> 15)
    aa    = (a * a) >>> 16
    ab    = sat16((aa * b) >>> 15)
    t2    = sat16((ab * C2[m]) >>> 12)
    s     = sat16(t1 + t2)
    p     = sat16(s - ((s * (b2 >>> 1)) >>> 15))
    qpt   = sat16((p * K[m]) >>> 14)
    pid   = sum_i pid_i                                  11-bit unsigned

``A``, ``B``, ``C2``, ``K`` and ``TILT`` are 16-bit signed table entries. ``qpt`` is q/pt in units of
1/4096 c/GeV. The tables are loaded so that ``a`` is the intercept in 160 um units, ``b`` the slope in
units of 2^-15, ``K = -1/(0.3 B x_A x_B / 2)`` and ``C2 = (x_A + x_B)/(x_A x_B)`` scaled to these units,
with ``x_A`` and ``x_B`` from equation 8.14 of section 8.2 "Computation of the Track Radius". A
positive charge bends towards negative y as x grows, which gives a positive ``a``. ``K`` is loaded
negative so that a positive charge gives a positive ``qpt``.

Trigger conditions. A survivor passes condition ``k`` when ``|qpt| <= QPT_LIMIT[k]``, ``pid >=
PID_THR[k] * hits`` and its charge matches ``CHARGE[k]`` (0 or 3 any, 1 ``qpt > 0``, 2 ``qpt < 0``).
With ``n`` passing survivors, and ``n+`` and ``n-`` of them with ``qpt > 0`` and ``qpt < 0``, the
raw bit is ``ENABLE[k] and n >= MIN_COUNT[k]``, or in pair mode ``ENABLE[k] and min(n+, n-) >=
MIN_COUNT[k]`` (the charge selection is ignored in pair mode). Each condition has a prescale
counter, reset to zero. For an event whose raw bit is set, the prescaled bit is ``counter == 0`` and
the counter becomes ``counter + 1``, or zero when ``counter + 1`` is ``PRESCALE[k]`` or more. So
prescale values 0 and 1 pass every event, and a ``PRESCALE[k]`` lowered below the counter restarts
it.

Merger stream
-------------

The formatter sends every event, in event order, as one packet: a header, the surviving track
records in any order, the contribution word, and a summary beat with TLAST. When the output FIFO cannot
take the whole packet, the packet is dropped, counted in ``CNT_MERGER_DROP``, and the next header
carries the number of packets dropped since the previous header was sent. Merger backpressure never
stalls the trigger path.

Header beat:

=====  =======  ==============================================
bits   field    meaning
=====  =======  ==============================================
63:62  kind     ``2'b10``
61:54  dropped  packets dropped, saturating at 255
53:44  tracks   track count
43:32  zero
31:24  cfg_id   configuration ID
23:0   evnum    event number
=====  =======  ==============================================

Track record beat:

=====  =========  =====================================
bits   field      meaning
=====  =========  =====================================
63:62  kind       ``2'b01``
61:46  qpt        q/pt, 16-bit signed
45:35  pid        PID sum
34:27  mask       layer mask
26:25  channel    z-channel
24:22  lane       reference lane
21     ref_half   half-chamber of the reference segment
20:14  ref_index  index of the reference segment
13:0   ref_yproj  projected y of the reference segment
=====  =========  =====================================

Summary beat:

=========  ========  ==============================================
bits       field     meaning
=========  ========  ==============================================
63:62      kind      ``2'b11``
61:48      zero
3j+2       timeout   link ``j``, timeout
3j+1       framing   link ``j``, framing or capacity
3j         parity    link ``j``, parity
=========  ========  ==============================================

The link fields start at bit 0 and go upwards, three bits per link.

DAQ readout
-----------

Each L2-accepted event is read out as one packet, in event order. The packet contains:

* A header.
* Per link, in link order, a block header followed by the stored words, two per beat in index order
  (even index in ``[31:0]``, odd index in ``[63:32]``, a missing odd word as zero).
* A track block header followed by one track record per beat, in the order they were written.
* A trailer ``[63:62] = 2'b11`` with the per-link summary in the layout of the merger stream, with
  TLAST.

The stored words are the words accepted on enabled links, parity errors included, up to
``SEGS_PER_LINK``.

Header:

=====  =============  =====================================
bits   field          meaning
=====  =============  =====================================
63:62  kind           ``2'b10``
61     overflow       overflow (not stored)
60     not_processed  not processed
59:50  tracks         track count
49:32  zero
31:24  cfg_id         configuration ID
23:0   evnum          event number
=====  =============  =====================================

Link block header:

=====  ========  =============================================
bits   field     meaning
=====  ========  =============================================
63:62  kind      ``2'b00``
61:58  link      link number
57     timeout   closed by a timer
56     framing   marker count wrong
55     parity    parity error on a word
54     capacity  words dropped past ``SEGS_PER_LINK``
53:8   zero
7:0    words     word count
=====  ========  =============================================

Track block header:

=====  ======  =============================================
bits   field   meaning
=====  ======  =============================================
63:62  kind    ``2'b01``
61:10  zero
9:0    tracks  track count
=====  ======  =============================================

The errors in a link block and in the trailer are the link's close errors, whether or not the link is
enabled in the event's configuration. A disabled link stores no word, so its word count is zero and it
has no capacity error. It still shows the timeout flag when a timer closed the event, the framing flag
when its marker count is wrong and the parity flag when one of its words has bad parity. The merger
summary and the ``link_error`` and ``timeout`` flags of the contribution word count enabled links only.
The packet of an event with a slot leaves only after every link, enabled or not, has closed the
event, so its errors are final. A disabled link with both timers at zero that never sends the marker
therefore holds the readout of the event and of every later event.

An event without a slot is read out as a header with the overflow bit set, a track count of zero and
TLAST. It does not wait for the links to close.

Register map
------------

Registers are 32 bits wide. Unused bits read zero and ignore writes. ``PADDR[1:0]`` are ignored. An
access to an unmapped address completes with ``PSLVERR``. A write to a read-only register is ignored
and completes without ``PSLVERR``. Direct registers take effect at once. Banked registers and tables
are read and written in the shadow bank.

==============  ====================  ====  ===========  ============================================================
address         name                  kind  reset        fields
==============  ====================  ====  ===========  ============================================================
0x0000          ``ID``                RO    0x54545031   block identifier
0x0004          ``BUILD``             RO    build        see below
0x0008          ``STATUS``            RO    0            ``[0]`` active bank, ``[1]`` shadow locked, ``[2]`` commit pending, ``[3]`` busy, ``[15:8]`` active configuration ID
0x000C          ``COMMIT``            WO    0            write 1 to ``[0]`` to request a commit
0x0010          ``THRESH``            RW    0x0000_0101  ``[5:0]`` ``SLOT_THRESH``, ``[14:8]`` ``QUEUE_THRESH``
0x0014          ``FREE``              RO    build        ``[5:0]`` free buffer slots, ``[14:8]`` free queue entries
0x0018          ``CNT_CLEAR``         WO    0            write 1 to ``[0]`` to clear every counter
0x001C          ``VERSION``           RO    0x00010100   ``[23:16]`` major, ``[15:8]`` minor, ``[7:0]`` patch
0x0040+4n       event counters        RO    0            see below, 32 bits each, wrapping
0x0100+32j+4n   link counters         RO    0            link ``j``, see below
0x1000          ``CFG_ID``            B     0            ``[7:0]`` configuration ID
0x1004          ``LINK_ENABLE``       B     links        one bit per link, reset to ones for the build's links
0x1008          ``TIMEOUT``           B     256          ``[15:0]`` inactivity timeout in cycles, 0 disables
0x100C          ``EVENT_LIMIT``       B     4096         ``[15:0]`` event limit in cycles, 0 disables
0x1010          ``BUDGET``            B     192          ``[15:0]`` latency budget in cycles
0x1040+4i       ``PROJ[i]``           B     0            ``[11:0]`` ``YPROJ_C[i]``, ``[27:16]`` ``ALPHA_C[i]``
0x1080+4i       ``WINDOW[i]``         B     0            ``[11:0]`` ``DY[i]``, ``[27:16]`` ``DA[i]``
0x1100+16k      ``COND[k]``           B     0            ``[31]`` enable, ``[30]`` pair, ``[29:28]`` charge, ``[15:8]`` ``PID_THR``, ``[7:0]`` ``MIN_COUNT``
0x1104+16k      ``COND_QPT[k]``       B     0            ``[15:0]`` ``QPT_LIMIT``
0x1108+16k      ``COND_PRESCALE[k]``  B     0            ``[15:0]`` ``PRESCALE``
0x1400+64i+4p   ``ZSEL[i][p]``        B     0            channel ``c`` in ``[4c+3:4c]``: ``[4c+3]`` member, ``[4c+2:4c]`` subchannel
0x4000+64i+4p   ``TILT[i][p]``        T     0            ``[15:0]`` signed
0x8000+128m+4j  ``FIT[m][j]``         T     0            ``[15:0]`` signed: ``j`` 0..7 ``A[m][j]``, 8..15 ``B[m][j-8]``, 16 ``K[m]``, 17 ``C2[m]``
==============  ====================  ====  ===========  ============================================================

Kind RO is read-only, WO write-only (reads zero), RW a direct register, B a banked register and T a
banked table entry reached over the internal table bus. Layer ``i``, pad row ``p``, condition ``k``,
link ``j`` and layer mask ``m`` count from zero. Entries for layers, links or masks beyond the build
read zero and ignore writes.

``BUILD`` reads ``[3:0]`` layers, ``[15:8]`` ``SEGS_PER_LINK - 1``, ``[21:16]`` ``EVENTS``.

``VERSION`` holds the release of the register map and the block, 1.1.0 for this release. The major
number changes when a register is moved, removed or given a new meaning, the minor number when
registers or fields are added, and the patch number for fixes that leave the map as it is. Software
must read ``VERSION`` before any other access apart from ``ID``, and must not configure the block
when the major number differs from the one it was written for. A higher minor or patch number is
compatible, so software can leave the registers and fields it does not know at their reset values.

The event counters are placed at ``0x0040 + 4n``. The pretrigger counter counts every pretrigger,
dropped ones included.

===  ==========================================
n    event counter
===  ==========================================
0    pretriggers
1    not processed
2    overflow (no slot)
3    lost L1
4    lost L2
5    stray L1
6    stray L2
7    late
8    triggers
9    merger drops
10   readouts
11   ``CNT_QUEUE_FULL``
===  ==========================================

The link counters are placed at ``0x0100 + 32j + 4n``. The word counter counts every word that is not
a marker, stray and disabled-link words included. The parity counter counts every word or marker
with bad parity. A marker is recognised by its y field even with a parity error.

===  ==========================================
n    link counter
===  ==========================================
0    words received
1    parity errors
2    framing errors
3    stray words and markers (no open event)
4    capacity drops
5    timeouts
===  ==========================================

Access timing
~~~~~~~~~~~~~

Every APB transfer has a setup phase of one cycle (``PSEL`` high, ``PENABLE`` low) and an access
phase of one or more cycles. The wait states of a transfer are the cycles with ``PSEL`` and
``PENABLE`` high and ``PREADY`` low, counted from the first cycle after the setup phase. The
transfer completes in its access cycle, the one cycle with ``PREADY`` high, so a transfer with n
wait states completes n + 1 cycles after its setup phase. ``PRDATA`` and ``PSLVERR`` are valid in
the access cycle.

==========================================================  ===========
access                                                      wait states
==========================================================  ===========
read or write of a direct register or counter (RO, WO, RW)  1
read of a banked register (B)                               1
write of a banked register (B)                              1 + H
read of a table entry (T)                                   3
write of a table entry (T)                                  3 + H
read or write of an unmapped address below ``0x4000``       1
read of an unmapped address from ``0x4000`` up              3
write of an unmapped address from ``0x4000`` up             3 + H
==========================================================  ===========

H is the number of cycles of the access phase, counted from the first, in which the shadow is
locked, the copy is pending or a commit is pending (``STATUS[1]`` or ``STATUS[2]`` set). These
cycles come first, because no commit can be written while the transfer waits, so H is zero when the
shadow is free in the first cycle of the access phase, and the end of the lock (section
"Configuration") bounds it otherwise. The addresses from ``0x4000`` up belong to the tables, so an
unmapped one among them is answered over the table bus with the timing of a table entry.

A read of a register or counter returns its content in the first cycle of the access phase, and a
read of a table entry its content in the second. ``FREE`` shows a pretrigger, a freed slot or queue
entry and the end of a readout at most four cycles after it. A write to a register takes effect at
the end of its access cycle, so the swap that a ``COMMIT`` write requests comes in the next cycle at
the earliest. A transfer that is already in its access phase when the block leaves reset is served
as if its setup phase were the first cycle after reset.

Where requests meet
-------------------

========================================================  =========================================================
case                                                      outcome
========================================================  =========================================================
pretrigger in the access cycle of the commit write        the event keeps the old bank
pretrigger in the cycle after the commit write            the event takes the new bank if the shadow was unlocked
commit request and end-of-event marker in one cycle       no interaction, the event keeps its bank
APB write to a banked register in the swap or copy cycle  waits, completes after the copy
APB write while the shadow is locked or commit pending    waits with ``PREADY`` low
L1 or L2 strobe before the contribution word              recorded, decision still sent
pretrigger and L1/L2 strobes in one cycle                 the pretrigger is entered first, then strobes match
L1 accept and L2 strobe of one event in one cycle         both match the state before the cycle, so the L2 is stray
pretrigger and a link word in one cycle                   the word can belong to the new event
candidates of several lanes claim one segment in a cycle  outcome is the rank rule, independent of arrival
track records within an event                             order is free, on both streams
buffer write and readout on one SRAM bank                 the write goes first, the read waits one cycle
========================================================  =========================================================

Segment exchange
----------------

The sectors of the tracker form a ring in azimuth. Each block sends the segments of its two edge
bands to its neighbours and takes theirs in return, so that a track that crosses a sector boundary
between layers is found with all of its segments. The lower neighbour is sector s-1, on the side of
negative y, and the upper neighbour is sector s+1. Imported segments are moved into this sector's
frame, projected like local segments and sorted into the same streams. After duplicate removal an
ownership rule decides which of the two sectors reports a track that uses imports.

We assume that every block of the ring samples each trigger strobe, with its event number, in the
same cycle, and that neighbours are wired port to port in the core clock domain, so a beat present
at ``xout_hi`` of sector s in cycle t is present at ``xin_lo`` of sector s+1 in cycle t.

Edge capacity
~~~~~~~~~~~~~

At most ``EDGE_SEGS`` words per layer, side and event are forwarded. It is fixed by the layer count
as the table below gives it, and ``BUILD[27:24]`` reads it.

With up to 32 segments per link and up to ``EDGE_SEGS`` edge words per layer and side, the
contribution word of every block must leave within 192 cycles of the last word or marker of the
event on any enabled link of the block or of its two neighbours, or of the previous contribution
word when that is later. ``EDGE_SEGS`` is the largest value whose budget meets this. The budget adds
the forwarding bound below, the receiver pipeline (7), an insertion tail of ``EDGE_SEGS`` cycles,
the walk ``W = E + (LAYERS - 1) * ceil(E/8)`` over the longer streams (``E = 64 + 2 * EDGE_SEGS``)
and the remaining stages of the pipeline (35, of which the fit takes 18). Section "Segment exchange"
of the microarchitecture lists the stages.

======  =============  ==========  ===  ===  ======
layers  ``EDGE_SEGS``  forwarding  E    W    budget
======  =============  ==========  ===  ===  ======
4       12             17          88   121  192
5       9              14          82   126  191
6       7              12          78   128  189
7       5              10          74   134  191
8       4              9           72   135  190
======  =============  ==========  ===  ===  ======

Ports
~~~~~

There are four port groups with one lane per layer. Lane ``i`` carries layer ``i``. The lanes have
no backpressure. ``xout_hi`` of sector s is wired to ``xin_lo`` of sector s+1, and ``xout_lo`` of
sector s to ``xin_hi`` of sector s-1.

========================  ===  ===========  ==================================================
port                      dir  width        description
========================  ===  ===========  ==================================================
``xout_lo_valid_o``       out  LAYERS       beat present, to the lower neighbour
``xout_lo_data_o``        out  LAYERS x 32  beat word
``xout_lo_half_o``        out  LAYERS       half-chamber of a data beat, zero on other beats
``xout_lo_parity_o``      out  LAYERS       odd parity
``xout_hi_*_o``           out  as above     the same four, to the upper neighbour
``xin_lo_*_i``            in   as above     the same four, from the lower neighbour
``xin_hi_*_i``            in   as above     the same four, from the upper neighbour
========================  ===  ===========  ==================================================

Beats
~~~~~

A lane carries exchange events. Each is a header, the data beats and a marker. The parity bit makes
the number of ones in ``{parity, half, word}`` odd, over the word as sent. Valid is not covered.

A data beat carries a segment word with bit 12, the sign of y, cleared. The sign is implied by the
side, because a lower band never reaches y = 0 and an upper band never goes below it. The receiver
restores it. ``xin_lo`` takes the upper band of sector s-1 and sets bit 12 to 0, and ``xin_hi``
takes the lower band of sector s+1 and sets it to 1. Header and marker are control beats with bit 12 set, so a
control beat is told from a data beat by bit 12 alone and a header from a marker by bit 31. Bits
shown as zero are sent as zero and ignored on receipt.

Header:

=====  ========  ===========================
bits   field     meaning
=====  ========  ===========================
31     kind      0
30:25  zero
24:13  evnum_hi  event number, bits 23:12
12     control   1
11:0   evnum_lo  event number, bits 11:0
=====  ========  ===========================

Marker:

=====  =============  ======================================================
bits   field          meaning
=====  =============  ======================================================
31     kind           1
30     not_processed  the sender did not process the event
29     disabled       the output is disabled in the event's configuration
28     truncated      edge words of this lane's layer past ``EDGE_SEGS`` were left out
27     deadline       the exchange event was closed at the deadline, with an enabled link still open
26:21  zero
20:13  cfg_id         ``CFG_ID`` of the sender's event
12     control        1
11:8   zero
7:0    count          data beats of the exchange event
=====  =============  ======================================================

Each flag is set when its own condition holds, so a not-processed event whose output is disabled
has both ``not_processed`` and ``disabled``. The ``deadline`` flag is the same on every lane of a
side.

Sending
~~~~~~~

A word of layer ``i`` is a lower-edge word when its raw y is below zero and at most ``EDGE_LO[i]``,
and an upper-edge word when its y is zero or more and at least ``EDGE_HI[i]``. Lower-edge words are
offered to ``xout_lo`` and upper-edge words to ``xout_hi``. An edge word is forwarded on its side
when all of these hold:

* The event is processed and the output of the side is enabled in the event's configuration.
* The word is used for tracking (enabled link, good parity, within ``SEGS_PER_LINK``).
* It was at its link port before the deadline cycle.
* Fewer than ``EDGE_SEGS`` words of its layer have been forwarded on that side in the event.

Words are taken in the order in which they were at the link ports, half-chamber 0 first when both
links of the layer present one in the same cycle. An edge word that meets the first two conditions
and is not forwarded is left out of this block's tracking as well, so that both sectors track the
same segments of the band. It is still buffered and read out here. With the output disabled, edge
words are tracked as usual. A block never reads out imported words, because their own block does.

The words forwarded on a lane in an event are numbered from zero in the order in which they are
taken, and the number is the word's forwarding number. A receiver that gets every beat imports the
word with this number as its index.

For every event that the block opens, each of the ``2 * LAYERS`` lanes sends one exchange event, in
event order. The header leaves at most three cycles after the pretrigger when no earlier exchange
event is queued on the lane. A processed event with the output enabled sends its forwarded words and
then the marker, once every link enabled in the event's configuration has closed the event or at the
deadline, whichever is first. Every forwarded word leaves ahead of the marker, a word that was at
its link port in the cycle before the deadline included. A not-processed event, and an event whose
configuration disables the output, sends the header and, in the next cycle, the marker with
``not_processed``, ``disabled`` or both set and a count of zero.

An exchange event is closed at the deadline when an enabled link has not closed the event by the
end of the deadline cycle. Its marker then has the ``deadline`` flag, whether or not a word arrives
later. The marker cannot wait for words that may never come, and every word that does come after
the deadline is left out.

The deadline cycle of an event is the cycle of its pretrigger plus ``XCHG_DEADLINE``. A word
present at its link port in that cycle or later is after the deadline. Zero does not disable the
deadline. Every word is then after it, and the exchange event carries no data.

The marker leaves at the deadline when some enabled link has not closed the event by the deadline
cycle, and it then has the ``deadline`` flag. A link whose marker is at its port in the deadline
cycle counts as closed by then. A link whose timer expires in that cycle does not, because a word
in the expiry cycle can still belong to the event. The flag is decided when the marker is sent, so
it is set even if the open link sends no further edge word. Edge words that arrive after the marker
are left out and counted by the sender.

Forwarding bound
~~~~~~~~~~~~~~~~

A data beat leaves at most ``D_FWD = 5 + EDGE_SEGS`` cycles after its word was at the link port.
The marker leaves at most ``D_FWD`` cycles after the earlier of the deadline cycle and the cycle in
which the last enabled link closed the event (its marker at the port or its timer expiry). This
holds when no earlier exchange event is still queued on the lane at the event's pretrigger, which
is the case when the central trigger processor holds pretriggers while ``busy_o`` is asserted.

Otherwise a beat leaves within ``D_MAX = D_FWD + 2 * QUEUE_DEPTH + EDGE_SEGS`` cycles, where
``QUEUE_DEPTH = 2 * EVENTS``, of the later of its own reference cycle and the cycle in which the
marker of the exchange event ahead of it left. The reference cycle is the pretrigger for a header
and the cycle given above for a data beat or marker. Every earlier exchange event queued on the lane
adds at most two cycles, except one earlier processed event, whose data beats and marker can add up
to ``EDGE_SEGS + 2``. There is at most one such event, because a processed event needs a free
back-end bank, and a bank is freed only after the markers of its event have left.

Receiving
~~~~~~~~~

Each lane of an input that is enabled in the event's configuration awaits the processed event
that is in the front end, from its pretrigger until the lane closes it. Exchange event numbers are
compared modulo 2^24. The matching relies on the central trigger processor numbering pretriggers in
increasing order modulo 2^24. Gaps are allowed, but a number must not come again within 2^23
pretriggers. With ``d = (header number - awaited number) mod 2^24``, the header matches
when ``d = 0``, is newer when ``0 < d < 2^23`` and is stale when ``d >= 2^23``. The beats of an
exchange event are handled by its header:

* A matching header opens the exchange event. Its data beats are numbered from zero in arrival
  order, parity errors included. A data beat with good parity and a number below ``EDGE_SEGS`` is
  imported with that number as its index. A data beat numbered ``EDGE_SEGS`` or more is a capacity
  drop, and with bad parity also a parity error that closes the awaited event. Its marker closes
  the awaited event on the lane.
* A stale header opens an exchange event that is dropped, marker included, and the lane keeps
  waiting.
* A newer header closes the awaited event on the lane as missing, and its own exchange event is
  dropped.
* A header that arrives while the lane awaits no event is unawaited, and its exchange event is
  dropped. This covers an input that is disabled, a block with no processed event in the front end
  and a lane that has already closed the event.

Every beat is counted as received, and every beat with bad parity as a parity error, stray beats and
beats of dropped exchange events included. Beats of a dropped exchange event have no other effect. A
header with bad parity opens a dropped exchange event and is not counted as unawaited, because its
number cannot be trusted. A data beat or marker while no exchange event is open is stray, dropped
and counted as a framing error. A header while an exchange event is open ends that event with a
framing error, and closes the awaited event on the lane if it was the open one, before the header
itself is handled. Bits 12 and 31 are trusted even with a parity error. A marker with bad parity
closes its exchange event with the parity error and without the count check, and any other marker
whose count differs from the data beats received has the count error. A matching marker is also
compared with the receiving event, and a ``cfg_id`` other than the event's own ``CFG_ID`` is a
configuration mismatch.

While a lane awaits an event, the first beat with a parity error and the first stray beat close the
awaited event on the lane at once, with the parity or framing error (both for a stray beat with bad
parity), unless the beat belongs to an exchange event that is being dropped. What follows of the
exchange event of that beat is dropped. A single bit error in a header or a marker, bit 12 included,
therefore ends the event on the lane without waiting for the timeout, and the event carries
``xchg_error`` either way.

A lane that has not closed the awaited event by the cycle of its pretrigger plus
``XCHG_DEADLINE + D_MAX`` closes it in that cycle with the timeout, with ``XCHG_DEADLINE`` from the
event's bank. A beat present at the port in that cycle is handled first, so a marker of the
matching exchange event closes the event without the timeout and a data beat is still imported.
Whatever arrives of the exchange event after a timeout is dropped.

An input side has closed the event when all ``LAYERS`` of its lanes have. The input of a processed
event is closed when every link and every exchange input enabled in its configuration has closed it.
Imports that arrived before a close with an error stay in the streams, since the number match
places them in the right event. For the late flag, the cycle in which a lane of an enabled input
closed the event (its closing beat at the port, or the timeout cycle) counts as an input of the
event.

Transform and projection
~~~~~~~~~~~~~~~~~~~~~~~~

An import of layer ``i`` from side ``s`` is moved into this sector's frame with the banked
coefficients of that layer and side, which the host derives from the geometry::

    y'    = sat14(A[s][i] + ((B[s][i] * y) >>> K[s][i]))
    defl' = sat8(defl + C[s][i])

``sat14`` clamps to -8192..8191 and ``sat8`` to -128..127. Pad row and PID pass unchanged. A
saturation of either result or both counts once per import and is not an error.

=========  =====  ========  =========================================
value      bits   signed    note
=========  =====  ========  =========================================
``y``      13     yes       sign restored from the side
``defl``   7      yes
``A``      14     yes
``B``      16     yes
``K``      4      no        0 to 15
``C``      8      yes
``y'``     14     yes
``defl'``  8      yes
=========  =====  ========  =========================================

Local and imported segments share one projection, written with the wider inputs::

    yproj = sat14(y + ((YPROJ_C[i] * defl + 32) >>> 6))
    alpha = sat12(defl + ((ALPHA_C[i] * y + 2048) >>> 12))

A local segment enters with its own y and deflection, and for it ``sat14`` never acts, so this is
the projection of section "Arithmetic". An import enters with ``y'`` and ``defl'``.

Tracking with imports
~~~~~~~~~~~~~~~~~~~~~

A segment id becomes ``(source, index)``. The 2-bit source is 0 and 1 for link half-chambers 0 and
1, 2 for an import from the lower neighbour and 3 for one from the upper neighbour. For a local
segment the source is the half-chamber, so every local rule stays as it was, apart from the rank
below. The stream key is ``{subchannel, yproj, source, index}``. Imports join
the z-channel streams of their layer by pad row. A stream of one layer and channel holds up to
``2 * SEGS_PER_LINK + 2 * EDGE_SEGS`` entries. Two candidates share when some layer holds the same
``(source, index)`` in both. In the fit, ``y_i`` of an imported hit is ``y'``, ``yp_i`` is kept to
14 bits as for a local hit, and its PID enters the sum.

The rank no longer compares the reference key, because yproj is computed in each sector's own
frame, and two sectors can order the same two references differently. Between candidates of the
same channel and lane, the candidate whose reference ``R`` has the lower position ranks higher. The
position takes the references in ring order, lower sector first, in five groups:

* imports from the lower neighbour, by index;
* local words forwarded to the lower neighbour, by forwarding number;
* local words that are not forwarded, by stream key;
* local words forwarded to the upper neighbour, by forwarding number;
* imports from the upper neighbour, by index.

A reference in the bands has the same sending sector and forwarding number in both blocks, so both
rank every pair of candidates with such references alike. A block with no imports and no forwarded
words ranks as the released block does. More layers, lower channel and lower lane still come first.

Ownership is applied to the survivors of duplicate removal, so a survivor that is later ceded has
still removed the candidates that share with it. A survivor with ``L`` local hits (source 0 or 1)
and ``M`` imported hits (source 2 or 3) is kept when ``L > M``, or when ``L = M`` and every imported
hit has source 3. Otherwise it is ceded. A ceded track is not counted by the trigger conditions or
in the ``tracks`` fields, not sent to the merger and not written to the track ring, and the
ceded-track counter counts it. A track without imports is always kept.

Exactly once
~~~~~~~~~~~~

A track T that crosses the boundary between sectors s and s+1 is reported by exactly one of the two
when all of these hold for the event:

* Both blocks processed it, and neither has ``xchg_error`` set.
* Both used the same banked settings. The host gives every configuration of the ring its own
  ``CFG_ID``, the same in every block.
* Every hit of T, and every hit of every candidate in either block that shares a segment with T,
  lies in the upper band of s and the lower band of s+1, and both blocks form the same candidates
  from these segments in their own frames.
* Every y and alpha window test between a hit of s and a hit of s+1 in these candidates, or between
  two hits of one sector that the other block imports, has the same outcome in both frames, the
  window entries that compete for a hit come in the same order in both, and no transform of their
  segments saturates.

The last condition is a limit of the specification. Each block tests the windows of a candidate with
hits of both sectors in its own frame, and the transforms round, so a difference that lies within a
unit or two of ``DY[i]`` or ``DA[i]`` can pass in one block and fail in the other (with ``DY[i] =
10``, a difference of 10 in one frame can be 11 in the other). Two window entries whose yproj differ
by a unit or less can likewise swap places. The candidate is then formed in one block only, and its
track can be lost or reported twice with no flag in either block. Exactly-once therefore holds only
away from the window and alpha limits and from near ties in the windows. The ring test
``ring_xr7_window_limit`` measures what is lost there. For every event without ``xchg_error`` it
counts the boundary tracks of the generator that a survivor of either block holds and neither block
reports (lost), and those that both report (doubled). Each counted track must have a window test or
a window order that the models of the two blocks decide differently, or the run fails, and the
counts are recorded as the rate of lost and doubled boundary tracks.

The tie rule gives the track to the lower sector, whose imports come from its upper neighbour.
Events that miss the first condition are flagged by ``xchg_error`` or ``not_processed`` in one of
the blocks. Events on different settings are flagged as well, because each enabled receiver compares
the ``cfg_id`` of the neighbour's marker with its own event's. This covers a late scheduled commit,
a ``COMMIT_AT`` that reaches one block after the pretrigger of its number and an immediate commit.
A late ``COMMIT_AT`` write also flags the writing block's own events (section "Scheduled commit"),
unless the write comes after the event's contribution word. The host sets the bands at least two
candidate spans wide, to keep the last condition. With the exchange enabled the host commits with
``COMMIT_AT``, because an immediate commit lands at a different event in each block, and it writes
``COMMIT_AT`` to every block of the ring before the pretrigger of the number it names.

Event outputs
~~~~~~~~~~~~~

Bit 54 of the contribution word, ``xchg_error``, is set for a processed event when any of these
holds:

* An input enabled in the event's configuration closed the event on some lane as missing, by the
  timeout, or with a parity, framing, count or capacity error.
* A marker of the matching exchange event on such an input has ``not_processed``, ``disabled``,
  ``truncated`` or ``deadline`` set, or a ``cfg_id`` other than the event's ``CFG_ID``.
* An output enabled in the event's configuration left out an edge word of the event, or closed its
  exchange event at the deadline.
* The event took the old bank because a scheduled commit was late, or a late ``COMMIT_AT`` write
  flagged it (section "Scheduled commit").

It is clear for a not-processed event. The DAQ trailer carries the status of each side, in bits
``[54:48]`` for the lower side and ``[61:55]`` for the upper side. The merger summary beat is
unchanged. The input bits +0 to +4 of a side are zero when its input is disabled in the event's
configuration, the output bits +5 and +6 when its output is disabled, and all of them for a
not-processed event.

===  ==================================================================
bit  status of the side
===  ==================================================================
+0   receive error, parity, framing, count or capacity on some lane
+1   missing on some lane
+2   timeout on some lane
+3   a marker with ``not_processed`` or ``disabled``, or a configuration mismatch
+4   a marker with ``truncated`` or ``deadline``
+5   this block's output left out edge words past ``EDGE_SEGS``
+6   this block's output closed the exchange event at the deadline
===  ==================================================================

The output bits +5 and +6, and the ``xchg_error`` that they give, cover every edge word of the
event up to the close of its last enabled link, including words that arrive after the marker has
left.

The track record has no reserved bit, so the source of the reference segment is split between two
existing fields. Bit 21 holds its low bit, which is the half-chamber for a local reference and 0 or
1 for a lower or upper import. The kind is ``2'b01`` for a local reference and ``2'b00`` for an
imported one. Both streams find their records by position, from the track counts of the headers,
so the new kind needs no other framing. ``ref_index`` holds the index within the source. Every other
field keeps its place. The merger stream and the DAQ track block carry the same record.

Scheduled commit
~~~~~~~~~~~~~~~~

A write of an event number N to ``COMMIT_AT`` requests a scheduled commit. Every pretrigger sampled
after the access cycle, dropped ones included, is compared with N, and it is at or after N when
``(number - N) mod 2^24 < 2^23``. At the first such pretrigger the swap happens in the pretrigger's
cycle when the shadow is unlocked there, so the event takes the new bank. When the shadow is locked,
the swap follows in the first cycle in which it is unlocked. ``STATUS[5]`` is then set, the
late-commit counter counts one, and every event pretriggered from that pretrigger until the swap
takes the old bank, with ``xchg_error`` set when it is processed. ``STATUS[5]`` is
set at the end of the cycle of that pretrigger and the counter one cycle later, so software can see
the late commit before the swap.
``STATUS[5]`` is cleared by the next commit request, a write of ``COMMIT_AT`` or of ``COMMIT`` with
``[0]`` set, and a write of ``COMMIT_AT`` that is itself late sets it again. ``STATUS[4]`` is high
from the access cycle until the swap. A write to a banked register or table entry while it is high
completes with ``PSLVERR`` and changes nothing, because waiting for an event number could hold the
bus without bound. Such a write has the wait states of its kind without H (one for a banked
register, three for a table entry). After the swap the copy follows as after an immediate commit.

The block keeps the number of the last pretrigger it sampled, dropped ones included, and
``LAST_EVNUM`` reads it from the next cycle on. A write is late when a pretrigger has been sampled
since reset in or before its access cycle and the last such number is at or after N. Event N has
then taken the old bank here, while a block that got the write in time gives it the new one. A late
write sets ``STATUS[5]`` and counts one late commit, once even if the shadow is also locked at the
swap and even if a later write cancels the scheduled commit, and the swap follows at the next
pretrigger by the rule above, whatever the number of that pretrigger. Every processed event that was
pretriggered in or before the access cycle with a number at or after N has ``xchg_error`` set on its
contribution word. A word that leaves in the access cycle or in the two cycles after it may lack the
flag, and one that left earlier cannot carry it, so the host finds such events from ``LAST_EVNUM``
and the late-commit counter.

Registers
~~~~~~~~~

The new registers follow the rules of section "Register map". Side ``s`` is 0 for the lower and 1
for the upper neighbour. The exchange release reads ``VERSION`` 1.1.0.

==============  ===================  ====  ===========  ================================================
address         name                 kind  reset        fields
==============  ===================  ====  ===========  ================================================
0x0004          ``BUILD``            RO    build        adds ``[27:24]`` ``EDGE_SEGS``
0x0008          ``STATUS``           RO    0            adds ``[4]`` scheduled commit pending, ``[5]`` late commit, cleared by the next write of ``COMMIT`` or ``COMMIT_AT``
0x0020          ``COMMIT_AT``        RW    0            ``[23:0]`` event number, a write requests a scheduled commit, reads the last number written
0x0024          ``LAST_EVNUM``       RO    0            ``[23:0]`` number of the last sampled pretrigger, ``[31]`` a pretrigger was sampled since reset
0x0070          event counter 12     RO    0            ceded tracks
0x0074          event counter 13     RO    0            late commits
0x0078          event counter 14     RO    0            events with ``xchg_error``
0x0300+64s+4n   exchange counters    RO    0            side ``s``, see below
0x1014          ``XCHG_ENABLE``      B     0            ``[0]`` input lower, ``[1]`` input upper, ``[2]`` output lower, ``[3]`` output upper
0x1018          ``XCHG_DEADLINE``    B     1024         ``[15:0]`` deadline in cycles after the pretrigger
0x1060+4i       ``EDGE[i]``          B     0x10003000   ``[13:0]`` ``EDGE_LO[i]``, ``[29:16]`` ``EDGE_HI[i]``, both signed, empty bands at reset
0x1200+64s+8i   ``XFORM_OFS[s][i]``  B     0            ``[13:0]`` ``A``, ``[23:16]`` ``C``, both signed
0x1204+64s+8i   ``XFORM_MUL[s][i]``  B     0            ``[15:0]`` ``B`` signed, ``[19:16]`` ``K``
==============  ===================  ====  ===========  ================================================

The exchange counters are placed at ``0x0300 + 64s + 4n``, 32 bits each and wrapping, and
``CNT_CLEAR`` clears them. Counters 0 to 10 and 14 count what the input of the side receives,
whether or not it is enabled. Counters 11 to 13 count what its output sends or leaves out.

===  =======================================================================
n    exchange counter
===  =======================================================================
0    beats received
1    parity errors
2    framing errors (stray beats, a header inside an open exchange event)
3    count errors
4    capacity drops
5    stale exchange events
6    newer exchange events
7    unawaited exchange events
8    missing exchange events
9    timeouts
10   transform saturations
11   data beats sent
12   edge words left out past ``EDGE_SEGS``
13   edge words left out after the deadline
14   configuration mismatches
===  =======================================================================

Reset
~~~~~

While the block is in reset, every ``xout`` valid is low and ``xin`` beats are ignored and not
counted. After reset each lane is between exchange events. The first beat the block sends on a lane
is the header of the first event it opens, and its receiver treats beats up to the next header as
stray. The exchange registers take their reset values, so both inputs and both outputs are disabled
and every exchange event carries the ``disabled`` flag until the host configures the block again
and a scheduled commit lands.

A neighbour sees the lane stop, usually without a marker. Its receiver ends the open exchange event
at the next header with a framing error, or closes the awaited event at the timeout. An event that
the reset block never opens is missing there. Either way the neighbour's affected events carry
``xchg_error``, and no import moves into another event.

Where exchange requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======================================================  ============================================================
case                                                     outcome
=======================================================  ============================================================
``COMMIT`` write while a scheduled commit is pending     the scheduled commit is cancelled, the swap follows the rule of an immediate commit
``COMMIT`` write in the cycle a scheduled commit lands   the scheduled swap happens, and the commit request swaps again once the copy is done, which changes no setting
``COMMIT_AT`` naming a past number                       the write is late, the swap lands at the next pretrigger, and the receivers on both sides flag the events from that number to the swap by ``cfg_id``
``COMMIT_AT`` write while a scheduled commit is pending  the new number replaces the old one
``COMMIT_AT`` write with an immediate commit pending      the immediate commit is cancelled, and the swap follows the rule of a scheduled commit
``COMMIT_AT`` write in the cycle of an immediate swap    the swap happens, and the scheduled commit swaps again at its pretrigger once the copy is done, which changes no setting
``COMMIT`` write while a late swap waits for the unlock  the scheduled commit is cancelled, the swap follows the rule of an immediate commit, and events pretriggered after the access cycle are not flagged
either write with a locked pretrigger at N in its cycle  the pretrigger at or after N finds the shadow locked, and the write of ``COMMIT`` or ``COMMIT_AT`` replaces the scheduled commit, which is not counted as late
pretrigger in the access cycle of a ``COMMIT_AT`` write  not compared, the next pretrigger is, and the write is late when this one is at or after N
header for a newer event while an older one is open      the older ends with a framing error, then the header is handled by the rules of section "Receiving"
matching marker and the receiver timeout in one cycle    the marker closes the event without the timeout
beat at the port in the lane's timeout cycle             the beat is handled first, as in any other cycle: a matching data beat is imported, a matching marker closes the event and a newer header closes it as missing; the timeout then closes the event if it is still open (status +2, counter 9)
header in the cycle of its own event's pretrigger        it matches
two edge words of a layer with one forward place left    half-chamber 0 is forwarded, half-chamber 1 is left out as truncated
edge word in the cycle before the deadline cycle         forwarded ahead of the marker when a forward place is left
edge word in the deadline cycle                          after the deadline, left out
edge word past ``EDGE_SEGS`` and after the deadline      counted as after the deadline only (counter 13, status +6), not as truncated, and the marker has the ``deadline`` flag because the exchange event was closed at the deadline
last link marker in the deadline cycle                   the links close the exchange event, so the marker has no ``deadline`` flag
last link timer expiry in the deadline cycle             the deadline closes the exchange event, so the marker has the ``deadline`` flag and status +6 and ``xchg_error`` are set
=======================================================  ============================================================
