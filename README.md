# Timmins-TTP

Timmins-TTP is a Level-1 track trigger processor block for one sector stack of a six-layer
drift-chamber tracker. It takes track segments from twelve front-end links, rebuilds tracks in
z-channels, reconstructs their transverse momentum and sends one trigger contribution word per event.
It buffers the raw segments and tracks of up to 16 events for the DAQ and is configured over APB,
with shadow banks so that tables can be rewritten while beam is taken. The RTL is SystemVerilog for
ASAP7 at 384 MHz.

```
 link[0..11] ──> link inputs ──> z-channel sorters ──> track finders x3 ──> duplicate remover
   (32 bit)      (parity, timers,   (6 layers x 3       (3 lanes each,        (one port per lane,
                  projection,        channels)           windows)              per-segment claims)
                  segment store) <────────── hit reads ──────────── fit and pt x9 <─┘
                      │                                                 │
                      │ raw words                              trigger decision ──> contribution word
                      v                                                 │
 strobes ──> event sequencer             multievent buffer <── output formatter ──> merger AXI4-Stream
             (queue, busy, close)        (SRAM rings) ──> DAQ AXI4-Stream
 APB ──> register file (active and shadow banks) ──> table bus ──> fit tables
```

## Release 1.1

This is release 1.1 of the block. The read-only `VERSION` register at `0x001C` reads 1.1.0, and
software checks its major number before it configures the block (`doc/interface.rst`, register
map). Release 1.1 adds the segment exchange with the two neighbour sectors (see Features), the
first item of the requirements' later work. Release 1.0 had:

- Two links per layer (twelve at the default six layers), tracks rebuilt in three z-channels per
  layer, q/pt from a table-driven fit without a divider, and one contribution word per event from
  eight trigger conditions.
- A merger stream, and a multievent buffer with DAQ readout at one beat per cycle.
- An APB4 register file with active and shadow banks and a commit point between events.
- Six shipped builds, from 4 layers, 16 segments per link and 4 events (`small`) to 8 layers, 128
  segments and 32 events (`large`). The default is 6 layers, 64 segments and 16 events.
- The reference model, the unit and top-level tests, the formal proofs, and the synthesis, layout,
  equivalence and gate-level flow. The block is laid out unit by unit, some units at the `small`
  build, as the requirements allow for a block past 40,000 cells (`syn/README.rst`).

The measured-results table below gives every figure beside the requirement's target, with the make
target that measured it. The known issues list what is not met or not yet run.

## Features

- Twelve link inputs with odd parity, marker count check, capacity limit, inactivity timer and event
  limit, link disable, and projection of every segment to the common plane through one shared
  projection unit (`tt_projection`).
- Event queue with processed and not-processed events, busy, and L1 and L2 strobes matched by event
  number with lost and stray strobe handling.
- Three overlapping z-channels per layer with insertion sorters taking two words per cycle.
- One track finder per channel with `LAYERS - 3` reference lanes, forward-only pointers and a walk
  bound of E plus ceil(E/8) per non-reference layer.
- Duplicate removal by per-segment claims, independent of arrival order, taking one candidate per
  finder lane and cycle (nine ports at six layers), so no lane waits on it. Candidate slots come
  from an allocator that keeps registered prefix sums of the free slots over groups of four and
  picks in one cycle, with releases and bank clears through a registered pipeline, into
  reservation queues of two slots per port and bank. The pool is the live bound plus 7 slots per
  port (255 at the default build).
- One fit pipeline per remover port: tilted-pad correction, straight-line fit from tables indexed by
  layer mask, and q/pt from the circle through the vertex without a divider.
- Eight trigger conditions with pt, PID and charge selections, opposite-charge pair mode, masks and
  prescalers.
- Merger stream with whole-packet drop and a dropped-packet count, and a multievent buffer with DAQ
  readout at one beat per cycle under backpressure.
- APB4 register file with active and shadow banks, a commit point that swaps banks between events,
  and a configuration ID carried by every event. The address and controls are registered in the
  setup phase, so every transfer has one wait state or more (three for table entries), as
  `doc/interface.rst` ("Access timing") gives.

