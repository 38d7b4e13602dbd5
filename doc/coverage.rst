Timmins-TTP coverage
====================

We measure line and branch coverage of the RTL in ``rtl/`` and ``rtl/common/`` with Verilator over
the whole suite of ``dv/tests.txt``, and the cover points of the testbenches. The macro models in
``rtl/common/macros/``, the testbenches, the reference model, the formal harnesses and Verilator's
own ``verilated_std.sv`` are instrumented as well, but they are not design code and are left out of
the line and branch figures.

Requirements
------------

``make coverage`` fails when any of the following holds:

* a figure of the table below is under 90 %;
* a cover point is not hit and not excluded;
* an exclusion has no reason, matches no point, or excludes a point that was hit;
* a test of the list failed (known failures excepted), passed without writing its data, or was not
  run;
* the data could not be merged or read.

============================  ====================================================================
figure                        counted as
============================  ====================================================================
lines                         source lines of the RTL, covered when a line point that contains
                              them was hit in any instance
branches                      branch points and ``case`` items of the RTL, covered when hit in
                              any instance
line points per instance      every line point once per instance, as ``verilator_coverage``
                              counts them
branch points per instance    every branch point once per instance
============================  ====================================================================

Metrics
-------

Every testbench is built with ``--coverage-line --coverage-user`` and every test writes its own
data file. Verilator instruments procedural code only. It places:

* a line point on every statement block (the body of an ``always`` or ``initial`` block, of a
  ``case`` item or of an ``if`` arm), standing for the source lines of its statements;
* a branch point on both arms of every ``if``, where an ``if`` without ``else`` still gets an else
  point, and on both arms of every conditional operator, continuous assignments included.

Continuous assignments carry no line points, which is why ``tt_top.sv`` has few lines and
``tt_pkg.sv`` none. ``case`` items are line points in Verilator, and we count them as branches as
well.

A cover point is any point of type ``user`` or ``covergroup`` in the data, which is every bin of a
covergroup and every ``cover property``. They are read from the data without a list, so a new
covergroup is counted as soon as a test samples it. A bin counts as hit when any test hit it.

Instrumented builds used to pass ``-Wno-UNOPTFLAT``, because with coverage counters in place
Verilator reported the round-robin arbiter of the finder as ``UNOPTFLAT``. The arbiter has since
been removed (every lane has its own port to the remover). Every unit testbench and the six
top-level builds now verilate with counters, ``-Wall`` and no such option without a warning, so it
is no longer passed.

One run for tests and coverage
------------------------------

``make test`` runs the suite once, with coverage counters, in ``build/cov``. At its end the runner
writes ``build/cov/run.json`` with the result of every test, its data file and a digest of every
file in ``rtl/``, ``dv/`` and ``formal/``. ``make coverage`` takes the data of that run when it was
the whole suite at seed 0 and the digest still matches, and otherwise runs the suite itself first.
A run with ``--filter`` or ``--seed`` never stands for the suite. CI calls ``make test`` and then
``make coverage``, so the suite runs once.

``make coverage`` merges the data files of the run with ``verilator_coverage``, reads the merged
file and prints the figures per RTL file, the four figures of the requirement, every RTL point hit
in no instance and not excluded, and the cover points. It also writes ``build/cov/rtl.dat`` (the
RTL records alone), an annotated copy of the sources in ``build/cov/annotated`` and an LCOV file,
``build/cov/coverage.info``.

Exclusions
----------

Exclusions live in ``dv/coverage_exclusions.txt``, one a line. A design point is named by its file
and line and by its arm as Verilator names it (``block``, ``if``, ``else``, ``elsif``,
``cond_then``, ``cond_else`` or ``case``), followed by the reason. A cover point is named
``cover NAME``, where ``NAME`` is the hierarchical name of the bin in the data, followed by the
reason. A reason has at least three words. An exclusion takes its point out of every figure in
every instance.

========================  =====  ============================================================
point                     arm    reason
========================  =====  ============================================================
``tt_cfg.sv:297``         case   unreachable, the decode answers field 3 of a condition with an
                                 error, so no banked write carries it
``tt_cfg.sv:312``         case   unreachable, only the five single banked addresses reach this
                                 ``case``
``tt_meb.sv:247``         case   unreachable, three of the eight slot state codes are never
                                 loaded
``tt_meb.sv:699``         case   unreachable, the eighth readout state code is never loaded
``tt_outfmt.sv:121``      case   unreachable, three of the eight formatter state codes are never
                                 loaded
``tt_zsel.sv:156``        if     unreachable, the two links of a layer store at most
                                 ``2 * SEGS_PER_LINK`` segments, which is ``DEPTH``, and the
                                 assertion on ``total`` checks it
``tt_fit.sv:41``          if     ``sat16`` saturating high, taken by ``fit_extreme`` but not
                                 counted by the simulator
``tt_fit.sv:42``          if     ``sat16`` saturating low, taken by ``fit_extreme`` but not
                                 counted by the simulator
========================  =====  ============================================================

The two points of ``sat16`` are a measurement error. Verilator 5.052 never counts the then arm of
an ``if`` inside a function when that arm is a ``return``, even when it is taken, and we reproduced
this on a small function. ``fit_extreme`` saturates every stage at both signs and prints the counts.

Results
-------

No run of ``make coverage`` over the whole suite has finished on the current tree yet, so the
target has not given its figures. The last figures came from a run whose top-level builds and
merge were done by hand, before the target counted the RTL alone: 99.6 % of lines and 98.3 % of
branches, or 97.9 % and 96.1 % counted per instance. They include neither the exclusions nor the
test below.

The two saturation points of the link input (``tt_link_input.sv:177`` and ``:180``, the idle timer
and the event age held at their maximum) are taken by ``link_input_timer_saturation``. It opens an
event with ``TIMEOUT`` and ``EVENT_LIMIT`` both 0, keeps the link silent for 69,536 cycles, checks
that the event stays open and closes it at its marker, then checks that the next event closes by a
timeout of 40 cycles. With this test the three tests of the link input testbench hit every line
and branch of ``tt_link_input.sv`` (``dv/run_tests.py --coverage --filter '^link_input'``).

Accepting a candidate while its slot class is empty in ``tt_dedup.sv`` is reachable and still
has no test. It needs more live candidates in one bank than a slot class holds, and the remover
is being redesigned there, so the point is left uncovered and not excluded.
