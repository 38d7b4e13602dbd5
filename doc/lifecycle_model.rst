Event lifecycle model
=====================

We checked the event lifecycle in Murphi before the RTL of the sequencer, the buffer and the
configuration was written. The models are in ``model/`` and run with the rumur model checker.
``make model`` builds every model, compiles the generated C with ``gcc -O2 -mcx16`` and fails on
any violated invariant, error statement or liveness property. It stops a run after ten minutes.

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

Results
-------

The figures are those of ``make model``.

===================  ==========  ===========  ========  =========
model                states      rules fired  run time  result
===================  ==========  ===========  ========  =========
``lifecycle.m``      820,922     4,188,401    139 s     no error
``commit_cycle.m``   34,464      943,768      46 s      no error
===================  ==========  ===========  ========  =========

The whole of ``make model`` took 243 s including both builds, and 84 s of CPU time. It ran on eight
threads of a shared machine with a load average above 60 on eight cores, so on an idle machine both
models should need well under a minute. The message model alone needs about 65 s of CPU time.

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
