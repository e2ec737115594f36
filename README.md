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
  answer (PRDATA, PREADY, PSLVERR) comes from flops and the APB inputs alone,
  and every unit output toward another unit leaves from a flop, but for the
  few paths listed in the design description.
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
macro's rows to IHP SG13G2 single-port macros.

## Running the checks

The test command is `make ci`. It installs nothing itself; `.ci/run` installs
the packages and then calls it. `make ci` runs every step below in parallel
with as many jobs as `nproc` reports, writes each log to `build/ci/`, and ends
with `N passed, N failed`. Every step, all ten builds included, runs in CI.
On an 8-core machine `.ci/run` took 43 minutes on a fresh clone with an
empty HOME, while a layout ran beside it. It takes its job counts from
`nproc`, so a 2-core machine takes longer.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on all ten builds (waivers with reasons in `rtl/lint/waivers.vlt`) |
| `make elab` | Yosys `read_slang` on the default build, failing on latches, loops and undriven or multiply driven nets |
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
and SciPy, and a C++17 compiler. `.ci/run` installs NumPy and SciPy into a
virtual environment under `build/` and passes its interpreter to `make ci` as
`PYTHON`. `make synth`, `make pnr` and `make netlist-test` also need
OpenROAD-flow-scripts with the ihp-sg13g2 platform (its flow folder in
`FLOW_HOME`), OpenROAD, Icarus Verilog and the IHP SG13G2 PDK (in
`PDK_ROOT`).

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
| u_cal (tcj_cal) | 143,091 | 7,705 | 2.48 |
| u_csr (tcj_csr) | 17,133 | 2,182 | 0.25 |
| u_ctl (tcj_ctl) | 5,470 | 853 | 0.08 |
| u_egc (tcj_egc) | 609,967 | 52,126 | 9.04 |
| u_jet (tcj_jet) | 890,317 | 83,425 | 11.81 |
| u_perm (tcj_perm) | 17,059 | 13,505 | 0.69 |
| u_rx (tcj_rx) | 36,422 | 4,354 | 0.54 |
| u_sort_eg (tcj_sort_1) | 207,239 | 12,028 | 3.44 |
| u_sort_jet (tcj_sort_2) | 112,258 | 5,493 | 1.62 |
| u_sort_tau (tcj_sort_0) | 142,501 | 10,972 | 2.45 |
| u_spy (tcj_spy) | 18,603 | 2,724 | 1.97 |
| u_sum (tcj_sum) | 208,215 | 11,722 | 2.73 |
| u_tx (tcj_tx) | 11,817 | 1,600 | 0.19 |
| total | 2,420,092 | 208,689 | 37.30 |

The run took 48 minutes (front end 1, synthesis 44, database 2.5) with a peak
of 4.9 GB, and the timing of the netlist takes about 20 minutes and 7.6 GB
per corner.

### Stage rule

Every adder stage may hold at most a 16-bit add and a compare. The table
folds the register-to-register endpoints that are slower than the reference
stage (2.344 ns at the slow corner) into kinds of stage, with what each holds
and what makes it longer. Rows marked "miss" hold more than the rule allows
or are long only because one flop drives too many loads, and are listed in
the known issues. The logic column names what the RTL forms between the
named registers and the sizes of their nets. The paths were not read gate by
gate, but for the worst one of the whole design.

