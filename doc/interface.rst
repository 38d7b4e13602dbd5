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
candidate slots                ``LINKS * SEGS_PER_LINK / 4 + 15 * (LAYERS - 3)``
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
closes an event at the marker, when its inactivity timer expires (``TIMEOUT`` cycles without a word of
this event, counted from when the event became the link's oldest open event or from its last word), or
when its event limit expires (``EVENT_LIMIT`` cycles from when the event became the link's oldest open
event, whatever arrives). Both timers are disabled when set to zero. A marker in the expiry cycle
closes the event without the timeout flag, and a word in the expiry cycle of the event limit still
belongs to the event. Words arriving while a link has no open event are dropped and counted. The input
of an event is closed when every link enabled in the event's configuration has closed it. A link
disabled in the event's configuration still closes the event at its marker or timers, so that later
words are attributed correctly, but its words are dropped (counted as words, neither buffered nor
used) and its close is not awaited.

Per link and event, the accepted words are numbered from zero in arrival order (the segment index).
A word with a parity error is buffered but not used for tracking. Words past ``SEGS_PER_LINK`` are
dropped from tracking and from the buffer and flag a capacity error. A marker whose count differs
from the number of words the link received for the event (accepted or not, parity errors included)
flags a framing error.

busy
~~~~

``busy_o`` is asserted during reset, while the front end is busy with a processed event (from its
pretrigger until its track finding has ended), while no back-end bank is free, while fewer buffer slots
are free than ``SLOT_THRESH`` and while fewer event queue entries are free than ``QUEUE_THRESH``. A
pretrigger that arrives while busy is still taken (not processed, or processed if the front end and a
bank happen to be free). A pretrigger with a full event queue is dropped and counted in
``CNT_QUEUE_FULL``.

Trigger strobes
~~~~~~~~~~~~~~~

L1 and L2 strobes are matched to the event queue by event number. An event waits for L1 from its
pretrigger, and for L2 after an L1 accept. A strobe whose number matches the oldest event waiting at
its level applies to that event. A strobe whose number matches a later event waiting at that level
applies to it, and every older event waiting at that level is rejected as lost and counted in
``CNT_LOST_L1`` or ``CNT_LOST_L2``. A strobe whose number matches no event waiting at its level, or
with accept and reject both high, is counted in ``CNT_STRAY_L1`` or ``CNT_STRAY_L2`` and ignored. A
strobe may arrive before the event's contribution word or before its input has closed.

L1 and L2 rejects free the event's buffer slot once all of its writes are done. An L2 accept requests
the event's readout. Readouts leave in event order.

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
55:54  reserved       zero
63:56  tracks         surviving tracks, saturating at 255
=====  =============  ============================================================

The latency of an event is the number of cycles from the last word or marker of the event on an
enabled link (the cycle in which it was present at the port) to the cycle in which ``contrib_valid_o``
is high. For an event closed by a timer, the expiry cycle counts as its last input. The late flag is
set when the latency exceeds ``BUDGET``. Not-processed events carry no tracks, and their condition
bits and prescaler counters are untouched.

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
enabled or not, has closed the event and its contribution word has left. Banks are released in event
order. After a swap the old active bank, now the shadow, stays locked until its events have drained.
Then the new active bank is copied into it in one cycle, so the shadow again equals the committed
configuration and software edits accumulate. An APB write to a banked register or table waits with
``PREADY`` low while the shadow is locked, while the copy is pending or while a commit is pending. The
wait is bounded by the longest event in flight. Reads never wait. A commit in the same cycle as an
end-of-event marker has no special effect, because the marker's event already holds its bank.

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
``R`` of the stream of layer ``r``:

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

    yp_i  = y_i + TILT[i][padrow_i]                      14-bit signed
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

Trigger conditions. A survivor passes condition ``k`` when ``|qpt| <= QPT_LIMIT[k]``,
``pid >= PID_THR[k] * hits`` and its charge matches ``CHARGE[k]`` (0 or 3 any, 1 ``qpt > 0``, 2
``qpt < 0``). With ``n`` passing survivors, and ``n+`` and ``n-`` of them with ``qpt > 0`` and ``qpt <
0``, the raw bit is ``ENABLE[k] and n >= MIN_COUNT[k]``, or in pair mode ``ENABLE[k] and min(n+, n-)
>= MIN_COUNT[k]`` (the charge selection is ignored in pair mode). Each condition has a prescale
counter, reset to zero. For an event whose raw bit is set, the prescaled bit is ``counter == 0`` and the
counter becomes ``counter + 1``, or zero when that reaches ``PRESCALE[k]``. Prescale values 0 and 1
pass every event.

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

=====  ======  =============================================
bits   field   meaning
=====  ======  =============================================
63:62  kind    ``2'b00``
61:58  link    link number
57:54  errors  timeout, framing, parity, capacity
53:8   zero
7:0    words   word count
=====  ======  =============================================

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
A packet leaves only after every link, enabled or not, has closed the event, so its errors are final.
A disabled link with both timers at zero that never sends the marker therefore holds the readout of
the event and of every later event.

An event without a slot is read out as a header with the overflow bit set and TLAST.

Register map
------------

Registers are 32 bits wide. Unused bits read zero and ignore writes. An access to an unmapped address
completes with ``PSLVERR``. Direct registers take effect at once. Banked registers and tables are read
and written in the shadow bank.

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
0x001C          ``VERSION``           RO    0x00010000   ``[23:16]`` major, ``[15:8]`` minor, ``[7:0]`` patch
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

``VERSION`` holds the release of the register map and the block, 1.0.0 for this release. The major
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
