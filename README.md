# Tisdale-CJT

Tisdale-CJT is a calorimeter trigger processor in SystemVerilog. It takes one
bunch crossing of N_ETA × N_PHI trigger towers (32 × 64 by default) over N_ETA
cycles on N_PHI/4 input lanes of 64 bits, and returns sorted jets, e/γ and tau
candidates and global energy sums in one frame on four 64-bit output lanes. The
frame of every event starts exactly L cycles after the event's first input
word, and a new event can start every N_ETA cycles with no dead time. The block
runs on one 80 MHz clock and targets IHP SG13G2.

```
 lanes --> tcj_rx --> tcj_perm --> tcj_cal --+--> tcj_jet --+--> tcj_sort (jets) ---+
            ^  |                             +--> tcj_egc --+--> tcj_sort (e/g) ----+
   playback |  | capture                     |              |    tcj_sort (tau) ----+--> tcj_tx --+--> frame lanes
            |  v                             +--> tcj_sum <-+---------------------->+            |
           tcj_spy <-----------------------------------------------------------------------------+
 tcj_ctl   timing, event schedule, event records, frame start
 tcj_csr   APB4 registers, triplicated configuration, threshold banks, arming,
           RAM windows, spy pages forwarded to tcj_spy
 tcj_spy   input and frame spy buffers, records, playback
```

## Features

- Per-lane deskew (word 0 one cycle early to one cycle late), lock at the
  orbit marker, CRC-16 check and lane masking that never moves timing.
- Reorderer built from the link map by elementary bit exchanges, with a delay
  of exactly the minimum D_MIN that the map allows (16 in the default build).
  Shallow buffers are shift registers.
- Calibration with dead-tower masks and per-eta, per-ET-bin gains in two RAM
  banks with parity. Calibrated towers keep a 1/64 GeV LSB.
- Sliding-window jets (7 × 7 to 11 × 11) with ring sums across phi zero,
  running eta sums in two accumulators per phi, annulus pile-up subtraction
  and a jet calibration LUT. Seeds break ties by position, so a plateau whose
  towers lie pairwise within h in eta and in phi gives exactly one seed, also
  across phi zero.
- e/γ and tau clusters with growth, H/E and shape cuts and annulus isolation.
- Exact total ET, HT, and MET and MHT through one shared pipelined CORDIC,
  with pipelined carry-save trees of at most four levels per stage.
- Per-centre bitonic sorting with two compare-exchange levels per stage and a
  rank stage, merged into running top-N lists in one cycle.
- A fixed frame slot with tag-indexed holding rings and a CRC-16 per lane.
- APB4 registers with armed two-bank updates that switch at a named orbit.
- Configuration held in three copies under continuous majority voting. An
  upset of one copy is corrected at the next edge and counted in CNT_TMR with
  IRQ_STATUS.TMR.
- Spy buffers and playback. A 256 × 64 input spy per lane and a frame spy of
  256/N_ETA frames freeze together on a bunch (and optionally orbit) match, on
  an event-flag mask tested on the sent frame, or by software, with a record
  per held event. Playback replays 1 to 256/N_ETA stored events from any row,
  for a set number of passes or until stopped. It switches at event
  boundaries after lane alignment, marks its frames with FLAG_PLAYBACK and
  does not change the latency. The frame spy can be armed alone, also during
  playback, so a self-test plays events loaded through APB and reads their
  frames back with nothing on the pins.

The interface, registers and algorithms are specified in
[doc/interface.rst](doc/interface.rst). The design is described in
[doc/design.rst](doc/design.rst), and the review findings and their tests are
in [doc/design_review.rst](doc/design_review.rst). Software includes
[sw/include/tcj_regs.h](sw/include/tcj_regs.h).

## Builds

