Timmins-TTP coverage
====================

We measure line and branch coverage of the RTL in ``rtl/`` and ``rtl/common/`` with Verilator over
the whole suite of ``dv/tests.txt``, together with the cover points of the testbenches. The macro
models in ``rtl/common/macros/``, the testbenches, the reference model, the formal harnesses and
Verilator's own ``verilated_std.sv`` are instrumented as well. They are not design code, so they
are left out of the line and branch figures.

Metrics
-------

Every testbench is built with ``--coverage-line --coverage-user``, and every test writes its own
data file. Verilator instruments procedural code only and places two kinds of design points:

* A line point on every statement block (the body of an ``always`` or ``initial`` block, of a
  ``case`` item or of an ``if`` arm), which stands for the source lines of its statements.
* A branch point on both arms of every ``if`` and of every conditional operator, continuous
  assignments included. An ``if`` without ``else`` still gets an else point.

Continuous assignments carry no line points, which is why ``tt_top.sv`` has few lines and
``tt_pkg.sv`` none. Verilator reports ``case`` items as line points, and we count them as branches
as well.

A cover point is any point of type ``user`` or ``covergroup`` in the data, which includes every bin
of a covergroup and every ``cover property``. The points are read from the data without a list, so
a new covergroup counts as soon as a test samples it. A bin is hit when any test hit it.

The requirement is 90 % for each of the four figures below.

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

Instrumented builds used to pass ``-Wno-UNOPTFLAT``, because with coverage counters in place
Verilator reported the round-robin arbiter of the finder as ``UNOPTFLAT``. The arbiter has since
been removed (every lane has its own port to the remover). Every unit testbench and the six
top-level builds now verilate with counters, ``-Wall`` and no such option without a warning, so it
is no longer passed.

One run for tests and coverage
------------------------------

``make test`` runs the suite once with coverage counters in ``build/cov``. At the end the runner
writes ``build/cov/run.json`` with the result of every test, its data file and a digest of every
file in ``rtl/``, ``dv/`` and ``formal/``. ``make coverage`` uses the data of that run when it was
the whole suite at seed 0 and the digest still matches, and otherwise runs the suite itself first.
A run with ``--filter`` or ``--seed`` never stands for the suite. CI calls ``make test`` and then
``make coverage``, so the suite runs once.

Both targets take the tier of the run, ``TIER=ci`` by default. CI's tier leaves out the 21 tests
tagged ``@regress`` in ``dv/tests.txt`` (README.md, "CI and regress"), and its coverage is measured
on that run in ``build/cov`` against the same 90% and every cover point. ``make regress`` runs the
tier ``all`` into ``build/cov-all`` and reports its own figures from there, beside CI's. The
manifest names its tier, and ``make coverage`` does not take the run of one tier for the other.

``make coverage`` merges the data files with ``verilator_coverage`` and prints the figures per RTL
file, the four figures of the requirement, every RTL point that was hit in no instance and is not
excluded, and the cover points. It also writes the RTL records alone to ``build/cov/rtl.dat``, an
annotated copy of the sources to ``build/cov/annotated`` and an LCOV file to
``build/cov/coverage.info``.

The target fails in any of these cases:

* A figure is under 90 %.
* A cover point is neither hit nor excluded.
* An exclusion has no reason, matches no point or excludes a point that was hit.
* A test of the list failed (known failures excepted), passed without writing its data or was not
  run.
* The data could not be merged or read.

Exclusions
----------

Exclusions are listed in ``dv/coverage_exclusions.txt``, one per line. A design point is named by
its file and line and by its arm as Verilator names it (``block``, ``if``, ``else``, ``elsif``,
``cond_then``, ``cond_else`` or ``case``), followed by the reason. A cover point is named
``cover NAME``, where ``NAME`` is the hierarchical name of the bin in the data, followed by the
reason. A reason has at least three words. An exclusion takes its point out of every figure in
every instance.

===========================  =====  ===========================================================
point                        arm    reason
===========================  =====  ===========================================================
``tt_cfg.sv:410``            case   unreachable, the decode answers field 3 of a condition with
                                    an error, so no banked write carries it