| Stages | Endpoints | Worst (ns, slow) | Logic in the stage | Longer because |
| --- | --- | --- | --- | --- |
| `u_rx/arrival.index` into the calibration's first stage, the reorderer's buffers, the spy records and the rx lanes | 2,649 | 6.74 | the reorderer's output select, then the 3 · E add or the ET bin compares | one flop drives about 2,600 loads through a buffer tree before placement (miss) |
| RAM macro to its output register (calibration and jet gains, both spy buffers) | 2,084 | 5.51 | none | the macro's clock to output |
| `u_spy/req_addr` to the spy macros' address and enable pins | 3,212 | 5.41 | the address select | twenty macros' pins and their setup time (miss) |
| `tcj_ctl`'s bunch-counter copies into `tcj_csr`'s counters and configuration | 2,041 | 5.11 | a counter increment or a load enable | one voter output drives about 2,000 enables (miss) |
| `u_cal/in_bank` to the calibration product rows | 2,304 | 4.72 | the gain select and two carry-save levels | more than one add (miss) |
| Jet eta-sum select copies into the accumulators and terms | 10,046 | 4.13 | a 16-bit add with a clear | each copy bit still drives about 500 flop inputs (miss) |
| Jet seed test | 2,760 | 3.49 | the window maximum, two compares per level | a select after each compare |
| Other jet stages (pile-up, calibration, gain bank select) | 4,293 | 3.42 | a 16-bit add or a carry-save level | the bank select in front (miss for the calibration digits) |
| Sums (MET and MHT carry-select slices, MHT tree, threshold copies into the MHT digits) | 6,313 | 3.80 | a 16-bit add and its carry select | the select after the add and the threshold copies' fanout |
| Unit outputs into a sorter's first level | 1,800 | 3.22 | an AND on valid, a compare and the exchange | the select after the compare |
| Sorter network levels and merge | 18,938 | 2.98 | one compare and the exchange | the select after the compare |
| e/γ clusterer (row masks and tower compares into the column sums) | 1,797 | 2.94 | a mask select and a carry-save level | the select before the add |
| Calibration output stage and other calibration stages | 1,522 | 3.26 | a carry-save level and the 15-bit add | the enable copies' fanout |
| Frame builder and control | 1,116 | 3.62 | word selects and counters | `frame_start`'s fanout into the frame words |
| Rest (rx, csr) | 23 | 3.48 | counters and compares | |

## Layout

`make pnr` lays out single blocks of the default build with the stock
OpenROAD flow on IHP SG13G2, from floorplan to the final report, with the
same `syn/config.mk` and `syn/tcj_top.sdc` as `make synth`: 80 MHz, the slow
and fast corners, a hold margin of 0.2 ns and separate minimum and maximum
delays on every port. The SRAM macros get Metal5 stripes that join their
VDD!, VDDARRAY! and VSS! Metal4 columns to the TopMetal1 grid
(`syn/pnr/pdn.tcl`). A block that needs settings of its own has them in
`syn/pnr/<block>.mk`.

A block's netlist comes from one of two sources:

- Cut from the full netlist. `make pnr` reads the hierarchical netlist that
  `make synth` leaves and copies the block out with its sub-modules
  (`syn/pnr/extract.tcl`). This is the default.
- Synthesized alone. For a block named in `PNR_ALONE`, `make pnr-elab`
  elaborates the whole default build once with the flow's front end and
  `syn/keep.tcl`, `syn/pnr/alone.tcl` keeps the block's module and every
  module below it, and the flow's own synthesis script maps that. You do not
  need `make synth` for these blocks.

A unit cannot simply be given to the flow as its top module. read_slang
refuses a top module with interface ports, and an interface port at the top
would take the interface's default parameters (the tau list of `tcj_tx`
would hold 12 entries instead of 8). Cutting the unit from the elaborated
default build gives it exactly the ports, package parameters and interface
parameters of the default build, and the same module names as the full
netlist. `tcj_tx` synthesized alone has the same port list as `tcj_tx` cut
from the full netlist, with 12,026 cells against 12,000.

| Command | What it does |
| --- | --- |
| `make pnr` | every block in `PNR_BLOCKS`, two at a time (`PNR_JOBS`) with two threads each (`PNR_CORES`) |
| `make pnr PNR_BLOCKS="tcj_ctl tcj_rx"` | the blocks named |
| `make pnr PNR_ALONE="tcj_ctl"` | `tcj_ctl` synthesized alone, the other blocks cut from the full netlist |
| `make pnr PNR_NETLIST=<netlist>` | blocks of another hierarchical netlist |

Each block's flow runs in `build/pnr/<block>/`, after its own synthesis in
`build/pnr/synth/<block>/` when it is synthesized alone. The run ends with a
table from `scripts/pnr_report.py` and fails when the flow stops, when a
report is missing or cannot be read, when a net is left unrouted, when the
detailed router leaves a DRC violation, or when the setup or hold slack is
negative at either corner. For a block that stopped, the report gives the
slack of the last stage that finished. KLayout DRC and LVS are not run.

Units under about 60,000 cells are laid out whole, the calibration unit by
its RAM banks (`tcj_lut_banks_1`), and the larger units by their largest
repeated sub-modules (`tcj_egc_slot`, `tcj_sort_net_2` with
`tcj_sort_merge_0`, `tcj_jet_pu`, `tcj_sum_mht`, `tcj_cordic`). `tcj_egc`,
`tcj_jet`, `tcj_sum`, the three sorters and `tcj_cal` have no layout of their
own because each is far above 60,000 cells. No unit was laid out at a reduced
size: the N_PHI 32 build was synthesized for the netlist tests, but neither it
nor the smallest build of the tested range was laid out.