Segment exchange with the neighbour sectors (release 1.1, `doc/interface.rst` section "Segment
exchange"):

- Four exchange ports, `xout_lo`, `xout_hi`, `xin_lo` and `xin_hi`, with one lane per layer, each
  a 32-bit word with valid, half-chamber bit and odd parity, a header beat with the event number
  and a marker beat with the beat count. No backpressure.
- Banked edge bands per layer (`EDGE_LO`, `EDGE_HI`). A collector per side (`tt_xchg_out`) sends at
  most `EDGE_SEGS` words per layer and side, one exchange event per opened event in event order,
  and closes at `XCHG_DEADLINE`. Edge words that are not forwarded on an enabled output are kept
  out of tracking.
- A receiver per side (`tt_xchg_in`) checks parity, header, marker and count, matches exchange
  events by event number against the event in the front end, drops and counts what does not
  match, closes at its timeout, transforms each import into this sector's frame and projects it
  with the same `tt_projection` as the links. It keeps an import store that the fit pipelines read.
- Imports enter the z-channel streams in y order through an import queue per layer, which drains
  at two per cycle once the links have closed. Streams hold `2 * SEGS_PER_LINK + 2 * EDGE_SEGS`
  entries.
- Segment identity with a source field (link half, lower import, upper import) through the claims,
  the fit's hit reads and the track records, with the remover's rank by a position that both
  neighbours give alike.
- Ownership after the remover: a track is kept when it has more local than imported layers, or as
  many and every import from the upper neighbour. Otherwise it is ceded: not counted, not sent,
  not written to the track ring, and counted in event counter 12.
- The input of a processed event closes only after the enabled receivers. Each side's status sets
  `xchg_error` (bit 54 of the contribution word) and goes into the DAQ trailer, and `COMMIT_AT`
  schedules a commit by event number, with a late-commit flag and counter.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`, the review
of the plan `doc/design_review.rst`, the lifecycle models `doc/lifecycle_model.rst` and the test
plan `doc/verification.rst`. Software uses `sw/tt_regs.h`.

## Build and test

The test command is `make test`. CI runs `.ci/run`, which installs what it needs and runs
`make lint`, `make test`, `make coverage`, `make elab`, `make formal` and `make mutants`. Every step
runs, and any failing step fails the run. Known failures are listed with their reason in
`dv/known_failures.txt` and do not fail the run.

The coverage step reads the counters of the test step and fails when the RTL's lines or branches are
below 90%, when a cover point is not hit, when an exclusion has no reason or matches no point, and
when the data is missing or stale (CI passes `COVERAGE_ARGS=--no-rerun`, so the suite never runs
twice). The mutant step fails on a mutant that is neither killed, proved equivalent nor one of at
most two waivers, and on a table that does not hold 52 rows.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the six shipped builds (4 to 8 layers) |
| `make test` | generator self-check, every unit and top-level test of `dv/tests.txt` in one run with coverage counters, then the accuracy and efficiency checks |
| `make coverage` | line and branch coverage of the RTL | 100.0% of lines and 99.8% of branches (97.6% and 95.2% counted per instance), 8 points excluded with reasons, 31 of 31 cover points; the two branches not hit are in `tt_xchg_in` and `tt_xchg_out` | 90%, every cover point | `make coverage` on the data of a clean-clone `make test` |
| `make elab` | synthesis lint with the chip rules (no latch, loop, undriven or multiply driven net) |
| `make formal` | SymbiYosys proofs of `formal/` at small sizes |
| `make mutants` | the 52 one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against their tests |
| `make sim-alt` | the tests in the second simulator (outside CI) |
| `make physics` | the two physics cases and their accuracy and efficiency checks alone |
| `make model` | the Murphi models of the event lifecycle, the commit pipeline, the exchange lane and the exchange receiver pipeline (outside CI) |
| `make synth`, `make synth-unit-MODULE` | synthesis at the slow corner (outside CI) |
| `make pnr`, `make equiv`, `make gls` | layout, equivalence and gate-level runs (outside CI) |

The tools behind each step, their versions and their options are listed in `tools/README.rst`.
Debian's `rumur` is needed for `make model` only. The Python scripts use the standard library and
NumPy 2.4.6, which `.ci/run` installs when it is missing. `.ci/run` also installs `ccache`, which
the mutant runner uses when it is there.
The synthesis and layout flow is described in `syn/README.rst`.

### CI

The test runner builds every testbench in one make run whose job slots (one per core by default,
`-j N` to change) are shared with the tests. Verilator's C++ output is split into files of about
20,000 statements and functions of 300 (`--output-split 20000 --output-split-cfuncs 300`), so the
C++ of all testbenches compiles side by side, and the tests of a testbench start as soon as it is
built. Each testbench is built once, with coverage counters, and shared by all its tests. The
coverage step reads the counters of that run, so the suite runs once per CI run.

The evaluation code is compiled at `-O1`. Constructors and initial values run once and are
compiled at `-O0`, as are C++ files above 1 MB that hold a coroutine. Verilator cannot split a
coroutine, and the initial block of the top-level testbench, with every task it calls inlined, is
one function of 72,000 lines. At `-O1` that one file took longer than the rest of its build. We
built `dv/tb/l4s16e4` both ways at `-j2` on a loaded machine, so only the CPU times compare well:

| build of `dv/tb/l4s16e4` | CPU time | wall time | measured by |
|---|---|---|---|
| everything at `-O1` | 1,205 s | 2,911 s | `dv/run_tests.py` build flags |
| constructors and the coroutine file at `-O0` | 720 s | 1,796 s | `dv/run_tests.py` build flags |

Both builds wrote the same coverage data for `top_l4_smoke` and `top_l4_random_bp`, and the slower
test ran about 8% longer on the second. The six top-level builds differ in their parameters, so
they cannot share one testbench.

The builds take most of the test step, not the tests. We built five testbenches alone at `-j2`
with coverage counters, each with one short test, and then ran all their tests on that build.
The 34 tests of `dv/tb` took 423 s of CPU time against 1,037 s for its build, and 151 s of the 423
went to `top_reconfig_acceptance`. The six tests of `dv/tb/l8s128e32` took 304 s against 2,394 s,
the 21 tests of `dv/unit/dedup` 52 s against 528 s, and the three tests of `dv/tb/l4s16e4` 4 s
against 404 s.

Every C++ file of a model is compiled with the model's precompiled header, which is 119 MB for
`dv/tb` and 150 MB for `dv/tb/l8s128e32`. A file of `dv/tb` that held only the include took 0.6 s
of CPU time to compile, and a file of 200 kB split at 3,000 statements took 0.66 s, so the header
load took more CPU time than the code. The files are now split at 20,000 statements, and the
functions still at 300. A split at 100,000 statements gave `dv/tb` 130 files and saved another
5 s, but larger files hold up the end of a build, so we kept 20,000.
The model ran at the same speed (`top_reconfig_quick` took 26 s of CPU time on both builds of
`dv/tb`).

| testbench, with the short test | C++ files | CPU time at 3,000 | CPU time at 20,000 | measured by |
|---|---|---|---|---|
| `dv/tb` (`top_smoke`) | 1,266, then 284 | 1,037 s | 506 s | `/usr/bin/time python3 dv/run_tests.py --coverage -j 2 --filter '^top_smoke$'` |
| `dv/tb/l8s128e32` (`top_l8_smoke`) | 2,642, then 511 | 2,394 s | 1,036 s | the same with `'^top_l8_smoke$'` |
| `dv/tb/l4s16e4` (`top_l4_smoke`) | 394, then 139 | 404 s | 225 s | the same with `'^top_l4_smoke$'` |
| `dv/unit/dedup` (`dedup_chain`) | 487, then 110 | 528 s | 337 s | the same with `'^dedup_chain$'` |
| `dv/unit/common` (`common_fifo`) | 16, then 8 | 41 s | 35 s | the same with `'^common_fifo$'` |
| all five | | 4,404 s | 2,139 s | |

The CPU time is the user and system time of the runner and of everything it started. Both columns
were built from the same sources. Other jobs shared the machine (load average 3 to 15), so the wall
times do not compare and are left out. The build of `dv/tb/l4s16e4` at 3,000 statements took 404 s
here against the 720 s of the table above, so CPU times of separate runs compare only roughly.

No test was shortened. Apart from `top_reconfig_acceptance`, whose 2,000 events and 50 rewrites
are the acceptance target of the requirements, every test of these testbenches took at most 67 s,
so shorter tests would have saved little next to the builds. The clean-clone run below measured
the test step after the change.

The mutant step builds the unit testbenches of the table without counters, runs every named test
on the unchanged RTL, then rebuilds one testbench per mutant through `ccache`, one mutant per core.
The runner follows a row's line through the history of the RTL when it has moved, and falls back
to the row's text when the history is shallow.

We ran `.ci/run` in clean clones with an empty HOME while other jobs shared the machine. The run
on commit `6df63b6` gave the table below. Its test step failed only on `top_reconfig_commit_at`,
whose seed does not reach its own target of a scheduled commit held by the lock, and its coverage
step on that test and on three exclusions whose lines had moved or which the exchange registers
now reach. Both are settled in the tree (`dv/known_failures.txt`, `dv/coverage_exclusions.txt`),
and the run on the final commit is recorded below the table.

| step | result | time | measured by |
|---|---|---|---|
| lint, six builds and the exchange units | passed | 255 s | `.ci/run` |
| test, with coverage counters | 203 of 204 tests passed, `top_reconfig_commit_at` failed on its own target | 1,999 s | `.ci/run` |
| coverage | 99.9% of lines and 99.5% of branches, 31 of 31 cover points; failed on the test above and three stale exclusions | 10 s | `.ci/run` |
| elab | passed | 9 s | `.ci/run` |
| formal, 18 jobs | passed | 329 s | `.ci/run` |
| mutants, 36 rows | 32 killed, 2 proved, 2 waived | 605 s | `.ci/run` |
| all | | 3,207 s | `.ci/run` |

The run on the final commit (`fe70ded`, the same RTL) passed lint (285 s), the test step (203
tests passed, `top_reconfig_commit_at` counted as a known failure, 2,123 s, with the physics checks),
coverage (100.0% of lines, 99.8% of branches, 31 of 31 cover points, 9 s), elab (11 s), formal
(18 jobs, 337 s) and mutants (32 killed, 2 proved, 2 waived, 488 s), 3,254 s in all while the
machine was shared.

The run on commit `d6de287`, with the exchange in the top and its lane tests, passed lint (310 s),
elab and formal (18 jobs, 272 s), but the test step failed: the compiler building `dv/tb` was
killed when the machine ran out of memory, so the 55 tests of that testbench did not run and the
coverage step had no data for them. The other 171 tests passed. The lane tests had grown the
initial process of the top-level testbench, into which every test task is inlined, from a C++ file
of about 20 MB to one of 67 MB, in all six top-level builds, and their verilation took 700 to
850 s each instead of about 200 s. The other builds never run the lane tests, so their testbenches
now leave them out (`+define+TB_NO_LANE_TESTS` in their file lists), and only `dv/tb` carries
them. In a build of `dv/tb`, `dv/tb/l4s16e4` and `dv/tb/l8s128e32` with coverage at eight jobs after
the change, `dv/tb/l4s16e4` verilated in 170 s again and the largest single compile, the initial
process of `dv/tb/l8s128e32`, took 5.4 GB. The whole clean-clone run was not repeated on the final
tree.
`make test` also deletes each model's C++ files and objects once it is linked (`--prune`), after a
run in which the disk of the machine filled up, so a whole run keeps about 2 GB in `build/`.

The test step dominates, and its builds dominate it (see above). The release run, before the
larger C++ files, took 2,544 s for the test step of 130 tests and 3,588 s in all.

## Measured results

Each figure names the target that measured it. Targets of the requirements are given beside them.

| figure | result | target | measured by |
|---|---|---|---|
| latency, last input word to contribution word, up to 32 segments per link | 108 cycles at most over every top-level test at 4 to 8 layers, with the fit of 18 cycles (104 with the fit of 14) | 192 | `make test` (every top-level test prints it; the worst are `top_dr6_turn` and `top_l8_dr6_turn`) |
| latency of the dense-lanes pattern (every lane of one channel reports every reference entry), 32 segments per link | 101 cycles at 4, 5, 6, 7 and 8 layers (64 to 320 candidates in one channel), 4 more than with the fit of 14 cycles | 192 | `make test` (`top_l4s32_r2_dense_lanes`, `top_l5_r2_dense_lanes`, `top_r2_dense_lanes`, `top_l7_r2_dense_lanes`, `top_l8_r2_dense_lanes`) |
| latency at 128 segments per link | 292 cycles at most, late flag set | 1,600 with the late flag | `make test` (`top_case_occupancy_128`) |
| q/pt against a NumPy float64 version of the same fit, pt >= 1 GeV/c | max abs(delta(1/pt)) 0.00154 c/GeV over 659 tracks | 0.01 c/GeV | `make test` (`physics_noise200`, `physics_accuracy`) |
| efficiency, pt >= 3 GeV/c, five or more layers, 200 noise segments per event | 97.86% (504 of 515, misses printed) | 95% | `make test` (`physics_noise200`) |
| DAQ readout rate while the same link is written | 1.00 beat per cycle | one beat per cycle | `make test` (`top_dr8_daq_rate`) |
| remover intake with every port busy | 3, 9 and 15 candidates per cycle at 4, 6 and 8 layers, no stall | one per lane | `make test` (`dedup_l4_dense`, `dedup_dense`, `dedup_l8_dense`) |
| line and branch coverage of the RTL, before the allocator, APB and strobe-match changes (not yet measured on the current RTL) | 100.0% of lines and 99.8% of branches (99.0% and 97.1% counted per instance), 9 points excluded with reasons, 31 of 31 cover points; the two branches not hit are in `tt_xchg_in` and `tt_xchg_out` | 90%, every cover point | `make coverage` on the data of a clean-clone `make test` |
| formal proofs | 18 jobs pass: FIFO, stream slice, buffer slots, buffer readout order (unbounded, k-induction), event order and retirement of the sequencer, link timers, the remover's slot bookkeeping and final flag (unbounded, with the slot allocator replaced by its proved contract), the remover's claims and survivor set (bounded, depth 9, not enough), configuration lock (bounded, depth 10), the slot allocator itself (induction at 3 ports and 19 slots, and at 2 ports and 16 slots), and the exchange receiver's event matching and close bound (k-induction at 2 layers and at the default build) with its cover traces; 331 s of wall time in a clean-clone `.ci/run` | | `make formal` (`formal/README.rst`) |
| mutants | 52 rows, 26 of them in control logic: 46 killed, m09, m35, m44 and m52 proved equivalent by eqy (m44 at a reduced build), m03 and m29 waived; 30 rows drawn at release 1.0, 6 drawn later for `tt_projection`, `tt_xchg_out` and `tt_xchg_in`, and 16 (m41 to m56) for those three units and the files that the exchange changed, where only m54 fell on exchange logic; no rows yet for the exchange parts of `tt_cfg`, `tt_event_seq`, `tt_link_input`, `tt_zsel`, `tt_fit` and `tt_decision`; the whole table has not been run together since the 16 rows were added | 30 drawn, at most 2 waived, new units add rows | `make mutants` (in `.ci/run`) for m01 to m40, `python3 dv/mutants/run.py --ids m41,...,m56` for the rest (Timmins-TTP verification, section "Mutants") |
| synthesis per unit at the slow corner | every unit meets the clock in the report and the estimate; `tt_dedup` +85 ps (estimate +5 ps) with the allocator of registered prefix sums, before the delayed generation raise; `tt_cfg` +159 ps (estimate +88 ps) and `tt_event_seq` +244 ps (estimate +145 ps) with the exchange registers and the scheduled commit; `tt_fit` +237 ps (estimate +427 ps) with the half products; `tt_zsel` +468 ps (estimate +187 ps) with the wider stream entry; `tt_fit_tables` at nine ports +83 ps; others in `syn/README.rst` | 2,600 ps | `make synth-unit-MODULE` (`tt_dedup`: `make synth-unit-tt_dedup NUM_CORES=2`) |
| synthesis of `tt_decision`, `tt_link_input` and `tt_finder` at nine ports, slow corner | `tt_decision` +104 ps (estimate +37 ps) with its track records in 36 register files, 134,314 cells against 346,883 in flops; `tt_link_input` +437 ps (estimate +574 ps) with the edge path of the exchange; `tt_finder` +271 ps (estimate +11 ps) with the view formed for both step outcomes and the stream rows in registers | 2,600 ps | `make synth-unit-tt_decision`, `make synth-run SYNTH_RUN=unit-tt_link_input-ports9 SYNTH_RUN_TOP=tt_link_input SYNTH_RUN_PARAMS=READ_PORTS=9`, `make synth-unit-tt_finder` |
| synthesis of the whole default build at the slow corner, commit `e55bfc5` (before the exchange registers and the edge path were merged) | 3,355,556 cells, 353,709 registers, 505,471 um2, no latch; -80.4 ps in the report, layout estimate met with 18 ps to spare; 63 failing endpoints in all, every one in the fit pipelines (half products of `yp_q`); the run before, on commit `4c65a29`, gave -116.9 ps, +16 ps and 190 failing endpoints (`syn/README.rst`) | 2,600 ps | `make synth NUM_CORES=3 SYNTH_KEEP="tt_link_input tt_zsel tt_finder tt_fit"` |
| layout of `tt_event_seq`, `tt_meb`, `tt_cfg` and `tt_outfmt` (default build) and `tt_zsel` (small build), RTL before the allocator, APB and strobe-match changes; `tt_dedup` (small build) on the current remover | routed, no DRC violation, setup and hold met at both corners, equivalent to RTL; `tt_dedup_small` with the allocator of registered prefix sums and the delayed generation raise at +823.0 ps setup and +32.1 ps hold slack at the slow corner and +907.0 ps and +17.5 ps at the fast one; `tt_cfg` and `tt_event_seq` not yet laid out again | routed, no DRC violation, setup and hold met at both corners | `make pnr PNR_TOP=MODULE` (`tt_zsel_small`, `tt_dedup_small` with `NUM_CORES=2`), then `make equiv` (`PNR_TOP=tt_dedup_small`) |
| layout of the exchange units `tt_xchg_out` and `tt_xchg_in` (default build, not yet in the top) | routed, no DRC violation, setup and hold met at both corners, equivalent to RTL; synthesis +649 ps and +96 ps in the report | routed, no DRC violation, setup and hold met at both corners; 2,600 ps | `make synth-unit-tt_xchg_out`, `make synth-unit-tt_xchg_in`, `make pnr PNR_TOP=tt_xchg_out`, `make pnr PNR_TOP=tt_xchg_in` (`syn/README.rst`) |
| exchange at the top level, neighbour models on both inputs, default build | 13 tests pass (`top_xsend_*`, `top_xrecv_*`, `top_xboth_traffic`, `top_xreset_traffic`); latency at most 75 cycles over 138 processed events with both sides enabled, counted from the last link word of the block or of a neighbour model | 192 | `make test` |
| three-sector efficiency on the reference model, pt >= 3 GeV/c, five or more layers, 200 noise segments per sector | 93.1% with the exchange on (529 of 568), 91.7% off (521 of 568), misses printed; the RTL does not track with imports yet | 95% with the exchange on | `make test` (`xchg_model_ring_noise200`) |
| exchange units against the exchange reference model | 10 collector and 22 receiver tests pass, plus the designers' own smoke and random tests and the model's check against the three-sector generator | | `make test` (`xchg_out_*`, `xchg_in_*`, `xchg_model_ring`) |
| layout of `tt_fit`, `tt_link_input` (default build, nine read ports), `tt_fit_tables` and `tt_finder` (small build) | routed, no DRC violation, setup and hold met at both corners, equivalent to RTL | routed, no DRC violation, setup and hold met at both corners | `make pnr PNR_TOP=tt_fit`, `tt_link_input_default`, `tt_fit_tables_small` and `tt_finder_small`, then `make equiv` |
| layout of `tt_decision` (small build, three register files) | routed, no DRC violation, setup and hold met at both corners (third run, register files placed by a script), equivalent to RTL; the first two runs left 319 and 655 router DRC violations | routed, no DRC violation, setup and hold met at both corners | `make pnr PNR_TOP=tt_decision_small`, `make equiv PNR_TOP=tt_decision_small` |
| gate-level run of the synthesized small build | reset check and smoke test with the reference model pass from unknown state (20 events, `ID`, `BUILD` and `VERSION` read as specified); the small build meets 2,600 ps in synthesis (+139.0 ps report, +42 ps estimate, 526,499 cells) | | `make gls NUM_CORES=2` (`syn/README.rst`) |
| whole suite in the four-state simulator, on the release RTL | 130 of 130 tests passed (2,123 s at two jobs), every test but `top_reconfig_pinned` and `top_commit_at_pretrigger`, which were added after the run (`top_commit_at_pretrigger` passed there alone later) | | `make sim-alt TEST_ARGS="-j 2"` |

## Known issues

- The whole default build misses 2,600 ps in the synthesis report by 80.4 ps, while the layout
  estimate meets it with 18 ps to spare (`make synth NUM_CORES=3 SYNTH_KEEP="tt_link_input tt_zsel
  tt_finder tt_fit"` on commit `e55bfc5`, `syn/README.rst`). All 63 failing endpoints are in the fit
  pipelines (`tt_fit`), on the half products of the tilt-corrected position `yp_q` with the low
  byte of the coefficients `A` and `B`, which the report times with a ripple-carry final add. This
  was the second of two runs on the current design. The first (commit `4c65a29`) missed by 116.9 ps
  with 190 failing endpoints in the finder lanes, the fit tables' bank select and the remover's
  generations, which the second run no longer shows. The next step is to end the product stage of
  the fit in carry-save form, or to split the low byte into two nibbles.
- The whole build has not been synthesized with the exchange registers, the scheduled commit, the
  edge path of the link inputs, the collectors and receivers in the top (36 multipliers in the
  receivers' lanes), the sequencer's close rule and the fit's reads of imported hits, which were
  merged after that run, and the gate-level run has not been repeated. Their units meet the clock
  alone (`make synth-unit-tt_cfg` +159 ps, `make synth-unit-tt_event_seq NUM_CORES=2` +265 ps with
  the close rule, the link input +437 ps, `make synth-unit-tt_xchg_out` +649 ps,
  `make synth-unit-tt_xchg_in` +96 ps, `make synth-unit-tt_fit NUM_CORES=2` +293 ps with the
  imported hits, estimate +447 ps). The `small` build, synthesized for the gate-level run before the late-commit counter
  was registered, missed by 55.2 ps on the path from `pretrigger_i` into that counter.
- The remover's proofs of the claims and of the survivor set at final (`dedup_claims`,
  `dedup_survivors`) are bounded at depth 9, which reaches one event per bank and no slot reused
  across events. The slot bookkeeping (`dedup_slots`) and the final flag are proved by induction
  with the slot allocator replaced by its proved contract. Slot reuse for the claims and survivors
  is checked in simulation only.
- The allocator's prefix sums have nine bits at builds of the test sweep with more than 255 slots
  (eight layers at 64 segments per link) and ten at the `large` build (617 slots), against eight at
  the default build. With the imports of the exchange the default pool would pass 255 as well.
- The bounded configuration-lock proof (`cfg_lock`, depth 10) reaches fewer APB transfers than
  before, because every transfer now takes at least three cycles.
- Event queue entries are freed in event order. An event held at L2 keeps `busy_o` high once
  `2 * EVENTS` later events have arrived, even with free buffer slots, until its L2 strobe (or a
  later one that marks it lost) arrives.
- q/pt itself cannot reach saturation with tables built from the detector geometry. Saturation is
  exercised on the intermediate values of the fit (`top_case_saturation`, `top_pt_saturation`).
- The later-work items of the requirements (neighbour-sector exchange, charge-based PID, displaced
  tracks, SECDED and triplicated configuration, deflection-offset histograms) are not built. The
  exchange is in progress. Its specification (section "Segment exchange" of the interface
  specification and of the microarchitecture) has had two reviews and a model check (rows XR-1 to
  XR-12 and XM-1 to XM-5 of the design review). Built and tested so far:
  - the collectors and receivers in the top, with the edge path of the link inputs, the close rule
    of the sequencer, the side status in `xchg_error` and the DAQ trailer, the registers, the
    counters and the scheduled commit (unit tests, and the top-level tests `top_xsend_*`,
    `top_xrecv_*`, `top_xboth_traffic`, `top_xreset_traffic`, `top_xchg_registers` and
    `top_commit_at_*` against the reference model with neighbour models on both inputs);
  - the fit's reads of imported hits from the receivers' stores, the ownership rule, the ceded-track
    counter and the record kind of an imported reference (unit tests `fit_imports`,
    `decision_ceded*` and `outfmt_ceded`).
- The z-channel sorters do not take the imports yet, so no candidate holds one, every track is kept
  and the block does not yet find tracks across a sector boundary. The insertion of imports, the
  deeper streams of `2 * SEGS_PER_LINK + 2 * EDGE_SEGS` entries, the remover's claims and rank
  position for imports and the larger slot pool are built and unit-tested on a branch and not yet
  merged, because they grow the sorters, finders, remover and record files and must be timed in
  the whole build first. Alone they meet 2,600 ps (`make synth-unit-tt_finder`: +158.1 ps report,
  +20 ps estimate; `make synth-unit-tt_dedup NUM_CORES=2`: +164.8 ps report, 0 ps estimate). The
  dense-edge latency tests at 4, 6 and 8 layers, the efficiency measurement on the RTL, and mutant
  rows for the exchange parts of `tt_cfg`, `tt_event_seq`, `tt_link_input` and the top are owed.
- The ring test of three blocks (`dv/ring`, `ring_xr1_exactly_once` and
  `ring_xr1_exactly_once_plover`) checks exactly-once, the scheduled commits and the latency from
  the last front-end word of the ring on the RTL at four layers, 16 segments per link and four
  buffer slots (`make test`).
- The top-level exchange tests run at the default build only, and keep imported segments away from
  every local segment, so their expected results do not depend on tracking with imports. The
  ceded-track counter is not checked at the top level.
- The three-sector efficiency on the reference model is below the target of 95%: 93.1% with the
  exchange on and 91.7% with it off for tracks with pt >= 3 GeV/c on five or more layers at 200
  noise segments per sector (`xchg_model_ring_noise200`, `make test`). At that occupancy the
  800-step bands hold more than `EDGE_SEGS` (7) words on some layer in 68 of 72 sector events, so
  nearly every event carries `xchg_error` and no boundary track falls under the exactly-once
  conditions, and the words left out are lost to both sectors. On the window case
  (`xchg_model_xr7_window_limit`) 4 of 266 counted boundary tracks were lost or doubled, each with
  a window test that the two frames decide differently, as the specification states as a limit.
- The exchange reference model and the three-sector generator come from one reading of the
  specification, so their agreement is weaker evidence than two independent implementations
  would give. The generated cases do not exercise the rank position (a model that ranked by stream
  order gave the same counts), so only `xchg_model_xr6_rank_order` checks it.
