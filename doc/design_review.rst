Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and worked concrete cases through it. A second review of the plan
followed, and the plateau tracker's two-cycle union had one of its own, with a
prototype of the plan that ran 81,000 events (916,613 plateaus) against
connected components over N_PHI 32 to 128 and h 1 to 5, with idle cycles,
clears and cut events, and found no mismatch once the faults below were
fixed. Each fault below was shown with a failing case, and the design now
carries its fix. The last column names the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A lane locked at the edge of the deskew window slips one word later.
       Its first-word flag then falls outside the window at every orbit
       marker, so the lane never relocks and its towers stay zero.
     - high
     - Word 0 is accepted one cycle before, at or one cycle after the nominal
       edge, and all lanes are read at nominal plus one. A lane at nominal
       that slips one word either way relocks at the next marker.
     - ``slip_early``, ``slip_late``, ``slip_out`` (top level)
   * - The latency budget had one spare cycle in the default build only. A
       11 × 11 window, 128 towers in phi and lanes that lock early each broke
       D_MIN + 48.
     - high
     - Eta difference formed in the ring-sum tree, narrow annulus pieces,
       CORDIC gain folded into the tables, normalisation by leading sign bits,
       deskew read from the pin registers. The package computes the schedule
       of every build and elaboration stops when it exceeds D_MIN + 48.
     - ``latency`` (every build, lanes nominal and early)
   * - With N_ETA = 16, total ET, HT and the candidate lists are ready more
       than one event period before their frame, so a one-deep holding
       register is overwritten. MET of one event and MHT of the previous one
       reach the shared CORDIC in the same cycle.
     - high
     - Results wait in rings indexed by event tag with depths from the
       package, checked by an overwrite assertion. MET and MHT enter the
       CORDIC at fixed cycles that differ modulo N_ETA, checked at
       elaboration.
     - ``random`` and ``back_to_back`` on the N_ETA 16 build of ``make
       test-corners``, framer assertions
   * - Calibrated towers rounded to 0.5 GeV carry ±0.25 GeV each, which breaks
       the MET and jet accuracy targets. Gains above one clipped towers at
       510.
     - high
     - Calibrated ET has a 1/64 GeV LSB in 15 bits with gains below 2. Jets
       keep fraction bits through pile-up subtraction and calibration and
       report 0.25 GeV. Total ET is the exact sum.
     - ``make accuracy``
   * - A jet in the last eta rows of one event reaches the sums after the next
       event's first strip. Accumulators cleared on the first strip put it
       into the wrong event.
     - high
     - Every stream carries event tag, bank bit and first and last markers.
       Each unit clears and closes its state on its own input stream.
     - ``edge_jets_back_to_back``
   * - A threshold armed in one bank silently reverts when a later update is
       armed in the other bank. A write made after arming goes live early.
     - high
     - Writes to the idle bank get PSLVERR from arming until the swap, and
       after it until the old events drain and the idle bank is refilled from
       the live one. Bank pointer and pending arm survive the soft reset.
     - ``arm_two_updates``, ``arm_lock_pslverr``, ``lut_write_armed``
   * - A lost orbit marker leaves the orbit counter one orbit behind for
       good. The soft reset cleared the counters.
     - medium
     - The orbit counter advances once per bunch-counter wrap, from a marker
       or the flywheel. A missing marker is flagged. The soft reset keeps the
       counters.
     - ``marker_missing``, ``soft_reset_traffic``
   * - The input spy held one event at N_ETA = 64, and an error-triggered
       capture was overwritten before the event's flags were final.
     - medium
     - The spy records continuously into 256 rows per lane and tests the
       freeze condition on the sent frame, so a flag set late in the pipeline
       selects its own event.
     - ``spy_freeze_flags`` (top level, also on the N_ETA 16 and 64 builds),
       spy unit test
   * - An equal-ET plateau across phi zero gave two seeds, because ties were
       broken by absolute tower index.
     - high
     - Equal peaks within h of each other are linked, across phi zero too,
       and every linked set of peaks seeds once, at its lowest tower index.
     - ``plateau_phi_zero`` (top level), jet and e/γ unit tests
   * - Synthesis merges flip-flops with equal inputs. Yosys folds the three
       copies of a triplicated register into one flop and reduces the voter
       to a wire, so an upset of that flop reaches the block with no
       correction and no count.
     - high
     - Each copy is its own ``tcj_tmr_copy`` instance whose hierarchy is kept
       through synthesis and layout. ``make synth`` checks that every
       triplicated register has three copy instances, one flip-flop per bit
       in each, and a voter that reads all three, and fails otherwise.
     - ``make synth`` copy check, and ``icarus_tmr_upset`` of ``make
       netlist-test``, which flips one copy of four registers in the N_PHI 32
       build's netlist. On the RTL: ``tmr_upset``,
       ``tmr_two_copies``, ``tmr_double_upset``, ``tmr_swap_edge``,
       ``tmr_spy_settings`` and the csr unit test.
   * - One copy of the bank pointer upset at the swap edge swaps the banks
       twice or not at all.
     - high
     - The next pointer is computed from the voted pointer and loaded into
       all three copies.
     - ``tmr_swap_edge``, csr unit test
   * - A double upset of the bank lock makes an unused code and hangs the
       lock.
     - high
     - Every unused code of the one-hot lock opens it at the next edge, or
       starts the refill if the swap is taken at that edge.
     - csr unit test, ``tmr_lock_open``, ``tmr_lock_armed``,
       ``tmr_lock_swap_edge``
   * - A double upset of the lock in the copy event opened it while the
       copy and the old bank's events still used the idle bank, so an idle
       row write answered OKAY and was lost. Code 5 before the swap edge let
       the event schedule swap, but the registers, which tested the lock
       after that edge, did not.
     - high
     - The refill request is held in a triplicated register of its own, and
       the lock returns to the refill code while it is set. The registers
       test ARM_PENDING as the schedule saw it before the swap edge, also
       held on its own, and the lock holds in the cycle of the swap.
     - csr unit test, ``tmr_lock_refill``, ``tmr_lock_advance``
   * - A plateau whose towers do not all lie within h of each other (a U
       in the jet finder, or five clusterer towers whose first tower does
       not see the last of its own strip) gives two seeds, because neither
       seed sees the other.
     - medium
     - The seed rule is changed. Peaks within h of each other are linked,
       and every linked set of peaks seeds once, at its lowest tower index.
     - ``plateau_u``, ``plateau_cluster``, ``plateau_shapes`` and
       ``plateau_random`` on every build, and the model self-test
   * - A clear in mid-event left the plateau tracker to start plateaus in the
       rest of the event, and their seeds would be sent without the event's
       first strips.
     - high
     - The tracker follows each event from its first strip to its last and
       ignores strips that arrive after a clear. The clear also empties its
       delay line and its registered commands.
     - plateau unit test (a clear in mid-event and strips outside an event),
       ``plateau_resets``
   * - A plateau of lower index that closes after an equal-ET plateau of
       higher index would be ranked behind it, and dropped at the last kept
       rank, where a merge breaks ties by arrival.
     - medium
     - The per-centre network and the merge into the running list both
       compare valid, ET, lower eta and lower phi.
     - sorter unit test (equal ET across strips), the sorter proof and
       ``plateau_tie_order`` on every build
   * - Equal towers in a diagonal run, where the middle tower has a larger
       tower in its window, give two seeds, which a reading of "plateau" as
       connected equal towers would call one.
     - low
     - The specification defines a plateau by links between peaks and gives
       this case.
     - model self-test (an equal neighbour that is no peak)
   * - With every tower saturated, the zero dead time target now gives one
       plateau per event, so it no longer loads the plateau tracker.
     - medium
     - A top-level run of 3,000 events back to back fills every strip with
       the most plateaus that can be open for each finder, all closing at
       the last strip.
     - ``plateau_dead_time`` on the default and the smallest build, plateau
       unit test, jet unit test
   * - The plan for the tracker's two-cycle union let the strips of an event
       cut by a clear go on into the union, so a plateau across the clear
       was seeded twice (first strip at cycle 0 with a peak at phi 10, the
       same peak at cycle 1, clear at cycle 2, the peak again at cycle 3,
       last strip at cycle 6).
     - medium
     - The clear ends the event for the tracker, empties every stage, the
       commands and the lanes, and the strips up to the next first strip are
       ignored.
     - plateau unit test (clears in mid-event, strips outside an event),
       ``plateau_resets``
   * - In the same plan, a first strip that follows an event with no last
       strip linked to the live columns of that event (a peak at phi 7 in
       both).
     - low
     - A first strip counts no column as old, so the union of its first two
       strips never reaches back into the earlier event.
     - plateau unit test (events cut short)
   * - The plan read the seeds from R masked to the sectors live after the
       strip, where a closing plateau has none, so no closing plateau was
       ever sent (one peak at (0, 5)).
     - high
     - The seed stage reads R unmasked. The union masks R with the old
       sectors of the next strip instead.
     - plateau unit test (every closing plateau)
   * - An ARM write that lands just after the named orbit has started waits
       2^32 orbits, and the idle bank stays locked for days.
     - high
     - ARM is refused unless its orbit is still ahead after the completing
       edge. ARM_CANCEL clears a pending arm.
     - ``arm_late``, ``arm_cancel``, csr unit test
   * - Two events back to back need one running eta sum each for several
       centres, but the jet finder had one accumulator per phi.
     - high
     - Two accumulators per phi alternate by event, and the leaving ring sum
       is the entering one delayed.
     - ``edge_jets_back_to_back``, jet unit test
   * - A late orbit marker advanced the orbit counter twice, once at the
       flywheel wrap and again at the marker.
     - medium
     - A marker in the first half of the bunch count re-phases the counter
       without advancing the orbit.
     - ``marker_late``, ctl unit test
   * - Playback passed through lane alignment, so unlocked or skewed lanes
       zeroed the played-back towers.
     - medium
     - Playback is inserted after deskew and lane masking and switches at
       event boundaries, while the lane state machines keep following the
       pins.
     - ``play_self_test``, ``play_live_lanes``, ``play_mid_event`` (top
       level)
   * - An arm that acts on the edge that samples the last word of a frame
       from before it (ARM_FRAME or ARM two edges after a FREEZE by
       request) stored that word. The old event's record became valid
       although it was captured before the arm, and its flags could freeze
       the buffers at once.
     - medium
     - The frame spy drops a word sampled at an arm edge, so an arm ends
       every older frame.
     - ``rearm_mid_frame`` (spy unit test)
   * - After ARM_FRAME, SPY_STATUS.FIRST_ROW names rows that hold no capture
       of the selected event, while the specification said it gives the
       event's first input row.
     - medium
     - The specification states that after ARM_FRAME, FIRST_ROW is
       s · N_ETA and names the event's towers only after ARM.
     - ``play_frame_spy`` (top level), spy unit test
   * - With the registers one edge behind ``tcj_ctl``, an ARM_CANCEL that
       completes at the edge where ctl swaps the banks withdrew the arm in
       the registers while ctl had already given the next events the new
       bank, so LIVE_BANK and the datapath disagreed.
     - high
     - A cancel withdraws the arm at its edge and ends the lock one edge
       later (lock code 3), once ctl's swap report is known. A swap at the
       cancel edge wins, and the lock stays for the refill.
     - ``arm_cancel`` (top level), csr unit test
   * - Once the registers return the spy's answer from a flop, a spy access
       completes two edges after the spy acts on it, but the playback start
       and stop and the freeze test of condition writes were still stated
       at the completing edge. A START completing one edge after a reference
       edge played that event.
     - medium
     - The rules are stated at the edge the spy acts on: playback switches
       from the first event with E_k ≥ a − 1, and a frame ending at edge t
       is tested against the writes that complete at edge t + 2 or before.
     - ``play_mid_event``, ``spy_freeze_flags`` (top level)

