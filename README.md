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

- Timing pins (`bx_strobe`, `orbit_marker`, `resync`) captured in input
  flops, with every timing rule stated at the edge after the pin. The APB
  answer (PRDATA, PREADY, PSLVERR) and `irq` come straight from flops, and
  every unit output toward another unit leaves from a flop, but for the
  towers through the reorderer's exchange selects and the voted
  configuration.
- Per-lane deskew (word 0 one cycle early to one cycle late), lock at the
  orbit marker, CRC-16 check and lane masking that never moves timing.
- Reorderer built from the link map by elementary bit exchanges, with a delay
  of exactly the minimum D_MIN that the map allows (16 in the default build).
  Shallow buffers are shift registers.
- Calibration with dead-tower masks and per-eta, per-ET-bin gains in two RAM
  banks with parity. Calibrated towers keep a 1/64 GeV LSB. A flop takes
  every calibration and jet gain row out of its RAM, and the rows are read one
  cycle ahead, so the latency is unchanged. The spy buffers are registered
  the same way, and a spy window read is issued one cycle ahead, so its wait
  states are unchanged.
- Sliding-window jets (7 × 7 to 11 × 11) with ring sums across phi zero,
  running eta sums in two accumulators per phi, annulus pile-up subtraction
  and a jet calibration LUT. Seeds break ties by position, so a plateau whose
  towers lie pairwise within h in eta and in phi gives exactly one seed, also
  across phi zero.
- e/γ and tau clusters with growth, H/E and shape cuts and annulus isolation.
  The window box sums are formed once per strip for every slot, and each
  annulus is the box less the cluster.
- Exact total ET, HT, and MET and MHT through one shared pipelined CORDIC.
  The MET constants multiply the event's held column sums once, over eight
  cycles, and the MHT products use radix-4 digits of the phi tables.
- Per-centre bitonic sorting with one compare-exchange level per stage and
  separate compare and count stages, merged into running top-N lists in one
  cycle. Elaboration stops when a list would reach the framer after its
  first frame word is read.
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
`tcj_jet16.f`, and `tcj_small.f` is the smallest build of the range (N_ETA 16,
N_PHI 32, JET_WIN 7, N_JET 6), which the unit layouts use. Defining
`TCJ_SRAM_IHP` maps RAMs above 4,096 bits that fill at least half of a
macro's rows to IHP SG13G2 single-port macros. The LUT banks set the RAM
wrapper's `PARTIAL` parameter, so at 16 rows in eta they take a macro that
they fill only a quarter of, because their flops would cost more.

## Running the checks

The test command is `make ci`. It installs nothing itself; `.ci/run` installs
the packages and then calls it. `make ci` runs every step below in parallel
with as many jobs as `nproc` reports, writes each log to `build/ci/`, and ends
with `N passed, N failed`. Every step, all ten builds included, runs in CI.
The longest steps start first (`coverage`, `mutants`, the two corner steps and
`test-top`). When a step ends, pass or fail, it deletes its own build folders
and keeps its logs and case results. Only the default top outlives its step,
because `accuracy` and `test-top-known` run on it. Its last run on an 8-core
machine is described in the known issues. It takes its job counts from
`nproc`, so a 2-core machine takes longer.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on all ten builds (waivers with reasons in `rtl/lint/waivers.vlt`) |
| `make elab` | Yosys `read_slang` on the default build, failing on latches, loops and undriven or multiply driven nets |
| `make check-ports` | every output bit of every unit and of the top followed back to flops and inputs: it fails on a path from an input to an output and on an output through logic other than a select of flops, a gate of flops or the majority vote of three copy flops, but for the cross-unit tower path of `scripts/port_rules.tsv` (`PORTS_BUILD` names another build). `make check-ports-selftest` first checks the classifier on hand-written cases |
| `make test` | every unit testbench, the model self-test, the top-level suite, the corner builds and the accuracy run |
| `make test-top` | the top-level suite on the default build, with the latency, dead-time and playback dead-time targets |
| `make test-top-known` | the top-level tests of listed known issues; CI runs it and does not count its failure |
| `make test-corners` | a short random regression, back-to-back events and the latency on each corner build, and the spy, playback and triplication tests on the N_ETA 16 and 64 builds. CI runs it as two steps, `test-corners-eta` for those two builds and the smallest build, and `test-corners-other` for the rest |
| `make accuracy` | the MET and jet calibration targets against a double-precision NumPy model, and the SciPy jet check |
| `make formal` | SymbiYosys proofs of the reorderer and the sorter at small sizes |
| `make coverage` | line, branch and cover-point coverage of the top-level suite on the default build |
| `make mutants` | the planted faults of `mutants/mutants.tsv`, each on a copy of the tree |
| `make synth` | outside CI: the OpenROAD flow's synthesis of the default build (or of the build named by `SYNTH_BUILD`) with the IHP SG13G2 macros, one module per distinct source module, then timing in OpenROAD at the slow and fast corners with high-fanout nets buffered, against a synthesized reference stage (report in `build/synth/report.txt`) |
| `make pnr` | outside CI: the OpenROAD flow from floorplan to the final report on single blocks, cut out of the netlist of `make synth` or synthesized alone (see Layout) |
| `make netlist-synth-corner` | outside CI: the synthesis of `make synth` on the N_PHI 32 build (`SYNTH_BUILD=phi32` without the timing), whose netlist the Icarus netlist tests use |
| `make netlist-test` | outside CI, after `make synth` and `make netlist-synth-corner`: the SRAM macro models against the RAM wrapper, the `random` top-level test on the default build's netlist in Verilator, and in Icarus from unknown values a reset test and a one-copy upset of four triplicated registers on the N_PHI 32 build's netlist ([dv/gl/README.rst](dv/gl/README.rst)) |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
abc, eqy for the equivalence proofs of surviving faults, Python 3 with NumPy
and SciPy, and a C++17 compiler. ccache is optional. `.ci/run` installs
NumPy and SciPy into a virtual environment under `build/` and passes its
interpreter to `make ci` as `PYTHON`. `make synth`, `make pnr` and
`make netlist-test` also need OpenROAD-flow-scripts with the ihp-sg13g2
platform (its flow folder in `FLOW_HOME`), OpenROAD, Icarus Verilog and the
IHP SG13G2 PDK (in `PDK_ROOT`).

### Build time and disk

Every Verilator C++ compile goes through ccache when it is on the `PATH`, and
`.ci/run` installs it. The cache is kept in `build/ccache`, so an empty HOME
works. It pays off in `make mutants`, where each planted fault rebuilds a unit
testbench in its own copy of the tree and most of the Verilated files are the
same as in the row before. The coverage top compiles its cold code at `-O0`,
because at `-O1` gcc spends over twenty minutes on the one function that
registers every coverage point. The Verilated C++ is the same either way, so
the report is too.

The times below were measured on the 8-core machine while synthesis and
layout jobs ran beside them (a load average of about 20), so an idle machine
will be faster.

| Run | Time | Notes |
| --- | --- | --- |
| `make coverage`, cold code at `-O1` | not finished | stopped after 21 minutes in the file that holds the coverage setup, when the other C++ files had taken 222 s |
| `make coverage`, cold code at `-O0` | 655 s | 53 s to verilate, 306 s of C++ with 4 jobs (1,150 s of CPU, the largest file 230 s), 294 s for the 52 cases and the report |
| `make coverage`, `-O0` through ccache, with no entries for this top | 748 s | the same report, line for line |
| `scripts/mutants.py run M31` (`test-spy`, three builds) | 396 s | ccache off |
| `scripts/mutants.py run M31` | 305 s | empty cache |
| `scripts/mutants.py run M32` (`test-spy`) | 137 s | after M31, 30 of its 33 compiles hit the cache |
| `scripts/mutants.py run M33` (`test-spy`) | 351 s | after M32, 9 of its 33 compiles hit the cache (its fault is in `tcj_spy.sv`) |
| `scripts/mutants.py run M27`, then `M29` (`test-csr`) | 26 s, then 13 s | the second with 3 of 5 compiles from the cache |
| `make build/top-default/Vtcj_tb` | 219 s | 14 of 23 compiles from the cache of the runs above |
| the same top with the fault of M07 (`test-top`) | 205 s | 20 of 23 compiles hit, but the 3 that miss are the large grouped files |
| both tops with `--output-groups 0` | 482 s, then 363 s | the first with an empty cache, the second with 4 of 109 compiles from it |

