Event lifecycle model
=====================

We checked the event lifecycle in Murphi before the RTL of the sequencer, the buffer and the
configuration was written. The models are in ``model/`` and run with the rumur model checker.
``make model`` builds every model, compiles the generated C with ``gcc -O2 -mcx16`` and fails on
any violated invariant, error statement or liveness property. Each verifier runs on two threads,
and a run is stopped after ten minutes. The models of the segment exchange are described in their
own section below.

Models
------

``lifecycle.m`` models the messages between the units, one message per rule. The messages are a
pretrigger, a marker or timeout on a link, the end of a walk, a contribution word, the formatter
release, a strobe, a readout handover, a DAQ readout, a commit and a bank copy. A unit that receives
a message its state does not expect stops the run with an error. Configuration release, slot release
on reject and the freeing of a queue entry follow from the state of the entry, so they are applied
at once after every message.

A segment word and a software write change no model state, so they have no rule. They are checked
by invariants instead, which test them in every reachable state, as a rule that could fire in any
state would. A strobe for an event that is not waiting changes nothing either, so the strobe rule
fires only for waiting events.

``commit_cycle.m`` is a cycle model of the two pipelines that read protocol state in one cycle and
write it in a later one. One rule is one clock edge.

* The pretrigger pipeline samples the active bank and the processed decision in stage 0. Stage 1
  increments the bank counter and takes the front end and a back-end bank.
* The release pipeline registers the last-reader pulses of up to two events per cycle before the
  bank counters are decremented.
* The commit point holds the pending commit, the lock state of the shadow bank (``UNLOCKED``,
  ``LOCKED``, ``COPY``) and the APB write. The write waits while the shadow is locked or a commit is
  pending.

Events are identified by their place in the queue, which is kept in pretrigger order, so the models
need no event numbers.

============================  ==================  ==================
item                          ``lifecycle.m``     ``commit_cycle.m``
============================  ==================  ==================
event queue entries           3                   4
links                         2                   not modelled
buffer slots                  1                   not modelled
back-end banks                2                   2
configuration banks           2                   2
readout request FIFO          1                   not modelled
releases per cycle            not modelled        2
============================  ==================  ==================

Checked properties
------------------

Both models check that no back-end bank and no front end is held by two events, and that an
unlocked shadow bank carries no live event. A software write or a bank copy to a bank that a live
event is tagged with is an error.

``lifecycle.m`` also checks these properties:

* Every word and marker of a link belongs to the oldest event the link has not closed. The
  environment counts the events for which each link still owes a marker or timeout, and that count
  must equal the events the link input holds open.
* Decided events form a prefix of the queue, and an entry is freed only after its contribution word.
* A slot is owned by at most one entry, and every segment and track write goes to a slot the event
  owns. A slot is handed to readout once.
* A readout is handed over only when every older event is rejected or already handed over.
* The configuration counter of each bank equals the number of live events tagged with it.

``commit_cycle.m`` also checks that each bank counter, corrected for the values in flight in the two
pipelines, equals the number of live events.

In ``commit_cycle.m`` the liveness property requires that every reachable state can reach a quiet
state with no live event, no pending commit, an unlocked shadow and no APB request.

For ``lifecycle.m`` the liveness check of rumur took too long at this size, so we use a progress
invariant instead. Every link close, walk end, contribution word, formatter release, strobe,
handover, readout, commit and bank copy moves an entry, a slot or the shadow bank forward, so a run
without new pretriggers or software writes is finite. The invariant requires one of these steps to
be enabled in every state that is not idle, so every such run ends with all events complete.

Decisions
---------

We had to settle these points where the rules were silent or contradictory:

* A queue entry is freed only when every link, masked or not, has closed the event and, for a
  processed event, once the formatter has copied its last record.
* The configuration bank of an event is released when every link, masked or not, has closed the
  event and its last reader is done. A masked link still needs the event's mask to ignore its tail.
* The contribution word is sent after the event's input has closed, in event order, for processed
  and not-processed events alike, so its link flags are complete.
* An L2 accept is handed to the readout only when the event's writes are done and the readout
  request FIFO has room. Until then the entry stays in the queue, so a DAQ stall raises busy through
  the queue threshold even for events without a slot.
* The commit is taken in the first cycle after the commit write in which the shadow is unlocked,
  not at the next pretrigger. A commit written while no events arrive therefore still completes.
* A commit write is accepted while the shadow is locked and waits as a pending commit. A write to
  the shadow waits while it is locked or a commit is pending.
