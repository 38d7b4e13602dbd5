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
`make lint`, `make test`, `make coverage`, `make elab`, `make formal` and `make mutants` at the tier
`ci`. `make regress` runs the same steps at the tier `all` (`.ci/run --tier all`): every test of
`dv/tests.txt`, every proof at its full depth and every mutant row with its proof. Every step runs,
and any failing step fails the run. Known failures are listed with their reason in
`dv/known_failures.txt` and do not fail the run. Section "CI and regress" below says what each tier
runs and why, and gives the times.

The coverage step reads the counters of the test step and fails when the RTL's lines or branches are
below 90%, when a cover point is not hit, when an exclusion has no reason or matches no point, and
when the data is missing, stale or of the other tier (CI passes `COVERAGE_ARGS=--no-rerun`, so the
suite never runs twice). The mutant step fails on a mutant that is neither killed, proved equivalent
nor one of at most two waivers, and on a table that does not hold 62 rows.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the six shipped builds (4 to 8 layers) |
| `make test` | generator self-check, the tests of the tier (`TIER=ci` by default, 273 of the 294 of `dv/tests.txt`; `TIER=all` for all) in one run with coverage counters, then the accuracy and efficiency checks |
| `make coverage` | line and branch coverage of the RTL from the run of the tier (`build/cov`, `build/cov-all` for `TIER=all`) |
| `make elab` | synthesis lint with the chip rules (no latch, loop, undriven or multiply driven net) |
| `make formal` | SymbiYosys proofs of `formal/` at small sizes; at `TIER=ci` the remover's four jobs as bounded checks (`formal/README.rst`, "Tiers") |
| `make mutants` | the 62 one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against their tests; at `TIER=ci` the recorded killing test first and unchanged proofs carried over |
| `make regress` | all of the above at the tier `all`, logs and times in `build/regress`; it records the killing tests in `dv/mutants/kills.tsv` |
| `make sim-alt` | the tests in the second simulator (outside CI) |
| `make physics` | the two physics cases and their accuracy and efficiency checks alone |
| `make model` | the Murphi models of the event lifecycle, the commit pipeline, the exchange lane and the exchange receiver pipeline (outside CI) |
| `make synth`, `make synth-unit-MODULE` | synthesis at the slow corner (outside CI) |
| `make pnr`, `make equiv`, `make gls` | layout, equivalence and gate-level runs (outside CI) |

The tools behind each step, their versions and their options are listed in `tools/README.rst`.
Debian's `rumur` is needed for `make model` only. The Python scripts use the standard library and
NumPy 2.4.6, which `.ci/run` installs when it is missing. `.ci/run` also installs `ccache`, through
which every testbench build compiles when it is there, and `time`, which times each build.
The synthesis and layout flow is described in `syn/README.rst`.

### CI and regress

CI must pass within 120 minutes on a machine of 24 GB with as few as two cores, and we aim at half
an hour on eight. CI therefore runs the tier `ci` and `make regress` the tier `all`, which keeps
every test, proof and mutant row of the project. `make regress` is run before every change of
`VERSION`, and its result, date and core count are recorded in the table of runs below.

| step | CI (`.ci/run`, tier `ci`) | `make regress` (`.ci/run --tier all`) |
|---|---|---|
| lint, elab | all six builds and both exchange units | the same |
| test | 273 of the 294 tests of `dv/tests.txt`, on fixed seeds, with assertions, coverage counters and the random initial state (`+verilator+rand+reset+2`) of every run; the generator self-check and the physics checks | all 294 tests, the same way |
| coverage | of CI's run (`build/cov`): 90% of lines and branches and every cover point | of the regress run (`build/cov-all`), reported beside CI's |
| formal | all 18 jobs, the remover's four as bounded checks at a smaller depth (`formal/README.rst`, "Tiers") | all 18 jobs as written |
| mutants | all 62 rows: the recorded killing test first and the row's other tests only when it does not kill; a proof kept without a run when its job and every file it reads are unchanged since the commit on which it last passed (`dv/mutants/proofs.tsv`, else release 1.1 in `dv/mutants/reference.txt`); waived rows against all their tests | all 62 rows against every named test, fastest first, and every proof again; the killing tests recorded in `dv/mutants/kills.tsv` |