A fault in a unit of the default top changes most of its Verilated files, so
the cache saves little on the `test-top` rows, and turning Verilator's output
grouping off makes those builds slower, not faster. The grouping is kept.
Verilator's `--verilate-jobs 4` did not shorten the verilation of the coverage
top (60 s against 62 s), so it is not used. The coverage top still builds with
4 jobs (`COV_JOBS`). More jobs could only help on an idle machine, because in
CI the other steps hold the remaining cores, and this was not measured.

A Verilator build keeps two precompiled headers of about 75 MB each. The two
`test-rx` builds take 306 MB, the three `test-spy` builds 489 MB, the default
top 236 MB and the coverage top 289 MB. `make ci` makes 56 builds, so keeping
them all would take an estimated 10 GB, and the planted faults once kept
another 15 GB. After the runs above `build/ccache` held 225 MB, and ccache caps
it at 5 GB by default. The peak of a whole `make ci` has not been measured.
From these sizes it is estimated at under 10 GB, because only the builds of
the steps that run at the same time and the rows in flight are held at once.

## Synthesis

`make synth` runs the stock OpenROAD flow's synthesis of the default build
from `syn/config.mk` and `syn/tcj_top.sdc`, with `TCJ_SRAM_IHP` defined. The
front end gives every instance a module of its own, so `syn/keep.tcl` merges
modules that elaborated alike (the 32 cluster slots, the triplicated copies
and the carry-save trees), names the rest after their source, and keeps one
module per distinct unit and sub-unit. ABC then maps each distinct module
once. The small arithmetic helpers flatten into their parents.

The netlist is timed in OpenROAD at the slow and fast corners. Before
placement a select that drives two thousand flops through one gate would show
as a path of a hundred nanoseconds, so `repair_design -pre_placement` first
buffers every net to a fanout of 32, with no wire load. The reference stage
(a registered 16-bit add and 16-bit compare, `syn/tcj_stage_ref.sv`) is
synthesized and timed the same way. The report (`build/synth/report.txt`,
from `scripts/synth_report.py`) gives cells, area and flops per unit, the
macros, the worst setup and hold slack at both corners, the worst paths,
every register-to-register endpoint slower than the reference stage folded
into stages (from one register group to another), and the check that every
triplicated register keeps three copies that its voter reads.

| Unit | Cells | Flops | Area (mm², macros included) |
| --- | --- | --- | --- |
| u_cal (tcj_cal) | 165,151 | 8,734 | 2.80 (8 macros) |
| u_csr (tcj_csr) | 17,767 | 2,256 | 0.26 |
| u_ctl (tcj_ctl) | 5,522 | 858 | 0.08 |
| u_egc (tcj_egc) | 502,654 | 52,574 | 6.72 |
| u_jet (tcj_jet) | 591,200 | 84,758 | 9.82 (6 macros) |
| u_perm (tcj_perm) | 17,133 | 13,521 | 0.70 |
| u_rx (tcj_rx) | 38,093 | 5,778 | 0.59 |
| u_sort_eg (tcj_sort_1) | 207,341 | 12,028 | 3.43 |
| u_sort_jet (tcj_sort_2) | 112,336 | 5,493 | 1.61 |
| u_sort_tau (tcj_sort_0) | 142,325 | 10,972 | 2.44 |
| u_spy (tcj_spy) | 21,413 | 2,926 | 2.01 (20 macros) |
| u_sum (tcj_sum) | 207,830 | 11,703 | 2.73 |
| u_tx (tcj_tx) | 12,092 | 1,600 | 0.19 |
| total | 2,040,857 | 213,201 | 33.37 (34 macros) |

These figures are from `make synth` on this release's RTL before its last
two changes, the spy's window answer register and the two registers that the
bank lock's refill request and the event schedule's ARM_PENDING now have of
their own. Those move a few flops in `tcj_spy` and add six to `tcj_csr`, and
were not synthesized in this release. The
synthesis took 37 minutes with a peak of 4.2 GB, and the timing of both
corners 48 minutes with a peak of 6.6 GB, on a machine that ran layouts and
CI beside it.

### Stage rule

Every adder stage may hold at most a 16-bit add and a compare. A stage that
is longer than the reference stage is within the rule when it holds at most
one carry-propagate add of up to 16 bits, or one carry-save level, and one
compare, with the selects and masks around them. The table folds the
register-to-register endpoints that are slower than the reference stage
(2.344 ns at the slow corner) into kinds of stage, with what each holds and
what makes it longer. The logic column names what the RTL forms between the
named registers. The paths were not read gate by gate, but for the worst one
of the whole design. The figures are from the same `make synth` run,
40,254 endpoints in all, and no row is a miss.

| Stages | Endpoints | Worst (ns, slow) | Logic in the stage | Longer because |
| --- | --- | --- | --- | --- |
| RAM macro to its output register (calibration and jet gains, both spy buffers) | 2,084 | 5.51 | none | the macro's clock to output |
| `tcj_csr`'s ARM check into the APB answer (ARM copies into `prdata`, `pslverr` and the write strobe) | 34 | 4.83 | the byte merge, a 32-bit subtract as two 16-bit halves with a carry select, a zero compare and the answer select | the answer is decided at the access's setup edge, so the check and the read select share the stage |
| Calibration gain rows (RAM output register and bank copies) into the product rows | 1,920 | 4.54 | the bank and gain selects, the Booth digit select and one carry-save level | three selects in front of the carry-save level |
| Sums (MET and MHT carry-select slices, MHT digit rows and trees, threshold copies into the MHT digits) | 6,276 | 3.98 | a 16-bit add and its carry select, or a digit select and one carry-save level | the select after the add and the threshold copies' fanout |
| Tower path from the rx output flops through the reorderer into the calibration's first stage | 2,054 | 3.92 | the exchange select, then the 5 · E or 7 · E add or the ET bin compares | the reorderer's wiring between the units |
| Frame builder | 354 | 3.54 | word selects | the frame word's fanout into the lane words |
| Spy request decode and capture (registered request address into the spy's decisions, event start into the input macros' pins) | 315 | 3.46 | the request decode or the capture and playback port select | a select after the decode |
| Calibration output stage and the soft reset into the bank macros | 927 | 3.44 | the 15-bit add with the parity-fallback and enable selects | the selects after the add |
| Register counters and status (csr, ctl) | 2,062 | 3.40 | a 16-bit counter half and its carry, or the orbit compare into the event record | the select after the compare |
| Unit outputs into a sorter's first level | 1,800 | 3.29 | an AND on valid, a compare and the exchange | the select after the compare |
| Jet stages (pile-up, calibration digits, seed test) | 3,040 | 3.13 | a 16-bit add or a carry-save level, or two compares per level | the select in front |
| Sorter network levels and merge | 18,899 | 3.04 | one compare and the exchange | the select after the compare |
| rx lanes (soft reset copies into the lane state, select into the running CRC) | 489 | 2.73 | the clear select and the word select, or the 16-bit CRC update | |

The e/γ clusterer and the reorderer have no endpoint over the reference
stage. Against the release before, the rows of `u_spy/req_addr` to the spy
macros (5.55 ns), the rx lane-pair select copies (5.48 ns), `u_cal/in_bank`
into the product rows (5.36 ns) and the csr byte strobe into the
configuration copies (4.79 ns) are gone. The csr row above is new: the ARM
check was registered in two halves before the APB answer was taken from
flops.

### Smallest build