The frame-only capture, the shared e/γ window sums and the read ahead of the
calibration and jet gain rows were reviewed in the same way after they were
designed. The two spy findings above came from that review. For the window
sums, the review worked the shared columns and side-column select for both
seed parities across phi zero, the row masks at the first, second and last
centre of an event, back to back, after an idle gap and after a soft reset,
the widths with every tower saturated, and the isolation margin, and found no
fault. For the read ahead, it worked a bank swap between the read and its use,
an idle gap, both resets, APB and refill against the lock, ARM_CANCEL and
parity, and found no fault.

The last two findings came from the design of the timing-pin capture and the
registered APB answer, the first from working a cancel against the swap edge
cycle by cycle and the second from failing top-level tests.

That change and the ones that followed it were then read in full in a review
outside them, against the specification and the design description: the csr
answer, requests and ``irq`` from flops, the configuration write copies and the
one-hot bank lock with the refill request held apart from it, the rx word
selects and early CRC check, the spy copies, SPY_IN hold and window answer, the
calibration bank copies and partly filled LUT macros, the jet and e/γ slices,
the jet calibration rounding and the CORDIC request select. Lint and the csr and
spy unit tests were run on the changed RTL. The review worked the csr setup-edge
decision, every write merge, back-to-back transfers, both resets and a cancel at
and after the swap edge, the spy refusal rules and SPY_IN hold at each upset
edge, the rx lane lock, relock, slip and CRC failure, the LUT bank copies
across a read ahead, and every halo index of the slices against the bodies
they replaced. It found no functional fault. The checkers' changes were read
but not tested for assertions that cannot fail. These findings stay open:

* A double upset of the refill request during the copy event ends the lock
  early and skips the threshold copy. No rule with one triplicated register
  covers both this and a lock upset that starts a copy.

Two more findings of that review are closed. The frame buffer's window read
word select, one 3-bit flop that drove about 100 to 130 select loads in front
of the spy's answer register, is now one registered copy per answer byte, as
the input buffers' selects are, and each copy selects the eight bits of its
own byte (at most 32 select loads per copy bit) with the same timing. ``tcj_spy_chk``
asserts that every copy equals the word of the read from its acting edge until
the next read (``a_frame_read_word_copy``, ``a_frame_read_word_held``), and
the SPY_FRAME reads of ``make test-spy`` and of the top-level spy, playback
and window cases pass through them. The spy's error answer ``bus.err`` now
leaves from one flop, set at the edge after the request of a refused access,
in place of the AND of the acknowledge and a held error flop.
``a_err_of_access`` asserts in every cycle of every spy test that it equals
that AND, and the PSLVERR cases of ``make test-spy`` and ``spy_registers``
check it at the ports.

Two further findings of that review are closed. ``tcj_csr`` decoded the
access address twice in the setup phase, once for the write selects and once
for the register lookup, and decoded the registered address again in the
access cycle for the soft reset, the counter clear, ARM_CANCEL and the
IRQ_STATUS, LANE_FAIL and LANE_CRC clears. The write selects are now
registered from the lookup's own decode, one per written word, and the access
cycle decodes no address. The setup-cycle decision is unchanged. The checker
decodes the registered address on its own as the reference for every select
and load (``a_write_selects``, ``a_loads_decoded``). The jet eta-sum slice
registered its selects in six copy modules, one per select group. It now
registers the whole select word in one copy per column group, and each select
flop keeps the loads it had. eqy proves the slice and, apart from the six
access-cycle strobes, the csr equivalent to the RTL before them, and a
k-induction proof that every select equals the decode of the registered
address while a write is pending covers those six. ``make test-csr``, ``make
test-jet``, the top-level register, window, arm and lock cases, the random
regression, ``phi_wrap``, ``saturation``, ``edge_jets_back_to_back``,
``pileup_rounding`` and the smallest and JET_WIN 11 corners pass.