CI keeps every unit testbench, every shipped build, every test that measures a stated target
(latency, momentum accuracy, efficiency, DAQ rate, remover intake, the 2,000-event reconfiguration
run, the dense-edge latency, the exchange's efficiency and exactly-once), the error, backpressure and
reset-under-traffic tests, and the reconfiguration test with scheduled commits. Only `make regress` runs
these 21 tests, tagged `@regress` in `dv/tests.txt`:

- `top_reconfig_quick`: the reconfiguration test with 300 events and 10 rewrites, which
  `top_reconfig_acceptance` runs with 2,000 events and 50 rewrites in CI.
- 20 remover tests at four and eight layers, `dedup_l4_*` and `dedup_l8_*` for `chain`, `random`,
  `reuse`, `ports`, `banks`, `exhaust`, `back_to_back`, `reset_open`, `clear_twice` and
  `clear_after_final`: the same scenarios as the six-layer tests that CI runs, on the same
  testbench binary. CI keeps the dense tests at four and eight layers, which measure the remover's
  intake, and both import tests at each build.

The tests themselves are a small part of the time, so CI leaves out only tests that repeat others.
Most of the time went into the builds, and that is where the run changed.

#### Where the time went

We timed every testbench build of the test step on two cores (`taskset -c 0,1`) with the runner's
new build report, which gives the CPU time (user and system time of Verilator and of the compile
make, with every compiler it started) and the largest resident set of one process
(`/usr/bin/time`). The first column is the build before this change, from a `make test` of commit
`32b2774` that we stopped once four of the six top-level builds were done (`dv/tb` had been
verilating for more than 20 minutes). The top-level builds took most of the step, and in each of
them Verilator and one compiler process spent most of it on the tests: Verilator inlined every test
task into the one initial block of the testbench, a coroutine of 38 MB of C++ (at `l4s32e8`) that
it cannot split, and one compiler process took several minutes and 4.8 GB for that file alone.

| build of the test step, with coverage counters | before | tests not inlined, files of 20,000 statements | files of 100,000 statements | and only the build's own tests (the two-core CI run below) | measured by |
|---|---|---|---|---|---|
| `dv/tb/l4s16e4` | 732 s (Verilator 167 s), 4.8 GB | 484 s (Verilator 31 s), 0.7 GB | 325 s (Verilator 30 s), 0.8 GB | 229 s (Verilator 23 s), 0.8 GB | `dv/run_tests.py --coverage -j 2` on cores 0 and 1 |
| `dv/tb/l4s32e8` | 777 s (Verilator 213 s), 4.8 GB | | 350 s, 0.9 GB | 243 s, 0.6 GB | the same |
| `dv/tb/l5s32e8` | 734 s (Verilator 121 s), 5.2 GB | | 408 s, 0.9 GB | 295 s, 0.8 GB | the same |
| `dv/tb/l8s128e32` | 1,773 s (Verilator 526 s), 6.2 GB | 1,315 s (Verilator 236 s), 2.9 GB | 1,042 s (Verilator 231 s), 2.9 GB | 859 s (Verilator 192 s), 2.6 GB | the same |

In the two-core CI run below, the 30 builds of the test step took 5,076 s of CPU time and its 239
tests 1,931 s (1,561 s of it in top-level tests, 235 s in `top_reconfig_acceptance`), 7,050 s in
all for a step of 3,619 s. The other builds took, in CPU time and largest process: `dv/tb` 537 s
and 1.8 GB, `dv/tb/l7s32e8` 399 s and 1.2 GB, `dv/xlat/xlat_l8s32e8` 412 s, `dv/xlat` 362 s,
`dv/xlat/xlat_l4s32e8` 133 s, `dv/ring` 256 s, `dv/unit/dedup` 564 s and 4.0 GB, `dv/unit/formal`
115 s, and every other unit testbench less than 100 s. The remover's testbench, which holds its environments at
four, six and eight layers, is now the second-largest build and has the largest compiler process;
we have not yet looked at where its time goes, and it is the next build to split. The
`make test` of the release 1.1 run took 2,805 s on eight cores; the step of this run took 3,619 s on
two.

Three changes made the builds smaller:

1. Every top-level test is a task that Verilator does not inline (`no_inline_task`), so each
   becomes a C++ function, and `--output-split-cfuncs` puts the functions in files of their own,
   which compile in parallel. The tasks read and write the testbench's variables, which Verilator
   reports as `IMPURE` (waived in `dv/tb/tb_waivers.vlt`), a warning that the scheduling of such a
   task may differ from inlined code. The `SUMMARY` lines of `top_l4_smoke` and `top_l4_random_bp`
   are the same as with inlined tests, and in the CI run below every figure that the README records
   from the release 1.1 run came out the same: 108 cycles of latency at most, 101 cycles for the
   dense lanes at all five builds, 292 cycles at 128 segments per link, 146, 132 and 126 cycles of
   dense-edge latency and 93.13% three-sector efficiency with the exchange on.
2. Every C++ file loads the model's precompiled header, 150 MB at `l8s128e32`. A file that held
   only the include took 0.5 s of CPU time to compile, twelve files of 20,000 statements 16.8 s
   one by one and 9.7 s as one file, so files are now split at 100,000 statements.
3. The five sweep builds compile only the tests that their lines of `dv/tests.txt` run
   (`TB_SELECTED_TESTS`, `doc/verification.rst`, "Running"). No test runs differently: the tests
   they leave out were never run on them.

Every build compiles through ccache into `build/ccache` (`CCACHE_MAXSIZE` 20 GB). In a clean clone
the cache starts empty, so it saves the runtime library that every testbench compiles (150 of the
2,372 compiles of the test step were found in it), and above all the mutants' builds, which find
every object that their fault did not change (below). The cache held 1.1 GB after the run. The evaluation code stays at `-O1`, and
constructors, initial values and files above 1 MB that hold a coroutine at `-O0`. We compiled twelve
files of the eight-layer build at `-O0` as well: 11.2 s against 16.8 s at `-O1`, a third less, but
that build's tests are the longest of the sweep and the saving on the build is smaller than the
extra run time we would expect at `-O0`, so we did not lower it without a measurement of the tests.

#### Mutants at two cores

The mutant step runs every row, so CI does not depend on which units differ from the release.
The RTL of `tt_decision_records`, `tt_outfmt`, `tt_cfg`, `tt_event_seq`, `tt_zsel`, `tt_top`,
`tt_fit` and `tt_xchg_in` changed in the same release work, so a diff would select most rows anyway. What a row costs is what matters: it verilates its unit testbench with
the flags of the test step, compiles through the test step's ccache only the files that its fault
changed, links and runs its recorded killing test. In the two-core CI run below there was no
record yet, so every row ran its tests fastest first, with the baseline of all 98 named tests taken
from the test step: 52 rows in 695 s of wall time and 1,375 s of CPU time, 46 killed, the four
proofs kept (m09, m35, m44, m52, none of whose files changed since release 1.1) and the two waived
rows (m03, m29) surviving all their tests. 51 rows took at most 81 s each and 823 s together. The
remover's row m54 took 562 s, about as long as the whole build of its testbench, so a fault in
`tt_dedup` found almost nothing of that build in the cache; that row alone sets the step's length
on two cores. The run's killing tests are now recorded in `dv/mutants/kills.tsv`, which later runs
take first.

The proofs are kept when nothing they read has changed since the commit on which they last passed,
which `dv/mutants/proofs.tsv` names per row. A proof whose files change runs again in CI, and it
can take long: m52 took 148 s at release 1.1, 796 s on the carry-save fit, and did not finish within
its limit of 1,800 s in an eight-core CI run on a loaded machine (commit `4f44579` below), which failed
the run. A change to the files of a proof, `rtl/tt_pkg.sv` included, is therefore proved before it
lands (`dv/mutants/run.py --ids ID --record-kills`, or `dv/mutants/prove.py`) and its commit entered
in `dv/mutants/proofs.tsv`. m09 passed in that run and m52 on commit `be10000`, with the files they
read unchanged since. The proof of m66, added after release 1.1, passed on commit `1596051`
(132 s with its tests at the tier `ci`).

#### Runs

| run | cores | commit | result | time | measured by |
|---|---|---|---|---|---|
| clean clone, empty HOME, `.ci/run` (tier `ci`) | 2 (`taskset -c 0,1`, 2 jobs) | `22fa2d4` | passed: lint 222 s, test 3,619 s (238 passed, `top_reconfig_commit_at` a known failure), coverage 4 s (100.0% of lines, 99.9% of branches, 50 of 50 cover points), elab 5 s, formal 349 s (18 of 18, `cfg_lock` then at depth 6), mutants 695 s (46 killed, 4 proved, 2 waived); peak memory 4.3 GB (mutants), 4.1 GB (test), 3.0 GB (lint), 1.6 GB (formal) | 4,894 s (81.6 minutes) | `env -i PATH=$PATH HOME= taskset -c 0,1 .ci/run` in `git clone` of the branch, on 2026-12-22, with other jobs on the other six cores |
| clean clone, empty HOME, tier `ci` | 8 | `46dd942` | failed in coverage only: two exclusions of `dv/coverage_exclusions.txt` named lines that the register copies had moved (fixed in `4f44579`); lint 187 s, test 696 s (259 passed), coverage 3 s (99.7% of lines and branches, 50 of 50 cover points), elab 3 s, formal 63 s (18 of 18), mutants 422 s; peak memory 7.6 GB (test) | 1,374 s (22.9 minutes) | `env -i PATH=$PATH HOME= .ci/run` in `git clone` of the branch, on 2026-12-22, nothing else on the machine |
| clean clone, empty HOME, tier `ci` | 8 | `4f44579` | failed in mutants only: the proof of m52, which runs again because `tt_fit` changed since release 1.1, stopped at its limit of 1,800 s on the loaded machine; lint 408 s, test 2,283 s (259 passed), coverage 16 s (100.0% of lines, 99.9% of branches, 50 of 50 cover points), elab 15 s, formal 928 s (18 of 18), mutants 2,048 s (46 killed, 3 proved with m09 proved again, 2 waived); peak memory 7.5 GB (test) | 5,704 s | the same, on 2026-12-22, with eight other jobs on the machine (load about 20), so its times are no eight-core figure |
| clean clone, empty HOME, tier `ci` | 4 (`taskset -c 0-3`, 4 jobs) | `a6cd0e5` | passed: lint 279 s, test 3,751 s (262 passed), coverage 11 s (100.0% of lines, 99.9% of branches, 50 of 50 cover points), elab 8 s, formal 317 s (18 of 18), mutants 1,065 s (62 rows: 55 killed, 5 proofs carried over from `dv/mutants/proofs.tsv`, 2 waived); peak memory 5.0 GB (test) | 5,432 s | `env -i PATH=$PATH HOME= taskset -c 0-3 .ci/run` in `git clone` of main, on 2026-12-23, with other jobs on the other four cores (load about 10), so its times are no four-core figure |
| clean clone, empty HOME, tier `ci` | 8 | `499b1c5` | passed: lint 180 s, test 1,192 s (273 passed), coverage 7 s (100.0% of lines, 99.9% of branches, 50 of 50 cover points), elab 5 s, formal 136 s (18 of 18), mutants 721 s (62 rows: 55 killed, 5 proofs carried over, 2 waived); peak memory 7.8 GB (test) | 2,242 s | `env -i PATH=$PATH HOME= CI=true bash .ci/run` in `git clone` of main, on 2026-12-23, with no other large job on the machine |
| `make regress` (tier `all`) | | | **not run yet on this structure**; it runs before the next change of `VERSION`, and its result, date and core count go here | | `make regress` |

The commits after `22fa2d4` change CI in three ways, none of them measured in a whole run: the
mutant step takes each row's recorded killing test first (`dv/mutants/kills.tsv`, from that run),
`cfg_lock` runs at its full depth of 10 in CI (23 s of CPU time alone), and `make regress` builds its
mutant copies in `build/cov-all`. The rest are documents.

Peak memory is the largest sum of the resident sets of a step's processes, sampled every half
second by `.ci/stepstat.py`, which `.ci/run` puts around every step and whose figures its summary
prints (files `build/ci/STEP.stat`).

#### Earlier runs

The release 1.1 run, on commit `08b1e22` with eight cores and a whole-build synthesis beside its
test step, took 5,234 s: lint 233 s, test 2,805 s (257 tests passed, `top_reconfig_commit_at` a
known failure), coverage 13 s (100.0% of lines and 99.9% of branches, 50 of 50 cover points), elab
12 s, formal 844 s (18 jobs, `dedup_slots` the longest) and mutants 1,326 s (46 killed, 4 proved,
2 waived). The release 1.0 run took 3,588 s. `make test` deletes each model's C++ files and objects
once it is linked (`--prune`), so a whole run keeps a few GB in `build/` besides the cache.

## Measured results

Each figure names the target that measured it. Targets of the requirements are given beside them.

| figure | result | target | measured by |
|---|---|---|---|
| latency, last input word to contribution word, up to 32 segments per link | 108 cycles at most over every top-level test at 4 to 8 layers, with the fit of 18 cycles (104 with the fit of 14) | 192 | `make test` (every top-level test prints it; the worst are `top_dr6_turn` and `top_l8_dr6_turn`) |
| latency of the dense-lanes pattern (every lane of one channel reports every reference entry), 32 segments per link | 101 cycles at 4, 5, 6, 7 and 8 layers (64 to 320 candidates in one channel), 4 more than with the fit of 14 cycles | 192 | `make test` (`top_l4s32_r2_dense_lanes`, `top_l5_r2_dense_lanes`, `top_r2_dense_lanes`, `top_l7_r2_dense_lanes`, `top_l8_r2_dense_lanes`) |
| latency at 128 segments per link | 280 to 292 cycles over the 6 events with 128 words or more on every link, late flag set on each; every top-level test fails an event with more than 32 segments on a link above 1,600 cycles, and the case fails without such an event | 1,600 with the late flag | `make test` (`top_case_occupancy_128`) |
| q/pt against a NumPy float64 version of the same fit, pt >= 1 GeV/c | max abs(delta(1/pt)) 0.00154 c/GeV over 659 tracks | 0.01 c/GeV | `make test` (`physics_noise200`, `physics_accuracy`) |
| efficiency, pt >= 3 GeV/c, five or more layers, 200 noise segments per event | 97.86% (504 of 515, misses printed) | 95% | `make test` (`physics_noise200`) |
| DAQ readout rate while the same link is written | 3,193 beats in 3,193 cycles with TREADY high over 8 packets of 32 beats or more; the test fails on any such cycle without a beat | one beat per cycle | `make test` (`top_dr8_daq_rate`) |
| remover intake with every port busy | 3, 9 and 15 candidates per cycle at 4, 6 and 8 layers, no stall | one per lane | `make test` (`dedup_l4_dense`, `dedup_dense`, `dedup_l8_dense`) |
| line and branch coverage of the RTL, release 1.1 | 100.0% of lines and 99.9% of branches (97.4% and 93.1% counted per instance), 8 points excluded with reasons, 50 of 50 cover points; the one branch not hit is in `tt_xchg_out` | 90%, every cover point | `make coverage` on the data of a clean-clone `make test` |
| formal proofs | 18 jobs pass: FIFO, stream slice, buffer slots, buffer readout order (unbounded, k-induction), event order and retirement of the sequencer, link timers, the remover's slot bookkeeping and final flag (unbounded, with the slot allocator replaced by its proved contract) and its claims and survivor set (bounded, depth 8 and 9), all with imports of both sides among the candidates, configuration lock (bounded, depth 10), the slot allocator itself (induction at 3 ports and 19 slots, and at 2 ports and 16 slots), and the exchange receiver's event matching and close bound (k-induction at 2 layers and at the default build) with its cover traces; `dedup_slots` takes 762 s alone; CI runs the four remover jobs as bounded checks at smaller depths (`formal/README.rst`, "Tiers") | | `make regress` (`make formal TIER=all`, `formal/README.rst`) |
| mutants | 62 rows, 31 of them in control logic: 55 killed, m09, m35, m44, m52 and m66 proved equivalent by eqy (m44 and m66 at reduced builds), m03 and m29 waived; 30 rows drawn at release 1.0, 6 drawn later for `tt_projection`, `tt_xchg_out` and `tt_xchg_in`, 16 (m41 to m56) for those three units and the files that the exchange changed, where only m54 fell on exchange logic, and 10 (m58 to m67) from the exchange logic of `tt_cfg`, `tt_event_seq`, `tt_link_input`, `tt_zsel`, `tt_fit` and `tt_decision` (`draw.py --exchange`), 9 of them killed and m66 proved; m57 replaced m14, whose line left the register file's read mux with the address decode, and is killed by `cfg_schedule` | 30 drawn, at most 2 waived, new units add rows | `make mutants` in the release 1.1 run of `.ci/run` (1,326 s) for m01 to m56, `dv/mutants/run.py --ids m58,...,m67 --tier all` (508 s on two cores, `doc/verification.rst`, "Rows on the exchange logic") for m58 to m67, now `make regress`; CI runs every row against its recorded killing test |
| synthesis per unit at the slow corner | on the present constraints (the synthesis step of each unit layout): `tt_meb` +134.3 ps, `tt_xchg_out` +354.2 ps, `tt_xchg_in` +59 ps, `tt_outfmt` +490 ps, `tt_link_input` (nine read ports) +438 ps; `tt_event_seq` -488.3 ps, `tt_fit` -169 ps and `tt_cfg` -157 ps, each on paths from an input port to an output port only, which get no time of their own under half-period port budgets; on the earlier port budgets of 30% of the period, every other unit meets the clock in the report and the estimate: `tt_dedup` +165 ps, `tt_zsel` +303 ps, `tt_finder` +158 ps, `tt_fit_tables` +83 ps, `tt_decision` +441.1 ps (`syn/README.rst`, section "Units") | 2,600 ps | `make pnr PNR_TOP=MODULE` (synthesis step), `make synth-unit-MODULE` for the rows on the earlier budgets |
| synthesis of `tt_decision`, `tt_link_input` and `tt_finder` at nine ports, slow corner | `tt_decision` +441.1 ps in the report and +29 ps in the estimate, with its track records in 45 register files and a copy of the record read address per file (-68.1 ps before the copies); `tt_link_input` +437 ps (estimate +574 ps) with the edge path of the exchange; `tt_finder` +158 ps (estimate +20 ps) with the padded stream of imports | 2,600 ps | `make synth-unit-tt_decision NUM_CORES=2`, `make synth-run SYNTH_RUN=unit-tt_link_input-ports9 SYNTH_RUN_TOP=tt_link_input SYNTH_RUN_PARAMS=READ_PORTS=9`, `make synth-unit-tt_finder` |
| synthesis of the whole default build at the slow corner, on the RTL before the busy, buffer command and collector status mends (not run again since) | 3,805,607 cells, 410,521 registers, 572,669 um2, no latch; -126.5 ps in the report with 1,284 failing endpoints (1,244 from the finders' walk flag through the top's front-end done into the clear of the selectors' sorters, 22 from the active bank of the register file into the receivers, 18 in the fit's q/pt add), layout estimate met with 22 ps to spare; 14 minutes at a peak of 18.9 GB on three cores; release 1.1 as first built gave -756.9 ps with 574 endpoints (`syn/README.rst`, section "Whole build with the copies and the carry-save products") | 2,600 ps | `make synth NUM_CORES=3 SYNTH_KEEP="tt_link_input tt_zsel tt_finder tt_fit tt_dedup tt_fit_tables tt_decision tt_xchg_in tt_xchg_out"` |
| layout of 13 units on the present constraints (half of the period for each side of a unit port, the reset timed as the synchronized reset): `tt_event_seq`, `tt_meb`, `tt_cfg`, `tt_outfmt`, `tt_fit`, `tt_xchg_in`, `tt_xchg_out`, `tt_link_input` (default build, nine read ports) and `tt_zsel`, `tt_fit_tables`, `tt_finder`, `tt_dedup`, `tt_decision` (small build) | every unit routed with no unrouted net and no router DRC violation, hold, recovery and removal met at both corners, every routed netlist proved equal to its RTL; setup met at both corners by 8 units (`tt_meb` +506.5 ps, `tt_xchg_out` +503.0 ps, `tt_xchg_in` +344.6 ps at the slow corner), missed by 5 on paths from an input port to an output port only: `tt_event_seq` -539.7 ps, `tt_dedup_small` -262.7 ps, `tt_fit` -206.5 ps, `tt_decision_small` -183.7 ps, `tt_cfg` -183.1 ps at the slow corner (`syn/README.rst`, section "Layout") | routed, no DRC violation, setup and hold met at both corners | `make pnr PNR_TOP=MODULE NUM_CORES=2` (wrappers `tt_link_input_default`, `tt_zsel_small`, `tt_fit_tables_small`, `tt_finder_small`, `tt_dedup_small`, `tt_decision_small`), then `make equiv PNR_TOP=MODULE` |
| exchange at the top level, neighbour models on both inputs, default build | 13 lane tests pass (`top_xsend_*`, `top_xrecv_*`, `top_xboth_traffic`, `top_xreset_traffic`) against the model of tracking with imports, with the ceded-track counter checked; latency at most 75 cycles over 138 processed events with both sides enabled, counted from the last link word of the block or of a neighbour model | 192 | `make test` |
| dense-edge latency, 32 segments per link, full edge bands both ways, neighbours' last edge word at the forwarding bound | 146 cycles at 4 layers, 132 at 6 and 126 at 8, from the last front-end word of the block and its two neighbours, every event checked against the model | 192 | `make test` (`top_xedge_latency_l4`, `top_xedge_latency`, `top_xedge_latency_l8`) |
| ring of three blocks, `small` build, scheduled commits on time and held by the lock | exactly once: 15 of 15 and 12 of 12 counted boundary tracks reported by one sector (2 more found by neither), `xchg_error` on every event outside the conditions, every lane beat, packet and counter of the three blocks equal to their models; worst latency from the last front-end word of the ring 55 cycles | exactly once, 192 | `make test` (`ring_xr1_exactly_once`, `ring_xr1_exactly_once_plover`) |
| loaded ring of three blocks, `small` build, bands at 200 noise segments per sector, outer inputs from neighbour models, events in flight, a scheduled commit | exactly once: 83 of 84 counted boundary tracks reported by one sector, 1 doubled with a window decided differently in the two frames (10 more found by neither); `xchg_error` on 41 of 144 sector events; efficiency 96.28% (906 of 941, pt >= 3 GeV/c on all four layers); 56 lanes with 12 data beats; 47 of 48 events pretriggered while another was in the blocks; every lane beat, packet and counter equal to the models; worst ring latency 71 cycles. The model alone with the cut-distance collector and seen-hit ownership gives 96.71% with no event flagged | exactly once, 192 | `make test` (`ring_xr1_loaded`, `xchg_model_dunlin_arrival`, `xchg_model_dunlin_cut_seen`) |
| exactly once on the block, three sectors replayed with the neighbours' lanes from the case | `exchange_ring`: 12 counted, 10 once, 2 found by neither; `exchange_ring_window`: 266 counted, 208 once, 3 lost and 1 doubled (each a window test that the two frames decide differently), 54 found by neither | exactly once inside the conditions | `make test` (`top_xsector_ring`, `top_xsector_window`) |
| three-sector efficiency, pt >= 3 GeV/c, five or more layers, 200 noise segments per sector, on the block's records | 93.1% with the exchange on (529 of 568), 91.7% off (521 of 568), misses printed; the reference model gives the same figures | 95% with the exchange on | `make test` (`top_xsector_noise200`, `top_xsector_noise200_off`, `xchg_model_ring_noise200`) |
| exchange units against the exchange reference model | collector and receiver tests pass at 6 layers, and their clean, full-band and random tests at 4 and 8 layers as well, plus the designers' own smoke and random tests and the model's check against the three-sector generator | | `make test` (`xchg_out_*`, `xchg_in_*`, `xchg_model_ring`) |
| gate-level run of the synthesized small build | reset check and smoke test with the reference model pass from unknown state (20 events, `ID`, `BUILD` and `VERSION` read as specified); the small build meets 2,600 ps in the synthesis report by 72.2 ps with no failing end and in the estimate by 18 ps (779,187 cells), with the products of the fit and of the receivers in carry-save form; before them the report missed by 247.1 ps in the receivers' transform product | 2,600 ps | `make gls NUM_CORES=2` (`syn/README.rst`) |
| whole suite in the four-state simulator, on the release RTL | 130 of 130 tests passed (2,123 s at two jobs), every test but `top_reconfig_pinned` and `top_commit_at_pretrigger`, which were added after the run (`top_commit_at_pretrigger` passed there alone later) | | `make sim-alt TEST_ARGS="-j 2"` |

## Known issues

- Five unit layouts miss setup on the present constraints, every failing end on a path from an
  input port to an output port with no flop between: `tt_event_seq` by 539.7 ps, `tt_dedup_small`
  by 262.7 ps, `tt_fit` by 206.5 ps, `tt_decision_small` by 183.7 ps and `tt_cfg` by 183.1 ps at
  the slow corner (`make pnr PNR_TOP=MODULE`, `syn/README.rst`, section "Layout"). With half of the
  period on each side of a unit port, such a path has 50 ps less than nothing before its first
  cell, so no layout setting can meet it. Every flop-bounded path of these units meets setup and
  hold at both corners, and every routed netlist is proved equal to its RTL. The ways out are to
  register these outputs in the RTL or to give the interfaces that carry such a path a budget in
  three parts. Neither is done.
- The whole default build was not synthesized again after the busy, buffer command and collector
  status mends, because it needs about 19 GB and the machine was shared with the unit layouts. Its
  figures are those of the RTL before them.
- The whole default build misses 2,600 ps in the synthesis report by 126.5 ps with 1,284 failing
  endpoints, while the layout estimate meets it with 22 ps to spare (`make synth NUM_CORES=3
  SYNTH_KEEP="tt_link_input tt_zsel tt_finder tt_fit tt_dedup tt_fit_tables tt_decision tt_xchg_in
  tt_xchg_out"`, `syn/README.rst`, section "Whole build with the copies and the carry-save
  products"). Release 1.1 as first built missed by 756.9 ps. The record read copies, the address
  decode of the register file, the carry-save products and the copies of the sequencer and the
  selectors removed every group of that run. Three groups are left, each from a register whose net
  crosses into a unit that the run keeps apart: the finders' walk flag through the top's
  front-end done into the clear of every sorter entry of the selectors (1,244 ends, -126.5 ps,
  `tt_finder` into `tt_zsel`), the active bank of `tt_cfg` into the receivers' awaited status (22,
  -95.5 ps) and the q/pt add of the fit (18, -25.9 ps). A second attempt, with a copy of the
  pending walks in each selector, a bank flop per receiver and the q/pt product in carry-save form,
  removed the first group but gave -322.8 ps with 744 ends, from slower logic inside the kept
  receiver and fit and from the projection valid of the link inputs into the selectors' import
  queues, so it was not kept. The next steps are a registered select of the receivers' bank
  settings, a registered projection valid per selector, the selectors' own clear, and runs that
  keep the units' inner logic fixed so that one change can be measured alone. The whole build
  needs about 19 GB of memory, so it runs only on a machine without other large jobs.
- The remover's proofs of the claims and of the survivor set at final are bounded, `dedup_claims` at
  depth 8 (9 before its harness sent imports of both sides, where depth 9 did not finish in 11
  minutes) and `dedup_survivors` at depth 9, which reaches one event per bank and no slot reused
  across events. The slot bookkeeping (`dedup_slots`) and the final flag are proved by induction
  with the slot allocator replaced by its proved contract. Slot reuse for the claims and survivors
  is checked in simulation only, and no harness candidate has a forwarded reference, so the rank
  positions of forwarded words rest on the remover's unit tests.
- The allocator's prefix sums have nine bits at the default build, whose pool of 276 slots counts
  the imports, and ten at the `large` build.
- The bounded configuration-lock proof (`cfg_lock`, depth 10) reaches fewer APB transfers than
  before, because every transfer now takes at least three cycles.
- Event queue entries are freed in event order. An event held at L2 keeps `busy_o` high once
  `2 * EVENTS` later events have arrived, even with free buffer slots, until its L2 strobe (or a
  later one that marks it lost) arrives.
- One beat per ready cycle is not a bound of the DAQ readout. A word read from a ring goes straight
  to the output when its fetch queue is empty, so the first read of a packet or of a link or track
  block can wait one cycle for a write to the same word bank. A second clash on that bank before the
  fetch has run ahead costs one cycle, as DR-8 allows. Over packets of 32 beats or more, `top_smoke`
  (427 beats), `top_case_physics_accuracy` (3,251) and `top_l4s32_random_bp` (2,060) take a beat in
  every cycle with TREADY high, and only `top_dr8_daq_rate` fails on a ready cycle without a beat.
- q/pt itself cannot reach saturation with tables built from the detector geometry. Saturation is
  exercised on the intermediate values of the fit (`top_case_saturation`, `top_pt_saturation`).
- The later-work items of the requirements after the exchange (charge-based PID, displaced tracks,
  SECDED and triplicated configuration, deflection-offset histograms) are not built.
- The three-sector efficiency is below the target of 95%: 93.1% (529 of 568) with the exchange on
  and 91.7% (521 of 568) with it off for tracks with pt >= 3 GeV/c on five or more layers at 200
  noise segments per sector, measured on the block's own records (`top_xsector_noise200`,
  `top_xsector_noise200_off`, `make test`) and equal to the reference model's figures. At that
  occupancy the 800-step bands hold more than `EDGE_SEGS` (7) words on some layer in 68 of 72 sector
  events, so nearly every event carries `xchg_error`, no boundary track falls under the
  exactly-once conditions, and the words left out are lost to both sectors. This is the specified
  capacity, which follows from the latency budget (`doc/architecture.rst`, "Latency budget").
  On the reference model, forwarding every band word gives 95.6% (543 of 568) with no event
  flagged and no boundary track lost or doubled, and keeping the `EDGE_SEGS` words nearest the
  boundary gives 94.4% with 68 of 72 sector events still flagged under the present marker rule
  (`xchg_model_noise200_all`, `xchg_model_noise200_nearest`, `make test`; `doc/verification.rst`,
  "Collector policies"). A collector that keeps the `EDGE_SEGS` words nearest the boundary and
  leaves the words behind the cut to the sending sector gives 95.8% on the model. Flagging an event
  only for a cut inside the width that pt >= 3 GeV/c boundary tracks need still flags 4 of 72 sector
  events at six layers and 63 of 72 at eight. Counting at ownership only the hits that the
  neighbour sees flags none, with no boundary track lost or doubled outside the window limit
  (`xchg_model_noise200_cut`, `xchg_model_noise200_cut_seen` and the cases at 4 and 8 layers;
  `doc/verification.rst`, "Cut-distance collector (proposed, not built)"). At eight layers every
  collector stays below 95% (94.5%), with the misses in the duplicate remover. The RTL collector
  and its flag rule have not been redesigned yet.
