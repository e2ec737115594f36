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
`tcj_jet16.f`. Defining `TCJ_SRAM_IHP` maps RAMs above 4,096 bits that fill
at least half of a macro's rows to IHP SG13G2 single-port macros.

## Running the checks

The test command is `make ci`. It installs nothing itself; `.ci/run` installs
the packages and then calls it. `make ci` runs every step below in parallel
with as many jobs as `nproc` reports, writes each log to `build/ci/`, and ends
with `N passed, N failed`. Every step, all nine builds included, runs in CI.
On an 8-core machine `.ci/run` took 51 minutes, while a synthesis run and a
layout shared the machine. It takes its job counts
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
| `make synth` | outside CI: the OpenROAD flow's synthesis of the default build with the IHP SG13G2 macros, one module per distinct source module, then timing in OpenROAD at the slow and fast corners with high-fanout nets buffered, against a synthesized reference stage (report in `build/synth/report.txt`) |
| `make pnr` | outside CI: the OpenROAD flow from floorplan to the final report on single blocks, cut out of the netlist of `make synth` or synthesized alone (see Layout) |
| `make netlist-test` | outside CI, after `make synth`: the SRAM macro models against the RAM wrapper, the `random` top-level test on the netlist in Verilator, and in Icarus from unknown values a reset test and a one-copy upset of four triplicated registers ([dv/gl/README.rst](dv/gl/README.rst)) |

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
as a path of a hundred nanoseconds, so `repair_design` first buffers every net
to a fanout of 32, with no wire load. The report (`build/synth/report.txt`,
from `scripts/synth_report.py`) gives cells, area and flops per unit, the
macros, the worst setup and hold slack at both corners, the worst paths, every
register-to-register endpoint slower than the reference stage (a registered
16-bit add and 16-bit compare), and the check that every triplicated register
keeps three copies that its voter reads.

| Unit | Cells | Flops | Area (mm², macros included) |
| --- | --- | --- | --- |
| u_cal (tcj_cal) | 149,484 | 5,009 | 2.38 |
| u_csr (tcj_csr) | 17,140 | 2,128 | 0.25 |
| u_ctl (tcj_ctl) | 5,729 | 852 | 0.08 |
| u_egc (tcj_egc) | 591,202 | 46,962 | 8.60 |
| u_jet (tcj_jet) | 914,538 | 80,863 | 12.13 |
| u_perm (tcj_perm) | 17,059 | 13,505 | 0.69 |
| u_rx (tcj_rx) | 37,500 | 4,354 | 0.54 |
| u_sort_eg (tcj_sort_1) | 178,955 | 7,179 | 2.75 |
| u_sort_jet (tcj_sort_2) | 69,332 | 3,258 | 0.87 |
| u_sort_tau (tcj_sort_0) | 150,397 | 6,465 | 2.38 |
| u_spy (tcj_spy) | 16,922 | 2,428 | 1.95 |
| u_sum (tcj_sum) | 208,161 | 10,777 | 2.89 |
| u_tx (tcj_tx) | 12,000 | 1,600 | 0.19 |
| total | 2,368,419 | 185,380 | 35.72 |

