Tisdale-CJT design
==================

Tisdale-CJT is a streaming pipeline on one 80 MHz clock. Every unit takes a new
lane word set, strip or centre in every cycle, and events follow each other
with no gap. There is no backpressure inside the datapath, so no timing depends
on the data, and the frame of event k leaves at exactly E_k + L.

.. code-block:: text

    lanes --> tcj_rx --> tcj_perm --> tcj_cal --+--> tcj_jet --+--> tcj_sort (jets) ---+
                                                |              |                       |
                                                +--> tcj_egc --+--> tcj_sort (e/g) ----+
                                                |              |    tcj_sort (tau) ----+--> tcj_tx --> frame
                                                +--> tcj_sum <-+---------------------->+
    tcj_ctl   timing, event schedule, event records, frame start
    tcj_csr   APB4 registers, threshold banks, arming, RAM windows
    tcj_spy   input spy (lane words out of tcj_rx, played words back in),
              frame spy (tx_data), records, freeze, playback, APB pages 0x3000 up

Every stream between units carries the event tag, the configuration bank and
first and last markers. A unit clears its per-event state on the first item of
its own input stream and closes it on the last, so events never mix, even
where the jet centres of one event lag the strips of the next.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Latency
   * - tcj_rx
     - three-word deskew window per lane (the pins and two words written
       from them), alignment state machine, 64-bit parallel CRC-16, a word
       and playback select registered one edge ahead, masks after the output
       registers
     - 2
   * - tcj_perm
     - reorderer built from the link map by elementary bit exchanges
     - D_MIN
   * - tcj_cal
     - two-bank calibration rows with parity, per-tower gain select and
       multiply
     - 3
   * - tcj_jet
     - ring sums across phi, eta running sums in two accumulators per phi
       alternating by event, peak test, annulus pile-up subtraction,
       calibration, plateau tracker
     - h + 15
   * - tcj_egc
     - 3 × 3 peaks, shared window box sums, e/γ and tau clusters with growth,
       cuts and isolation, plateau tracker
     - 11
   * - tcj_sum
     - total ET, HT, per-phi column sums and sine and cosine tables, one
       pipelined vectoring CORDIC for MET and MHT
     - MHT 21 after the last jet centre
   * - tcj_sort
     - per-centre bitonic network with one compare-exchange level per stage,
       compare and count stages and a one-cycle merge into the running top-N
       list
     - levels + 3
   * - tcj_tx
     - holding rings by event tag, frame assembly, lane CRCs, registered
       outputs
     - 1
   * - tcj_ctl
     - bunch, orbit and rotation counters, event starts, resync drain, event
       records, frame start, bank swap
     -
   * - tcj_csr
     - APB4 slave, registers, counters, interrupt, bank lock and refill
     -
   * - tcj_spy
     - input and frame spy buffers, event records, freeze condition,
       playback sequencer, spy registers and windows
     - 0 (the playback mux adds no stage)

Every derived figure (D_MIN, the unit latencies, L, the frame length, slot
counts and holding depths) comes from constant functions in ``tcj_pkg`` and is
never typed in. Elaboration stops when the link map is not a bijection, when
the reorderer's delay differs from D_MIN, or when the schedule exceeds
D_MIN + 48.

Input lanes
-----------

Each lane of ``tcj_rx`` writes its pins into two buffer words every cycle, so
its deskew window holds the pins (position 0, a lead of +1) and the two
earlier words (positions 1 and 2). The word that the lane delivers next is
decided one cycle ahead and loaded into the word register (for the spy) and
the tower register (for the reorderer) at the edge where it is read.

The window position of that word is registered one edge earlier still, as a
one-hot select with one kept copy for each group of loads: the 64 word bits,
the 52 tower bits and the 32 CRC bits (the sideband and the word's share of
the CRC update). Words 1 onwards come from the lane's position. Word 0 comes
from the only first-word flag in the window when there is one, and otherwise
from the lane's position, because a lane that locks, and a lane that stays
LOCKED, delivers exactly these words. The flags at positions 1 and 2 are
known a cycle early, but the pins are not. A lane whose position is 0 and
which sees exactly one flag at position 1 or 2 is therefore given a guard
bit, and its pins win over the older flag when they carry a flag too. This
is the only select that waits on a pin. The select is formed for both
outcomes of the lock decision, and the decision chooses between them last,
because it waits on the event start, the marker and the flags of the whole
window.

The playback choice of word 0 is the spy's ``play_ready`` flop. From word 1
on, the choice registered at the word before is used, because playback
switches only at event boundaries.

Whether a word is delivered depends on the event start, the resync, the
marker and the late lane's flags, which are all known only in the decide
cycle. The mask is therefore a flop of its own per register (``keep_word``
and ``keep_tower``), and each output is the AND of the word register and its
mask flop. A word that is not delivered and not played is zero at the
outputs.

The CRC is computed on the selected word in its decide cycle, from the
running CRC of the event's earlier words, and the mismatch of word N_ETA − 1
is registered with that word. A CRC failure is then a flop in the cycle that
decides word 0 of the next event. The running CRC covers undelivered words
as well, but only an event whose every word was delivered is checked.

The update is linear in the CRC and the word, so it splits into the word's
share (the update of a zero CRC by the word) and the update of the CRC by a
zero word. The share is formed from the pins and buffered with the word in
the window. The running CRC is registered already advanced over one zero
word, and word 0 starts from the advanced initial value. Behind the select
flops the check is then a select, a 16-bit XOR and a compare. The share of
the pins themselves is formed in the decide cycle, so the path from
``rx_data`` still holds the 64-bit XOR network ahead of the select.

The lane checker ``tcj_rx_lane_chk`` asserts that every select copy equals
its master, that the select equals the position the lane state machine
reads for every delivered word, and that the word, the towers and the CRC
result equal what a direct select of the window and a CRC of the registered
word would give.

Reorderer
---------

