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
                                             +--> tcj_egc --+--> tcj_sort (e/g) ----+
                                             |              |    tcj_sort (tau) ----+--> tcj_tx --> frame lanes
                                             +--> tcj_sum <-+---------------------->+
 tcj_ctl   timing, event schedule, event records, frame start
 tcj_csr   APB4 registers, threshold banks, arming, RAM windows
```

## Features

- Per-lane deskew (word 0 one cycle early to one cycle late), lock at the
  orbit marker, CRC-16 check and lane masking that never moves timing.
- Reorderer built from the link map by elementary bit exchanges, with a delay
  of exactly the minimum D_MIN that the map allows (16 in the default build).
- Calibration with dead-tower masks and per-eta, per-ET-bin gains in two RAM
  banks with parity. Calibrated towers keep a 1/64 GeV LSB.
- Sliding-window jets (7 × 7 to 11 × 11) with ring sums across phi zero,
  running eta sums in two accumulators per phi, annulus pile-up subtraction
  and a jet calibration LUT. Seeds break ties by position, so a plateau that
  fits in one window gives exactly one seed, also across phi zero.
- e/γ and tau clusters with growth, H/E and shape cuts and annulus isolation.
- Exact total ET, HT, and MET and MHT through one shared pipelined CORDIC.
- Per-centre bitonic sorting merged into running top-N lists in one cycle.
- A fixed frame slot with tag-indexed holding rings and a CRC-16 per lane.
- APB4 registers with armed two-bank updates that switch at a named orbit.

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
`tcj_jet16.f`. Defining `TCJ_SRAM_IHP` maps RAMs above 4,096 bits to IHP
SG13G2 macros.

## Running the checks

The test command is `make ci`. It installs nothing itself; `.ci/run` installs
the Python packages and then calls it. `make ci` runs every step below in
parallel, writes each log to `build/ci/`, and ends with `N passed, N failed`.
Every step, all nine builds included, runs in CI. On an 8-core machine with six
parallel jobs `make ci` takes about 26 minutes, most of it in the planted
faults, the coverage build and the corner builds.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on all nine builds (waivers with reasons in `rtl/lint/waivers.vlt`) |
| `make elab` | Yosys `read_slang` on the default build, failing on latches, loops and undriven or multiply driven nets |
| `make test` | every unit testbench, the model self-test, the top-level suite, the corner builds and the accuracy run |
| `make test-top` | the top-level suite on the default build, with the latency and dead-time targets |
| `make test-corners` | a short random regression, back-to-back events and the latency on each corner build |
| `make accuracy` | the MET and jet calibration targets against a double-precision NumPy model, and the SciPy jet check |
| `make formal` | SymbiYosys proofs of the reorderer and the sorter at small sizes |
| `make coverage` | line, branch and cover-point coverage of the top-level suite on the default build |
| `make mutants` | the 30 planted faults of `mutants/mutants.tsv`, each on a copy of the tree |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
abc, eqy for the equivalence proofs of surviving faults, Python 3 with NumPy
and SciPy, and a C++17 compiler.

## Measured results

The figures below were measured on the default build unless a build is
named. Each row names the make target that measured it.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, last input word to last frame word, lanes at nominal | at most D_MIN + 48 = 64, and at most 64 in the default build | 62 cycles on every event | `make test-top` (test `latency`) |
| Latency with every lane one cycle early | same | 63 cycles | `make test-top` (test `latency`) |
| Latency on the corner builds, nominal and early lanes | at most D_MIN + 48 | N_ETA 16: 54 and 55 (limit 56); N_ETA 64: 78 and 79 (limit 80); N_PHI 32 and 128: 62 and 63; JET_WIN 7: 61 and 62; JET_WIN 11: 63 and 64; N_JET 6 and 16: 62 and 63 (limit 64) | `make test-corners` |
| Zero dead time | 10,000 consecutive events with every tower saturated, no candidate dropped, every frame at E_k + L | 10,000 events, every frame on its slot, 250,075 of 250,075 objects delivered, no mismatch | `make test-top` (test `dead_time`) |
| Missing ET accuracy | within 1 GeV and 0.03 rad for 99.5% of events above 20 GeV | 100% of 1,982 events | `make accuracy` (2,000 generated events) |
| Calibrated jet ET accuracy | within 1.5% for 99% of jets above 20 GeV | 99.65% of 11,272 jets | `make accuracy` |
| SciPy jet finder check on tie-free events | seeds and sums equal | 12,636 jets in 1,053 events, no mismatch | `make accuracy` |
| Frame slot L | fixed per build | 89 cycles (F = 5, D_MIN = 16) | `make test-top` (TIMING register against the specification) |

Other checks:

| Check | Result | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean on all nine builds | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net in the default build | `make elab` |
| Formal | reorderer bijection proved without a depth bound for three maps at N_ETA 4, N_PHI 8 (abc pdr); sorter top-N proved by k-induction of depth 10 at 4 slots, 3 outputs | `make formal` |
| Coverage | line 98.8% and branch 99.3% of the RTL after 21 exclusions with reasons in `cov/exclusions.tsv` (80.3% and 91.0% before them); all 25 cover points of the test plan hit | `make coverage` |
| Planted faults | 30 rows: 28 killed by their tests, one proved equivalent with eqy, one waived as equivalent (reasons in the table) | `make mutants` |

## Known issues

Each line is a feature not built, a missed target or a weakness found by a
test, a probe or by reasoning.

- The spy buffers, playback and the triplicated configuration under majority
  voting are not built. Their rules (copies kept apart through synthesis,
  playback inserted after lane masking) are in the specification.
- Synthesis, timing and layout (`make synth`, `make pnr`) are not set up or
  run, so the 80 MHz timing on IHP SG13G2 is not shown. The netlist test from
  unknown values is not run either.
- The sums unit reduces its widest sums in carry-save trees of up to about 11
  full-adder levels ahead of one 16-bit carry-propagate add, and its last
  CORDIC stage holds a three-input add. The jet multipliers hold up to three
  carry-save levels before their 16-bit add. These stages go beyond one 16-bit
  add and one compare per stage and are not timed.
- A plateau of equal towers larger than one window can give more than one
  seed, because each seed is compared only within its own window (example in
  the specification, section "Windows and the tie rule").
- Each sorter instance holds about 14,900 flip-flops at 32 slots and 16
  outputs, because every compare level has its own register. The default
  reorderer buffer is tiled into 26 single-port macros of 64 × 64 that use 7
  rows each; flops or two-port macros are likely smaller.
- Changing the jet pile-up rounding constant by one is not caught by any test,
  because its effect rarely survives the gain rounding.
- Several unit tests take longer than a minute of wall time, mostly Verilator
  compilation (`test-jet`, `test-sum`, `test-egc`, `test-perm`).
- `tcj_tx` has no testbench of its own. It is checked by the top-level tests
  and its bound assertions.
- Verilator counts coverage only on procedural statements, so logic written
  as continuous assignments is not measured by `make coverage`.