- Exactly-once holds on every event inside the specification's conditions in the ring and replay
  tests, but the window case (`top_xsector_window`) loses 3 and doubles 1 of 266 counted boundary
  tracks, and the loaded ring test (`ring_xr1_loaded`) doubles 1 of 84. Each of these has a window
  test that the two frames decide differently, which the specification states as a limit. 54
  further tracks are found by neither sector in the window case.
- The ring test of three blocks runs at the `small` build only. Besides the two light cases,
  `ring_xr1_loaded` runs 48 events with both outer inputs driven by neighbour models, events in
  flight and a scheduled commit (`doc/verification.rst`, "Ring of three blocks"). The build holds 16
  words per link, fewer than 200 noise segments per sector need, so the noise between the bands is
  thinned and only the bands keep the occupancy of 200 noise segments. At four layers `EDGE_SEGS`
  is 12, so 41 of 144 sector events carry `xchg_error`, fewer than at six layers. The testbench
  holds pretriggers while `busy_o` is high, so no exchange event is still queued on a lane at a
  pretrigger, and the longer bound of a queued lane is not reached in any top-level test. The
  dense-edge tests (`top_xedge_latency*`) count from the neighbour's last front-end word T while its
  marker arrives at T plus the forwarding bound plus one, one cycle stricter than the specification.