The figures are from the netlist of `make synth` on the default build, counted with the report script's own functions because its timing step had not finished on this netlist at the landing (the RTL of this landing but for the spy's one-line arm-edge fix in `tcj_spy_frame`). Before the shared e/γ window sums and the sums' column products, the same flow gave 3,692,478 cells, 203,315 flops and 50.89 mm².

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
own because each is far above 60,000 cells. The smallest build of the tested
range was not synthesized, so no unit was laid out at reduced size.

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
| Stage rule reference: a registered 16-bit add and 16-bit compare | every register-to-register path no longer | 2.181 ns at the slow corner, 0.916 ns at the fast corner | `make synth` (reference stage) |
| Synthesis of the full default build | completes within two hours of wall time | completes in 87 minutes (front end 3, synthesis 84) with a peak of 4.0 GB, while CI and a layout shared the machine; 2,368,419 cells, 185,380 flops, 35.72 mm² with the SRAM macros | `make synth` |
| Timing of the default build at 80 MHz, high-fanout nets buffered | no negative setup or hold slack at the slow and fast corners | not met. First netlist (design before this landing's stage work): worst setup −113.857 ns slow and −38.860 ns fast unbuffered, −41.233 ns slow after buffering for slew and capacitance only; hold −0.567 ns slow, −0.202 ns fast before the clock tree. The current netlist was not timed before this landing | `make synth` |
| Stage rule on the netlist | no register-to-register path longer than the reference stage | not met. First netlist: 81,799 endpoints over 2.181 ns at the slow corner (25,113 at the fast corner against the same limit) | `make synth` |
| Triplicated registers after synthesis | three copies of every register, each read by its voter | 20 triplicated registers in 12 distinct modules, each with three copies of one flop per bit, all read by the voter | `make synth` |
| Layout | every net routed, no router DRC violation, no negative slack at either corner | met by `tcj_ctl` (worst setup 1.315 ns, worst hold 0.123 ns, no DRC violation, every net routed) and the reference stage. `tcj_spy`, `tcj_lut_banks_1`, `tcj_rx`, `tcj_csr` and `tcj_perm` miss, and the other blocks were not finished (see Layout and the known issues) | `make pnr` |

Other checks:

| Check | Result | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean on all nine builds | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net in the default build | `make elab` |
| Formal | reorderer bijection proved without a depth bound for three maps at N_ETA 4, N_PHI 8 (abc pdr); sorter top-N, with the precomputed ranks equal to a direct compare, proved by k-induction of depth 10 at 4 slots, 3 outputs | `make formal` |
| Coverage | line 98.3% and branch 98.4% of the RTL after 17 exclusions with reasons in `cov/exclusions.tsv` (89.9% and 92.9% before them); all 39 cover points of the test plan and the checkers hit | `make coverage` |
| Planted faults | 37 rows: 33 killed by their tests, three proved equivalent with eqy, one waived as equivalent (reasons in the table). Five earlier rows left the table because their lines are gone | `make mutants` |
| SRAM macro models | 20,000 random accesses through the RAM wrapper, no mismatch | `make netlist-test` (test `sram_models`) |
| Netlist from unknown values, datapath units emptied | pready, pslverr, tx_valid, tx_first, tx_last and irq known for 1,208 cycles after a one-edge reset, 29 frames sent and counted, every reset value read back known | `make netlist-test` (test `icarus_reset_known`) |
| One-copy upset in the netlist, datapath units emptied | four registers corrected at the next edge and read back unchanged, CNT_TMR 1 to 4, IRQ_STATUS.TMR and irq set, then cleared | `make netlist-test` (test `icarus_tmr_upset`) |
| Top-level test on the netlist | not run, see the known issues | `make netlist-test` (test `verilator_random`) |

## Known issues

Each line is a feature not built, a missed target or a weakness found by a
test, a probe or by reasoning. Release 1.0 is not made, because a release
must pass `make pnr` with no negative slack and the block does not yet close
timing at 80 MHz.

- Timing at 80 MHz is not met. The timed netlist is the first synthesis of this setup, made on the design before the shared e/γ window sums, the sums' column products, the registered RAM outputs and the registered sorter merge decisions. Its worst register-to-register path runs from the jet finder's stage control (`u_jet/ctl`) into the eta sums, through nets of about 1,600 loads. The jet finder now decodes those selects one cycle ahead into registered copies (`tcj_jet_copy`) of about 32 loads each, with the latency unchanged, but no netlist of that RTL has been synthesized or timed. The timing of the current netlist in OpenROAD with the fanout limit of 32 was not finished before this landing. The first synthesis of this
  setup, on the design before the shared e/γ window sums and the sums' column
  products, gave −113.857 ns at the slow corner without buffering and
  −41.233 ns after `repair_design` without a fanout limit (hold −0.567 ns).
  Hold before the clock tree is built is not a sign-off figure, because the
  flow repairs hold after clock tree synthesis.
- The stage rule does not hold. On that first netlist, 81,799 endpoints are slower than the 2.181 ns reference stage at the slow corner (unbuffered), 14,400 of them beyond the clock period, nearly all in the jet finder's eta sums and the input spy. Unit syntheses outside
  `make synth` put the calibration multiply at 5.9 ns (before the split described below), the jet pile-up and calibration
  stages at 3.5 to 4.7 ns, three of the four e/γ window-sum stages at 2.4 to
  2.9 ns and the MHT module's slice add at 4.5 ns, against a reference of
  2.18 ns measured the same way. Those syntheses put a buffer after most
  gates of a large module, so they overstate the logic, but no stage in this
  list is shown to be under the reference. The jet pile-up product has
  since moved its row select into the stage before and ends in two rows, and
  the jet gain row is recoded before its bin select, so the pile-up product
  stage holds carry-save levels alone and the adds after both products hold
  no carry-save level. Those stages have not been synthesized again.
  On the buffered slow-corner timing of the netlist made before the sorter
  registered every compare-exchange level (`make synth`), the sorters' slowest
  endpoints were network stages of two levels at 3.0 to 4.1 ns, rank stages at
  2.8 to 3.3 ns, the running-list select at 2.5 ns and their valid flops at 2.2
  to 2.3 ns from the soft-reset voter. The network now has one level per stage
  and the rank stage is split into a compare and a count stage, but the
  sorters have not been synthesized or timed since. The running-list select is
  unchanged, and its slowest path starts at the absorb and restart flops,
  which drive the enable and the restart multiplexer of every list bit. The 64 × 64 macro's own clock to output (5.7 ns with the
  setup) is longer than the reference, so a flop now takes every macro output
  (calibration and jet gain rows and both spy buffers) before any logic reads
  it.