`make synth SYNTH_BUILD=<build>` synthesizes and times any shipped build with
the same configuration and constraints, in `build/synth/<build>/`, with its
report in `build/synth/report-<build>.txt`, and `make synth-timing` times and
reports a build that is already synthesized. The report lists every distinct
module once, with its instance count and its cells, flops and area per
instance. The figures below are from `make synth SYNTH_BUILD=small` on the
same RTL as the default build's figures, before the last two changes. The synthesis took 20 minutes with a peak of 1.8 GB on
a loaded machine.

| Unit | Cells | Flops | Area (mm², macros included) |
| --- | --- | --- | --- |
| u_cal (tcj_cal) | 58,704 | 4,564 | 1.19 (8 macros) |
| u_csr (tcj_csr) | 16,029 | 1,955 | 0.22 |
| u_ctl (tcj_ctl) | 5,547 | 853 | 0.08 |
| u_egc (tcj_egc) | 234,439 | 26,339 | 3.11 |
| u_jet (tcj_jet) | 250,807 | 38,716 | 4.24 (6 macros) |
| u_perm (tcj_perm) | 5,246 | 3,425 | 0.19 |
| u_rx (tcj_rx) | 18,672 | 2,903 | 0.29 |
| u_sort_eg (tcj_sort_1) | 77,059 | 5,481 | 1.03 |
| u_sort_jet (tcj_sort_2) | 22,492 | 1,883 | 0.30 |
| u_sort_tau (tcj_sort_0) | 48,939 | 4,425 | 0.68 |
| u_spy (tcj_spy) | 19,354 | 2,759 | 1.40 (12 macros) |
| u_sum (tcj_sum) | 78,849 | 7,630 | 1.02 |
| u_tx (tcj_tx) | 11,023 | 1,505 | 0.18 |
| total | 847,160 | 102,438 | 13.92 (26 macros) |

The distinct sub-modules of the larger units, per instance and with their
own sub-modules included, are below. A unit's own logic is its total less
its sub-modules (for example 28,239 cells in `tcj_egc` and 476 in
`tcj_sum`). At 16 rows in eta the LUT banks take quarter-full 64-word macros.

| Module | In | Instances | Cells | Flops | Area (µm²) |
| --- | --- | --- | --- | --- | --- |
| tcj_lut_banks_1 | tcj_cal | 1 | 5,745 | 454 | 474,543 (8 macros) |
| tcj_csr_cfg | tcj_csr | 1 | 8,545 | 987 | 119,062 |
| tcj_csr_status | tcj_csr | 1 | 3,866 | 716 | 62,743 |
| tcj_egc_slot | tcj_egc | 16 | 9,050 | 866 | 114,282 |
| tcj_egc_box | tcj_egc | 1 | 61,400 | 7,488 | 833,152 |
| tcj_egc_box_slice | tcj_egc_box | 4 | 15,350 | 1,872 | 208,288 |
| tcj_jet_cal | tcj_jet | 1 | 19,444 | 1,664 | 248,380 |
| tcj_jet_eta | tcj_jet | 1 | 118,725 | 19,744 | 1,863,248 |
| tcj_jet_eta_slice | tcj_jet_eta | 8 | 14,834 | 2,468 | 232,852 |
| tcj_lut_banks_0 | tcj_jet | 1 | 3,636 | 363 | 350,673 (6 macros) |
| tcj_jet_pu | tcj_jet | 1 | 22,093 | 3,284 | 325,991 |
| tcj_jet_ring | tcj_jet | 1 | 34,578 | 3,336 | 549,676 |
| tcj_jet_seed | tcj_jet | 1 | 52,035 | 10,103 | 887,428 |
| tcj_jet_seed_slice | tcj_jet_seed | 8 | 6,487 | 1,262 | 110,694 |
| tcj_perm_sp | tcj_perm | 1 | 5,089 | 3,328 | 181,418 |
| tcj_rx_lane | tcj_rx | 8 | 2,313 | 357 | 35,660 |
| tcj_sort_net_1 | tcj_sort_1 | 1 | 29,301 | 3,996 | 484,732 |
| tcj_sort_merge_1 | tcj_sort_1 | 1 | 42,391 | 312 | 453,236 |
| tcj_sort_net_2 | tcj_sort_2 | 1 | 8,595 | 1,188 | 138,868 |
| tcj_sort_merge_2 | tcj_sort_2 | 1 | 11,168 | 84 | 114,269 |
| tcj_sort_net_0 | tcj_sort_0 | 1 | 25,586 | 3,456 | 412,833 |
| tcj_sort_merge_0 | tcj_sort_0 | 1 | 19,420 | 144 | 201,452 |
| tcj_spy_frame | tcj_spy | 1 | 3,952 | 583 | 431,548 (4 macros) |
| tcj_spy_in | tcj_spy | 1 | 5,311 | 594 | 817,523 (8 macros) |
| tcj_spy_record | tcj_spy | 1 | 6,538 | 1,105 | 99,932 |
| tcj_cordic | tcj_sum | 1 | 6,875 | 1,005 | 103,217 |
| tcj_sum_met | tcj_sum | 1 | 32,364 | 3,438 | 425,210 |
| tcj_sum_mht | tcj_sum | 1 | 39,134 | 3,077 | 479,904 |

Timed the same way as the default build, the smallest build meets the clock
with a worst setup slack of +2.836 ns at the slow corner and +5.537 ns at the
fast corner, both on the path from `pstrb` to the csr's answer register. Hold
before the clock tree is −0.553 ns and −0.197 ns at the SRAM macros' data
pins. 9,415 endpoints are slower than the reference stage.

## Layout

`make pnr` lays out single blocks with the stock OpenROAD flow on IHP
SG13G2, from floorplan to the final report, with the same `syn/config.mk`
and `syn/tcj_top.sdc` as `make synth`: 80 MHz, the slow and fast corners, a
hold margin of 0.2 ns and separate minimum and maximum delays on every port.
`PNR_BUILD` names the shipped build (`default` or `small`, the smallest build
of the tested range), and each build has its own folder, `build/pnr/` or
`build/pnr-small/`. The SRAM macros get Metal5 stripes that join their VDD!,
VDDARRAY! and VSS! Metal4 columns to the TopMetal1 grid (`syn/pnr/pdn.tcl`).
A block that needs settings of its own has them in `syn/pnr/<block>.mk`.

### Unit budgets

The chip's ports keep the board budgets (5.0 ns of input and output delay,
1.0 ns and −0.3 ns minimum). A unit or a block of one is timed against the
budgets of its neighbours instead, stated once in `syn/tcj_top.sdc`. Every
figure is a time after the clock edge at the block's clock pin, on the
assumption that the chip's clock tree reaches every unit at the same time. A
unit output comes from a flop and must be at its port 4.0 ns after the edge,
which covers the unit's own clock tree (about 1.3 ns at the slow corner in
the large units), the clock-to-output time and the buffers to the die edge.
The wire between two units takes up to 1.5 ns, so an input arrives 5.5 ns
after the edge. On the short side an output must not change before 0.5 ns,
and an input must be accepted 0.5 ns after the edge with no wire. The tower
data passes the reorderer between the rx output flops and the calibration's
first flops in one cycle, so the three units, which sit in a row, get 1.0 ns
of wire per crossing and budgets of their own. Every unit forms its clear
from `rst_n` and the soft reset in one gate and sends it to its sub-modules.
A remainder block must have the clear at its cut ports 7.0 ns after the edge
(the pin budget and one gate), and a sub-module laid out alone receives it
1.5 ns later, at 8.5 ns.

| Ports | Maximum delay (ns) | Minimum delay (ns) |
| --- | --- | --- |
| unit inputs | 5.5 | 0.5 |
| unit outputs | 8.5 (at the port by 4.0) | −0.5 |
| inputs from chip pins (`rst_n`, lanes, timing, APB) | 6.5 (board budget and wire) | 1.0 |
| `tcj_rx` output `arrival.tower` | 9.0 (at the port by 3.5) | −0.5 |
| `tcj_perm` input `arrival.tower` | 4.5 | 0.5 |
| `tcj_perm` output `strip.tower` | 4.5 (at the port by 8.0) | −0.5 |
| `tcj_cal` input `raw.tower` | 9.0 | 0.5 |
| remainder block output `u_*_clear` | 5.5 (at the port by 7.0) | −0.5 |
| sub-module input `clear` | 8.5 | 0.5 |