The arrival order and the processing order are both permutations of the tower
index bits, split into serial dimensions (the cycle) and parallel dimensions
(lane and slot). The reorderer follows the bit-dimension permutation method
adopted in "Partially Parallel Encoder Architecture for Polar Codes based on
Bit-dimension Permutations" (sections 2.2 and 2.3). A constant function
decomposes the map into elementary bit exchanges. A parallel-parallel exchange
is wiring. A serial-parallel exchange of weight 2^k is a pair of 2^k-deep
buffers and two multiplexers on one control, replicated over the other
parallel dimensions. A serial-serial exchange of weights 2^j and 2^k is a
buffer of 2^j − 2^k. Every exchange moves its two bits toward their targets
and never past them, so the stage delays add up to D_MIN.

Every exchange select is a flop. The stage at the reorderer input takes its
select from the open event's next word index, which steps by one within an
event, and any later stage from the tap one edge ahead of its input. An idle
cycle, a new event and a reset steer like index zero. Each select is kept in
one copy per two position pairs of a serial-parallel exchange, or per two
positions of a serial-serial one (``tcj_copies``), so no copy drives more
than 52 multiplexer inputs. The strip markers leave from the last tap's
flops, so the towers through the wiring and one select per stage are the
only path from an input of ``tcj_perm`` to an output. The strip of a reset's
first cycle can therefore still be presented, and ``tcj_cal`` ignores it
because it is held in the same reset. A map with D_MIN 0 has no stage, so its
markers are the accepted arrival markers. ``tcj_perm_select_chk`` asserts
that every select copy equals the select that its stage tap stands for.

A buffer is a shift register of full-strip words. It moves to the RAM
wrapper only when it exceeds 4,096 bits and its two-word rows fill at least
half of a 64-row macro, which no shipped build reaches. In the default build
the deepest buffer holds 16 words of 832 bits, which as RAM would use 7 of the
64 rows of 26 macros.

Sorter
------

A centre's candidates enter a bitonic network padded to a power of two, with
the outputs that cannot reach the top N pruned. Every compare-exchange level
is a stage of its own, and the first level sits in the input stage, so the
network takes as many stages as it has levels. A plateau's object leaves its
finder when the plateau closes, which can be several strips after its seed, so
a centre can carry candidates of any eta up to its own, in any slot and with
any phi. The network therefore carries each candidate's eta and sorts on the
merge key (valid, ET, lower eta, lower phi). The eta is cut to ``ETA_BITS``
in the network, and ``tcj_sort_chk`` asserts that no candidate lies above its
centre.

The merge keeps the running-list loop to a select. Two cycles before a
centre's merge, its entries are compared with the running list and with both
centres that are merged before it. The list that the centre will meet is the
top N of the kept entries of those three, so the number of its entries above a
candidate is the sum of the three kept counts, capped at N. The counts are
added as thermometer codes one cycle before the merge, and the merge places
every entry from the registered result. Compare, count and select therefore
each take one stage, and one centre is absorbed every cycle.

Whether a centre is absorbed, restarts the list or closes the event is decided
one cycle before its merge, from its markers and the event state that the
centre ahead of it leaves. The three decisions are registered with the sorted
centre, so the enables and selects of the running list and the list handover
start at flops. The count stage uses the decisions of the two merges before
the centre's own to drop the entries that a restart discards.

.. list-table:: Sorter latency
   :header-rows: 1

   * - Slots
     - Levels
     - Latency
   * - 8
     - 6
     - 9
   * - 16
     - 10
     - 13
   * - 32
     - 15
     - 18
   * - 64
     - 21
     - 24

Each list waits in its ring in ``tcj_tx`` until the framer reads the first
frame word that carries one of its entries. The list must be written no later
than the edge before that read. ``tcj_pkg`` computes the spare cycles of each
list, and ``tcj_tx`` stops elaboration when one of them is negative, so
``make lint`` fails on any build whose lists are late. The jet and e/γ lists
of the N_PHI 128 build have no spare cycle, and its tau list has one.

Spy and playback
----------------

The spy sits beside the datapath and never stalls it. ``tcj_spy`` decodes the
spy pages that ``tcj_csr`` forwards on ``tcj_spy_bus_if``. It registers each
request, acts on it one edge later and loads its answer at that edge. The csr
registers the answer once more, so a spy access has three wait states at the
APB unless it is a served window read or a SPY_LANE upset holds it (below).
The refusal rules, the merged write value and every action and setting load
are decided in the request cycle, from the request and the state after its
edge, and registered. The registered request address then selects the read
answer and gives the row of a window access, and nothing it decodes reaches
the playback and freeze state.

No input of the unit reaches a pin of a ``tcj_ram_sp`` instance (enable,
write enable, address, data or mask) without a flop between, because an input
arrives 5.5 ns into the cycle and the macro's setup leaves no room after the
request selection. Every request at a macro pin is a flop or a select between
requests that are already registered in the unit. A served window read
therefore reads its RAM at the acting edge, from the registered request, a
flop takes the macro output one edge later, and the lane, half and word
selects after that flop end in the answer register one edge after that, so a
served window read has five wait states. The answer leaves the unit from a
flop because a select across both macro columns to the unit's port did not
fit the unit output budget in layout.

The spy settings (lane select, freeze condition, flag mask and playback
settings) sit in ``tcj_tmr`` registers, and the OR of their mismatch outputs
is registered and goes back to the csr. The unit is split into these parts:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - tcj_spy
     - request register, address decode and refusal rules, settings, ARMED,
       FROZEN and FRAME_ONLY, freeze compare, answer
   * - tcj_spy_record
     - slot allocation at each event start, tag-to-slot table for the
       frames, record fields and VALID bits, last completed slot
   * - tcj_spy_in
     - one ``tcj_ram_sp`` of 256 × 64 per lane, port mux between capture,
       playback and the window, staging register shared by capture and
       playback, read register shared by playback and the window
   * - tcj_spy_frame
     - frame sample register, one ``tcj_ram_sp`` of 8E × 256, read
       register, window port
   * - tcj_spy_play
     - playback state machine, row walk, event and pass counts

Each input lane buffer maps to one RM_IHPSG13_1P_256x64_c2_bm_bist macro under
``TCJ_SRAM_IHP`` (16 in the default build). The frame buffer is four columns
of 64-bit macros: 64 × 64 for N_ETA 32 and 64 (64 and 32 rows) and
256 × 64 for N_ETA 16 (128 rows). The slot of an event is a power of two of
rows in both buffers, so a row address is the slot concatenated with the word
index, with no multiply.

