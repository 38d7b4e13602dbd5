Timmins-TTP coverage
====================

We measure line and branch coverage of the RTL in ``rtl/`` and ``rtl/common/`` with Verilator 5.052
over the tests of ``dv/tests.txt``. The macro models in ``rtl/common/macros/``, the testbenches, the
reference model, the formal harnesses and Verilator's own ``verilated_std.sv`` are instrumented as
well, but they are not design code and are left out of the figures. The requirement is 90 % of lines
and 90 % of branches.

Metrics
-------

``make coverage`` builds each testbench with ``--coverage-line --coverage-user`` through
``dv/run_tests.py --coverage``, writes one data file per test and merges them with
``verilator_coverage``. Verilator instruments procedural code only. It places:

* a line point on every statement block (the body of an ``always`` or ``initial`` block, of a
  ``case`` item or of an ``if`` arm), standing for the source lines of its statements;
* a branch point on both arms of every ``if``, where an ``if`` without ``else`` still gets an else
  point, and on both arms of every conditional operator, continuous assignments included.

Continuous assignments carry no line points, which is why ``tt_top.sv`` has few lines and
``tt_pkg.sv`` none. We count a source line as covered when a line point that contains it was hit in
any instance of the module, and a branch when its point was hit in any instance. ``case`` items are
line points in Verilator, and we count them as branches as well.

``verilator_coverage --report summary`` counts every point once per instance. It is the stricter
figure for units with many instances (``tt_link_input``, ``tt_zsel``, ``tt_finder``), and we give it
for the RTL as a whole.

What was run
------------

We ran ``make coverage`` on a copy of the tree. It built the twelve unit testbenches but failed on
the three top-level ones. With coverage counters in place, Verilator reports the arbiter of
``tt_finder`` (the ``always_comb`` that copies ``cand_ready_i`` into ``pop_ready``) as
``UNOPTFLAT``, and ``-Wall`` makes that an error. The build without coverage does not warn. We built
the three top-level testbenches by hand with the command line of ``dv/run_tests.py --coverage`` plus
``-Wno-UNOPTFLAT``. To fit the time, these and the ``dedup`` testbench were compiled with
``OPT_FAST=-O0``, which changes neither the points nor their counts, and we stopped the target while
it was still compiling ``dedup`` at the default optimization. We ran every test with the command
line and seed that ``dv/run_tests.py`` uses and merged the data files with the commands of the
target, because the target stops at the first failing test before it merges.

===================================  =====  ======  ======  =========================================
testbenches                          tests  passed  failed  built by
===================================  =====  ======  ======  =========================================
unit testbenches in ``dv/unit``      54     54      0       ``make coverage``
``dv/tb``                            31     26      5       by hand, ``-Wno-UNOPTFLAT``
``dv/tb/l4s16e4``                    3      3       0       by hand, ``-Wno-UNOPTFLAT``
``dv/tb/l8s128e32``                  5      4       1       by hand, ``-Wno-UNOPTFLAT``
===================================  =====  ======  ======  =========================================

A failing test ends in ``$stop`` and writes no data file, so it adds nothing to the figures. These
tests failed on the copy we measured:

* ``top_dr4_dense_tracks``, ``top_dr5_back_to_back``, ``top_busy_ignored`` and ``top_l8_dr6_turn``
  stop at the first clock edge (1 ns) on the read address assertion of the ``tt_ram_1r1w`` in
  ``tt_outfmt``, while the read and write pointers still hold their random initial values. The
  assertion is not gated by reset, so the failure depends on the seed.
* ``top_r2_dense_lanes`` measures a latency of 225 cycles for 192 candidates in one channel, above
  its limit of 192.
* ``top_dr7_unprocessed_commit`` reports stray words on link 7.

Results
-------

The figures per RTL file come from ``make coverage`` with the changes described above, over every
test that passed:

