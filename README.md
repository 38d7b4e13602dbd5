# Timmins-TTP

Timmins-TTP is a Level-1 track trigger processor block for one sector stack of a six-layer
drift-chamber tracker. It takes track segments from twelve front-end links, rebuilds tracks in
z-channels, reconstructs their transverse momentum and sends one trigger contribution word per event.
It buffers the raw segments and tracks of up to 16 events for the DAQ and is configured over APB,
with shadow banks so that tables can be rewritten while beam is taken. The RTL is SystemVerilog for
ASAP7 at 384 MHz.

```
 link[0..11] ──> link inputs ──> z-channel sorters ──> track finders x3 ──> duplicate remover
   (32 bit)      (parity, timers,   (6 layers x 3       (reference lanes,     (per-segment claims)
                  projection,        channels)           windows)                   │
                  segment store) <────────── hit reads ──────────── fit and pt x3 <─┘
                      │                                                 │
                      │ raw words                              trigger decision ──> contribution word
                      v                                                 │
 strobes ──> event sequencer             multievent buffer <── output formatter ──> merger AXI4-Stream
             (queue, busy, close)        (SRAM rings) ──> DAQ AXI4-Stream
 APB ──> register file (active and shadow banks) ──> table bus ──> fit tables
```

## Features

- Twelve link inputs with odd parity, marker count check, capacity limit, inactivity timer and event
  limit, link disable, and projection of every segment to the common plane.
- Event queue with processed and not-processed events, busy, and L1 and L2 strobes matched by event
  number with lost and stray strobe handling.
- Three overlapping z-channels per layer with insertion sorters taking two words per cycle.
- One track finder per channel with `LAYERS - 3` reference lanes, forward-only pointers and a walk
  bound of E plus ceil(E/8) per non-reference layer.
- Duplicate removal by per-segment claims, independent of arrival order.
- Three fit pipelines: tilted-pad correction, straight-line fit from tables indexed by layer mask,
  and q/pt from the circle through the vertex without a divider.
- Eight trigger conditions with pt, PID and charge selections, opposite-charge pair mode, masks and
  prescalers.
- Merger stream with whole-packet drop and a dropped-packet count, and a multievent buffer with DAQ
  readout at one beat per cycle under backpressure.
- APB4 register file with active and shadow banks, a commit point that swaps banks between events,
  and a configuration ID carried by every event.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`, the review
of the plan `doc/design_review.rst`, the lifecycle models `doc/lifecycle_model.rst` and the test
plan `doc/verification.rst`. Software uses `sw/tt_regs.h`.

## Build and test

The test command is `make test`. CI runs `.ci/run`, which installs what it needs and runs
`make lint`, `make test`, `make coverage`, `make elab`, `make formal` and `make mutants`. Every step
runs, and any failing step fails the run. Known failures are listed with their reason in
`dv/known_failures.txt` and do not fail the run.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, small and large builds |
| `make test` | generator self-check, every unit and top-level test of `dv/tests.txt` in one run with coverage counters, then the accuracy and efficiency checks |
| `make coverage` | line and branch coverage of the RTL and the cover points of the testbenches, from the data of `make test` when it ran the whole suite on the current sources, with the exclusions of `dv/coverage_exclusions.txt` (`doc/coverage.rst`) |
| `make elab` | synthesis lint with the chip rules (no latch, loop, undriven or multiply driven net) |
| `make formal` | SymbiYosys proofs of `formal/` at small sizes |
| `make mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against their tests |
| `make sim-alt` | the tests in the second simulator (outside CI) |
| `make physics` | the two physics cases and their accuracy and efficiency checks alone |
| `make model` | the Murphi models of the event lifecycle and the commit pipeline (outside CI) |
| `make synth`, `make synth-unit-MODULE` | synthesis at the slow corner (outside CI) |
| `make pnr`, `make equiv`, `make gls` | layout, equivalence and gate-level runs (outside CI) |