The reorderer repairs hold to 0.1 ns instead of 0.2 ns (`syn/pnr/tcj_perm.mk`).
After the clock tree, its 13,000 shift-register links have 0.10 to 0.15 ns of
hold slack at the fast corner, and a buffer on each of them reached the
repair's limit of 20% added cells before the real violations were fixed. The
calibration banks are placed at 20% utilization with a 60 µm macro halo
(`syn/pnr/tcj_lut_banks_1.mk`), because at 30% global routing overflowed
between the stacked macros. Global routing still overflowed with these
settings (see the known issues). Note that every input and output is timed against
the chip's port budget of 5.0 ns in and 5.0 ns out, measured from the clock
pin, while the block's own flops see the clock tree's delay (about 1.3 ns at
the slow corner). A unit path from a flop to an output therefore has about
6 ns, and a path from an input to an output 2.5 ns.

The results below come from `make pnr` on the default build. Blocks that
were synthesized alone and `tcj_cordic` are from the current RTL. `tcj_perm`
was cut from the full netlist of the previous synthesis, and its RTL has not
changed since. `tcj_tx` was cut from the same netlist, before its holding
rings were resized, and was not laid out again. Each block ran with two
threads while other work loaded the machine, and a block's detailed routing
took about 25 minutes for 7,000 cells.