- The calibration and the sums are still above the reference stage. The
  calibration multiply is now split over its second and third stages, with
  the parity fallback and the mask fallback applied after the add, and the
  MHT product tree starts with its shortest stage. A synthesis of `tcj_cal`
  alone with the flow settings of `make synth` (a wrapper around the unit,
  not a make target, timed with `scripts/synth_sta.tcl` at the slow corner)
  gives 3.9 ns for the output stage, which was 5.6 ns in the full netlist of
  `make synth`. The second stage takes 5.0 ns, about 1.2 ns of it in buffering
  the bank select of `tcj_lut_banks` before the first gate, and the row's
  parity tree reaches the fallback copies in 4.8 ns. The longest stage of the
  unit is the gain RAM's clock to output into its read register (5.7 ns). The
  first stage ends at the reorderer's combinational output, which the unit
  alone does not time. In the full netlist the sums' slowest stages are the
  carry-select slices of the MET and MHT adds (3.8 to 4.1 ns), the first MHT
  tree stage (4.2 ns, before the tree was rebalanced) and the MET column
  accumulators and multiplier tree (3.5 to 3.8 ns), and no CORDIC stage is
  over 2.9 ns. The sums were not synthesized again after their changes. The
  calibration split costs about 3,300 flip-flops (one-hot bins, 3 · E and the
  three product rows of every tower, counted from the register widths), and
  `make synth` was not run again to count them.
- The e/γ clusterer's stages were rearranged after the timed netlist of
  `make synth` (the RTL before that change) listed 14,416 of its endpoints
  above the reference stage, the worst at 4.27 ns from the seed register into
  the first cluster-tree stage and 3.72 ns in the shared window sums. The
  rearranged unit has not been through `make synth`. Its tower threshold
  compares and the lower-row masks ahead of the window sums, listed there at
  up to 2.9 ns, were not changed.
- `make pnr` passes for `tcj_ctl` and the reference stage only (figures in
  Layout). The second attempts at the blocks that missed before ended as
  follows, and none of them is to be run again in this form. `tcj_spy` and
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
  `tcj_jet` and `tcj_sum` were not laid out. The smallest build of the tested
  range was not synthesized.
- `make netlist-test` fails. The default build synthesizes to
  2.4 million cells, and Verilator was stopped at an 11 GB limit while still
  reading the netlist, so no top-level test has run on it. The Icarus tests
  (reset from unknown values, one-copy upset of four triplicated registers)
  pass, but with the jet finder, clusterer, sums and sorters emptied and their
  outputs tied low, because Icarus needs about 8 kB per cell. A synthesis of
  the N_PHI 32 corner for these tests was started and stopped unfinished.
- The block is large: 35.72 mm² of cells and macros in `make synth`. Most of it
  is the jet finder's eta sums and seed test, the clusterer and the sums.
- `plateau_u` fails (`make test-top-known`): a plateau of equal towers inside
  one window whose towers are not pairwise within h in eta and phi (a U) gives
  two seeds where the requirement asks for one, because each seed is compared
  only within its own window (examples in the specification, section "Windows
  and the tie rule").
- The shared e/γ window sums cost flip-flops. A generic Yosys count of
  `tcj_egc` alone gives 732,200 cells and 56,500 flip-flops, against
  1,188,600 cells and 51,700 flip-flops before. The extra flip-flops hold the
  carry-save rows between stages and each slot's copy of the isolation
  thresholds. The rearranged stages add registered seed copies, cluster
  member bits, tower compares and column pair sums, and the count was not
  repeated for them.
- CI took 51 minutes on 8 cores in its last run, above the aim of half an
  hour, while a synthesis and a layout shared the machine. The top-level
  builds alone take 10 to 20 minutes each under that load. It was not
  measured on an idle machine.
- The last CI run failed `make coverage` on an exclusion whose function had
  moved. The exclusions were corrected afterwards and the coverage report was
  run again on that run's coverage data and passed (the figures above). The
  whole CI was not run again after the correction.
- Several unit tests take longer than a minute of wall time, mostly Verilator
  compilation (`test-jet`, `test-sum`, `test-egc`, `test-perm`, `test-spy`).
- `tcj_tx` has no testbench of its own. It is checked by the top-level tests
  and its bound assertions.
- Verilator counts coverage only on procedural statements, so logic written
  as continuous assignments is not measured by `make coverage`.