The specification did not say whether a SPY_IN window write lands when
``rst_n`` falls at the edge where the spy unit acts on it. It now does (see
Resets in the interface specification): such a write is dropped, and a write
acted on before ``rst_n`` falls is written at the next edge, because the
buffers are not reset. The spy unit test ``window_write_reset`` and the
top-level ``spy_window_reset`` pull ``rst_n`` low at each edge of a SPY_IN and
a SPY_FRAME write. They found that a SPY_FRAME write was written into the
macro at its acting edge itself, so it landed when that edge sampled ``rst_n``
low. The frame buffer now registers the write at its acting edge and writes it
at the next, as the input buffers do. ``spy_window_reset`` also cuts a SPY_IN
write held by a SPY_LANE upset at each edge from its setup edge to the edge
after it completes.

The top-level testbench decided a RAM window access's refusal and read data at
its completing edge, where the specification decides them at the setup edge.
It now follows the specification. Only a lock voted in by an upset of two
copies while a served access waits can tell the two apart, and the new
``tmr_lock_window`` votes one at every edge of a window read and write. The
ports answered as the specification says, but the csr checker's
``a_window_unlocked`` fired, because it compared the lock with the request one
edge after the setup edge. It now compares the lock of the setup edge.

A further finding of that review is closed. The spy checker stated the input
buffers' column and byte counts as constants, and the read selects are now
checked by a checker bound to ``tcj_spy_in`` that takes them from the module
itself.