``tt_meb.sv:248``            case   unreachable, three of the eight slot state codes are never
                                    loaded
``tt_meb.sv:703``            case   unreachable, the eighth readout state code is never loaded
``tt_outfmt.sv:121``         case   unreachable, three of the eight formatter state codes are
                                    never loaded
``tt_zsel.sv:290``           if     unreachable, the two links of a layer store at most
                                    ``2 * SEGS_PER_LINK`` segments and the imports of both sides
                                    at most ``2 * EDGE_SEGS``, which is ``DEPTH``, and the
                                    assertion on ``total`` checks it
``tt_fit.sv:46``             if     ``sat16`` saturating high, taken by ``fit_extreme`` but not
                                    counted by the simulator
``tt_fit.sv:47``             if     ``sat16`` saturating low, taken by ``fit_extreme`` but not
                                    counted by the simulator
``tt_dedup_alloc.sv:211``    else   unreachable, the prefix sums cover every request because the
                                    pool holds ``LINKS * SEGS_PER_LINK / 4 + 7P`` slots, and the
                                    assertion on ``short`` checks it
===========================  =====  ===========================================================

The default of the single banked registers in ``write_cfg`` was excluded as well while only those
five addresses reached it. With the exchange registers, ``XCHG_ENABLE`` and ``XCHG_DEADLINE`` reach
it too, so it is covered and no longer excluded.

The two points of ``sat16`` are a measurement error. Verilator 5.052 never counts the then arm of
an ``if`` inside a function when that arm is a ``return``, even when it is taken. We reproduced
this on a small function. ``fit_extreme`` saturates every stage at both signs and prints the
counts.

Results
-------

We ran ``make test`` and ``make coverage COVERAGE_ARGS=--no-rerun`` on a clean clone of the
released tree. All 131 tests passed, and the report gave these figures with the nine exclusions
of ``dv/coverage_exclusions.txt``:

==========================  =======================  ==========================
figure                      any instance             per instance
==========================  =======================  ==========================
lines                       100.0 % (1,349)          98.6 % (8,898 of 9,021)
branches                    100.0 % (626)            97.1 % (9,293 of 9,566)
cover points                31 of 31
==========================  =======================  ==========================

The clean-clone run of ``.ci/run`` just before it failed this step on two exclusions whose lines
the ``VERSION`` register had moved and on the access-cycle bin of
``commit_cg.commit_meets_pretrigger``, which no test reached. The exclusions now name the moved
lines. ``top_reconfig_pinned`` reached the bin through its seed, which lands two of its randomly
pinned pretriggers in the access cycle. ``top_commit_at_pretrigger`` now pins a pretrigger to every
commit it makes, five in the access cycle and five in the cycle after, so both bins of
``commit_cg.commit_meets_pretrigger`` no longer depend on a seed.

The two saturation points of the link input (``tt_link_input.sv:176`` and ``:179``, the idle timer
and the event age held at their maximum) are taken by ``link_input_timer_saturation``. The test
opens an event with ``TIMEOUT`` and ``EVENT_LIMIT`` both 0 and keeps the link silent for 69,536
cycles. It checks that the event stays open and closes it at its marker, then checks that the next
event closes by a timeout of 40 cycles. With this test the three tests of the link input testbench
hit every line and branch of ``tt_link_input.sv``
(``python3 dv/run_tests.py --coverage --filter '^link_input'``).

The projection of the link input sits in ``tt_projection.sv``, which the exchange receiver will
share. A local segment never reaches the limits of yproj, so the link input tests leave the clamp of
yproj untaken by any segment. ``projection`` drives the unit alone with every combination of the
extremes of its 14-bit y, 8-bit deflection and both constants, then with 20,000 random segments, and
checks each result against the formula of the interface specification (section "Transform and
projection"). It takes both limits of yproj and of alpha hundreds of times each, and with it every
line and branch of ``tt_projection.sv`` is hit
(``python3 dv/run_tests.py --coverage --filter '^(link_input|projection)'``).