Capture takes the registered lane word of ``tcj_rx`` (aligned and masked,
with its spare bits) in the cycle that the reorderer takes the towers, into
the spy's staging register, and writes it one edge later, so the capture adds
no register on the lane path. The
lane CRC results reach the record one edge after the last word, from the
register that also drives the CRC status pulses. The frame
spy samples ``tx_data`` and writes it one edge later, and the freeze compare
reads the flags, bunch and orbit from that sample register. Only rst_n clears
the sample, because a word sent at the soft reset edge can end a complete
frame, whose record becomes valid one edge later. Testing the sent
frame, rather than the event record in ``tcj_ctl``, makes a flag posted late
in the pipeline (parity, saturation) select its own event.

The played word is one more input of the tower select in ``tcj_rx``, in front
of the output register that ``tcj_rx`` loads one edge before it delivers the
word, so playback adds no cycle (RX_LAT is 2 either way). The spy therefore
gives each played word one cycle before its delivery, and whether an event that
starts now is played is held in the flop ``play_ready``, so that ``tcj_rx``
selects word 0 in the cycle of the event start from flops and the start strobe
only. The played word comes from a register after the RAM, not from the macro
output. Words 0, 1 and 2 of each played event are read ahead, at START and the
two edges after it or at the last three edges of the previous played event,
and words 3 onwards from the edge after the event's start, each two edges
before ``tcj_rx`` selects it. So every playback read depends on flops only,
and the event start, which comes late from ``tcj_ctl``, only enables a load of
the register after the RAM. While an event waits, word 0 sits in that
register, word 1 in a staging register per lane and word 2 at the RAM output,
which is safe because nothing else reads or writes the input rows while
playback runs. Word 1 is taken at the start, from the RAM output if the start
comes at the edge after its read and from the staging register otherwise, as
registered flags select, and word 2 at the next edge. The staging register also holds a captured word
until it is written, because capture and playback never run together. The
played event's flag post from ``tcj_rx`` carries FLAG_PLAYBACK and no lane
flags, and reaches the event record in ``tcj_ctl`` through the same flag
post as a live event.

The single RAM port of each buffer is shared without a stall. Capture writes
the input rows only while armed by ARM, playback reads them only while not
armed by ARM, and the windows are refused while armed (and SPY_IN also while
playing). Capture registers the lane word, its row and its request, and writes
them one edge later only if the spy is still armed then. The word taken at a
freeze edge belongs to a slot whose record stays invalid, so it is dropped,
and a capture write never meets a window access or the first playback read,
which need the spy out of the armed state one edge earlier. A window access
acts at the edge after the state its refusal was tested on, so a window read
meets neither a capture write nor a frame store, and a SPY_IN read meets no
playback read. A window write is registered at its acting edge from the served
request (a SPY_IN write with the lane copies), so the macros take its enable,
row, data select and mask from flops, and the macro writes it one edge later.
No other access can reach the row in between. An acting edge that samples
rst_n low clears these flops, so the write is dropped, and a write registered
at an edge that samples rst_n high is written whatever rst_n is at the next
edge, because nothing gates the macro enable with the reset, as the
interface's Resets section specifies.