### Cut-port budgets

A block cut inside a unit (a sub-module laid out alone or a remainder) also
has ports between two sub-modules of that unit, where a path from a flop in
one to a flop in the other has a whole cycle. `make pnr-budget`, which
`make pnr` runs before the flow, gives these ports budgets from the unit's
own timing. Each unit that holds a cut block is cut whole from the netlist of
`make synth`, buffered as `make synth` does and timed once at the slow corner
with the unit budgets at its own ports. Every register and macro clock pin
gets 1.0 ns of clock latency (`PNR_BUDGET_LATENCY`), which stands for the
clock tree of a block of 10,000 to 50,000 cells, while the ports count from
the edge at the block's clock pin as above. The worst path through each cut
pin is read from that one timing update. Every block on the path first gets
0.4 ns of its slack (`PNR_BUDGET_ALLOWANCE`) for an input and an output port
buffer at the slow corner, and the rest is shared in proportion to the delay.
The budget point at the k-th block boundary of a path is then
T = t + (t − a₀) · (S − n·g) / (E − a₀) + k·g, where a₀ is the start of the
path (the clock latency for a register), t the arrival at the boundary, E the
arrival at the endpoint, S the path's slack, n the number of blocks on the
path and g the allowance, or S/n when the slack is smaller than n·g. The
block that drives a port must have it there by T and the block that receives
it gets it at T, so the budgets of the blocks along a path add up to the unit
path, and a block that only passes a wire through still gets g. A module with
several instances takes the latest input point and the earliest output point
over its instances. A cut port that nothing drives, that nothing reads on the
far side or that no constrained path runs through has no timing path in the
chip, and gets a false path (`-from` on an input, `-to` on an output).
Minimum delays keep the unit figures. A cut pin whose worst path already
misses in the unit stops `make pnr-budget` with the path named, and its block
gets no fragment. The fragments are written to `budget/<block>.sdc` in the
build's layout folder (`build/pnr-small/budget/`, for example), and
`syn/tcj_top.sdc` sources the fragment of the current design when the flow
names that folder in `TCJ_BUDGET_DIR`. `make synth` and every block without a
fragment keep the unit budgets. `make pnr-budget-check` times every cut block
before placement at the slow corner, first with the unit budgets and then
with its fragment, and writes `budget/check.tsv`.
At the smallest build the unit timing of `tcj_jet` takes about 5 minutes,
1.5 of them for its 17,017 cut pin bits, where a path search per pin took
55 minutes for 14,569 bits. The table gives the results of
`make pnr-budget-check` at the smallest build.

| Block | Worst setup, unit budgets (ns) | Worst setup, with budgets (ns) | Worst path with budgets |
| --- | --- | --- | --- |
| `tcj_sort_merge_0` | −2.787 | 2.562 | `add[28]` to `merged[28]` |
| `tcj_sort_merge_1` | −3.080 | 3.283 | `add[63]` to `merged[30]` |
| `tcj_sort_0_rest` | −2.269 | 0.372 | `cand.slot[428]` to `u_net_din[107]` |
| `tcj_sort_1_rest` | −2.182 | 0.371 | `cand.slot[428]` to `u_net_din[107]` |
| `tcj_sort_net_0` | 2.705 | 1.336 | `dout[161]$_DFF_P_/Q` to `dout[161]` |
| `tcj_sort_net_1` | 2.705 | 1.224 | `dout[323]$_DFF_P_/Q` to `dout[323]` |
| `tcj_jet_eta_rest` | −2.810 | 0.208 | `ctl_next[116]` to `g_slice_0_u_slice_next_select[0]` |
| `tcj_jet_seed_rest` | −2.849 | 0.034 | `ctl_next[83]` to `g_slice_0_u_slice_next_select[3]` |
| `tcj_jet_eta_slice` | 1.883 | 1.139 | `next_select[25]` to `u_side_copies/g_copy[0].u_copy/q[1]$_DFF_P_/D` |
| `tcj_jet_seed_slice` | 2.676 | 0.417 | `next_select[10]` to `u_copy/q[10]$_DFF_P_/D` |
| `tcj_jet_rest` | −3.475 | 0.375 | `u_cal_slot[0]` to `cand.slot[0]` |
| `tcj_jet_pu` | 2.705 | 0.398 | `seed[0]` to `seed_q[0]$_DFF_P_/D` |
| `tcj_jet_cal` | 2.509 | 0.398 | `slot_et[168]` to `_452_[10]$_DFF_P_/D` |
| `tcj_jet_ring` | 2.705 | 1.700 | `sum_lo[112]$_DFF_P_/Q` to `sum_lo[112]` |
| `tcj_cal_rest` | −3.764 | 0.375 | `u_banks_ram_ack` to `ram.ack` |
| `tcj_egc_rest` | −3.026 | 1.723 | `g_slot[0].win_et[124]$_DFF_P_/Q` to `g_slot_0_u_slot_et[124]` |
| `tcj_egc_slot` | 2.705 | 0.416 | `seed[0]` to `seed_q[0]$_DFF_P_/D` |
| `tcj_sum_met` | 2.698 | 1.409 | `req_ax[42]$_DFFE_PP_/Q` to `req_ax[42]` |
| `tcj_sum_mht` | 2.142 | 1.193 | `u_req_pick/g_copy[1].u_copy/q$_SDFF_PP0_/Q` to `req_pick[1]` |
| `tcj_cordic` | 0.502 | 2.634 | `out_kind$_DFF_P_/Q` to `out_kind` |
| `tcj_sum_rest` | 0.238 | 0.583 | `rst_n` to `u_mht_clear` |
| `tcj_lut_banks_1` | 1.207 | 1.383 | `u_bank_copies/g_copy[12].u_copy/q$_DFF_P_/Q` to `rd_gain[227]` |

### Blocks

A block's netlist comes from one of three sources:

- Cut from the full netlist. `make pnr` reads the hierarchical netlist that
  `make synth` leaves for the build and copies the block out with its
  sub-modules (`syn/pnr/extract.tcl`). This is the default.
- Synthesized alone. For a block named in `PNR_ALONE`, `make pnr-elab`
  elaborates the whole build once with the flow's front end and
  `syn/keep.tcl`, `syn/pnr/alone.tcl` keeps the block's module and every
  module below it, and the flow's own synthesis script maps that. A unit
  cannot simply be the flow's top module, because read_slang refuses a top
  with interface ports, and an interface port at the top would take the
  interface's default parameters. Cut from the elaborated build, the unit
  keeps the build's ports and parameters.
- A unit's own logic. A block named `<unit>_rest` is the unit with every
  sub-module instance of 5,000 cells or more taken out and their pins
  brought out as ports, less the ports that would only repeat an input or a
  constant. A wire from one sub-module's output straight to another's input
  is such a port, because it runs between the sub-modules at the unit level.
  Any module with sub-modules can be cut this way, for example
  `tcj_jet_eta_rest`.

| Command | What it does |
| --- | --- |
| `make pnr` | every block in `PNR_BLOCKS`, two at a time (`PNR_JOBS`) with two threads each (`PNR_CORES`) |
| `make pnr PNR_BUILD=small PNR_BLOCKS="tcj_tx tcj_egc_slot"` | the blocks named, at the smallest build |
| `make pnr PNR_ALONE="tcj_ctl"` | `tcj_ctl` synthesized alone, the other blocks cut from the full netlist |
| `make pnr PNR_NETLIST=<netlist>` | blocks of another hierarchical netlist |