* A pretrigger that finds the queue full opens no event and is counted. It gets no contribution
  word.
* A walk end or bank release in the same cycle as a pretrigger is seen one cycle later, so that
  event is not processed.
* A strobe whose number is not in the queue is counted and ignored, whether it names a completed
  event or a future one.

Counterexamples
---------------

Each counterexample below was found while the models were written. The rule change is in the
models and in the decisions above.

==  ==========================================  ======================================
#   counterexample                              rule change
==  ==========================================  ======================================
1   A queue entry was freed when the enabled    An entry waits until every link has
    links had closed the event. A masked link   closed the event.
    still had it open, so its later marker
    closed the next event on that link.
2   The configuration count of an event was     The count is held until every link has
    released when its enabled links had         closed the event.
    closed. Two commits then copied a mask
    that enables the link over the bank while
    that masked link still had the event open.
3   A commit was taken in the cycle of a        The lock compares the counter's next
    pretrigger. The event took the old bank,    value, which includes the increment of
    whose counter was still zero when the lock  stage 1.
    was tested, so the bank was copied while
    the event was live.
4   Pretriggers in two consecutive cycles both  Stage 0 treats a processed event in
    saw the front end free, because the first   stage 1 as holding the front end.
    takes it only in stage 1. Both events were
    processed on one front end.
==  ==========================================  ======================================

Each counterexample should be covered by a directed test in the testbench.

==  ==========================================  ======================================
#   scenario                                    expected outcome
==  ==========================================  ======================================
1   Link 1 is masked in event A's               A's marker on link 1 closes A. B's
    configuration. A is decided and rejected    input closes only at B's own marker
    before link 1 sends A's marker. Event B     on link 1, and B's words are all
    (link 1 enabled) opens, then link 1 sends   counted and buffered for B.
    A's marker, B's words and B's marker.
2   Event A with link 1 masked and link 1       The copy and the second commit wait
    silent is decided and rejected. A commit    until link 1 closes A. A's late words
    that enables link 1 is taken, then a        are neither buffered nor tracked. B
    second commit is written. Link 1 then       carries the configuration ID of the
    sends two words and A's marker, and event   first commit.
    B opens.
3   With no event live, commit is written and   The event carries the configuration
    a pretrigger arrives in the first cycle     ID from before the commit, its
    the commit is taken.                        decision uses that configuration, and
                                                the old bank is copied only after the
                                                event's input has closed and its last
                                                reader is done.
4   With the front end and both back-end        The first event is processed. The
    banks free, pretriggers arrive in two       second gets a contribution word with
    consecutive cycles.                         the not-processed flag and no tracks.
==  ==========================================  ======================================

What is left out
----------------

We cut the models down until each run finished well within five minutes. The message model first
had two buffer slots and took 3,031,274 states and 459 s of CPU time (306 s on eight threads). With
one slot it needs about a quarter of that. The models leave out the following:

* A second buffer slot. Only one event at a time holds a slot, so the model never has two slots
  filling, or one slot filling while another is read out. Slot ownership with several slots is
  proved on the buffer RTL itself (see the formal proofs).
* Ring-order slot allocation, which needs more than one slot.
* Event numbers. Strobes name a queue entry, and a strobe for a number that is not waiting is a
  no-op.
* L2. L1 and L2 use the same matching, so the message model has one strobe level whose accept leads
  to readout.
* Bank contents and software edits. Bank 0 enables both links and bank 1 masks link 1, so every
  commit changes the mask. The software write only checks that its bank is idle.
* The pending commit in the message model, where the commit write and the swap are one step. The
  cycle model covers it.
* Busy and its thresholds. The trigger processor may ignore busy, so pretriggers are never held
  back.
* Words that arrive after a link timed out for their event. The environment abandons the event at
  the timeout.
* Stray markers, segment data, counters, flags, the merger stream and all latencies.

Segment exchange models
-----------------------

We checked the segment exchange of the interface specification in two more models before any of
its RTL was written. ``xchg_lane.m`` models the messages of one lane between two blocks.
``xchg_receiver.m`` models the receiver lane cycle by cycle, because its check stage reads the
awaited event in one cycle while ``ev_open`` writes it, and the sequencer acts on the lane's close
in later cycles. Both have a single lane. Every lane runs the same rules, and the lanes of a side
share only the awaited event and the side AND.

Message model
~~~~~~~~~~~~~