| Block | Source | Cells | Area (µm²) | Utilization | Setup slow / fast (ns) | Hold slow / fast (ns) | DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tcj_ctl` | synthesized alone | 6,918 | 95,167 | 47% | 1.315 / 2.031 | 0.463 / 0.123 | 0 | passes |

Every other block stopped or was still running before the final report, so
only the worst slack over both corners of its last finished stage is known.

| Block | Source | Stopped in | Worst setup (ns) | Worst hold (ns) | Cause |
| --- | --- | --- | --- | --- | --- |
| `tcj_rx` | synthesized alone | detailed routing, stopped for time | −0.094 after global routing | 0.098 | output `arrival.tower` through the lane mask and the playback select |
| `tcj_spy` | synthesized alone | global routing, overflow | 0.000 after the clock tree | 0.200 | routing across the two columns of ten macros |
| `tcj_lut_banks_1` | synthesized alone | global routing, overflow | 0.029 after the clock tree | 0.200 | routing between the two staggered macro columns |
| `tcj_csr` | synthesized alone | clock tree timing repair, stopped | −0.477 during the repair (−0.965 after placement) | not reached | input `status.orbit_advance` to the output `prdata` |
| `tcj_perm` | full netlist | detailed routing, stopped for time | −0.096 after global routing | 0.089 | input `arrival.first` through the stage select to `strip.tower` |
| `tcj_tx` (previous RTL) | full netlist | detailed routing, stopped for time | 0.515 after global routing | 0.206 | none found |
| `tcj_cordic` | full netlist | detailed routing, still running at this landing | 3.299 after global routing | 0.207 | none found |

`tcj_egc_slot`, `tcj_sort_net_2`, `tcj_sort_merge_0`, `tcj_jet_pu` and
`tcj_sum_mht` were cut from the full netlist of the current RTL (9,040,
29,744, 19,621, 84,278 and 108,165 cells before placement) but were not laid
out for lack of time.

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
| Stage rule reference: a registered 16-bit add and 16-bit compare | every register-to-register path no longer | 2.344 ns at the slow corner, timed with the same pre-placement buffering as the design (2.181 ns with `repair_design` alone) | `make synth` (reference stage) |
| Synthesis of the full default build | completes within two hours of wall time | completes in 48 minutes (front end 1, synthesis 44, database 2.5) with a peak of 4.9 GB; 2,420,092 cells, 208,689 flops, 37.30 mm² with the SRAM macros | `make synth` |
| Timing of the default build at 80 MHz, high-fanout nets buffered | no negative setup or hold slack at the slow and fast corners | not met by 0.141 ns. Setup −0.141 ns slow (the input-to-output path `orbit_marker` to `prdata`) and +1.402 ns fast; every register-to-register path meets the clock, the worst at 6.738 ns slow and 2.811 ns fast. Hold before the clock tree −0.547 ns slow and −0.194 ns fast, at the SRAM macros' data pins | `make synth` |
| Stage rule on the netlist | no register-to-register path longer than the reference stage | not met: 60,885 endpoints in 382 stages over 2.344 ns at the slow corner, the worst at 6.738 ns (see Stage rule) | `make synth` |
| Triplicated registers after synthesis | three copies of every register, each read by its voter | 20 triplicated registers in 12 distinct modules, each with three copies of one flop per bit, all read by the voter | `make synth` |
| Layout | every net routed, no router DRC violation, no negative slack at either corner | not met: `tcj_ctl` passes (setup 1.315 / 2.031 ns, hold 0.463 / 0.123 ns slow / fast, no DRC violation, every net routed), as does the reference stage; `tcj_spy`, `tcj_lut_banks_1`, `tcj_rx`, `tcj_csr` and `tcj_perm` miss, and the other blocks were not finished (see Layout and the known issues) | `make pnr` |

Other checks:

| Check | Result | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean on all nine builds | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net in the default build | `make elab` |
| Formal | reorderer bijection proved without a depth bound for three maps at N_ETA 4, N_PHI 8 (abc pdr); sorter top-N, with the precomputed ranks equal to a direct compare, proved by k-induction of depth 10 at 4 slots, 3 outputs | `make formal` |
| Coverage | line 98.3% and branch 98.2% of the RTL after 17 exclusions with reasons in `cov/exclusions.tsv` (90.2% and 92.8% before them); all 76 cover points of the test plan, the checkers and `cov/tcj_cov_points.sv` hit | `make coverage` |
| Planted faults | 42 rows: 38 killed by their tests, three proved equivalent with eqy, one waived as equivalent (reasons in the table). Five earlier rows left the table because their lines are gone | `make mutants` |
| SRAM macro models | 20,000 random accesses, no mismatch | `make netlist-test` (test `sram_models`) |
| Netlist from unknown values | pready, pslverr, tx_valid, tx_first, tx_last and irq known for 1,208 cycles after a one-edge reset, 29 frames sent and counted, every reset value read back known, on the N_PHI 32 build's netlist (1,031,487 cells) with nothing emptied | `make netlist-test` (test `icarus_reset_known`) |
| One-copy upset in the netlist | four registers corrected at the next edge and read back unchanged, CNT_TMR 1 to 4, IRQ_STATUS.TMR and irq set, then cleared, on the same netlist | `make netlist-test` (test `icarus_tmr_upset`) |
| Top-level test on the netlist | the `random` test (seed 1, 25 events) on two netlists of `make synth` (2,368,419 and 2,420,092 cells besides the SRAM macros): 111 frames checked against the model each time, no mismatch. Written and built in 23 to 25 minutes with at most 2.4 GB in one process, run in 43 to 67 s | `make netlist-test` (test `verilator_random`) |

## Known issues

Each line is a feature not built, a missed target or a weakness found by a
test, a probe or by reasoning. Release 1.0 is not made, because a release
must pass `make pnr` with no negative slack and the block does not yet close
timing at 80 MHz.

- Timing at 80 MHz is not met at the slow corner, by 0.141 ns, on one
  input-to-output path. `make synth` (netlist of this RTL, high-fanout nets
  buffered before placement) gives a worst setup slack of −0.141 ns at the
  slow corner, from the `orbit_marker` input through `tcj_ctl`'s orbit advance
  and `tcj_csr`'s ARM check to `prdata` (7.64 ns of logic against the 7.5 ns
  that the 5.0 ns input and output delays leave). Every register-to-register
  path meets the clock: the worst takes 6.738 ns at the slow corner, from
  `tcj_rx`'s arrival index into the calibration's first stage. At the fast
  corner setup is met with 1.402 ns to spare.
  Hold is −0.547 ns at the slow corner and −0.194 ns at the fast corner
  before the clock tree, at the SRAM macros' data pins (a hold time of
  0.99 ns), which the layout flow repairs after clock tree synthesis; it is
  not a sign-off figure. The netlist before this change set (the design
  before the jet finder's select copies, the registered spy RAM outputs and
  APB request, the sorter levels and the calibration split), timed the same
  way, gave −1.051 ns on the APB path `pstrb` to `prdata` and 5.953 ns
  register to register.
- The stage rule does not hold. At the slow corner 60,885 endpoints in 382
  stages are slower than the reference stage, 2.344 ns by the same timing
  (table in "Stage rule" above). The worst are one flop that drives a
  thousand or more loads across units (`u_rx/arrival.index` into the
  calibration, 6.74 ns), the RAM macros' clock to output (5.51 ns), the
  calibration's gain select and product rows (4.72 ns), the jet finder's
  accumulators behind their select copies (4.13 ns), the sums' carry-select
  slices (3.80 ns) and the sorters' compare-exchange levels (2.6 to 3.2 ns).
  Against the same 2.344 ns, the netlist before this change set had 57,485
  such endpoints.
  The e/γ clusterer went from 5,979 to 1,797 and the jet finder from 21,452
  to 17,435, while the sorters went from 12,627 to 20,738 because every
  network level is now a stage of its own, and the calibration from 4,694 to
  5,574 because its first stage now also forms 3 · E.
- The reference stage takes 2.344 ns at the slow corner with the pre-placement
  buffering that times the design (2.181 ns with `repair_design` alone, the
  figure of earlier runs). The pre-placement buffering adds two gain buffers to
  the reference's own path.
- `make pnr` passes for `tcj_ctl` and the reference stage only (figures in
  Layout). The second attempts at the blocks that missed before ended as
  follows. `tcj_spy` and
  the calibration banks (`tcj_lut_banks_1`) stop in global routing with
  overflow. The spy's twenty macros stand in two columns whose Metal1 to
  Metal4 obstructions leave no vertical track across them (13,533 congested
  cells of the routing grid after five extra iterations). The banks' logic
  sits between two staggered macro columns (700 to 2,100 congested cells with
  an overflow of 1 or 2 after three rounds of 30 extra iterations), and 125
  pins of one mirrored macro are off the routing grid. Both need a floorplan
  of their own, for example macros placed by hand with their pin edges toward
  the logic. `tcj_rx` misses setup by 0.094 ns after global routing on the
  path from the `arrival.valid` flop through the lane mask and the playback
  select to the `arrival.tower` output. A flop-to-output path has about 6 ns
  after the clock tree's delay and the 5.0 ns output budget.
- `tcj_csr` misses setup on the combinational path from the
  `status.orbit_advance` input to `prdata` (−0.965 ns after placement,
  −0.477 ns when its clock tree repair was stopped), and `tcj_perm`
  misses by 0.096 ns after global routing on its path from the
  `arrival.first` input through the exchange-stage select to `strip.tower`.
  An input-to-output path must fit in the 2.5 ns that the two port budgets
  leave. The detailed routing of `tcj_rx`, `tcj_perm` and `tcj_tx` was
  stopped for time, so whether they route without DRC violations is not
  known. `tcj_tx` was laid out only on the RTL before its holding rings were
  resized, and the largest repeated sub-modules of `tcj_egc`, the sorters,
  `tcj_jet` and `tcj_sum` were not laid out, and no unit was laid out at the
  smallest build of the tested range.
- The Icarus netlist tests (reset from unknown values and the one-copy
  upset) run on the netlist of the N_PHI 32 build, not on the default
  build's. Icarus needs about 9.6 kB for every cell it compiles, and the
  default build's 1.44 million cells after buffer merging would need about
  14 GB. The N_PHI 32 build contains every unit with half the phi columns
  and lanes, and nothing of it is emptied. That netlist was synthesized from
  the RTL before this change set, and the N_PHI 32 build of this RTL was not
  synthesized.
- The Verilator netlist test reads the cells as assignments written from the
  Liberty functions, not the PDK's Verilog models, and Verilator holds no
  unknown values, so unknown-value checks on the netlist rest on the Icarus
  tests alone.
- The block is large: 37.30 mm² of cells and macros in `make synth`. Most of it
  is the jet finder's eta sums and seed test, the clusterer and the sums.
- `plateau_u` fails (`make test-top-known`): a plateau of equal towers inside
  one window whose towers are not pairwise within h in eta and phi (a U) gives
  two seeds where the requirement asks for one, because each seed is compared
  only within its own window (examples in the specification, section "Windows
  and the tie rule").
- The e/γ clusterer's stages cost flip-flops. In `make synth` it holds
  52,126 of them, against 46,962 before its seed compares, cluster member
  bits and column pair sums were registered.
- CI takes longer than the aim of half an hour: 43 minutes on 8 cores in its
  last run, while a layout shared the machine. The coverage step and the
  planted faults took about half an hour each, and the planted faults are
  the last step to get a job slot. It was not measured on an idle machine.
- Several unit tests take longer than a minute of wall time, mostly Verilator
  compilation (`test-jet`, `test-sum`, `test-egc`, `test-perm`, `test-spy`).
- `tcj_tx` has no testbench of its own. It is checked by the top-level tests
  and its bound assertions.
- Verilator counts coverage only on procedural statements, so logic written
  as continuous assignments is not measured by `make coverage`.