The run ends with a table from `scripts/pnr_report.py` and fails when the
flow stops, when a report is missing or cannot be read, when a net is left
unrouted, when the detailed router leaves a DRC violation, or when the setup
or hold slack is negative at either corner. For a block that stopped, the
report gives the slack of the last stage that finished, and for every block
the detailed router's violations after its first pass, its passes and its
routing time. KLayout DRC and LVS are not run.

At the smallest build a unit of at most about 40,000 cells is laid out
whole, and a larger one as its distinct sub-modules, each once, plus its own
logic as a `<unit>_rest` block. The sub-modules and their sizes are in
"Smallest build" above.

A remainder often has far more port bits than cells, because the ports of
the unit and of the sub-modules that were taken out stay on it, also where
nothing inside uses them. Such a remainder has its pins on two layers each
way. Where its cells need a core of their own size, the core is held at 15%
to 20% utilization (`tcj_egc_rest`, `tcj_sum_rest`). Where they are too few
for the die that the pins need, the die is sized for the pins
(`tcj_jet_eta_rest`, `tcj_jet_seed_rest`). `tcj_jet_rest` keeps the jet gain
banks, so its die is set by their macro column, with wider side channels and
pins on all four edges. `tcj_cal_rest` has few ports for its cells and is
laid out with the common settings. The remainders of the smallest build are
below.

| Remainder | Cells | Port bits | Input bits used by nothing | Output bits with no flop behind them, clears aside |
| --- | --- | --- | --- | --- |
| `tcj_cal_rest` | 52,959 | 2,167 | 309 | 40 |
| `tcj_egc_box_rest` | 0 | 6,361 | 3,737 | 1,312 |
| `tcj_egc_rest` | 28,239 | 12,413 | 1,377 | 768 |
| `tcj_jet_rest` | 3,932 and 6 macros | 5,136 | 3,518 | 320 |
| `tcj_jet_eta_rest` | 53 | 4,749 | 1,428 | 1,760 |
| `tcj_jet_seed_rest` | 139 | 3,077 | 2,608 | 256 |
| `tcj_sum_rest` | 476 | 1,578 | 1,381 | 0 |

`tcj_egc_box_rest` contains no cells. The e/γ box only joins its four
slices and passes their `box5` and `box7` sums through, so it cannot be laid
out as a block and is not.

An output bit with no flop behind it is a sub-module output passed through to
the unit's output (`sum_lo` of `tcj_jet_eta`, for example) or logic formed
from an input, such as the select decode that the eta-sum and seed modules
send to their slices. The clear that a unit sends to its sub-modules has a
budget of its own and is not counted. The unit budgets assume that every
block output leaves from a flop. Under them an input arrives 5.5 ns after the
edge and an output must be at its port by 4.0 ns, so such a path would miss
setup by 1.5 ns plus its own delay, whatever the floorplan. In the chip these
paths run inside one unit between the flops of its sub-modules, and their
ports take the budgets of "Cut-port budgets" instead. Note also that
the tower budget in `syn/tcj_top.sdc` names `tcj_cal`, so `tcj_cal_rest`
takes `raw.tower` at the unit input budget of 5.5 ns instead of 9.0 ns.

### Routing and floorplans

The platform's track file swaps the horizontal and vertical pitches of the
technology LEF, so Metal2 tracks sat 0.42 µm apart, closer than a Via1 pad
and its neighbour allow and off the cells' 0.48 µm pin columns.
`syn/pnr/tracks.tcl` lays vertical tracks at 0.48 µm and horizontal ones at
0.42 µm on Metal1 to Metal5. The global router, given 95% of every layer,
had put almost every wire on Metal2 and Metal3, so `syn/pnr/routing.tcl`
keeps 50% of Metal2, 30% of Metal3 and 10% of Metal4 and Metal5 out of its
count, and `PLACE_DENSITY_LB_ADDON` spreads the cells. On `tcj_tx` at the
smallest build the first detailed routing pass went from 7,049 violations
(none fewer after 20% of the second pass) to 2,681, and routing ended with
none after 30 minutes (`make pnr PNR_BUILD=small PNR_BLOCKS=tcj_tx
PNR_ALONE=tcj_tx PNR_CORES=3`). The unit budgets' 0.5 ns minimum input delay
costs hold buffers: 1,421 in `tcj_tx`, against 222 with the board's 1.0 ns.

The SRAM macros are placed by `syn/pnr/tcj_macro_column.tcl` rather than by
the flow's macro placer. Metal1 to Metal3 are blocked over a whole macro and
Metal4 over 95% of its width, and every signal pin is on Metal2 along one
long edge, so nothing crosses a macro and every net must run in the channels
beside it. The macros stand in pairs whose pin edges face a channel of
logic, the lower one mirrored top to bottom, with the pin edge 1.5 µm inside
a routing grid cell. A left-right mirror is never used, because it moves the
pins off the tracks (125 pins of one macro in an earlier floorplan). The spy
uses two columns (`syn/pnr/tcj_spy_macros.tcl`, with the channel widths in
`syn/pnr/tcj_spy.mk`), and the LUT banks one column
(`syn/pnr/tcj_lut_banks_macros.tcl`). At 16 rows in eta the LUT banks take
quarter-full 64-word macros.

The reorderer repairs hold to 0.1 ns instead of 0.2 ns
(`syn/pnr/tcj_perm.mk`), because after the clock tree its 13,000
shift-register links have 0.10 to 0.15 ns of hold slack at the fast corner,
and a buffer on each of them reached the repair's limit of 20% added cells
before the real violations were fixed. The sums remainder does the same
(`syn/pnr/tcj_sum_rest.mk`), because its few hundred cells are mostly the
output registers of the sums, whose 388 inputs come straight from the
sub-modules' flops, and a buffer on each passes the same limit.

Every block's outputs are driven by delay cells (`sg13g2_dlygate4sd3_1`)
instead of port buffers, which `syn/pnr/output_ports.tcl` swaps in after
global placement. The last hold repair runs on estimated wires, and on the
reorderer at the smallest build the estimate put the fast corner's clock at
the leaves at 0.54 ns, where the routed and extracted tree takes 0.31 ns,
because it overstates the resistance of the long clock trunks. A register
path sees the difference at both ends, but an output is timed against the
clock pin alone, so with port buffers the flop-to-port paths left the repair
at 0.21 ns and ended at −0.008 ns. The delay cell adds about 0.2 ns at the
fast corner and about 0.6 ns at the slow corner. The reorderer was the first
block laid out this way, and the setting became the default for every block
after `tcj_egc_box_slice` ended at −0.015 ns on the same kind of path.

### Results

The blocks below were laid out with `make pnr` at the smallest build while
CI, synthesis and other layouts loaded the machine, so their run times are
long. Each was cut from `make synth SYNTH_BUILD=small` or synthesized alone
from the RTL of this release, or from an earlier netlist whose RTL for the
block's units did not change since. `tcj_ctl`'s pass at the default build is
from the RTL before the timing-pin capture, and `tcj_tx`'s pass from the
release before, whose framer RTL is unchanged. `tcj_perm`, the second `tcj_egc_box_slice` run and every run of this
release drive their outputs through delay cells. The earlier runs kept port
buffers, because they were started before that setting. The blocks cut from
the full netlist in this release come from `make synth SYNTH_BUILD=small` on
the RTL before the spy's window answer and the lock's two new registers,
which touch neither them nor their units' logic. `tcj_spy` and `tcj_csr` were
synthesized alone from the RTL of this release.