Each shipped build has a file list in `rtl/`. `rtl/tcj_default.f` is the
default build (N_ETA 32, N_PHI 64, JET_WIN 9, N_JET 12) with its bound
checkers, and `rtl/tcj_rtl.f` is the design alone. The corner builds of the
tested range are `tcj_eta16.f`, `tcj_eta64.f`, `tcj_phi32.f`,
`tcj_phi128.f`, `tcj_win7.f`, `tcj_win11.f`, `tcj_jet6.f` and
`tcj_jet16.f`. Defining `TCJ_SRAM_IHP` maps RAMs above 4,096 bits that fill
at least half of a macro's rows to IHP SG13G2 single-port macros.

## Running the checks

The test command is `make ci`. It installs nothing itself; `.ci/run` installs
the packages and then calls it. `make ci` runs every step below in parallel
with as many jobs as `nproc` reports, writes each log to `build/ci/`, and ends
with `N passed, N failed`. Every step, all nine builds included, runs in CI.
On an 8-core machine `make ci` (with `.ci/run`'s installs) took about
29 minutes, while a synthesis run shared the machine. It takes its job counts
from `nproc`, so a 2-core machine takes longer.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on all nine builds (waivers with reasons in `rtl/lint/waivers.vlt`) |
| `make elab` | Yosys `read_slang` on the default build, failing on latches, loops and undriven or multiply driven nets |
| `make test` | every unit testbench, the model self-test, the top-level suite, the corner builds and the accuracy run |
| `make test-top` | the top-level suite on the default build, with the latency, dead-time and playback dead-time targets |
| `make test-top-known` | the top-level tests of listed known issues; CI runs it and does not count its failure |
| `make test-corners` | a short random regression, back-to-back events and the latency on each corner build, and the spy, playback and triplication tests on the N_ETA 16 and 64 builds. CI runs it as two steps, `test-corners-eta` for those two builds and `test-corners-other` for the rest |
| `make accuracy` | the MET and jet calibration targets against a double-precision NumPy model, and the SciPy jet check |
| `make formal` | SymbiYosys proofs of the reorderer and the sorter at small sizes |
| `make coverage` | line, branch and cover-point coverage of the top-level suite on the default build |
| `make mutants` | the planted faults of `mutants/mutants.tsv`, each on a copy of the tree |
| `make synth` | outside CI: the OpenROAD flow's synthesis of the default build with the IHP SG13G2 macros, and OpenSTA at the slow and fast corners against a synthesized reference stage |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
abc, eqy for the equivalence proofs of surviving faults, Python 3 with NumPy
and SciPy, and a C++17 compiler. `make synth` also needs OpenROAD-flow-scripts
with the ihp-sg13g2 platform (its flow folder in `FLOW_HOME`), OpenSTA and the
IHP SG13G2 PDK (in `PDK_ROOT`).

## Measured results

The figures below were measured on the default build unless a build is
named. Each row names the make target that measured it.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, last input word to last frame word, lanes at nominal | at most D_MIN + 48 = 64, and at most 64 in the default build | 62 cycles on every event | `make test-top` (test `latency`) |
| Latency with every lane one cycle early | same | 63 cycles | `make test-top` (test `latency`) |
| Latency on the corner builds, nominal and early lanes | at most D_MIN + 48 | N_ETA 16: 54 and 55 (limit 56); N_ETA 64: 78 and 79 (limit 80); N_PHI 32 and 128: 62 and 63; JET_WIN 7: 61 and 62; JET_WIN 11: 63 and 64; N_JET 6 and 16: 62 and 63 (limit 64) | `make test-corners` |
| Zero dead time | 10,000 consecutive events with every tower saturated, no candidate dropped, every frame at E_k + L | 10,000 events, every frame on its slot, 250,075 of 250,075 objects delivered, no mismatch | `make test-top` (test `dead_time`) |
| Zero dead time with playback | 10,000 played saturated events, every frame on its slot and equal to the model | 10,000 events, every frame on its slot, 150,000 of 150,000 objects delivered, no mismatch | `make test-top` (test `play_dead_time`) |
| Missing ET accuracy | within 1 GeV and 0.03 rad for 99.5% of events above 20 GeV | 100% of 1,982 events (worst 0.497 GeV, 0.0100 rad) | `make accuracy` (2,000 generated events) |
| Calibrated jet ET accuracy | within 1.5% for 99% of jets above 20 GeV | 99.65% of 11,272 jets | `make accuracy` |
| SciPy jet finder check on tie-free events | seeds and sums equal | no mismatch in 2,004 events | `make accuracy` |
| Frame slot L | fixed per build | 89 cycles (F = 5, D_MIN = 16) | `make test-top` (TIMING register against the specification) |
| Stage rule reference: a registered 16-bit add and 16-bit compare | every register-to-register path no longer | 2.181 ns at the slow corner, 0.916 ns at the fast corner | `make synth` (reference stage) |
| Timing of the default build at 80 MHz | no negative slack at the slow and fast corners | not measured, see the known issues | `make synth` |

Other checks:

| Check | Result | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean on all nine builds | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net in the default build | `make elab` |
| Formal | reorderer bijection proved without a depth bound for three maps at N_ETA 4, N_PHI 8 (abc pdr); sorter top-N, with the precomputed ranks equal to a direct compare, proved by k-induction of depth 10 at 4 slots, 3 outputs | `make formal` |
| Coverage | line 97.9% and branch 98.1% of the RTL after 19 exclusions with reasons in `cov/exclusions.tsv` (89.5% and 91.4% before them); all 35 cover points of the test plan and the checkers hit | `make coverage` |
| Planted faults | 36 rows: 33 killed by their tests, two proved equivalent with eqy, one waived as equivalent (reasons in the table). Four earlier rows left the table because their lines are gone | `make mutants` |

## Known issues

Each line is a feature not built, a missed target or a weakness found by a
test, a probe or by reasoning.

- `make synth` has not completed on the full default build. With every
  module kept and ABC's speed script, ABC took about 25 s for each of about
  500 modules and the run was stopped. With the units flattened, ABC was
  killed for lack of memory on the e/γ unit with Yosys at 13 GB. With every
  module but the small arithmetic helpers kept (the committed setup), the run
  was still in ABC, 89 modules mapped, 75 minutes after it started, with
  other builds sharing the machine, and was stopped. So the 80 MHz timing,
  the stage-rule list, the area per unit and the check that the three copies
  of every triplicated register survive synthesis are not shown on the
  block. The check was tried on a small two-register design only.
- The stage rule is not shown to hold. Synthesis of single units outside
  `make synth` estimates these stages at or above the reference: the CORDIC
  rotation and rounding stages, the sorter's paired network stage and rank
  stage, the calibration multiply's output stage, the jet pile-up product and
  calibration middle add, and the first cluster-tree stage. The 64 × 64 macro
  alone needs about 5.2 ns from clock to data at the slow corner, more than
  the reference stage, so every path from a calibration or jet gain RAM is
  longer. Enable nets that drive several hundred flops in the sums unit are
  unbuffered before placement and measured far over.
- `make pnr` is not set up or run. The netlist test from unknown values and
  the netlist test that flips one copy of a triplicated register are not run.
- `plateau_u` fails (`make test-top-known`): a plateau of equal towers inside
  one window whose towers are not pairwise within h in eta and phi (a U) gives
  two seeds where the requirement asks for one, because each seed is compared
  only within its own window (examples in the specification, section "Windows
  and the tie rule").
- The e/γ cluster trees were split over one more stage, which by a count of
  the RTL adds about 750 flip-flops per slot (about 24,000 in the default
  build). This is not measured.
- Several unit tests take longer than a minute of wall time, mostly Verilator
  compilation (`test-jet`, `test-sum`, `test-egc`, `test-perm`, `test-spy`).
- `tcj_tx` has no testbench of its own. It is checked by the top-level tests
  and its bound assertions.
- Verilator counts coverage only on procedural statements, so logic written
  as continuous assignments is not measured by `make coverage`.