The sender is the collector of one side in block A, and the receiver is the matching lane of the
neighbour, block B. One rule is one message or one step of a unit:

* A pretrigger, sampled by both blocks in the same rule. Each block opens the event or drops it
  (full queue). An opened event is processed when the front end of the block is free, and either
  block may leave it not processed although its front end is free (no back-end bank).
* On the sender, an edge word at a link port, the close of the event by its links, and the
  deadline. All three enter the edge path, a FIFO of two places, and reach the collector in a
  rule of their own. The walk ends once the links have closed and the edge path is empty.
* The collector puts one beat per rule on the wire, which holds one beat.
* The receiver takes the beat on the wire by the rules of section "Receiving" of the interface
  specification. The model has no time, so the timeout may close the awaited event in any state.
  The walk of the receiver ends once the lane has closed the awaited event.
* A reset of either block, or a lane fault on the beat on the wire: a parity error, bit 12 flipped
  (a control beat becomes a data beat, a data beat a header or a marker), bit 31 of a control beat
  flipped, or a header that the receiver takes twice. A run has at most one reset or fault.

Each block starts with its side of the lane enabled or disabled, and a reset disables it, as the
reset value of ``XCHG_ENABLE`` does. Event numbers are kept relative to the next pretrigger and
compared modulo 8. A pretrigger is taken only while every number in the state is within four of
the new one, as the 24-bit numbers are within a timeout. A beat also carries the number of the
event that sent it and, for a data beat, its place in the forward order. The receiver does not read
them, and the checks do.

Cycle model
~~~~~~~~~~~

One rule is one clock edge. The parameters are the inputs of the cycle: the beat at the port (none,
a header with one of three numbers, a data beat, or a marker with a count of zero or one, each with
good or bad parity), a pretrigger with the enable bit of the input, and the end of the walk. The
state holds the ``ev_open`` register, the input register, the lane state of the check stage, the
awaited register with its timer, the six registers from the check stage to the sorter (check
register, two transform stages, two projection stages and the import queue), the ``xin_close``
register of the side and the phase of the sequencer (free, collecting, waiting for ``fe_start``,
walking). An import is presented to the sorter from the last register, seven cycles after its beat
was at the port.

Beside the pipeline the model keeps a reference lane. It applies the rules of section "Receiving"
to each beat in its port cycle, with the awaited event from its pretrigger cycle and the timeout in
its timeout cycle. Its outcome (an import with its index, or a close and how) is registered and
compared with the check stage one cycle later. The timeout falls three cycles after the pretrigger,
far shorter than any real one, so that closes, imports in flight and the next event meet.

Checked properties
~~~~~~~~~~~~~~~~~~

The message model checks these properties:

* No import is delivered into another event. An import must come from the exchange event of the
  awaited number while the front end of the receiver holds that event.
* A lane inside a matching exchange event awaits an event that it has not closed, the awaited
  event is the one in the front end of the receiver, and a lane closes only an open awaited event.
* An event closed clean by its marker has exactly the forwarded words of the sender as imports, at
  their forward indices, and was closed by the marker of the same event on the same settings.
* Clean headers arrive in event order.
* Without a fault or a reset there is no stray beat and no framing, count or capacity error. Every
  such error is explained by a fault or a reset since the last clean header.
* XR-1 on the sender. Every edge word of an enabled output is forwarded or left out of tracking, a
  word is left out past ``EDGE_SEGS`` only under the ``truncated`` flag and after the deadline only
  under the ``deadline`` flag, and a disabled output leaves nothing out. A word from before the
  deadline that reaches a closed exchange event is an error.
* From every state, a state can be reached in which the collector list, the edge path and the wire
  are empty and both front ends are free. This is a liveness property of rumur and also rules out
  deadlock.

The cycle model checks that the check stage gives the outcome of the reference lane in every cycle,
that every import reaches the sorter before ``fe_start`` and belongs to the event in the front end,
and that ``xin_close`` comes once per awaited event, at most eight cycles after the timeout cycle.
With a bound of seven the run fails, so eight is exact. Its liveness property requires that the
front end can always become free.

We also ran each model with a deliberate fault to see that the checks catch it: a timeout that
leaves the lane inside the matching event, a header compare that always matches, a sender reset
that leaves no mark, no bypass from ``ev_open``, and a close sent to the sequencer from the check
stage. Each run failed. Dropping ``import_idle`` from ``fe_start`` is not caught, because once the
close follows the last import through the datapath the one-register queue is empty at the close.