The tools behind each step, their versions and their options are listed in `tools/README.rst`.
Debian's `rumur` is needed for `make model` only. The Python scripts use the standard library and
NumPy 2.4.6, which `.ci/run` installs when it is missing. `.ci/run` also installs `ccache`, which
the mutant runner uses when it is there.
The synthesis and layout flow is described in `syn/README.rst`.

### CI

The test runner builds every testbench in one make run whose job slots (one per core by default,
`-j N` to change) are shared with the tests. Verilator's C++ output is split into small files
(`--output-split 3000 --output-split-cfuncs 300`) and compiled at `-O1`, so the C++ of all
testbenches compiles side by side, and the tests of a testbench start as soon as it is built. Each
testbench is built once and shared by all its tests. The runner prints the time spent verilating
and compiling each testbench.

The last complete clean-clone run of the previous `.ci/run` (lint, test, elab, formal) took 45 to
55 minutes. Lint took about 8 minutes, and the three top-level testbenches took 734 s
(`dv/tb/l4s16e4`), 1,750 s (`dv/tb`) and 2,806 s (`dv/tb/l8s128e32`) to build, each ending in
one single-threaded compile of one large C++ file. Tests started about 50 minutes into the run.

We measured on the shared 8-core machine while other runs kept the load between 15 and 65 and
left under 2 GB of memory free, so every time below is pessimistic and none of them is a CI
figure yet.

| measurement | result | load | measured by |
|---|---|---|---|
| unit testbench builds, previous runner, one compile job each, eight builds at once | 85 s (`outfmt`) to 694 s (`zsel`) | 15 to 40 | `make test` |
| verilating `dv/tb`, previous runner | 687 s | 15 to 30 | `make test` |
| verilating `dv/tb/l4s16e4`, previous runner | 79 s | 15 | `make test` |
| verilating `dv/tb/l8s128e32`, previous runner | not done after 62 minutes | 15 to 65 | `make test` |
| `common` and `link_input` testbenches, this runner, 3 job slots | 8 s and 6 s verilating, 345 s and 388 s compiling | about 30 | `dv/run_tests.py --coverage --filter` |
| `.ci/run` on a clean clone, this runner | see below | 45 to 65 | `.ci/run` |

The clean-clone run of `.ci/run` at this runner did not finish in the time we had. Its lint step
passed in 588 s. Its test step ran for over 32 minutes without finishing, with these builds done
or under way:

| testbench | verilating | compiling | load | measured by |
|---|---|---|---|---|
| `outfmt`, `formal`, `event_seq` | 7 s, 19 s, 14 s | 525 s, 605 s, 674 s | 45 to 65 | `make test` in `.ci/run` |
| `decision`, `cfg`, `meb` | 43 s, 7 s, 31 s | 1,030 s, 1,164 s, 1,771 s | 45 to 65 | `make test` in `.ci/run` |
| `dv/tb/l4s16e4` | 337 s, 352 files of C++ | under way | 45 to 65 | `make test` in `.ci/run` |
| `dv/tb` | 942 s, 959 files of C++ | under way | 45 to 65 | `make test` in `.ci/run` |
| `dv/tb/l8s128e32` | not done after 32 minutes | | 45 to 65 | `make test` in `.ci/run` |

The split gives hundreds of files per top-level testbench, which compile side by side. The run
time of the long tests at `-O1` against the previous `-Os` (`top_reconfig_acceptance`) and the
times of the coverage, elab, formal and mutant steps have not been measured yet.

## Measured results

Each figure names the target that measured it. Targets of the requirements are given beside them.