Each input lane macro has its own
copies of its port selects, decided one edge ahead: the lane select compare
(from the lane select's next value), the window write enable, the write data
select, one mask enable per half word and the playback port flag (playing, or
START acting). Capture and playback never use the port at the same time, so
the playback port flag selects between their rows, and the window write flag
selects the data and mask, each copy driving at most 64 pins. The frame buffer
has one write data select per macro column and one mask enable per 32 bits.
The window read's lane select is one registered copy per macro column and
answer byte, with a registered column select, so that the answer is one short
select per column and one select between the columns. The frame buffer's
window read word select is likewise one registered copy per answer byte, each
selecting the eight bits of its byte from the eight words of the read row
(at most 32 select loads per copy). The freeze compares of
the bunch, orbit and flags are taken as the frame word is sampled, against the
condition of the cycle in which the word is stored, so the freeze decision
reads flops only. The checker asserts that each of these registered copies
equals its master or the request it was decoded from. The window read selects
are checked by ``tcj_spy_in_chk``, which is bound to ``tcj_spy_in`` and takes
that module's column and byte counts. The lane select copies
follow a two-copy upset of SPY_LANE one edge after the vote, so they are
checked against the next value they were loaded from, and against the vote
only while its copies agree.

Such an upset is caught by one more register, ``lane_follow``, which takes the
next lane select at every edge like the macro copies. While the vote differs
from it, the copies lag. The difference is registered, and a SPY_IN access
whose acting cycle sees one, now or one edge earlier, is held: no answer is
given, the write is not registered, and the access is tried again two edges
later, as if it had just been requested, with the request that ``tcj_csr``
holds until the answer. A held read reads the RAM all the same and its answer
waits for the retry, so the compare feeds only the acknowledge, the answer
path, the retry flop and the write registers, never a macro pin. A one-copy
upset leaves the vote alone, so it never holds an access.

After ARM_FRAME the frame spy captures as after ARM while the input rows are
left to playback, and a played event's record gets zero lane bits from the
played flag at its last word. The bound checker ``tcj_spy_chk`` asserts this,
along with the answer timing, the ARMED and FROZEN exclusion, the START and
ARM_FRAME refusals, that playback switches only at event boundaries, and that
after an arm no frame word is stored before the first word of a new frame.

``make test-spy`` runs the unit testbench in ``dv/unit/spy`` on the N_ETA 32,
16 and 64 builds (``SPY_BUILDS=phi32`` or ``phi128`` selects the lane-count
corners). It checks the registers, the refusals, captured rows, frames and
records after software, flag and bunch freezes, soft resets at and after an
event start, and the played words, the first played event and the end edge of
playback for START, STOP and a soft reset against its own model of the
specification. It also captures played and live frames after ARM_FRAME, with a
freeze, a soft reset and rst_n during playback, and requests window reads in
the cycle of a flag freeze, whose capture and frame store use the RAM ports at
the freeze edge. It pulls rst_n low at each edge of a SPY_IN and a SPY_FRAME
window write, for one and for three edges, and reads the row back.

Pipeline rules
--------------

Every adder stage holds at most one 16-bit carry-propagate add and one
compare. Wider sums are split into 16-bit slices over consecutive stages,
skewed so that a chain of adds pays the extra stage once. Multipliers are
pipelined. Control state is reset by rst_n and by the soft reset. Datapath
registers have no reset and are qualified by valid and the stream markers.
RAMs sit behind ``tcj_ram_sp``. When ``TCJ_SRAM_IHP`` is defined, an array
above 4,096 bits whose depth fills at least half of a macro's rows maps to
IHP SG13G2 single-port macros (64 × 64 up to 64 rows, 256 × 64 up to 256).
An instance with ``PARTIAL`` set maps any array above 2,048 bits to the
smallest of these macros that holds its depth, with the upper address bits
tied low, however few rows it fills. The LUT banks set it, so that their
16-row arrays at N_ETA 16 are macros too.
Any other array, and every array in simulation, uses the behavioural model,
which synthesizes to flops. A 64 × 64 macro takes about the area of 1,000
flops, so a half-full macro still costs less than the flops it replaces.
A flop takes every macro output before any logic reads it.

Unit outputs
------------

Each unit is laid out alone against the unit budgets of ``syn/tcj_top.sdc``. A
unit output must be at its port 4.0 ns after the clock edge, which covers the
unit's own clock tree, and an input arrives 5.5 ns after the edge, after 1.5
ns of wire between the units. The tower data that passes the reorderer between
the rx output flops and the calibration's first flops has a budget of its own
(rx ready at 3.5 ns, the reorderer from 4.5 to 8.0 ns, the calibration from
9.0 ns). A unit output therefore comes from a flop wherever the schedule
allows it. The budgets, which the unit layouts time, hold that rule. ``make
elab`` checks that no input reaches an output of a unit or of the top without
a flop, except the towers through ``tcj_perm`` (`unit boundaries
<test_plan.rst#unit-boundaries>`_).

``tcj_ctl`` captures the three timing pins in input flops and acts on them one
edge later. Its timing outputs, ``status.orbit_advance`` (high one edge after
the advancing edge) and ``cfg.swap`` (one edge after it swaps) all leave from
flops. ``tcj_csr`` takes the swap at the edge that ``cfg.swap`` reports it,
from its own compare of the registered advance and the sampled orbit with ARM,
so both units give the new bank to the same events. Because a cancel can meet
a swap that ctl takes at the cancel edge, a cancel first withdraws the arm and
ends the lock one edge later, once the registers know whether the swap was
taken.

``tcj_lut_banks`` checks the parity of every registered row that it can
decode (both banks' RAM rows and, in the calibration unit, the held first
rows) and selects the row, the gains and the result with registered copies of
the source. Its APB answer and acknowledge leave from flops.
``tcj_tx`` drives only flops. Every output of ``tcj_rx`` leaves from a flop,
or for the towers and the spy's lane words from the AND of a flop with a mask
flop, and ``tcj_rx`` loads its word sequence into one kept copy per consumer
(the arrival stream and the spy lane interface), each equal to the master by
assertion. ``tcj_perm`` drives its towers from the last exchange select (a
flop) and its markers from flops.

The spy outputs toward ``tcj_rx`` (``play``, ``play_ready``, ``play_word``)
are flops, and so are its answers to the csr: ``ack``, ``err``, which only a
refused access sets, at the edge after its request cycle, and ``rdata``. ``tmr_mismatch`` is the registered OR of the
compares of the spy settings' copies. ``tcj_csr`` ORs it behind its own sample
register of its compares, so that a spy upset counts at the same edge as a csr
one. The csr's APB answer, ``irq`` and its requests to the spy and the RAM
owners all leave from flops, and rst_n acts in their next state, so no path
runs from a unit input to a unit output without a register.

Some sub-module outputs pass logic after their flops. The CORDIC's magnitude
passes its scaling shift and saturation, its angle a zero gate, and the HT of
``tcj_sum_mht`` its saturation. They feed only the output flops of
``tcj_sum``, so no unit output passes them. A sub-module block laid out alone
is still timed as if they left from flops.

Register block
--------------

``tcj_csr`` registers paddr, pwrite, pwdata and pstrb in the setup phase and
decides every register access at the setup edge. The register lookup runs on
paddr and the block's state, and loads the read data, PSLVERR and PREADY into
the output flops, so a register access still answers in its first access
cycle and no output depends on an input. The bunch, orbit, sync and lane-lock
status goes from ``tcj_status_if`` straight into those flops. The ARM check
forms ARM − O from the orbit counter of the setup phase. The upper 16-bit
slice is formed for both carries and selected by the carry of the lower one,
so the check holds one 16-bit add. ARM − O must be at least 2, which covers
an advance at the completing edge without reading it. The page is decoded
from paddr[15:12]. Page 0 holds the registers, pages 1 and 2 are the RAM
windows, and pages 3 to 15 belong to ``tcj_spy``. An access to a window or a
spy page is checked at the setup edge and sends one request from a flop in
its first access cycle, on ``tcj_ram_if`` or on ``tcj_spy_bus_if``. pready
stays low until the owner acknowledges. The acknowledge, read data and error
are loaded into the output flops and end the access one edge later, so at
most one request is outstanding. The spy bus also brings the spy unit's
interrupt events and the registered mismatch of its triplicated settings.
``irq`` is registered from the next IRQ_STATUS and the next IRQ_ENABLE, so it
changes at the same edge as they do.

The configuration writes do not go through the register lookup. The csr
decodes paddr once, in the setup phase, and both the register lookup and the
write selects read that one decode. At the setup edge the csr registers from
it one write select per written word (CTRL, ORBIT_LENGTH, SLOT, IRQ_ENABLE,
ARM, ARM_CANCEL, IRQ_STATUS, LANE_FAIL and LANE_CRC, and the idle threshold
word per bank in a ``tcj_copy`` of its own) and loads one ``tcj_copy`` of
pwdata and pstrb for each group of loads (the plain settings, the spy and
each threshold bank). In the first access cycle each setting merges the
bytes of its own copy into its voted value, and its load, like the soft
reset, the counter clear, the cancel and the sticky and interrupt clears,
needs only the registered write decision and its select, because its checks
(the ORBIT_LENGTH and SLOT limits, the ARM lock and orbit check, the
threshold lock) were made at the setup edge. The registered address goes on
only to the RAM windows and the spy, and nothing decodes it again. No strobe
or data flop then drives more than about 64 loads, and the write takes
effect at the edge that completes the access. The checker asserts that the
copies equal the request registers, and decodes the registered address on
its own as the reference for every select and every load.

Configuration lives in ``tcj_csr_cfg``. Each setting is a ``tcj_tmr``: three
``tcj_tmr_copy`` instances and a bit-by-bit majority voter. The voted value
drives the block and is loaded back into every copy at every edge, unless a
write, a swap, an unlock or the lock logic loads a new value computed from the
voted one. The bank lock is a three-bit state with one bit per phase (armed,
refilling, cancelling), so ARM_PENDING leaves as a voted bit with no decode
after the vote. Its next value comes from the voted state. The refill request
is a ``tcj_tmr`` of its own, set at the swap and cleared at the unlock, and
while it is set the lock returns to the refill code at every edge, so a double
upset of the lock can neither open it early nor start a copy. The registers
take a swap from ARM_PENDING as the event schedule saw it, which one more
``tcj_tmr`` keeps for a cycle. A double upset of the lock outside the refill
can still raise ARM_PENDING for one cycle, and the event schedule then swaps if
that cycle ends at the armed orbit's advance. The registers take that swap too.
A double upset of the refill request itself or of the refill progress still
wins, as for any triplicated register, and can end the lock while the copy
event runs. The soft reset request is a ``tcj_tmr`` loaded
every cycle.
The counter clear is registered in one ``tcj_copy`` per counter group, so
no flop drives more than 48 clear loads, and the counters clear one edge
after the write. Each copy keeps its hierarchy, because Yosys would merge
flops with one driver and rebuild the wide net.
``tcj_ctl`` keeps the live orbit length and slot the same way. The mismatch
outputs of the csr's copies and the spy unit's are ORed, sampled like a unit
event and counted in CNT_TMR. In the default build the triplicated state is
456 bits held in 1,368 flip-flops, 95 of the bits in the spy settings. The
``tmr_spy_settings`` test of ``make test-top`` finds every copy instance and
checks its width against the specification.

Synthesis would merge the three copies, because their inputs are equal, and
reduce the voter to a wire. ``tcj_tmr_copy`` therefore carries
``keep_hierarchy``, the flow's keep list names it so that layout keeps it
too, and ``make synth`` checks in the netlist that every ``tcj_tmr`` holds
three copies with one flip-flop per bit each and a voter that reads all
three.

Jet and cluster arithmetic
--------------------------

The eta sums and the peak test are each built from identical slices of
``SLICE_COLS`` (4) phi columns, the width of one group of jet slots
(``tcj_jet_eta_slice`` and ``tcj_jet_seed_slice``), so that a layout of the
smallest build handles one slice and repeats it. A slice has no parameter and
no port that names its columns. The eta slice takes the towers at h + 1 below
and above each of its columns as inputs. The peak slice takes the towers of
the neighbouring columns that its windows reach, and from its neighbours'
registers the saturation bits and the maxima of pairs, of four towers, of the
side runs and, for windows wider than seven, of eight towers. The towers come
from the strip register of the calibration, so every input of a slice comes
from a register and no path of one stage runs through two slices.

The peak test compares a centre with its window only, so every column's
result comes from its own slice. A group of four columns can hold several
peaks, and ``tcj_jet_pu`` takes the lowest of them for the group's object
with a priority mask in the stage that compacts the groups.

The eta sums and the peak test do not decode the strip records in the cycle
that uses them. They decode ``ctl_next``, the value that the record shift
register takes at the next edge, and register every accumulator select, clear
and ownership bit in ``tcj_copies``, one kept ``tcj_copy`` per group of
loads. The eta sums hold their selects in one word of six groups, by the
registers that read them (side terms, side accumulators, annulus, window
terms, window accumulators and the output select), and every phi column
registers its own copy of the whole word (``SUM_COPY_COLS`` is one), one
``tcj_copy`` of 28 bits per column in its slice. A select flop then feeds
only the registers of its group in its own column, about 50 flops for a
group, where one copy of all selects for two columns fed about 500. Every
seed slice registers its own copy of the seed selects for its four columns.
Like ``tcj_tmr_copy``, the copy module carries ``keep_hierarchy``, because
Yosys would otherwise merge copies that share their input.

The jet annulus is built from the window ring sums of its two outer strips and
a running sum of the tower pairs at ±(h + 1) in phi. That running sum covers
the W window strips and the upper outer strip, and the lower outer strip adds
its own pair, so no ring sum of W + 2 towers is formed. The peak test takes the
maxima of the runs of h towers on either side of a centre from one array,
because the left run of one centre is the right run of another.

The jet pile-up product A · K uses the radix-4 Booth digits of −K, which a
constant table gives per eta row. The stage that compacts the high slices also
selects and complements each slot's seven digit rows, and keeps each row as a
25-bit multiple of A and its sign. The next stage is a carry-save tree alone,
which reduces those rows and the row of 1024 · S with the rounding constant to
two rows in four levels, and the stage after it holds only the low 16-bit add.
The calibration product E · g starts from a registered row of digits. The gain
row leaves the bank select one stage before the slots need it, is recoded into
radix-4 digits for all 16 gains and registered, so the stage that finds each
slot's bin holds the bin select alone and each slot registers the digits of
its gain. Every slot has its own registered copy of the row's parity error,
which replaces the digits with those of unity gain. The top digit of a gain is
0 or 1, so its row is E · 2^10 or zero, and the rounding term 2^14 is a
seventh row. The tree passes that row to its last level, which is a half adder
at every bit but bit 14, so the product stage holds three carry-save levels
and that half level, and the bin stage holds no add. The stage after that
holds the low add and the middle slice for both values of the low carry, so
the output stage only selects, tests the overflow, zeroes a negative E and
saturates. A carry in enters an add as a forced low bit of both operands, so
that every add of these stages is a single two-input add. The jet latency
stays at h + 15.

The tower calibration registers each tower's ET bin in one-hot form and
three, five and seven times its ET in the first stage, each from an add of its
own. The second stage selects the gain with an AND-OR over the bins and
recodes it into three radix-16 Booth digits, which range from −8 to 7, from
−8 to 8 and from 0 to 4. Each digit selects one of the
registered or shifted multiples of E and complements it when it is negative.
The three rows are added modulo 2^19, which holds every product, so no row
needs sign extension. The +1 of each complemented row and the rounding term 8
take free low bits of the rows above it, the carry out of the low four bits
is formed beside the rows, and one carry-save level leaves two 15-bit rows.
The third stage holds only the 15-bit add. A masked tower takes a gain of
zero, so its product is zero with no select after the adder. Every group of
eight towers selects its gains from its own copy of the decoded row, whose
bank selects come from registered copies, so no net of the second stage
drives more than about 33 loads. The row of a
strip leaves its RAM output register, or for the first strip its held copy, in
the second stage, so the gain is selected there. The rows are already read
two strips ahead, and a select one stage earlier would need a read three
strips ahead, which the first strips of an event do not allow. The three
Booth rows keep the
product stage to one carry-save level behind three selects (4.88 ns in the
`stage table <implementation.rst#stage-rule>`_), at a cost of about 580 flops
and 128 12-bit adders.

The row's parity check ends late in the second stage, so the products are
formed from the stored gains and mask, and a row with bad parity selects the
unity-gain product E · 32 after the add and unmasks the tower's other fields
there. Each tower's output register has its own copy of the enable, and
every eight towers share a copy of the parity select.

The clusterer keeps the last six strips in a tower shift register. When strip
c + 2 enters, entries 0 to 4 hold the window rows of centre c. One edge before
that, each tower of the centre strip is compared once with its right
neighbour, once with each of the three towers above it in eta and once with
the seed threshold, and the results are registered, so the seed stage only
combines registered bits. The next centre reads the second set of results,
delayed one more edge, as its lower row, so no pair of towers is compared
twice. Each pair also has an equality compare beside its ≥ compare, because a
peak must be at least every neighbour, and the lower row's term is registered
as above and not equal. The cluster threshold tests and the e/γ cuts of a
tower are made once, when its strip leaves entry 0, and travel down the
register with it. A row outside the centre's event is masked where it is
read.

The window sums are shared by all slots. One edge before the seed stage, each
phi column of rows −2 to 1 is reduced to two carry-save rows, and the seed
stage adds row 2. In the next stage every column is added to its right
neighbour, and every slot (phi 2j and 2j + 1) selects by the seed's parity
the one column that only the seed's own 5 × 5 window adds, and the one that
only its 5 × 7 window adds. The 5 × 5 windows of both candidates hold the
column pairs at 2j − 1 and 2j + 1, and both 5 × 7 windows hold the pairs at
2j − 2, 2j and 2j + 2. Two more stages complete the 5 × 5 sum B5 and the 5 × 7
sum B7 around the seed, two carry-save rows each, in step with the cluster
sums.

The window sums are built from identical slices of four slots
(``tcj_egc_box_slice``, eight phi columns each), so that a layout handles one
slice and repeats it, and N_PHI must be a multiple of 8. A slice takes from
its neighbours the registered column sums of the three columns on each side
and the pair sums of the two columns below it and the one above it. The wrap
in phi is made only in the wiring between slices, and the split adds no stage.

A slot (``tcj_egc_slot``) holds only its cluster trees, 11 rows for e/γ
(the 3 × 3 and two growth towers) and 15 rows for tau (3 × 5). It registers
its own copy of the seed candidates, then registers the member bits of the
seed's clusters, and in the next stage selects and gates each tower in one
AND-OR on those bits.

The isolation margin E · slope + 256 · (base − I), with I = B − E, is reduced
as E · (slope + 256) + 256 · base − 256 · B, so the annulus is never formed.
Its sign is a compare in the stage that rounds the cluster ET. Every sum is
kept at the width that holds it exactly (``EGC_COL_W``, ``EGC_CLUSTER_W``,
``EGC_BOX5_W`` and ``EGC_BOX7_W`` in ``tcj_pkg``), where carry-save form loses
nothing because every row is positive.

No stage holds more than two carry-save levels behind a gate or a select,
three behind the isolation slope, or four straight from registers. A seed
register that drove the member gating of every slot and the box's column
select across the module boundary put the first cluster-tree stage at up to
4.3 ns in ``make synth``, and shared window stages of three levels each took
up to 3.7 ns. The seed candidates are therefore registered in each slot and
in the box, where they are used, and the member bits are registered before the
trees. The row masks are registered one edge ahead, because each drives a
whole strip of towers. For the same reason the cluster thresholds and cuts
are registered with the strip, the seed threshold one edge ahead of the
compares, and every slot holds its own copy of the isolation thresholds. The
stages are counted from the edge at which the centre's window is complete,
and the latency is 11, which the e/γ and tau lists can spare before the frame
reads them.

.. list-table:: Clusterer stages
   :header-rows: 1

   * - Stage
     - Seeds and slots
     - Window sums
   * - −1
     - tower compares and seed threshold test of the centre strip
     - rows −2 to 1 of each column, two levels
   * - 0
     - peak test, row masks on the threshold tests
     - row 2 added, one level
   * - 1
     - cluster members gated by the seed candidates registered in the slot
     - column pairs (two levels), side column select
   * - 2
     - window select and member gating, two levels of each cluster tree
     - B5 and B7, two levels each (6 and 8 rows)
   * - 3
     - rest of the cluster trees (three levels e/γ, four tau)
     - B5 (one level) and B7 (two levels) to two rows
   * - 4
     - margin, three of its seven levels, and the low 16-bit add of E
     -
   * - 5
     - margin, last four levels, and the high slice of E
     -
   * - 6
     - rounding, margin sign, saturation
     -
   * - 7
     - candidate slots registered at the unit's output
     -

Plateau tracker
---------------

A seed can only be named once its whole plateau is known, and a plateau can
grow until the last strip of its event. The jet finder and the clusterer
therefore find peaks, compute the object of the lowest peak of every slot
group as before, and pass the peaks to one ``tcj_plateau`` each, which
follows the open plateaus across the strips and sends each plateau's seed in
the strip where it closes. A plateau closes h strips after its last peak, or
at the event's last strip, so the last objects of an event leave in the same
cycle as before and no unit latency changes.

The tracker keeps a count per phi column of the strips that can still link
to a peak in it. The columns are grouped into S = ⌈N_PHI / (h + 1)⌉ sectors
of h or h + 1 columns (``sector_start``). Every live column of a sector is
within h of the others, so it belongs to one plateau, and only neighbouring
sectors can hold linked columns. Each open plateau has a home, one of its own
live sectors, and every sector records the home of its plateau. The home
holds the plateau's seed index and, one strip behind, its object.

For each strip the tracker joins two sectors when they are neighbours with
columns within h of each other or when they belong to one class of the
previous strip, and takes the transitive closure of that S × S relation.
Plateaus that meet keep the seed of the lowest index, found by comparing the
seeds of their homes pairwise. A class without a live sector is a new
plateau, whose seed is the first peak of its lowest sector. A plateau moves
its home to its lowest live sector, and a plateau with no live sector left
closes and is sent from its winner's home.

The closure takes ⌈log2 S⌉ Boolean squarings, too many for one cycle at
S = 32, so the tracker splits it from everything else and gives it two
cycles. The classes are kept as a closed relation R over the active sectors of
a strip. The union of strip k starts from R of strip k − 2, restricted to the
sectors that go on into strip k − 1, and adds two relations that depend on
the peaks alone: the runs of strip k − 1 (stretches of the ring with every
neighbour link set) and the runs of strip k between sectors that go on from
strip k − 1. A path that climbs into strip k can only come back down through
such a sector, so the closure of these three relations gives the classes of
strip k − 1 with every link of strip k counted. Two more products extend them
to the new sectors of strip k, each of which joins the class of every old
sector in its run. The first squarings lie in one cycle and the rest, with the
extension, in the next. While strip k is in its first cycle, strip k − 1 is
in its second and writes its R at the end of it, so the register that strip k
reads still holds R of strip k − 2. Each product is a module of its own
(``tcj_plateau_product``). A cycle between strips of an event records its
live sectors as old and active with no link, which passes every class through
unchanged.

The seeds, homes and object commands of a strip follow in the next cycle from
the registered R, in a loop of their own that holds two compares and two
S-wide AND-OR levels. The tracker thus takes six stages from the peaks to the
lanes (strip record, runs, the two halves of the closure, seeds and commands,
objects), and a longer DELAY is a delay line on the peaks in front.

A new seed is always the lowest peak of its slot group, because a lower peak
in the same group would be within h of it and would have made the plateau
start in a lower sector. The finder computes that peak's object in any case
and hands it over, unregistered, DELAY − 1 edges after the peaks, in the cycle
in which the commands of the strip (take a new object, move an object to the
new home, send a kept object, send a new object at the last strip) are valid.
The tracker registers every lane: a kept object from the store at its
winner's home, a new object at the last strip from its group. The unit
outputs to the sorter therefore start at the tracker's flops. Lane u carries
the plateau whose home is u, so no two plateaus of a strip share a lane. S is
at most N_PHI / 4 for jets and N_PHI / 2 for the clusterer, the slot counts of
their sorters.

The tracker follows each event from its first strip to its last. A first
strip drops whatever an earlier event left open, and after a clear in
mid-event the strips up to the next first strip are ignored, so no plateau
is sent without its first strips.

At most ⌊N_PHI / (h + 1)⌋ plateaus are open at once, because peaks of
different plateaus within h strips lie more than h apart in phi.
``tcj_plateau_chk`` asserts that bound, a symmetric relation that holds
every active sector, one winner and one new home per plateau, and the link
that keeps a sector whose first peak is not the lowest of its group from
heading a plateau.

Calibration and gain rows
-------------------------

Each bank of calibration rows and of jet gain rows is one ``tcj_ram_sp`` with
``OUT_REG`` set, so a flop takes the array output in the cycle after every
read and no logic sees a macro output directly. Row data therefore comes two
cycles after the read, in the macro mapping and in the behavioural model
alike. Every request that reaches a RAM pin leaves a flop of its unit, and
only the choice between the registered requests (datapath read, refill write,
window access and read ahead) lies in front of the RAM. A unit input arrives
late in the cycle, and the macro's setup leaves it no time to pass that choice
as well. Both units issue the datapath read early enough that their latencies
do not change.

The jet finder reads the gain row of a centre from its strip record three
cycles before its bin select. The row arrives two cycles after the read, and
the jet finder registers it once more after the bank select, together with the
parity error, which it posts from that register. It decides the refill of a
row from the strip record one edge before the row is decoded and registers
the write. A write at a soft reset edge is therefore not held back, which is
harmless because it copies a live row that the restarted copy writes again.
Its refill done comes from a flop in the cycle after the last refill write.

The calibration unit registers, as each strip enters, the read of the strip
after next. Within an event that is two etas on in the same bank. When the
entering strip is the last of its event or the one before it, when none
enters, and at a clear, the strip after next can only open an event or be the
second strip of an event whose bank is not known yet, so row one is read
ahead in both banks. The first row of an event would have to be read before
any registered request can know that the event starts. ``tcj_lut_banks``
therefore holds row zero of each bank in flops (``HELD_FIRST_ROW``) and
decodes the first strip of every event from them. Every write to row zero,
from the window or from the refill, goes into the held copy at the same edge
as into the RAM, so the copy always equals the row. The held rows cost
2 × (33 · N_PHI/32 + 168) flops, and the first-row select takes one more kept
copy beside each bank select copy, 67 in the default build, so the feature
adds 535 flops there, with one more source select in front of every row
word.

A read ahead yields to a datapath read, a refill write and a window access.
The bank that the next event will use is never busy at that cycle. A window
access reaches the idle bank only while it is unlocked, and then every event
in flight or about to start uses the live bank. A refill writes the bank that
the following events no longer use. The bank checker asserts that every row
the datapath decodes was read two cycles before in its bank, or is the held
first row, and the calibration checker asserts the strip order that the read
two strips ahead relies on.

The source of a decoded row is known one edge before the row is decoded. The
caller gives the bank of the row decoded in the next cycle and, in the
calibration unit, whether it is the first row of its event. ``tcj_lut_banks``
registers both into one kept copy (``tcj_copies``) per mask word, one per gain
word of every gain copy and one for the parity and refill selects, so no copy
drives more than 33 selects. The gains leave in ``GAIN_COPIES`` copies, each
word behind its own source select. The calibration unit takes one copy per
eight towers, so each gain bit reaches eight towers and each RAM output bit
N_PHI / 8 selects (eight in the default build), and the jet finder takes one.
The ``data_bank`` input is kept for the checker, which asserts that every
copy equals it whenever a row is decoded. The row outputs are selects of
flops, so the unit has no path from an input to an output.

The refill copies the decoded row into the other bank in the cycle the row is
decoded. A window request is registered in ``tcj_lut_banks`` at the edge
after the csr presents it, together with the bank idle in that cycle and the
write data with its parity, and the RAM is accessed one edge later. The
request register has no reset. A write that the csr presented before an edge
with rst_n low must still reach the RAM, and ``ram.req`` is low from that edge
on. An APB read selects its bank and word from the registered row three
cycles after its request and loads the word into an answer register, which
drives ``ram.rdata`` beside a registered acknowledge. The csr registers the
answer once more, so a served window access has five wait states. The answer
register is there because the path from the RAM output through both selects
to the unit port missed setup in layout.

Energy sums
-----------

The sums unit keeps the arithmetic of the specification exactly and splits it
into stages of a few carry-save levels or one 16-bit carry-select add. The
carry-propagate adds use 16-bit slices that add with a carry in of zero and of
one in the first stage, and the second stage resolves the slice carries and
picks the magnitude and the sign for the CORDIC. Registers that only hand a
value to the next stage load on every edge, with the valid bit beside them.
The enables of accumulators and holding registers, the first-item selects of
the accumulators and the MHT pick of the CORDIC request come from
``tcj_copies``, which keeps one copy of its register for each group of at
most ``SUM_FANOUT`` (64) loads.

The total ET of a strip is reduced by a carry-save tree of ``SUM_TREE_LAT``
stages and accumulated in carry-save form. For MET the towers are folded by
quadrant symmetry into one x and one y value per first-quadrant phi column,
and each column is accumulated over the event as a 16-bit low slice and a
high slice one cycle later. When the event's last strip has passed, the
column sums are held, and one shared multiplier forms X and Y from them in
``SUM_MET_STEPS`` (eight) cycles. Each cycle adds the columns that
``SUM_STEP_BITS`` (two) bits of their table entries select, top bits first,
to the running sum shifted up by two bits. The rows of one cycle are reduced
over two stages of at most ``SUM_CSA_MAX`` (five) carry-save levels, the
second of which also holds the running pair. The multiplier is busy for eight
of the N_ETA cycles between two events.

MHT multiplies each jet slot's ET by the table entry of its phi in radix-4
digits. A jet can come on any slot with any phi, so every slot looks up each
digit's selects (ET, twice ET, negated) in one constant table indexed by the
jet's phi, and the selection stage registers them. Each slot's ET is compared
with the HT thresholds of both banks, and the centre's bank bit selects one
result per slot. Each slot gives eight rows of ET times a digit from −2 to 2,
inverted for a negative digit, and one row of the ones that complete those
negations. The rows of all slots are reduced together to three rows over
``SUM_TREE_LAT`` stages of at most five carry-save levels. The first stage
also forms the rows, so it takes the fewest levels (three, then four and four
in the default build). The accumulator loop over the centres adds the three
tree rows to the running pair in three carry-save levels behind a select.

The path from the last jet centre to the MHT output group is as follows.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - Logic
   * - Selection
     - 1
     - HT threshold compare, digit selects from the jet's phi
   * - Product tree
     - 3
     - digit rows and carry-save levels over the ``N_JET_SLOTS`` × 9 rows
   * - Accumulator
     - 1
     - tree rows and the running carry-save pair
   * - Carry-select add
     - 2
     - slice adds, then carry resolution and magnitude
   * - CORDIC
     - 13
     - request select and one-hot leading one, normalising window, ten
       iterations, last iteration with rounding
   * - Output
     - 1
     - scaling shift and saturation into the output group

Each CORDIC iteration is one 16-bit add per coordinate. The direction of the
next iteration is registered three times, once for each of the x, y and z
adders, so that no sign bit drives all three. Before the last iteration y lies
between −39 and 38 for every normalised input, so y >> 10 is 0 or −1 and the
last iteration adds one to x exactly when y is negative. The rounding stage
therefore adds x, the rounding bit and the sign of y as a carry in one add.
``dv/unit/sum/cordic_bound.py`` runs the first ten iterations over all 2^26
normalised inputs as part of ``make test-sum``, and the bound checker
``tcj_cordic_chk`` asserts the bound on every request.

MET enters the shared CORDIC ``SUM_MET_FEED`` (17) cycles after its last strip
is sampled, at least eight cycles ahead of the MHT request of the same event.
Elaboration stops when the two requests could meet, when a held sum would be
overwritten before its result leaves, or when the MET multiplier would not
finish within an event period.

The CORDIC takes both requests and the MHT pick as ports and selects between
them in front of its leading-one stage, MHT first should both be valid. Between
the request flops of ``tcj_sum_met`` and ``tcj_sum_mht`` and the CORDIC, the
unit's own logic is wiring and the delay register that pads the MET request,
so no path crosses the unit's wiring twice in one cycle.

Assertions
----------

Each unit has a checker module bound to it, with concurrent assertions on its
stream markers, handshakes and invariants. The framer checks that no held
result is overwritten before its frame reads it and that every result of an
event is present when the frame closes.