Sizes
~~~~~

=========================  =====================  =====================
item                       ``xchg_lane.m``        ``xchg_receiver.m``
=========================  =====================  =====================
lanes                      1                      1
event numbers              modulo 8, window 4     modulo 8, window 3
``EDGE_SEGS``              1                      1
edge words per event       2                      not modelled
collector list             2                      not modelled
edge path                  2                      not modelled
beats on the wire          1                      one per cycle
resets and lane faults     one per run            any beat in any cycle
timeout                    any time               3 cycles
datapath registers         not modelled           6
=========================  =====================  =====================

Two edge words with one forward place are the smallest case with truncation. With two list
entries an exchange event waits behind an earlier one, and a stale header meets the awaited event.

Counterexamples
~~~~~~~~~~~~~~~

The models found five counterexamples in the specification as it was written. Each became a rule
in the interface specification or the microarchitecture and a row of the design review with its
owed test, and the models in ``model/`` hold the fixes.

====  ==============  ======================================================  ==========
id    model           counterexample                                          states
====  ==============  ======================================================  ==========
XM-1  message         a word from before the deadline reaches the collector   600
                      after the marker was queued
XM-2  message with    an event closes clean on both sides on different        2,111,383
      the commit      settings
XM-3  cycle           a header in the cycle of its own pretrigger is dropped  728
                      as unawaited
XM-4  cycle           a marker at the port in the timeout cycle is dropped    572
                      after the timeout
XM-5  cycle           an import reaches the sorter after ``fe_start``         3,198
====  ==============  ======================================================  ==========

The last column gives the states explored when the error was found.

Decisions
~~~~~~~~~

The specification left these points open, and they are now written into it:

* Pretrigger numbers increase modulo 2^24, gaps allowed, and a number does not come again within
  2^23 pretriggers. Without this no match by number can keep imports in their event.
* The ``deadline`` flag means that the exchange event was closed at the deadline, not that a word
  was left out. The marker cannot wait for words that may never come.
* A beat at the port in the timeout cycle is handled before the timeout, so a data beat of the
  matching exchange event is still imported.
* The edge path keeps port order, and everything of one event reaches the collector before the
  first edge word of the next processed event, which is pretriggered only after the walk.

Two points are choices of the models only. A reset is one rule, and a pretrigger while a block is
in reset is a drop in that block. After a close the lane awaits no event, whether the awaited
register still holds the closed event or not.

What is left out
~~~~~~~~~~~~~~~~

* The scheduled commit and the late swap. An earlier version of the message model had a host that
  writes ``COMMIT_AT`` to each block in turn and a shadow that can be locked at the due
  pretrigger, and it found XM-2. Without lane faults it needed 7.1 million states against 296,200
  without the commit, and with the faults it did not finish in five minutes, so the commit was cut.
  The compare of ``cfg_id`` in the receiver stays in the model.
* More than one lane, the side AND and the other side. The lanes of a side share the awaited event,
  which both models have, and the AND only waits for the last lane.
* Time in the message model. The timeout may come at any time, so the model shows that an early or
  late neighbour does no harm, not that a healthy one beats the timeout. ``D_MAX`` is arithmetic of
  the specification and is not checked by a model.
* Two resets or faults in one run, and the counters, status bits and the late flag, which the checks
  do not need.
* The lane FIFO of the collector, the half-chamber order of the two links of a layer, the transform,
  the projection and the import store. In the cycle model the import queue is one register, so its
  ``2 * EDGE_SEGS`` entries and their drain at two per cycle are left out.
* The links in the cycle model. They close the event at once, so the exchange input alone decides
  when the input of the event closes. A reset of the receiver is the start state of the cycle
  model, which takes any beat from the first cycle on.

Results
-------

The figures are those of ``make model``.

=====================  ==========  ===========  ========  =========
model                  states      rules fired  run time  result
=====================  ==========  ===========  ========  =========
``lifecycle.m``        820,922     4,188,401    27 s      no error
``commit_cycle.m``     34,464      943,768      10 s      no error
``xchg_lane.m``        4,163,956   19,971,127   116 s     no error
``xchg_receiver.m``    7,007       205,803      5 s       no error
=====================  ==========  ===========  ========  =========

The whole of ``make model`` took 169 s including the four builds, and 234 s of CPU time, on a
shared machine with a load average of about 8 on eight cores. An earlier run of the two lifecycle
models on eight threads at a load average above 60 took 139 s and 46 s.