| figure | result | target | measured by |
|---|---|---|---|
| latency, last input word to contribution word, up to 32 segments per link | 117 cycles at most (111 at six layers) outside the dense-lanes pattern below | 192 | `make test` (`top_dr6_turn`, `top_l8_dr6_turn`, every top-level test measures it) |
| latency at 128 segments per link | 407 cycles at most, late flag set | 1,600 with the late flag | `make test` (`top_case_occupancy_128`) |
| q/pt against a NumPy float64 version of the same fit, pt >= 1 GeV/c | max abs(delta(1/pt)) 0.0014 c/GeV over 360 tracks | 0.01 c/GeV | `make physics` (`physics_accuracy`) |
| efficiency, pt >= 3 GeV/c, five or more layers, 200 noise segments per event | 97.9% (504 of 515, misses printed) | 95% | `make physics` (`physics_noise200`) |
| DAQ readout rate while the same link is written | 1.00 beat per cycle | one beat per cycle | `make test` (`top_dr8_daq_rate`) |
| line and branch coverage of the RTL | 99.6% of lines, 98.3% of branches (97.9% and 96.1% counted per instance) | 90% | `make coverage` commands, merged by hand on a snapshot (`doc/coverage.rst`) |
| formal proofs (FIFO, stream slice, buffer slots, configuration lock) | 5 of 5 pass, `cfg_lock` bounded at depth 10 | | `make formal` |
| mutants | 27 of 30 killed, m09 proved equivalent by eqy, 2 waived as equivalent | 30 drawn, at most 2 waived | `make mutants` |
| synthesis per unit at the slow corner | every unit meets 2.60 ns alone, see `syn/README.rst` | 384 MHz | `make synth-unit-MODULE` |
| layout of `tt_event_seq` and `tt_meb` | routed, no DRC violation, setup and hold met at both corners, equivalent to RTL | | `make pnr`, `make equiv` |

## Known issues

- The dense-lanes pattern of the second review (192 candidates in one channel at 32 segments per
  link) takes 225 cycles against 192, because the duplicate remover takes one candidate per channel
  per cycle. The result is correct. `top_r2_dense_lanes` is kept as a known failure.
- Event queue entries are freed in event order. An event held at L2 keeps `busy_o` high once
  `2 * EVENTS` later events have arrived, even with free buffer slots, until its L2 strobe (or a
  later one that marks it lost) arrives.
- Mutant m09 (`tt_outfmt`) survives every test, because it only changes `trk_done_o` while
  `trk_done_valid_o` is low. It is not waived but proved equivalent at the formatter ports by the
  eqy job `dv/mutants/m09.eqy`, which `make mutants` runs again on every run. The 27 kills were
  counted before the runner was changed to build each mutant once and run several at once, and the
  whole table has not been run again since.
- Coverage is not part of CI yet. The figures above come from a run whose top-level builds and
  merge were done by hand. `make coverage` has since been changed to count the RTL alone and to
  build the top-level testbenches, but it has not been run again. Six unreachable points and two
  points that the simulator does not count have no written exclusion yet, and three reachable
  points (slot-class exhaustion in the remover, timer saturation in the link input) have no test
  (`doc/coverage.rst`).
- The whole default build has not been synthesized in one run. Units were synthesized alone, and
  the small build misses the clock by up to 53 ps on two 16x16 multiplies of the fit path at the
  slow corner (`syn/README.rst`).
- Layout was run for `tt_event_seq` and `tt_meb` only. The other units and the top have not been
  laid out, and no netlist has run a full top-level test.
- Only part of the suite has been run in the four-state simulator (`make sim-alt`): the finder
  tests and six top-level tests pass there.
- The lifecycle Murphi model took 306 s on a loaded machine, over its five-minute target.
- q/pt itself cannot reach saturation with tables built from the detector geometry. Saturation is
  exercised on the intermediate values of the fit (`top_case_saturation`, `top_pt_saturation`).
- The link input takes 5 cycles and the decision 8, against 4 and 5 in the plan's budget. The
  measured latencies above include this.
- The later-work items of the requirements (neighbour-sector exchange, charge-based PID, displaced
  tracks, SECDED and triplicated configuration, deflection-offset histograms) are not built.