The changes after it were read whole in a second review outside them: the LUT
banks' window answer register, the frame spy's sample register that a soft
reset no longer clears, the new input buffer checker and a hold margin at the
SRAM macro pins in ``syn/tcj_top.sdc``. Lint and the calibration, jet and spy
unit tests were run. The review worked the window answer through a reset, a
soft reset, back-to-back and refused accesses and a bank swap, and the frame
spy through a soft reset at each edge around a frame's last word. It found one
fault and four weaknesses, and all five are closed:

* The hold margin was a hold uncertainty at the macro clock pins, which the
  final report applies as well as the repair, so it could not clear the spy's
  hold miss. It was removed.
* The csr checker still allowed a window acknowledge one to three cycles after
  the request. It now requires exactly three.
* The answer flops had no reset, so the checker skipped the first cycle after
  a reset. They now reset with the acknowledge.
* No test pulled ``rst_n`` low during a window access. The calibration unit
  test now does so at each edge of a read and of a write.
* No directed test covered a freeze on a frame completed at a soft reset.
  ``spy_soft_reset_frame`` now freezes on such a frame.

``tcj_spy_in`` takes its read column from one bit of the lane number, so it
holds exactly two columns, although its checker takes the column count as a
parameter. That stays open.

Registered RAM requests
-----------------------

Two changes drive every SRAM macro pin from flops of its unit: the gain banks
register the window request, decide the jet refill one edge earlier, read the
calibration row two strips ahead and hold row zero of each bank in flops, and
the spy registers its window, capture and playback requests. Each was reviewed
by a reviewer outside it, from the requirements, the specification and the
design description, with the RTL read to work the cases through. Neither
review found a fault. The bank review worked a window write and a refill on row
zero at one edge, a write to the idle row zero while the held copy is read, a
parity test write, a cancel at the swap edge, a soft reset in the refill,
``rst_n`` at each edge of a window write, events back to back and with gaps,
and N_ETA 16 and 64. The spy review worked a capture pending at the freeze edge,
a window write beside a pending capture, playback starting and stopping around
a pending access, resets at each edge of the playback read ahead, the two-edge
SPY_LANE hold, gaps between played events and playback wrapping from row 255.

.. list-table::
   :header-rows: 1

   * - Finding
     - Severity
     - Fix
     - Covered by
   * - The held first row was given as 468 flops, but its select copies add 67
     - weakness (document)
     - the design description gives 535
     - a Yosys count of the calibration unit bench
   * - A held row whose parity error is ignored survived the top-level suite,
       because ``parity`` writes calibration row 3
     - weakness (test gap)
     - new test ``parity_first_row`` on row zero of both windows
     - ``parity_first_row``
   * - The test plan and README still described four wait states, reads one
       cycle ahead and the macro paths that the changes removed
     - weakness (documents)
     - rewritten with this release's synthesis and layout figures
     - ``make synth``, ``make pnr``
   * - A gap in the event schedule and a reset during the playback read ahead
       were reached by no test
     - weakness (test gap)
     - the spy unit test plays across gaps of 1 to 7 edges and resets at each
       edge of the read ahead
     - ``make test-spy``

A later review of the top-level tests against the RAM window and spy window
protocols added tests of accesses cut by a one-edge reset and of accesses at
every edge of an event on the first, second and last rows. One found a fault
in the spy checker. When ``rst_n`` was low for one edge only, at the acting
edge of a served SPY_IN or SPY_FRAME read, and a spy access followed at edge R,
``a_one_outstanding`` fired, because ``$past`` still saw the abandoned read.
The answers at the ports followed the specification. The checker now counts the
read's wait states in flops that ``rst_n`` clears, and ``spy_window_reset_edges``
passes. The same review fixed the testbench, which reported the first transfer
completed after an abandoned one as abandoned too.