===============================  =========  =======  ========  =======
file                             lines      covered  branches  covered
===============================  =========  =======  ========  =======
``rtl/common/tt_axis_slice.sv``  10/10      100.0 %  6/6       100.0 %
``rtl/common/tt_fifo.sv``        10/10      100.0 %  18/18     100.0 %
``rtl/common/tt_ram_1r1w.sv``    10/10      100.0 %  6/6       100.0 %
``rtl/common/tt_ram_sp.sv``      10/10      100.0 %  6/6       100.0 %
``rtl/common/tt_reset_sync.sv``  1/1        100.0 %  2/2       100.0 %
``rtl/tt_cfg.sv``                182/184    98.9 %   72/74     97.3 %
``rtl/tt_decision.sv``           100/100    100.0 %  51/51     100.0 %
``rtl/tt_decision_popcount.sv``  19/19      100.0 %  4/4       100.0 %
``rtl/tt_dedup.sv``              159/159    100.0 %  67/68     98.5 %
``rtl/tt_event_seq.sv``          141/141    100.0 %  74/74     100.0 %
``rtl/tt_finder.sv``             21/21      100.0 %  34/34     100.0 %
``rtl/tt_finder_lane.sv``        91/91      100.0 %  26/26     100.0 %
``rtl/tt_fit.sv``                91/91      100.0 %  12/14     85.7 %
``rtl/tt_fit_tables.sv``         34/34      100.0 %  24/24     100.0 %
``rtl/tt_link_input.sv``         96/96      100.0 %  28/30     93.3 %
``rtl/tt_meb.sv``                149/151    98.7 %   100/102   98.0 %
``rtl/tt_meb_seg_ring.sv``       18/18      100.0 %  6/6       100.0 %
``rtl/tt_outfmt.sv``             85/86      98.8 %   66/67     98.5 %
``rtl/tt_top.sv``                14/14      100.0 %  0/0       none
``rtl/tt_zsel.sv``               51/51      100.0 %  27/28     96.4 %
total                            1292/1297  99.6 %   629/640   98.3 %
===============================  =========  =======  ========  =======

Both requirements are met. Counted per instance, ``verilator_coverage --report summary`` gives
97.9 % of lines (4,793 of 4,897 points) and 96.1 % of branches (5,274 of 5,490) for the RTL alone.

The target as it stands reports the whole merge, which also counts the testbenches, the model, the
formal harnesses, the macro models and ``verilated_std.sv``. On the same data it gives 92.7 % of
lines (6,434 of 6,941 points) and 85.4 % of branches (7,020 of 8,224), so the branch figure falls
below 90 % through testbench code alone. The target should report ``rtl.dat``, a copy of the merge
that keeps only the records of files under ``rtl/`` outside ``rtl/common/macros/``.

Uncovered points
----------------

Every point missed by all instances is listed below.

==========================  ==============================================  ================================================================
point                       arm                                             judgement
==========================  ==============================================  ================================================================
``tt_cfg.sv:297``           ``default`` of the condition field              unreachable, the decode answers field 3 of a condition with an error, so no banked write carries it
``tt_cfg.sv:312``           ``default`` of the single banked registers      unreachable, only the five single banked addresses reach this ``case``
``tt_meb.sv:247``           ``default`` of the slot state                   unreachable, three of the eight codes are never loaded
``tt_meb.sv:699``           ``default`` of the readout state                unreachable, the eighth code is never loaded
``tt_outfmt.sv:121``        ``default`` of the formatter state              unreachable, three of the eight codes are never loaded
``tt_zsel.sv:156``          channel count above ``DEPTH``                   unreachable, a layer's two links store at most ``2 * SEGS_PER_LINK`` segments, which is ``DEPTH``, and the assertion on ``total`` checks it
``tt_dedup.sv:162``         accept while the slot class is empty            reachable, needs more live candidates in one bank than a slot class holds, missing test
``tt_link_input.sv:177``    idle timer saturated                            reachable with ``TIMEOUT`` = 0 and an open event silent for 65,535 cycles, missing test
``tt_link_input.sv:180``    event age saturated                             reachable with ``EVENT_LIMIT`` = 0 and an event open for 65,535 cycles, missing test
``tt_fit.sv:41``            ``sat16`` saturates high                        covered by ``fit_extreme``, not counted by Verilator (see below)
``tt_fit.sv:42``            ``sat16`` saturates low                         covered by ``fit_extreme``, not counted by Verilator (see below)
==========================  ==============================================  ================================================================

The two points of ``sat16`` are a measurement error. Verilator 5.052 never counts the then arm of an
``if`` inside a function when that arm is a ``return``, even when it is taken, and we reproduced
this on a small function. ``fit_extreme`` saturates every stage at both signs and prints the counts.
Giving ``sat16`` a single ``return`` at its end would make the points count, and a waiver works as
well.

The six unreachable points can be excluded with the reason given. The ``tt_dedup`` and
``tt_link_input`` points need new tests:

* ``dedup``: a test that keeps more disjoint candidates live in one bank than a slot class holds (65
  or 66 at the default build) and checks that ``cand_ready_o`` falls, that no candidate is lost and
  that the channel resumes once slots are freed;
* ``link_input``: a run with ``TIMEOUT`` and ``EVENT_LIMIT`` both 0 and an event held open for more
  than 65,535 cycles without a word, which saturates both timers and must not close the event.