| Block | Build | Source | Cells | Area (µm²) | Utilization | Setup slow / fast (ns) | Hold slow / fast (ns) | DRC | Result | Run time |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tcj_ctl` | default | synthesized alone, RTL before the timing-pin capture | 6,918 | 95,167 | 47% | 1.315 / 2.031 | 0.463 / 0.123 | 0 | passes | 49 min |
| `tcj_ctl` | small | full netlist | 6,878 | 94,839 | 47% | 1.858 / 3.090 | 0.467 / 0.144 | 0 | passes | 63 min |
| `tcj_tx` | small | synthesized alone | 15,458 | 222,297 | 51% | 2.049 / 3.164 | 0.281 / 0.002 | 0 | passes | 37 min |
| `tcj_perm` | small | synthesized alone | 9,928 | 235,994 | 51% | 1.393 / 2.633 | 0.263 / 0.116 | 0 | passes | 19 min |
| `tcj_csr` | small | synthesized alone, with the refill request apart from the lock | 19,427 | 255,457 | 45% | 0.799 / 2.717 | 0.409 / 0.191 | 0 | passes | 97 min |
| `tcj_rx` | small | full netlist | 24,875 | 350,246 | 49% | 0.587 / 2.300 | 0.335 / 0.001 | 0 | passes | 118 min |
| `tcj_egc_box_slice` | small | full netlist, second run | 18,539 | 243,621 | 47% | 1.890 / 3.105 | 0.329 / 0.186 | 0 | passes | 58 min |
| `tcj_egc_box_slice` | small | full netlist, first run with port buffers | 18,773 | 242,083 | 47% | 2.240 / 3.240 | 0.360 / −0.015 | 0 | misses hold at `box5[29]` | 117 min |
| `tcj_jet_eta_slice` | small | full netlist, port buffers | 18,691 | 278,059 | 48% | 1.673 / 3.021 | 0.235 / −0.002 | 0 | misses hold at an output | 130 min |
| `tcj_jet_seed_slice` | small | full netlist | 9,285 | 142,037 | 52% | 1.911 / 3.113 | 0.268 / 0.044 | 0 | passes | 55 min |
| `tcj_cordic` | small | full netlist | 8,514 | 121,523 | 47% | 0.539 / 2.602 | 0.292 / 0.105 | 0 | passes | 68 min |
| `tcj_sum_rest` | small | full netlist, remainder | 924 | 13,125 | 31% | 0.071 / 0.324 | 0.305 / 0.130 | 0 | passes | 5 min |
| `tcj_spy` (12 macros) | small | synthesized alone, third run, window reads answered from a flop | 30,636 | 1,521,900 | 72% | 0.011 / 2.448 | −0.217 / −0.090 | 0 | misses hold at 41 SRAM macro pins | 183 min |
| `tcj_sort_2` | small | full netlist, second run, 25% utilization with cell padding | 24,902 | 305,723 | 26% | 1.513 / 2.936 | 0.332 / 0.149 | 0 | passes | 75 min |
| `tcj_sort_1_rest` | small | full netlist, remainder | 12,009 | 187,045 | 32% | −2.356 / −1.872 | 0.284 / 0.119 | 0 | misses setup on input-to-output paths between the network and the merge | 49 min |
| `tcj_jet_eta_rest` | small | full netlist, remainder | 325 | 5,766 | 2% | −2.214 / −1.804 | 0.023 / 0.009 | 0 | misses setup from `ctl_next` to the slices' select decode, an input-to-output path | 10 min |
| `tcj_jet_seed_rest` | small | full netlist, remainder | 510 | 8,208 | 5% | −2.568 / −1.942 | 0.023 / 0.009 | 0 | misses setup from `ctl_next` to the slices' select decode, an input-to-output path | 9 min |
| `tcj_jet_rest` (6 macros) | small | full netlist, remainder with the jet gain banks, second run | 7,300 | 406,027 | 67% | −4.899 / −2.967 | 0.023 / 0.009 | 0 | misses setup on the gain banks' window read to `ram.rdata` (slow) and from `rst_n` (fast) | 58 min |

`tcj_perm` at the smallest build first ran cut from the full netlist with
port buffers and missed hold by 0.008 ns at the fast corner on its outputs
(setup 2.052 / 2.912 ns), which led to the delay cells. `tcj_sum_rest` first
missed setup by 2.328 ns on the CORDIC's request select, which the sums'
own logic formed between two sub-modules and which now sits in the CORDIC,
then stopped at clock tree synthesis when the hold repair reached its limit
of 20% added cells at the 0.2 ns margin.

`tcj_spy` failed its second run after the clock tree, missing setup by
1.233 ns on the window read from the input buffers' column read selects to
`bus.rdata`, and global routing ended with 2 overflows on Metal4. For the
third run a served window read is answered from a register after its lane and
word selects, with one more wait state, and the die is 80 µm wider with wider
vertical channels between the macro columns. Routing then ends clean and
setup is met, but hold misses on 41 paths from flops to SRAM macro pins (the
worst `u_in`'s port 2 control to lane 2's `A_ADDR[0]` at the slow corner,
and `u_frame`'s `sample_data[137]` to frame column 2's `A_DIN[9]` at both
corners). The hold repair after global routing had left them 0.2 ns above
zero on estimated wires, and the flow repairs no hold after detailed routing.

These blocks did not reach the final report. The ones still running were
stopped for time, so only the slack of the last finished stage is known.

| Block | Build | Source | Reached | Worst setup (ns) | Worst hold (ns) | State |
| --- | --- | --- | --- | --- | --- | --- |
| `tcj_egc_rest` | small | full netlist, remainder, first run, before the sub-module wires were dropped | global routing | −2.463 after the clock tree | 0.009 | stopped for time |
| `tcj_egc_rest` | small | full netlist, remainder, second run | global routing | −3.057 after the clock tree | 0.200 | stopped for time |
| `tcj_jet_eta_slice` | small | full netlist, second run, delay cells | detailed routing | 0.661 after global routing | 0.201 | stopped for time |
| `tcj_jet_pu` | small | full netlist | detailed routing | 1.875 after global routing | 0.201 | stopped for time |
| `tcj_sort_2` (jet sorter, whole) | small | full netlist, first run at 40% utilization | detailed routing, 5,851 violations after two passes | 1.865 after global routing | 0.200 | stopped for time, second run above |
| `tcj_sort_0_rest` | small | full netlist, remainder, horizontal pins on Metal3 and Metal5 | detailed routing, 1 violation left after about 29 passes, a Metal5 pin next to the power ring's via stack | −2.379 after global routing | 0.126 | stopped; the pins moved off Metal5, as in `tcj_sort_1_rest` |
| `tcj_sort_merge_0` | small | full netlist | detailed routing, first pass, 796 violations | −3.408 after global routing | 0.189 | stopped for time |
| `tcj_sort_net_0` | small | full netlist | global routing | 1.554 after the clock tree | 0.200 | stopped for time |
| `tcj_egc_slot` | small | full netlist | detailed routing, first pass | 2.166 after global routing | 0.208 | stopped for time |
| `tcj_jet_cal` | small | full netlist | detailed routing, first pass | 1.373 after global routing | 0.201 | stopped for time |
| `tcj_jet_rest` (6 macros) | small | full netlist, remainder, first run | global routing, about 650 cells overflowing, most over the macros | −4.171 after the clock tree | 0.009 | stopped: pins on two edges only, second run above |
| `tcj_cal_rest` | small | full netlist, remainder | global routing | −3.631 after global routing, from `rst_n` to `u_banks_rd_row[3]` | 0.010 | stopped to free a slot for `tcj_jet_rest` |

Not laid out at the smallest build: `tcj_lut_banks_0` and `tcj_lut_banks_1`,
`tcj_jet_ring`, `tcj_sum_met`, `tcj_sum_mht`, `tcj_sort_net_1` and
`tcj_sort_merge_1`. They were queued behind the blocks above. The e/γ box's
own logic (`tcj_egc_box_rest`) holds no cells, so it is no block.

Every block cut inside a unit whose ports carry a path from an input to an
output misses setup whatever its floorplan, because the unit budgets of
`syn/tcj_top.sdc` let an input arrive 5.5 ns after the edge and want an
output 4.0 ns before the next, which leaves −1.5 ns before the first gate.
Such paths run between sub-modules inside one unit (the eta-sum and seed
modules' select decode to their slices, and the sorters' network to merge),
where in the chip no unit budget applies. Every run in the tables above was
made with the unit budgets alone, before the budgets of "Cut-port
budgets".

The miss of `tcj_jet_rest` at the slow corner is of another kind. The gain
banks answer an APB read of their RAM window (`ram.rdata`) through the bank
select after the macro output, so the macro's clock to output and the select
reach the unit output in one cycle, as the spy's window read did before this
release. At the fast corner it misses from `rst_n`, which reaches its flops
through logic after the 5.5 ns input budget, as in `tcj_cal_rest`.

## Measured results

The figures below were measured on the default build unless a build is
named. Each row names the make target that measured it. The `make synth` rows
are from the RTL before the spy's window answer register and the bank lock's
two new registers, which were not synthesized in this release.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, last input word to last frame word, lanes at nominal | at most D_MIN + 48 = 64, and at most 64 in the default build | 62 cycles on every event | `make test-top` (test `latency`) |
| Latency with every lane one cycle early | same | 63 cycles | `make test-top` (test `latency`) |
| Latency on the corner builds, nominal and early lanes | at most D_MIN + 48 | N_ETA 16: 54 and 55 (limit 56); N_ETA 64: 78 and 79 (limit 80); N_PHI 32 and 128: 62 and 63; JET_WIN 7: 61 and 62; JET_WIN 11: 63 and 64; N_JET 6 and 16: 62 and 63 (limit 64); smallest build (N_ETA 16, N_PHI 32, JET_WIN 7, N_JET 6): 53 and 54 (limit 56) | `make test-corners` |
| Zero dead time | 10,000 consecutive events with every tower saturated, no candidate dropped, every frame at E_k + L | 10,000 events, every frame on its slot, 250,075 of 250,075 objects delivered, no mismatch | `make test-top` (test `dead_time`) |
| Zero dead time with playback | 10,000 played saturated events, every frame on its slot and equal to the model | 10,000 events, every frame on its slot, 158,750 of 158,750 objects delivered, no mismatch | `make test-top` (test `play_dead_time`) |
| Missing ET accuracy | within 1 GeV and 0.03 rad for 99.5% of events above 20 GeV | 100% of 1,981 events (worst 0.497 GeV, 0.0130 rad) | `make accuracy` (2,000 generated events) |
| Calibrated jet ET accuracy | within 1.5% for 99% of jets above 20 GeV | 99.68% of 11,316 jets | `make accuracy` |
| SciPy jet finder check on tie-free events | seeds and sums equal | no mismatch in 2,004 events | `make accuracy` |
| Frame slot L | fixed per build | 89 cycles (F = 5, D_MIN = 16) | `make test-top` (TIMING register against the specification) |
| Stage rule reference: a registered 16-bit add and 16-bit compare | every register-to-register path no longer | 2.344 ns at the slow corner, timed with the same pre-placement buffering as the design (2.181 ns with `repair_design` alone) | `make synth` (reference stage) |
| Synthesis of the full default build | completes within two hours of wall time | completes in 37 minutes on a loaded machine with a peak of 4.2 GB; 2,040,857 cells, 213,201 flops, 33.37 mm² with the SRAM macros | `make synth` |
| Timing of the default build at 80 MHz, high-fanout nets buffered | no negative setup or hold slack at the slow and fast corners | setup met at both corners: +2.813 ns slow and +5.546 ns fast, the worst on the path from the `pstrb` pin into the csr's answer register. Register to register the worst takes 5.507 ns slow (an SRAM macro's clock to output) and 2.021 ns fast. Hold before the clock tree −0.554 ns slow and −0.197 ns fast, at the SRAM macros' data pins, which the layout flow repairs after clock tree synthesis (not a sign-off figure) | `make synth` |
| Stage rule on the netlist | every adder stage holds at most a 16-bit add and a compare | 40,254 endpoints over 2.344 ns at the slow corner, in stages each within the rule, the worst 5.507 ns (an SRAM macro's clock to output) and 4.831 ns in logic (the csr's ARM check); no row is a miss (see Stage rule) | `make synth` |
| Triplicated registers after synthesis | three copies of every register, each read by its voter | 19 triplicated registers in 13 distinct modules, each with three copies of one flop per bit, all read by the voter, on the RTL before the bank lock's refill request and schedule ARM_PENDING took registers of their own (21 registers since, not synthesized) | `make synth` |
| Layout | every net routed, no router DRC violation, no negative slack at either corner, for every block | not met: at the smallest build `tcj_ctl`, `tcj_tx`, `tcj_perm`, `tcj_csr`, `tcj_rx`, `tcj_egc_box_slice`, `tcj_jet_seed_slice`, `tcj_cordic`, `tcj_sum_rest` and `tcj_sort_2` pass, and `tcj_ctl` at the default build; `tcj_spy` misses hold by 0.217 ns at SRAM pins on its third run; `tcj_jet_eta_rest`, `tcj_jet_seed_rest`, `tcj_jet_rest` and `tcj_sort_1_rest` miss setup; the other blocks were stopped for time or not laid out (see Layout and the known issues) | `make pnr` |

Other checks:

| Check | Result | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean on all ten builds | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net in the default build | `make elab` |
| Formal | reorderer bijection proved without a depth bound for three maps at N_ETA 4, N_PHI 8 (abc pdr); sorter top-N, with the precomputed ranks equal to a direct compare, proved by k-induction of depth 10 at 4 slots, 3 outputs | `make formal` |
| Coverage | line 98.3% and branch 97.5% of the RTL after 16 exclusions with reasons in `cov/exclusions.tsv` (91.2% and 92.5% before them); all 87 cover points of the test plan, the checkers and `cov/tcj_cov_points.sv` hit, on this release's RTL in the CI run at landing | `make coverage` |
| Planted faults | 39 rows, run in full on this RTL by the last CI run: 36 killed by their tests, M08 and M41 survive as proved equivalent with eqy on an earlier RTL (not proved again, although `tcj_jet_pkg.sv` and `tcj_spy_play.sv` changed since), and M05 is waived as equivalent (its run timed out, which is no kill). M04, M12 and M24 left the table when the csr answer moved into flops, because their lines are gone | `make mutants` |
| SRAM macro models | 20,000 random accesses, no mismatch | `make netlist-test` (test `sram_models`) |
| Netlist from unknown values | pready, pslverr, tx_valid, tx_first, tx_last and irq known for 1,208 cycles after a one-edge reset, 29 frames sent and counted, every reset value read back known, on the N_PHI 32 build's netlist of the RTL before the last two changes (395,942 cells once 71,901 buffers are merged) with nothing emptied | `make netlist-test` (test `icarus_reset_known`) |
| One-copy upset in the netlist | four registers corrected at the next edge and read back unchanged, CNT_TMR 1 to 4, IRQ_STATUS.TMR and irq set, then cleared, on the same netlist | `make netlist-test` (test `icarus_tmr_upset`) |
| Top-level test on the netlist | the `random` test (seed 1, 25 events) on the default build's netlist of the RTL before the last two changes (2,040,857 cells besides the SRAM macros): 149 frames checked against the model, no mismatch, in 59 s, after the same case passed on the RTL with the same bench. The 17 large modules were built in 737 s and the rest with the bench in 380 s | `make netlist-test` (test `verilator_random`) |

## Known issues

Each line is a feature not built, a missed target or a weakness found by a
test, a probe or by reasoning. Release 1.0 is not made, because a release
must pass `make pnr` for every block of the layout table with no negative
slack, and several blocks miss or are not laid out.

- `make pnr` does not pass for every block of the smallest build, so the
  layout target is not met (figures in Layout). `tcj_ctl`, `tcj_tx`,
  `tcj_perm`, `tcj_csr`, `tcj_rx`, `tcj_egc_box_slice`,
  `tcj_jet_seed_slice`, `tcj_cordic`, `tcj_sum_rest` and `tcj_sort_2` pass.
  `tcj_spy` misses hold on its third run by 0.217 ns at the slow corner and
  0.090 ns at the fast corner, on 41 paths from flops to SRAM macro pins,
  with setup met and routing clean. `tcj_jet_eta_slice` missed hold by
  0.002 ns at an output on its first run, with port buffers, and its second
  run, with delay cells, was stopped in detailed routing.
  `tcj_jet_eta_rest`, `tcj_jet_seed_rest` and `tcj_sort_1_rest` miss setup
  by 1.9 to 2.6 ns on input-to-output paths that the unit budgets cannot
  hold, and `tcj_jet_rest` by 4.899 ns on the gain banks' window read.
  `tcj_egc_rest`, `tcj_cal_rest`, `tcj_jet_pu`, `tcj_egc_slot`,
  `tcj_jet_cal` and the tau sorter's network, merge and remainder were
  stopped for time, and `tcj_lut_banks_0`, `tcj_lut_banks_1`,
  `tcj_jet_ring`, `tcj_sum_met`, `tcj_sum_mht` and the e/γ sorter's network
  and merge were not laid out.
- The LUT banks answer an APB read of their RAM window through the bank
  select after the macro output, so `ram.rdata` of `tcj_jet` (and of
  `tcj_cal`, whose banks were not laid out) is not taken from a flop. Laid
  out with the jet finder's own logic it misses setup by 4.899 ns at the slow
  corner. The answer must be registered after the select, which costs the
  LUT window reads a wait state, as the spy's window reads took one in this
  release.
- A block cut inside a unit is timed with the unit budgets, which leave an
  input-to-output path 1.5 ns short before its first gate. The remainders of
  the jet eta-sum and seed modules and of the sorters, and the sorters'
  merges, have such paths between their sub-modules, so they cannot pass
  until a cut gets budgets of its own or a register.
- `rst_n` reaches flops through logic after the unit input budget of 5.5 ns
  in `tcj_jet_rest` (the fast corner's worst path) and `tcj_cal_rest`
  (−3.631 ns after global routing). The flops reset synchronously, so the
  reset reaches their data inputs, and it needs a budget of its own or a
  registered copy in each unit.
- The calibration gain is selected in the stage where its row leaves the RAM
  output register, not a stage earlier, because the first two strips of an
  event cannot be read two strips ahead. The product stage instead uses
  three radix-16 Booth rows (5 · E and 7 · E formed in the first stage), so
  it holds one carry-save level behind three selects (4.54 ns in the stage
  table), at a cost of about 580 flops and 128 12-bit adders.
- The csr's ARM check is decided in the setup cycle of the access, with the
  answer, so its 32-bit subtract (two 16-bit halves with a carry select), the
  zero compare and the read select share one stage (4.83 ns in the stage
  table). It is within the stage rule, and the longest stage of logic in the
  design.
- The configuration outputs of `tcj_csr` are the majority votes of their
  three copies, so they leave the unit through one gate of logic after the
  flops. `make check-ports` accepts exactly this form, and a register after
  the vote would bring back a single point of failure.
- A double upset of the one-hot bank lock outside the refill can still
  raise ARM_PENDING for one cycle, and the event schedule then swaps if that
  cycle ends at the armed orbit's advance. The registers take that swap too,
  because they test ARM_PENDING as the schedule saw it, and the refill
  request is a register of its own that a lock upset does not reach. A
  double upset of the refill request itself or of the refill progress still
  wins, as for any triplicated register, and can end the lock while the
  copy event runs.
- A SPY_IN window write whose acting edge is the first edge with `rst_n` low
  is dropped, because the write is registered at its acting edge and written
  one edge later. The transfer is abandoned without an answer either way, and
  the specification does not say whether its write lands.
- The output framer keeps each result only as long as the neighbours' fixed
  timing needs. Its unit test bounds the random arrival of the lists and
  sums by that timing, and a list that arrives two edges before the previous
  frame ends trips its hold assertion. No unit sends one that early.
- Some sub-module outputs pass logic after their flops (the CORDIC's
  magnitude through its scaling shift and saturation, its angle through a
  zero gate, and the MHT's HT through its saturation). They feed only
  `tcj_sum`'s output flops, so `make check-ports` on the units does not see
  them, but a sub-module block laid out alone is timed as if they left from
  flops.
- The RTL changes since the previous release were read in full in a review
  outside them, which found no functional fault. Its open findings are in the
  design review (`doc/design_review.rst`): the frame buffer's word select
  drives about 100 to 130 loads from one flop in front of the spy's answer
  register, the spy's error answer leaves through an AND of two flops, the
  csr decodes the access address twice, the jet eta-sum slice registers its
  selects in six copy modules where one would do, and the spy checker states
  the input buffers' column split as constants.
- A link map with no exchange stage (D_MIN 0) passes the reorderer's markers
  through from the arrival stream without a register. No shipped build has
  such a map.
- The unit budgets' 0.5 ns minimum input delay puts a hold buffer on most
  unit inputs (1,421 in `tcj_tx` at the smallest build), and `tcj_tx`'s hold
  slack at the fast corner is only 0.002 ns. The reorderer and the sums
  remainder repair hold to 0.1 ns instead of 0.2 ns (`syn/pnr/tcj_perm.mk`,
  `syn/pnr/tcj_sum_rest.mk`).
- The last hold repair of the layout flow runs on estimated wires, which
  make the fast corner's clock tree about 0.23 ns slower than it is once
  routed (at the smallest build's `tcj_perm`). Every block now drives its
  outputs through delay cells for this, but the blocks laid out before that
  setting (all but `tcj_perm` and the second `tcj_egc_box_slice` run in the
  layout table) kept port buffers.
- The Icarus netlist tests (reset from unknown values and the one-copy
  upset) run on the netlist of the N_PHI 32 build, not on the default
  build's. Icarus needs about 9.6 kB for every cell it compiles, and the
  default build's cells after buffer merging would need over 10 GB. The
  N_PHI 32 build contains every unit with half the phi columns and lanes,
  and nothing of it is emptied.
- The Verilator netlist test reads the cells as assignments written from the
  Liberty functions, not the PDK's Verilog models, and Verilator holds no
  unknown values, so unknown-value checks on the netlist rest on the Icarus
  tests alone.
- Hold before the clock tree is negative at the SRAM macros' data pins
  (a hold time of 0.99 ns), which the layout flow repairs after clock tree
  synthesis. It is not a sign-off figure.
- The block is large: 33.37 mm² of cells and macros in `make synth`. Most of
  it is the jet finder's eta sums and seed test, the clusterer and the
  sorters.
- `plateau_u` fails (`make test-top-known`): a plateau of equal towers inside
  one window whose towers are not pairwise within h in eta and phi (a U) gives
  two seeds where the requirement asks for one, because each seed is compared
  only within its own window (examples in the specification, section "Windows
  and the tie rule").
- The e/γ clusterer's stages cost flip-flops. In `make synth` it holds
  52,574 of them, against 46,962 before its seed compares, cluster member
  bits and column pair sums were registered.
- CI takes longer than the aim of half an hour. `.ci/run` on a fresh clone
  of this release with an empty HOME passed 23 steps and failed none in
  2,408 s on 8 cores, with `test-top-known` failing as listed and two paused
  layouts beside it. Its longest steps were `test-corners-other` (2,141 s),
  `test-corners-eta` (2,121 s), the planted faults (1,931 s), coverage
  (1,753 s), `test-top` (1,652 s) and lint (1,510 s), all started together.
  The run before it, on the same tree but for the planted-fault runner,
  failed because `M07` and `M17` ran past the 1,200 s time-out of a row
  while layouts loaded the machine. A top-level suite run for a planted
  fault now stops at its first failing case.
- Several unit tests take longer than a minute of wall time, mostly Verilator
  compilation (`test-jet`, `test-sum`, `test-egc`, `test-perm`, `test-spy`,
  and `test-tx`, which builds its testbench for all ten builds).
- Verilator counts coverage only on procedural statements, so logic written
  as continuous assignments is not measured by `make coverage`.