- In `exchange_ring` sector 0 skips its fourth event as busy, which a block replayed alone does not,
  so the replay test checks sector 0's beats of that event against the models only.
- Mutant rows m41 to m56 were drawn from whole files, so of those 16 rows added for the exchange
  only the ones in `tt_xchg_in`, `tt_xchg_out`, `tt_projection` and m54 in the remover fall on
  exchange logic. The exchange logic of `tt_cfg`, `tt_event_seq`, `tt_link_input`, `tt_zsel`,
  `tt_fit` and `tt_decision` now has the ten rows m58 to m67. Their draw finds that logic by a rule
  on names and section headings, which misses lines whose signals serve the exchange under a
  neutral name, such as the link closes that the selector's import queue waits for
  (`doc/verification.rst`, "Rows on the exchange logic").
- m44 is proved equivalent at a reduced build (4 layers, 2 segments per link, 1 import), because
  the proof at the default build did not finish splitting the design in 24 minutes. m66 is proved
  at a reduced build as well (4 layers, 2 segments per link, one store read port), because the
  proof at the default build had not finished after 30 minutes. m53, m56 and m63 are killed by
  assertions inside the RTL. The register file's testbench kills m63 without its assertions as
  well, which was not tried for m53 and m56.
- A proof stopped by the time limit of `dv/mutants/prove.py` leaves the make of the equivalence
  job's strategies running. The script is unchanged, because any change of it makes CI run every
  proof again.
- Two directed tests of the exchange units do not fit the four-layer build and run at six layers
  only: the backlog test opens more not-processed events than the 16-entry event list of
  `l4s32e8` holds, and the late markers of `late_legal` arrive after the shorter timeout of that
  build.
- An event pretriggered against busy can find an earlier exchange event still queued on a lane, and
  its beats then wait for that event's marker. On such a lane a beat leaves within `D_MAX` of the
  later of its own reference cycle and the marker of the exchange event ahead of it
  (`doc/interface.rst`, "Forwarding bound"), and the top-level testbench keeps every beat within it.
- A clean-clone `.ci/run` took 87 minutes (5,234 s) on eight cores at release 1.1 and could not
  finish on two. It took 81.6 minutes (4,894 s) on two cores (`taskset -c 0,1`, commit `22fa2d4`)
  and 37.4 minutes (2,242 s) on eight (commit `499b1c5`), section "CI and regress". The two-core
  run came before the 20 exchange model tests and the register copies and carry-save products were
  merged, so it has not been repeated on the tree as it stands, and with 81.6 minutes it leaves
  little room under the 100 minutes we allow there. The test step (3,619 s on two cores) is
  still mostly builds. The next levers are the remover's testbench (564 s of CPU
  time and a 4.0 GB process, and 562 s for its mutant row m54) and the eight-layer build (859 s). CI runs the remover's four proofs as bounded checks at smaller depths and
  leaves 21 repeating tests to `make regress`, which has not yet been run on this structure.
- The exchange reference model and the three-sector generator come from one reading of the
  specification, so their agreement is weaker evidence than two independent implementations
  would give. The generated cases do not exercise the rank position (a model that ranked by stream
  order gave the same counts), so only `xchg_model_xr6_rank_order` checks it.
