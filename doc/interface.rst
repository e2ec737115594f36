Tisdale-CJT interface specification
===================================

Tisdale-CJT processes one bunch crossing of the calorimeter per event. An
event of N_ETA × N_PHI trigger towers arrives over N_ETA cycles on N_PHI/4
input lanes. The block aligns and checks the lanes, reorders the towers into
eta strips, calibrates them, finds jets, e/γ and tau candidates and energy
sums, sorts the candidates and sends one frame per event on four 64-bit output
lanes. A frame starts exactly L cycles after the nominal arrival of its event's
first word. A new event can start every N_ETA cycles with no dead time.

This document specifies what you see at the ports and registers. It is the
reference for the transaction-level model and the tests.

Conventions
-----------

There is one clock, ``clk``. Every time in this document is a rising clock
edge, counted as an integer. An input is *at edge t* when it is sampled at edge
t. An output is *at edge t* when its value is present before edge t, so a
receiver samples it at edge t.

Bit ranges are written ``[msb:lsb]``. Unsigned values are plain binary.
``round(x)`` rounds half away from zero. ``a >> b`` on a signed value is an
arithmetic shift, rounding towards minus infinity.

Build parameters
----------------

Every parameter but N_EG and N_TAU is a define with the prefix ``TCJ_``
(for example ``+define+TCJ_N_ETA=16``), and the file lists in ``rtl/`` set
them for the shipped builds. The default link map applies unless
``TCJ_LINK_MAP`` is defined.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Tested range
     - Meaning
   * - N_ETA
     - 32
     - 16, 32, 64
     - eta strips, and cycles per event
   * - N_PHI
     - 64
     - 32, 64, 128
     - towers per strip (N_PHI/4 input lanes)
   * - JET_WIN
     - 9
     - 7, 9, 11
     - jet window W (W × W towers), h = (W − 1)/2
   * - N_JET
     - 12
     - 6 to 16
     - jets in the frame
   * - N_EG, N_TAU
     - 12, 8
     - fixed
     - e/γ and tau candidates in the frame
   * - LINK_MAP
     - see `Link map`_
     - any bijection of the index bits
     - arrival position of each tower

N_ETA and N_PHI are powers of two. ETA_BITS = log2(N_ETA), PHI_BITS =
log2(N_PHI). A tower's index is i = eta · N_PHI + phi.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - core clock, 80 MHz
   * - rst_n
     - in
     - 1
     - synchronous reset, active low
   * - rx_data
     - in
     - 64 · N_PHI/4
     - lane l is ``rx_data[64l+63:64l]``
   * - rx_valid
     - in
     - N_PHI/4
     - word valid, one bit per lane
   * - rx_first
     - in
     - N_PHI/4
     - first word of an event, one bit per lane
   * - rx_crc
     - in
     - 16 · N_PHI/4
     - CRC sideband, lane l is ``rx_crc[16l+15:16l]``
   * - bx_strobe
     - in
     - 1
     - crossing strobe, asserted every second cycle
   * - orbit_marker
     - in
     - 1
     - orbit marker, captured with the strobe
   * - resync
     - in
     - 1
     - resynchronisation request, one cycle
   * - paddr, psel, penable, pwrite, pwdata, pstrb, pprot
     - in
     - 16, 1, 1, 1, 32, 4, 3
     - APB4 request
   * - prdata, pready, pslverr
     - out
     - 32, 1, 1
     - APB4 response
   * - tx_data
     - out
     - 256
     - output lane k is ``tx_data[64k+63:64k]``
   * - tx_valid, tx_first, tx_last
     - out
     - 1
     - frame word valid, first and last word
   * - irq
     - out
     - 1
     - interrupt, active high, level

Resets
------

``rst_n`` is synchronous. At every edge that samples it low, all control
state, the configuration registers and both threshold banks take their reset
values, in all three copies of every triplicated register. The RAM contents
(calibration and jet gain rows) are not reset. While rst_n is low, the lanes
and timing inputs are ignored.

The APB outputs, the frame outputs (``tx_valid``, ``tx_first``, ``tx_last``
and ``tx_data``), ``irq`` and the requests to the RAM owners and the spy unit
come from flops, which rst_n clears at the edge. They are therefore low from
the first edge that samples rst_n low until edge R.
In the cycle before that first edge they still show what the block decided at
the edge before it, and the outcome is as follows:

* A transfer whose ``pready`` is high there completes at the first edge with
  rst_n low, with its read data and PSLVERR, and the reset wins over a
  register write.
* A served RAM window write whose setup edge samples rst_n high is written
  into the idle bank, because the RAM owner takes its request at the next
  edge and the RAM contents are not reset. This holds whichever later edge
  samples rst_n low first, and the transfer is abandoned without an answer
  unless its ``pready`` is already high.
* A spy page request presented there has no effect, because the spy unit
  registers it at an edge that resets it.
* A SPY_IN or SPY_FRAME window write acts at edge t = a − 2, where a is the
  edge that would complete it (see `Spy registers`_, which also gives the
  later edge t of a held SPY_IN write). If any edge from its setup edge to
  edge t samples rst_n low, the write is dropped: the row keeps its old
  contents. Otherwise the spy unit has acted on it, and the row is written at
  edge t + 1 even if rst_n is low there, because the buffer contents are not
  reset. If the first edge with rst_n low is edge t + 1 or earlier, the
  transfer is abandoned without an answer. If it is edge a, the transfer
  completes there, as above.
* Every other transfer that is waiting when rst_n goes low is abandoned
  without an answer.

The first edge that samples rst_n high is edge R. From edge R on:

* the APB slave accepts a setup phase at edge R, so an access can complete at
  edge R + 1,
* the timing pins are captured from edge R, so edge R + 1 is the first edge
  that can be a strobe, marker or resync edge, the bunch and orbit counters
  are zero and unsynchronised and the rotation counter is zero,
* every lane is UNLOCKED and locks at the first accepted orbit marker.

The soft reset is requested by writing 1 to CTRL.SOFT_RESET. If that write
completes at edge a, the soft reset acts at edge a + 1. It clears the datapath
control: every lane becomes UNLOCKED, every pipeline and running state is
emptied, and every event with E_k ≤ a + 1 is dropped, so it sends no frame
word after edge a + 1. It keeps the configuration, both threshold banks, the
RAM contents, the bank pointer, a pending arm, the bank lock, the counters, the
sticky status, and the bunch, orbit and rotation counters. The copies of the
triplicated registers keep their values, and voting goes on through it. APB
stays open during a soft reset, so a setup phase at edge a + 1 is accepted.
The soft reset also cancels the lock attempts armed by marker edges at edge a
or earlier, so the lanes lock at the first marker edge at edge a + 1 or
later, on the first event that starts after edge a + 1. The first event
after a soft reset is the first slot match after edge a + 1.

Timing inputs and the event schedule
------------------------------------

Pin capture
~~~~~~~~~~~

``bx_strobe``, ``orbit_marker`` and ``resync`` are captured by input flops at
every edge that samples rst_n high, and the input flops are cleared at every
edge that samples rst_n low. No other logic reads the pins. The timing logic
acts on the captured values one edge later, and every timing rule in this
document is stated at the edge at which the block acts. A pin sampled high at
edge t therefore makes edge t + 1 a *strobe edge* (bx_strobe), a *marker
edge* (orbit_marker together with bx_strobe) or a *resync edge* (resync). A
pin that is high at an edge that samples rst_n low has no effect.

The reference edge E_k of an event is a strobe edge. Word 0 of every lane is
expected at E_k + lead = t + 1 + lead, where t is the edge at which the strobe
pin was sampled high. Every other rule keeps its edges relative to E_k and to
the strobe, marker and resync edges defined here. The frame of event k starts
at E_k + L.

Bunch and orbit counters
~~~~~~~~~~~~~~~~~~~~~~~~

``bx_strobe`` is asserted at every second edge, so every second edge is a
strobe edge, and only strobe edges count. ``orbit_marker`` is captured with
the strobe, and a marker captured without the strobe is ignored. The live
orbit length ORBIT_LENGTH is taken from the ORBIT_LENGTH register at rst_n and
at every resync edge.

Each strobe edge gets a bunch number b and updates the 32-bit orbit counter O.
The first strobe edge after rst_n gets bunch 0 and leaves O at 0. At every
later strobe edge, let p be the bunch number of the previous strobe edge.

* Marker edge: b = 0. If p ≥ ORBIT_LENGTH − 1 the marker is good.
  Otherwise it is misplaced, and O advances only if p ≥ ORBIT_LENGTH/2
  (integer division), because a marker in the first half of the count follows
  a wrap that the flywheel has already counted.
* No marker: b = p + 1, or 0 with O advancing by one when p ≥ ORBIT_LENGTH − 1
  (flywheel wrap). The count is above ORBIT_LENGTH − 1 only after a resync
  has shortened the orbit. A flywheel wrap after the counters are synchronised is a
  missing marker.

The counters are *synchronised* from the first marker after rst_n, which is
never a marker error. A
misplaced or missing marker while synchronised is a marker error. It counts in
CNT_MARKER, sets IRQ_STATUS.MARKER and sets the FLAG_BUNCH event flag on every
event that starts from that strobe edge up to the next good marker edge,
exclusive.
O starts at 0 after rst_n and wraps modulo 2^32.

Rotation and event starts
~~~~~~~~~~~~~~~~~~~~~~~~~

Each strobe edge has a rotation value r, the number of strobe edges since the
last resync edge or rst_n, modulo N_ETA/2. The first strobe edge after a
resync edge or rst_n has r = 0. The live slot SLOT is taken from the SLOT
register at rst_n and at every resync edge. An event starts at a strobe edge where r = SLOT. That
edge is the event's reference edge E_k, at which every lane nominally presents
its word 0. Without resyncs, events start every N_ETA edges.

The event takes the bunch number and orbit counter of its strobe edge, after
that edge's update. A marker edge that is also an event start therefore gives
an event with bunch 0 in the new orbit. Event tags count
events modulo 8.

Resync
~~~~~~

A resync edge clears the rotation counter (the next strobe edge has r = 0),
loads SLOT and ORBIT_LENGTH from their registers and makes every lane UNLOCKED
for events that start after that edge. A strobe edge that is also a resync
edge still counts its bunch with the old ORBIT_LENGTH. An event already started
finishes normally. The bunch and orbit counters are not changed.

After a resync edge, a slot match at edge t starts an event only if t ≥ E_last +
N_ETA + D_MIN, where E_last is the reference edge of the last event started. A
slot match before then starts no event, sends no frame and counts in
CNT_SLOT_DROP (IRQ_STATUS.SLOT_DROP). The first event that starts after a
resync edge carries FLAG_RESYNC, even when a soft reset then drops it. A
resync edge that is also a slot match suppresses that match, because the
rotation value is cleared first.

Input lanes
-----------

Lane protocol
~~~~~~~~~~~~~

Each lane carries N_ETA 64-bit words per event with ``rx_valid`` high, in
consecutive cycles. ``rx_first`` is high with word 0 only. Word j of event k
is at edge E_k + j + lead, where the lane's lead is −1, 0 or +1 (one cycle
early to one cycle late). Events follow each other with no gap, so the valid
signal of a busy lane stays high.

A word carries four towers: tower s is ``word[16s+15:16s]``.

.. list-table:: Tower word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [8:0]
     - ET
     - 0.5 GeV LSB, 511 means saturated
   * - [11:9]
     - H/E
     - hadronic over electromagnetic code
   * - [12]
     - EM
     - electromagnetic shower-shape bit
   * - [15:13]
     - spare
     - ignored

Link map
~~~~~~~~

The position of a tower on the lanes is a bit vector {cycle, lane, slot}: the
slot (tower number in the word) in bits [1:0], the lane in the next
log2(N_PHI/4) bits and the word index (cycle within the event) in the top
ETA_BITS bits. LINK_MAP gives, for each position bit, the index bit it
carries. Index bits [PHI_BITS−1:0] are phi and [PHI_BITS+ETA_BITS−1:PHI_BITS]
are eta.

The default map puts {eta[top], phi[top:3]} on the lane, phi[1:0] on the slot
and {phi[2], eta[top−1:0]} on the word index, eta[0] fastest. Each lane
carries one eta half of an eight-tower phi sector.

CRC
~~~

Each lane's CRC is CRC-16 with polynomial 0x1021, initial value 0xFFFF, no
reflection and no final XOR, computed over the lane's N_ETA words of the event
in order, each word from bit 63 down to bit 0. ``rx_crc`` is sampled with the
lane's word N_ETA − 1.

Lane states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Entered
     - Towers delivered
   * - UNLOCKED
     - rst_n, soft reset, and for events after a resync
     - zero, event flagged FLAG_LANE
   * - LOCKED
     - at a marker edge m, a lane that is not LOCKED locks on the
       first event with E_k ≥ m if exactly one of its words at E_k − 1, E_k
       and E_k + 1 carries rx_valid and rx_first. That offset becomes the
       lane's lead. A resync edge between the marker edge and that event does not
       cancel the attempt.
     - the lane's words
   * - FAILED
     - a protocol error in an event (from that word), or a CRC mismatch (from
       the next event)
     - zero, event flagged FLAG_LANE

Every marker edge arms the lock attempt, whether the marker is good or
misplaced. A LOCKED lane expects, for every event, rx_valid high at all N_ETA
words E_k + lead .. E_k + lead + N_ETA − 1 and rx_first high at word 0 only.
The first word that breaks this (valid low, rx_first missing at word 0 or
present at another word) fails the lane. Its towers are zero from that word to
the end of the event and in later events. A CRC mismatch at the end of an
event keeps that event's towers, sets FLAG_CRC on it and fails the lane from
the next event. A lane that fails inside an event is not CRC-checked in that
event. An UNLOCKED or FAILED lane tries to lock at every marker edge. A lane
that fails at word j of event k (word N_ETA − 1 for a CRC mismatch) tries at
marker edge m when edges E_k + j and E_k + j + lead both come before m, and
otherwise at the next marker edge. On the first event after a resync edge,
every lane tries to lock if a marker edge came after the previous event start.
Masking never moves timing. A lane entering FAILED sets its LANE_FAIL bit,
counts in CNT_LANE_FAIL and its LANE_CNT, and sets IRQ_STATUS.LANE. A CRC
mismatch sets LANE_CRC, counts in CNT_CRC and its LANE_CNT and sets
IRQ_STATUS.CRC.

Whatever the lead, the lane state changes at edge E_k + j + 2 for a failure at
word j and at edge E_k + 2 for a lock on event k. LANE_LOCKED shows the state
from that edge, and it also clears at edge E_k + 2 of the first event after a
resync edge and at the soft reset edge. The counts, sticky bits and IRQ bits of
a failure or CRC mismatch change at edge E_k + j + 4, also in an event that
runs at a resync edge. A soft reset at edge E_k + j + 2 or earlier drops the
failure with its counts.

FLAG_LANE is set on an event when any lane delivers a zeroed word in it.

Processing
----------

The reference model needs only the rules below. Unit latencies are fixed by
the build and add up to L (`Frame timing`_).

Reorder
~~~~~~~

The reorderer turns the arrival order into the processing order, one full phi
ring (strip) per cycle with eta ascending. Let w_a(b) be the time weight of
index bit b in arrival order (2^k when it is cycle bit k, zero on a lane or
slot bit) and w_p(b) its weight in processing order (2^k for eta bit k, zero
for phi bits). The reorder delay is

   D_MIN = Σ_b max(0, w_a(b) − w_p(b)).

It is the largest lead of any tower's arrival over its processing slot, so no
causal reorderer can be faster. The default map gives D_MIN = N_ETA/2. The
reorderer is built from elementary bit exchanges, following the method of the
paper "Partially Parallel Encoder Architecture for Polar Codes based on
Bit-dimension Permutations" (sections 2.2 and 2.3).

Calibration
~~~~~~~~~~~

Each tower is calibrated with the row of its eta in the event's bank. A row
holds a dead-tower mask bit for each phi and 16 gains. A gain g is unsigned
with 9 fraction bits (g/512, below 2). The ET bin of a raw ET e is

* 15 when e = 511,
* 0 when e < 4,
* otherwise 2p − 3 + e[p−1], where p is the position of the leading one.

The calibrated tower has

* ET c = (e · g[bin(e)] + 8) >> 4, in 1/64 GeV, 15 bits,
* a saturation bit set when e = 511,
* the H/E code and EM bit of the input.

A masked tower is zero in every field. A row whose stored parity does not
match gives unity gain (512) and no mask to every tower of that strip, sets
FLAG_CAL_PARITY on the event, counts in CNT_CAL_PARITY once per strip and sets
IRQ_STATUS.CAL_PARITY. Every strip reads its row, so a bad row flags every
event that uses its bank.

Windows and the tie rule
~~~~~~~~~~~~~~~~~~~~~~~~

Towers outside the event's eta range are absent and count as zero. Phi wraps
around. For a centre c = (ce, cp) and a tower n = (e, p), the phi offset is
d = ((p − cp + N_PHI/2) mod N_PHI) − N_PHI/2.

A seed finder with half-width h first finds peaks. A tower of calibrated ET v
is a peak when v ≥ 1, v is at least the seed threshold, and no other tower of
its (2h + 1) × (2h + 1) window is above v. Equal towers do not stop a peak.

Two peaks are linked when \|e − e'\| ≤ h and \|d\| ≤ h, so each lies in the
window of the other. Linked peaks are always equal, because the lower of two
unequal towers in one window is no peak. A plateau is a set of peaks connected
by links, and a peak that is linked to none is a plateau of one. Every
plateau yields exactly one seed, its peak of the lowest tower index: the
lowest eta and, among the peaks of that eta, the lowest phi from 0 to
N_PHI − 1. A plateau can reach any size and shape, wrap around phi and span
the whole event. Everything that a seed produces is computed around the seed
tower alone.

With W = 9, for example:

* equal peaks at (3, 20), at phi 20 and phi 28 in rows 4 to 8, and at phi 20
  to 28 in row 8 form one plateau, which seeds at (3, 20),
* a full ring of equal peaks at eta 7 and a run of the same value at eta 6,
  phi 10 to 12 form one plateau, which seeds at (6, 10),
* a full ring of equal peaks alone seeds at phi 0,
* equal peaks at (5, 63) and (5, 0) with N_PHI = 64 seed at (5, 0).

For the clusterer (h = 1), equal peaks at (16, 40), (16, 42) and (17, 40) to
(17, 42) form one plateau, which seeds at (16, 40). Note that a plateau links
peaks, not equal towers. Equal towers at (5, 10), (6, 11) and (7, 12) and a
higher tower at (5, 12), all above the seed threshold, give three seeds, at
(5, 10), (5, 12) and (7, 12). The higher tower has (6, 11) in its window, so
(6, 11) is no peak and links nothing, and (5, 10) and (7, 12) are two rows
apart.

Jet finder
~~~~~~~~~~

W = JET_WIN and h = (W − 1)/2. A jet seed is a seed with half-width h and
threshold JET_SEED_THR (calibrated LSB). For a seed at c:

* S is the sum of calibrated ET over the W × W window.
* A is the sum over the annulus of width one around it, the (W + 2) × (W + 2)
  window less the W × W window.
* n_J(ce) and n_A(ce) are the numbers of towers of the window and the annulus
  inside the eta range, and K(ce) = round(1024 · n_J / n_A), computed by
  integer arithmetic as (2048 · n_J + n_A) div (2 · n_A).
* P = (A · K) >> 8 and E = max(0, 4 · S − P), in 1/256 GeV.
* x = E >> 8 (whole GeV) and the jet bin is bin(min(x, 511)) with the tower
  bin function.
* With the jet gain g of row ce and that bin in the event's bank, the jet ET
  is min(65535, (E · g + 16384) >> 15), in 0.25 GeV.

A jet with a saturated tower in its W × W window reports ET 65535 and the
saturation quality bit. A jet gain row with bad parity gives unity gain, sets
FLAG_JET_PARITY and IRQ_STATUS.JET_PARITY, and counts in CNT_JET_PARITY once
per event for each such row, so a bad row flags every event that uses its
bank.

.. list-table:: Jet object
   :header-rows: 1

   * - Field
     - Value
   * - et
     - jet ET, 0.25 GeV
   * - eta, phi
     - seed tower
   * - quality[0]
     - a saturated tower in the window
   * - quality[1]
     - the W × W window crosses an eta edge
   * - quality[2]
     - 0

e/γ and tau clusterer
~~~~~~~~~~~~~~~~~~~~~

Seeds use half-width 1 (3 × 3) and threshold EG_SEED_THR. Every seed gives a
tau candidate and, when it passes the e/γ cuts, an e/γ candidate.

A threshold of zero admits every tower, zero towers included. The e/γ
cluster holds the seed, each other tower of the 3 × 3 window with ET
at least EG_CLUS_THR, and each tower at (ce, cp ± 2) with ET at least
EG_CLUS_THR whose neighbour (ce, cp ± 1) is in the cluster. E_eg is the sum of
the cluster. I_eg is the sum over the 5 × 5 window around the seed less E_eg.
The candidate passes the cuts when the seed's H/E code is at most EG_HOE_MAX
and, with EG_SHAPE_EN set, the seed's EM bit is set. It is isolated when
I_eg ≤ EG_ISO_BASE + ((E_eg · EG_ISO_SLOPE) >> 8).

The tau cluster holds the seed, each other tower of the 3 × 3 window with ET at
least TAU_CLUS_THR, and each tower at (e, cp ± 2) with \|e − ce\| ≤ 1 and ET at
least TAU_CLUS_THR whose neighbour (e, cp ± 1) is in the cluster. E_tau is the
sum of the cluster and I_tau the sum over the 5 × 7 (eta by phi) window less
E_tau. It is isolated when I_tau ≤ TAU_ISO_BASE + ((E_tau · TAU_ISO_SLOPE) >> 8).

.. list-table:: e/γ and tau objects
   :header-rows: 1

   * - Field
     - Value
   * - et
     - 65535 with a saturated tower in the cluster, otherwise
       min(65535, (E + 8) >> 4), in 0.25 GeV
   * - eta, phi
     - seed tower
   * - quality[0]
     - isolated
   * - quality[1]
     - the seed's EM bit for e/γ, 0 for tau
   * - quality[2]
     - a saturated tower in the cluster

Energy sums
~~~~~~~~~~~

The total ET is the exact sum of the event's calibrated towers, in 1/64 GeV,
reported as min(2^24 − 1, sum). FLAG_ET_SAT is set when the sum exceeds the
field or any tower is saturated.

HT is the sum of the ET of every jet of the event (every seed, not only the
top N_JET) with ET at least HT_THR, in 0.25 GeV, reported as min(2^24 − 1,
sum). FLAG_HT_SAT is set when the sum exceeds the field or any of these jets
has its saturation quality bit set.

The per-phi tables are COS_T[p] = round(2^15 · cos(φ_p) / K_C) and SIN_T[p] =
round(2^15 · sin(φ_p) / K_C), with φ_p = (p + 0.5) · 2π / N_PHI and the CORDIC
gain K_C = Π_{i=0}^{10} sqrt(1 + 2^(−2i)). Then

* MET: X = −Σ c · COS_T[phi], Y = −Σ c · SIN_T[phi] over all calibrated towers
  c, and MET = min(65535, (M + 2^18) >> 19), in 0.25 GeV,
* MHT: X = −Σ j · COS_T[phi], Y = −Σ j · SIN_T[phi] over the jets of HT, and
  MHT = min(65535, (M + 2^14) >> 15), in 0.25 GeV,

where M and the angle come from the vectoring CORDIC below, and the angle is in
units of 2π/1024, counted counterclockwise from phi zero.

The CORDIC takes signed integers X and Y.

1. ax = \|X\|, ay = \|Y\|. If both are zero, M = 0 and the angle is 0.
2. s = max(0, bitlen(max(ax, ay)) − 13), x = ax >> s, y = ay >> s, z = 0.
3. For i = 0 to 10: if y ≥ 0, then x' = x + (y >> i), y' = y − (x >> i),
   z' = z + T[i]; otherwise x' = x − (y >> i), y' = y + (x >> i),
   z' = z − T[i]. T[i] = round(atan(2^−i) · 65536 / 2π).
4. M = x · 2^s.
5. θ is z when X ≥ 0 and Y ≥ 0, 32768 − z when X < 0 and Y ≥ 0, 32768 + z
   when X < 0 and Y < 0, and 65536 − z when X ≥ 0 and Y < 0. The angle is
   ((θ + 32) >> 6) mod 1024.

Sorting
~~~~~~~

Each list holds the top N of all candidates of the event in the order of the
key (ET descending, then tower index eta · N_PHI + phi ascending). The key is a
strict total order. Unused list entries are empty.

Output frame
------------

Frame timing
~~~~~~~~~~~~

A frame has F = ceil((N_EG + N_TAU + N_JET)/8) + 1 words, five in the default
build. Word w of the frame of event k is at edge E_k + L + w, with tx_valid
high, tx_first high on word 0 and tx_last high on word F − 1. Outside frames
tx_valid, tx_first and tx_last are low and tx_data is zero.

L is fixed by the build:

   L = N_ETA − 1 + T − (F − 1), T = 2 + D_MIN + 3 + J + 21 + 1,

where J = h + 15 is the jet finder's latency. T is the distance from the
nominal last input word to the last frame word. It meets the latency target
when T + 1 ≤ D_MIN + 48, the extra cycle covering lanes one cycle early.

.. list-table:: Frame timing per build (default link map)
   :header-rows: 1

   * - Build
     - D_MIN
     - F
     - T
     - L
   * - default (32 × 64, W 9, 12 jets)
     - 16
     - 5
     - 62
     - 89
   * - N_ETA 16
     - 8
     - 5
     - 54
     - 65
   * - N_ETA 64
     - 32
     - 5
     - 78
     - 137
   * - JET_WIN 7, JET_WIN 11
     - 16
     - 5
     - 61, 63
     - 88, 90
   * - N_JET 6, N_JET 16
     - 16
     - 5, 6
     - 62
     - 89, 88
   * - N_PHI 32, N_PHI 128
     - 16
     - 5
     - 62
     - 89
   * - smallest (16 × 32, W 7, 6 jets)
     - 8
     - 5
     - 53
     - 64

Object words
~~~~~~~~~~~~

Words 0 to F − 2 carry eight 32-bit objects each. Object o is at
``tx_data[32q+31:32q]`` of word o div 8, with q = o mod 8. Objects 0 to 11 are
the e/γ list, 12 to 19 the tau list and 20 onwards the jet list, each in list
order. Empty entries and the padding after the last jet are zero.

.. list-table:: Object
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - ET, 0.25 GeV
   * - [21:16]
     - eta
   * - [28:22]
     - phi
   * - [31:29]
     - quality

Last word
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Lane
     - Bits
     - Field
   * - 0
     - [23:0], [47:24]
     - total ET (1/64 GeV), HT (0.25 GeV)
   * - 1
     - [15:0], [25:16], [41:26], [47:42]
     - MET (0.25 GeV), MET phi, MHT (0.25 GeV), zero
   * - 2
     - [9:0], [21:10], [37:22], [47:38]
     - MHT phi, bunch number, event flags, zero
   * - 3
     - [31:0], [47:32]
     - orbit number, zero
   * - every lane
     - [63:48]
     - CRC-16 of the lane

A lane's CRC uses the input lanes' CRC-16 over the lane's words 0 to F − 2,
each from bit 63 down, followed by bits [47:0] of its last word from bit 47
down.

.. list-table:: Event flags
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - FLAG_LANE
     - a lane delivered zeroed words in the event
   * - 1
     - FLAG_CRC
     - a lane's CRC mismatched at the end of the event
   * - 2
     - FLAG_CAL_PARITY
     - a calibration row had bad parity
   * - 3
     - FLAG_JET_PARITY
     - a jet gain row had bad parity
   * - 4
     - FLAG_BUNCH
     - the event started after a marker error, before the next good marker
   * - 5
     - FLAG_RESYNC
     - first event after a resync
   * - 6
     - FLAG_ET_SAT
     - total ET saturated, or a saturated tower
   * - 7
     - FLAG_HT_SAT
     - HT saturated, or a saturated jet in HT
   * - 8
     - FLAG_PLAYBACK
     - the event was played from the input spy (`Playback`_)
   * - 15:9
     - reserved
     - zero

Registers
---------

The APB4 slave runs on ``clk``. Addresses are byte addresses of 32-bit
registers. Register accesses complete with no wait state. A served RAM window
access, read or write, has five wait states, and a refused one has none.
``pprot`` is ignored. For registers, pstrb selects the bytes written.

PRDATA, PREADY and PSLVERR come straight from flops. A register access is
decided at its setup edge a − 1 from the APB inputs and the block's state
before that edge. A read that completes at edge a therefore returns the value after
the updates of edge a − 2, and every PSLVERR check below uses the state after
edge a − 2 as well. A write that is accepted takes effect at edge a. A RAM
window access is checked at its setup edge in the same way, and the RAM owner
takes its request at the next edge. A served RAM window access whose setup
edge is S therefore completes at edge S + 6, and it reads or writes the bank
that was idle after edge S (`Banks and arming`_). A RAM window or spy access
completes one edge after the RAM owner or the spy unit answers.

Every access at 0x3000 or above goes to the spy unit, aligned or not, with
its address, direction, write data and pstrb unchanged. The spy unit decides
the read data and PSLVERR, and every such access has three or more wait
states, as its own section specifies. A read that the spy unit refuses returns zero. These pages stay
open while STATUS.IDLE_LOCKED is set and during a soft reset. An access whose
setup phase is at edge R, the first edge after rst_n, is forwarded like any
other.

Below 0x3000, PSLVERR answers, with no other effect:

* an unaligned or unmapped address, including unused words in a RAM window,
* a write to a read-only register,
* a write to the idle threshold bank while STATUS.IDLE_LOCKED is set (as a
  read of STATUS completing at edge a returns it), and any access to a RAM
  window while it is set after the updates of the edge before the access's
  setup edge,
* a RAM window write with pstrb other than 0xF,
* an ARM write while STATUS.IDLE_LOCKED is set, or one whose orbit is not
  far enough ahead: (ARM − O) as a signed 32-bit number is less than 2, where
  O is the orbit counter after the updates of edge a − 2 for a write that
  completes at edge a (the value a read of ORBIT completing at edge a
  returns),
* an ORBIT_LENGTH write below 2, or a SLOT write of N_ETA/2 or more.

Unused register bits read as zero and are ignored on write. The ORBIT_LENGTH
rule tests bits [11:0] after pstrb, and the SLOT rule the whole value after
pstrb.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x54434A01
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [7:0] N_ETA, [15:8] N_PHI, [19:16] JET_WIN, [24:20] N_JET
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] SOFT_RESET (write 1, reads 0), [1] PARITY_TEST, [2] CNT_CLEAR
       (write 1, reads 0)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] LIVE_BANK, [1] ARM_PENDING, [2] IDLE_LOCKED, [3] SYNCED
   * - 0x010
     - ORBIT_LENGTH
     - RW
     - 3564
     - [11:0], applied at resync
   * - 0x014
     - SLOT
     - RW
     - 0
     - [log2(N_ETA/2)−1:0], applied at resync
   * - 0x018
     - BUNCH
     - RO
     - 0
     - [11:0] bunch number of the last strobe edge
   * - 0x01C
     - ORBIT
     - RO
     - 0
     - orbit counter
   * - 0x020
     - ARM
     - RW
     - 0
     - orbit at whose start the banks swap (reads the last accepted value)
   * - 0x024
     - ARM_CANCEL
     - WO, reads 0
     - 0
     - [0] write 1 to cancel a pending arm
   * - 0x028
     - IRQ_STATUS
     - W1C
     - 0
     - [0] LANE, [1] CRC, [2] CAL_PARITY, [3] JET_PARITY, [4] MARKER,
       [5] SWAP, [6] UNLOCK, [7] SLOT_DROP, [8] TMR, [9] SPY_FROZEN,
       [10] PLAY_DONE
   * - 0x02C
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x030
     - LANE_LOCKED
     - RO
     - 0
     - bit l set while lane l is LOCKED
   * - 0x034
     - LANE_FAIL
     - W1C
     - 0
     - bit l set when lane l entered FAILED
   * - 0x038
     - LANE_CRC
     - W1C
     - 0
     - bit l set on a CRC mismatch of lane l
   * - 0x03C
     - TIMING
     - RO
     - build
     - [7:0] L, [11:8] F, [23:16] D_MIN
   * - 0x040
     - CNT_LANE_FAIL
     - RO
     - 0
     - lane failures
   * - 0x044
     - CNT_CRC
     - RO
     - 0
     - CRC mismatches
   * - 0x048
     - CNT_CAL_PARITY
     - RO
     - 0
     - calibration rows read with bad parity
   * - 0x04C
     - CNT_JET_PARITY
     - RO
     - 0
     - jet gain rows read with bad parity
   * - 0x050
     - CNT_MARKER
     - RO
     - 0
     - marker errors
   * - 0x054
     - CNT_SLOT_DROP
     - RO
     - 0
     - slot matches dropped after a resync
   * - 0x058
     - CNT_FRAMES
     - RO
     - 0
     - frames whose last word was sent
   * - 0x05C
     - CNT_TMR
     - RO
     - 0
     - cycles in which the copies of a triplicated register disagree
       (`Triplicated configuration`_)
   * - 0x100 + 4l
     - LANE_CNT[l]
     - RO
     - 0
     - [15:0] failures of lane l, [31:16] its CRC mismatches
   * - 0x200 to 0x21C
     - thresholds
     - RW
     - see below
     - idle bank
   * - 0x240 to 0x25C
     - live thresholds
     - RO
     - see below
     - live bank, same layout
   * - 0x1000 + 0x40 · r + 4w
     - CAL_ROW[r]
     - RW
     - not reset
     - calibration row r of the idle bank
   * - 0x2000 + 0x20 · r + 4w
     - JET_ROW[r]
     - RW
     - not reset
     - jet gain row r of the idle bank
   * - 0x3000 to 0xFFFF
     - spy pages
     - spy unit
     - spy unit
     - forwarded to the spy unit

Counters are 32 bits (16 in LANE_CNT) and saturate. Counters, sticky bits and
IRQ_STATUS change two edges after the edge of the event that sets them, so you
see them settled once the event's frame has been sent. A CTRL.CNT_CLEAR write
that completes at edge a clears every counter at edge a + 1, so an event
counted at edge a + 1 is lost and one counted at edge a is cleared with the
rest. The sticky bits and IRQ_STATUS are not cleared by it. IRQ_STATUS bits
are set by the events named in this document. ``irq`` is high while any
IRQ_STATUS bit is set with its IRQ_ENABLE bit. SWAP is set at a bank swap and
UNLOCK when the bank lock ends. SPY_FROZEN and PLAY_DONE are set by the spy
unit's events, with the same two-edge delay as the other unit events.

.. list-table:: Thresholds (offset from 0x200 or 0x240)
   :header-rows: 1

   * - Offset
     - Name
     - Fields
     - Reset
   * - 0x00
     - JET_SEED_THR
     - [15:0], 1/64 GeV
     - 320
   * - 0x04
     - HT_THR
     - [15:0], 0.25 GeV
     - 120
   * - 0x08
     - EG_SEED_THR
     - [15:0], 1/64 GeV
     - 128
   * - 0x0C
     - EG_CLUS_THR
     - [15:0], 1/64 GeV
     - 32
   * - 0x10
     - EG_CUTS
     - [2:0] EG_HOE_MAX, [8] EG_SHAPE_EN
     - 2, 0
   * - 0x14
     - EG_ISO
     - [15:0] EG_ISO_BASE (1/64 GeV), [23:16] EG_ISO_SLOPE
     - 256, 26
   * - 0x18
     - TAU_CLUS_THR
     - [15:0], 1/64 GeV
     - 32
   * - 0x1C
     - TAU_ISO
     - [15:0] TAU_ISO_BASE (1/64 GeV), [23:16] TAU_ISO_SLOPE
     - 512, 26

RAM windows
~~~~~~~~~~~

A calibration row has N_PHI/32 mask words followed by eight gain words. Mask
word w holds the mask bits of phi 32w to 32w + 31, bit 1 meaning a dead tower.
Gain word N_PHI/32 + m holds gain 2m in bits [9:0] and gain 2m + 1 in bits
[25:16]. A jet gain row has the eight gain words only, at w = 0 to 7. Unused
bits read as zero and are ignored on write. Each stored word carries a parity
bit written by the block. While CTRL.PARITY_TEST is set, writes store the
wrong parity, so you can test the parity fallback.

Banks and arming
----------------

Thresholds, calibration rows and jet gain rows exist in two banks. The live
bank (STATUS.LIVE_BANK) serves new events. Every event carries the bank that
was live at its reference edge, and every unit takes its thresholds and rows
from that bank. APB writes and reads the idle bank.

To change the configuration, you write the idle bank and then write ARM with
an orbit number that is still ahead. The write sets STATUS.ARM_PENDING and
STATUS.IDLE_LOCKED. At the strobe edge s where the orbit counter advances to
the armed orbit, the banks swap, and events with E_k ≥ s use the new bank. The
registers take the swap at edge s + 1: LIVE_BANK flips, ARM_PENDING clears and
IRQ_STATUS.SWAP is set, so a read that completes at edge s + 3 or later sees
them. During the first event on the new bank, the block copies every
calibration and jet gain row it reads into the idle bank. Each word is copied
with the parity it was stored with, so a row with bad parity stays bad in the
copy. When the last word of that event's frame is sent, the live thresholds
are copied into the idle bank, IDLE_LOCKED clears and IRQ_STATUS.UNLOCK is
set. An access that completes at that edge or at the next one is still
refused. Each armed update therefore builds on the one before.

Writing 1 to ARM_CANCEL while ARM_PENDING is set withdraws the arm. If that
write completes at edge c, ARM_PENDING clears at edge c, so no swap happens
after edge c. The lock ends at edge c + 1, which sets IRQ_STATUS.UNLOCK, and
the idle bank keeps what you wrote. A cancel that completes at the swap edge s
itself is too late. The swap happens as above, the lock stays for the refill,
and UNLOCK is not set. After the swap, a cancel has no effect. The bank
pointer, a pending arm and the lock survive a soft reset. A soft reset during
the lock restarts the copy with the next event on the live bank, and the lock
ends with that event's frame.

A served RAM window access never meets a swap or the refill's copy. Its setup
edge S sees IDLE_LOCKED clear after edge S − 1, so no arm is pending and no
swap is being taken then, and no ARM write can complete before the access
does. LIVE_BANK therefore keeps its value from edge S − 1 until the access
completes, and no copy writes the idle bank in that time. After a cancel that
completes at edge c, an access set up at edge c + 1 is refused. One set up at
edge c + 2 is refused too if the banks swapped at edge c, and otherwise it is
served and no swap can follow.

After rst_n, bank 0 is live and both banks hold the reset thresholds, but the
RAM rows are undefined. To load both banks, write the rows and thresholds,
arm, and wait for UNLOCK.

Spy buffers and playback
------------------------

The spy keeps the recent input and output of the block so that you can read
the towers of an event next to the frame that the block made from them. The
input spy has one buffer per input lane of 256 rows of 64 bits. The frame spy
has 8 · E rows of 256 bits, where E = 256/N_ETA is the number of events the
buffers hold (16, 8 and 4 for N_ETA 16, 32 and 64). Each held event has a slot
s < E, with input rows s · N_ETA to s · N_ETA + N_ETA − 1 in every lane's
buffer, frame rows 8s to 8s + F − 1 and a record. The same buffers supply the
towers for playback, and the frame spy can be armed alone to capture the
frames of played events, so a self-test needs no receiver outside the chip.

Capture
~~~~~~~

Capture runs while the spy is armed (SPY_STATUS.ARMED). A served write of 1
to SPY_CTRL.ARM arms both buffers, and a served write of 1 to
SPY_CTRL.ARM_FRAME arms the frame spy alone. Either write is called an arm
below. Every event whose start is registered at edge E_k + 1 while the spy is
armed is captured, except an event that a soft reset at edge E_k or E_k + 1
drops, which takes no slot. It takes the next slot in turn, starting from slot 0
after each arm and wrapping after slot E − 1, and its record becomes invalid
at edge E_k + 1. Word j of the event, as the datapath takes it from lane l
after alignment, deskew and lane masking, is stored in row s · N_ETA + j of
lane l's buffer. A masked word is stored as zero, and a delivered word keeps
its spare bits.

The frame of a captured event is stored in frame rows 8s + w, word w in row
8s + w, with ``tx_data[32v+31:32v]`` in window word v. When the frame's last
word (at edge t = E_k + L + F − 1) has been stored at edge t + 1, the record
becomes valid. An event whose frame is not sent completely, because a soft
reset dropped it or the buffer froze first, keeps an invalid record. Only
events captured since the last arm have valid records, and the rows of a slot
with an invalid record are undefined.

After ARM_FRAME, capture is exactly as after ARM, with the same slots, frame
rows, records and freeze, except that no input spy row is written. The input
rows of a slot then keep what they held before. An event captured this way
can be live or played. Its record words 0 and 1 are as after ARM, and words 2
and 3 read 0 for a played event. SPY_STATUS.FRAME_ONLY gives the kind of the
last arm. ARM_FRAME sets it, ARM and rst_n clear it, and it stays set through
a freeze.

.. list-table:: Event record (RECORD[s], word w)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [11:0], [14:12], [15], [16]
     - bunch number, event tag, bank, VALID
   * - 1
     - [31:0]
     - orbit number
   * - 2
     - [N_PHI/4−1:0]
     - lane mask, bit l set when lane l delivered zeroed words in the event,
       0 for a played event
   * - 3
     - [N_PHI/4−1:0]
     - CRC error bits, bit l set when lane l's CRC mismatched at the end of
       the event, 0 for a played event

Unused bits read as zero. The fields of an invalid record other than VALID
are undefined. The event tag is 0 for the first event after rst_n and counts
every slot match that starts an event modulo 8, including one that a soft
reset drops at its reference edge.

Freeze
~~~~~~

The buffers freeze together, so capture stops at one edge for both. The
freeze condition is tested on every frame of a captured event, at the edge
t + 1 that stores the frame's last word, against the last word as sent. The
frame matches when either of these holds:

* SPY_COND.BUNCH_EN is set and the frame's bunch number equals SPY_COND.BUNCH,
  and, if SPY_COND.ORBIT_EN is set, its orbit number equals SPY_COND_ORBIT,
* the frame's event flags AND SPY_FLAG_MASK is not zero.

A match freezes the buffers at edge t + 1: the last frame word is still
stored, ARMED clears and FROZEN is set. The matching event is the selected
event. Because the flags are tested in the sent frame, a flag set late in the
pipeline, such as a parity flag or a saturation flag, selects its own event.
Writing 1 to SPY_CTRL.FREEZE freezes the buffers at once. The selected event is
then the last event whose record became valid at or before the freeze edge,
and SPY_STATUS.HELD is clear if there is none.

After a freeze the valid records are exactly the selected event and the
events before it that were captured since the arm and not overwritten.
Events captured after the selected one have taken the slots of the oldest
ones and stay invalid. With events every N_ETA cycles, a condition freeze
finds M = floor((L + F − 1)/N_ETA) events captured after the selected one,
so the buffers hold the selected event and E − 1 − M events before it. When
fewer events than that were captured between the arm and the selected event,
the buffers hold all of them, and the table gives the most that can be held.

.. list-table:: Events held after a condition freeze, events back to back
   :header-rows: 1

   * - Build
     - E
     - M
     - Held
   * - N_ETA 16
     - 16
     - 4
     - 12
   * - N_ETA 32 (every other build)
     - 8
     - 2
     - 6
   * - N_ETA 64
     - 4
     - 2
     - 2

SPY_STATUS.SLOT gives the slot s of the selected event, and
SPY_STATUS.FIRST_ROW gives s · N_ETA, the first input row of that slot. The
rows hold the event's words only after ARM, because ARM_FRAME leaves them as
they were. Every freeze sets IRQ_STATUS.SPY_FROZEN (bit 9) with
the timing of the other status bits. The buffers stay frozen until the next
arm, which clears every record and restarts capture at slot 0.

A freeze during playback, by a condition or by FREEZE, freezes the buffers in
the same way, and playback goes on unchanged. A played frame is tested like a
live one, so SPY_FLAG_MASK with FLAG_PLAYBACK set freezes the buffers on the
first played frame that is captured.

Playback
~~~~~~~~

Playback replaces the aligned and masked lane data, never the pins, with rows
of the input spy. PLAY_CFG gives the first row R, the number of events per
pass P (1 to E) and the number of passes N, zero meaning until stopped.
Played event e of a pass, e = 0 to P − 1, delivers row (R + e · N_ETA + j)
mod 256 of lane l's buffer as word j of lane l, for every lane. After P events
the next pass starts again at row R.

Writing 1 to PLAY_CTRL.START sets SPY_STATUS.PLAYING. If the write completes
at edge a, the spy acts on it at edge a − 2, and the first played event is
the first event with E_k ≥ a − 1. The following events are played until
P · N events have been played or playback is stopped. Playback switches only
at event boundaries, so every event is played whole or not at all. The event
that plays last ends playback at edge E_k + N_ETA + 1, when its last word is
taken. If a write of 1 to PLAY_CTRL.STOP completes at edge a, the events with
E_k < a − 1 are played as without it and every event with E_k ≥ a − 1 is
live. Playback then ends at the later of edge a − 1 and edge E_k + N_ETA + 1
of the last played event. Every end
of playback clears PLAYING and sets IRQ_STATUS.PLAY_DONE (bit 10) with the
timing of the other status bits, except an end by rst_n.

Played events are processed exactly like live ones. They take the live bank,
their timing is unchanged, and their frames equal the reference frames of the
stored towers. Their frames carry FLAG_PLAYBACK and never FLAG_LANE or
FLAG_CRC, because the played words do not come from the lanes. FLAG_BUNCH,
FLAG_RESYNC, the parity flags and the saturation flags are set as for a live
event. The lane state machines keep following the pins during playback, so
lane locking, failures, CRC checks, their status bits and their counts go on
as without playback, and the first live event after playback is delivered by
lanes in the states the pins have led them to. A slot match that a resync
edge suppresses is not an event and is not played.

START is refused while the spy is armed by ARM, and ARM is refused during
playback, so input rows are never played while they are written. While the
frame spy alone is armed (FRAME_ONLY set), START is accepted, and ARM_FRAME is
accepted during playback. The frames of played events are then captured, and
each captured played frame equals the reference frame of the stored towers,
with FLAG_PLAYBACK, as it is sent on the output lanes. When playback ends
while the frame spy is still armed, the frame spy stays armed and capture goes
on with the live events. Playback itself never changes the buffers, the
records or the freeze state.

Spy registers
~~~~~~~~~~~~~

The spy answers every access at 0x3000 and above, served or refused, with
three wait states, except a served read of SPY_IN or SPY_FRAME, which has
five. An access acts at edge t, which is a − 4 for a served window read and
a − 2 for any other access, where a is the edge that completes it. A write
changes the spy's state at edge t. A read returns, and the refusal
rules below test, the state held just before edge t. For registers, pstrb
selects the bytes written.

A served SPY_IN access can take more wait states. When the voted SPY_LANE
changes without a write between edges t − 2 and t (two copies upset, see
`Triplicated configuration`_), the access is held and acts at edge t + 2
instead, with two more wait states. The rule is then applied again at the new
edge. The access therefore reads or writes the row of the lane held just
before the edge it finally acts at, and no other lane.

.. list-table:: Spy registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x3000
     - SPY_CTRL
     - WO, reads 0
     - 0
     - [0] ARM (write 1), [1] FREEZE (write 1), [2] ARM_FRAME (write 1)
   * - 0x3004
     - SPY_STATUS
     - RO
     - 0
     - [0] ARMED, [1] FROZEN, [2] HELD, [3] PLAYING, [4] FRAME_ONLY,
       [15:8] FIRST_ROW, [19:16] SLOT
   * - 0x3008
     - SPY_LANE
     - RW
     - 0
     - [log2(N_PHI/4)−1:0] lane of the input spy window
   * - 0x300C
     - SPY_COND
     - RW
     - 0
     - [11:0] BUNCH, [16] BUNCH_EN, [17] ORBIT_EN
   * - 0x3010
     - SPY_COND_ORBIT
     - RW
     - 0
     - [31:0] orbit number
   * - 0x3014
     - SPY_FLAG_MASK
     - RW
     - 0
     - [15:0] event flags that freeze
   * - 0x3018
     - PLAY_CTRL
     - WO, reads 0
     - 0
     - [0] START (write 1), [1] STOP (write 1)
   * - 0x301C
     - PLAY_CFG
     - RW
     - 0x00010100
     - [7:0] FIRST_ROW (R), [12:8] EVENTS (P), [31:16] PASSES (N)
   * - 0x3100 + 0x10 · s + 4w
     - RECORD[s]
     - RO
     - VALID 0
     - record word w < 4 of slot s < E
   * - 0x4000 + 8r + 4w
     - SPY_IN[r]
     - RW
     - not reset
     - row r < 256 of the lane selected by SPY_LANE, word 0 = bits [31:0],
       word 1 = bits [63:32]
   * - 0x5000 + 0x20 · r + 4v
     - SPY_FRAME[r]
     - RW
     - not reset
     - frame row r < 8E with r mod 8 < F, word v = bits [32v+31:32v]

Unused register bits read as zero and are ignored on write. SPY_STATUS.HELD
is set once an event's record has become valid since the last arm, and
FIRST_ROW and SLOT then name the last such event, which after a freeze is the
selected event. They read zero while HELD is clear. The spy settings
(SPY_LANE, SPY_COND, SPY_COND_ORBIT, SPY_FLAG_MASK and PLAY_CFG) are
configuration, kept in three copies under majority voting like the other
configuration registers.

PSLVERR answers, with no other effect:

* an unaligned or unmapped address, including any address at 0x6000 or above,
  window words beyond the ranges above and records of slots s ≥ E,
* a write to SPY_STATUS or RECORD,
* any access to RECORD, SPY_IN or SPY_FRAME while ARMED is set,
* any access to SPY_IN while PLAYING is set,
* a SPY_IN or SPY_FRAME write with pstrb other than 0xF,
* a SPY_CTRL write that sets two or more of ARM, FREEZE and ARM_FRAME, an
  ARM while ARMED or PLAYING is set, an ARM_FRAME while ARMED is set, and a
  FREEZE while ARMED is clear,
* a PLAY_CTRL write that sets both START and STOP, a START while PLAYING is
  set, and a START while ARMED is set and FRAME_ONLY is clear,
* a PLAY_CFG write while PLAYING is set, or one with EVENTS of 0 or above E,
* a SPY_LANE write of N_PHI/4 or more.

Both range rules test the whole register value that the write would leave,
after pstrb is applied, so upper bits set in SPY_LANE are refused too.

A write of SPY_CTRL or PLAY_CTRL with no bit set is served and has no effect,
and so is a STOP while PLAYING is clear. While the spy is frozen, or has not
been armed since rst_n, you can read and write both buffers. Rows that you
write are played like captured ones, so you load events for playback through
SPY_IN.

Spy and resets
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - rst_n
     - Soft reset
   * - ARMED, FROZEN, FRAME_ONLY
     - cleared
     - kept, capture goes on with the next event
   * - records
     - all invalid, HELD clear, next slot 0
     - kept, and events whose frames are not sent completely stay invalid
   * - buffer rows
     - kept, undefined after power-up
     - kept
   * - spy settings
     - reset values
     - kept
   * - playback
     - ended, no PLAY_DONE
     - ended at the soft reset edge, PLAY_DONE set, and every event that
       starts after it is live

No spy register or window accepts an access while rst_n is low, because the
APB slave takes no setup phase then (see `Resets`_). A spy access cannot meet
the soft reset edge, because the soft reset acts one edge after the CTRL write
that requests it.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB write to the idle bank while a swap is pending, old events drain or
       the copy runs
     - PSLVERR, nothing written
   * - APB access to a RAM window while the datapath reads it
     - cannot happen, because the datapath reads the live bank, APB reaches
       the idle bank, and the idle bank is locked while the datapath uses it
   * - a served RAM window access and a swap, a cancel or the refill's copy
     - cannot happen while the access waits, see `Banks and arming`_. The
       access reads or writes the bank that was idle after its setup edge
   * - ARM for an orbit already started or passed
     - PSLVERR, no arm
   * - ARM write for the orbit after O, whether or not the orbit counter
       advances at the write's setup or completing edge
     - PSLVERR, because ARM − O is 1
   * - ARM write for O + 2 completing at an edge where the orbit counter
       advances to O + 1
     - accepted, and the swap happens at the next advance
   * - ARM_CANCEL write completing at the swap edge
     - the swap wins, the lock stays, no UNLOCK
   * - resync during an event
     - the event finishes normally, later slot matches obey the drain rule
   * - a marker edge that is also an event start
     - the event gets bunch 0 of the new orbit and, if that orbit was armed,
       the new bank. Lanes waiting to lock lock on this event
   * - soft reset and an APB access at the next edge
     - the access is served normally
   * - rst_n low while a spy page access waits for the spy unit
     - the transfer ends without pready, and a request presented at the first
       edge with rst_n low has no effect. A SPY_IN or SPY_FRAME write is
       dropped if an edge from its setup edge to the edge t at which it acts
       samples rst_n low, and written otherwise, see `Resets`_
   * - a spy page access while the idle bank is locked
     - forwarded, the lock does not apply to the spy pages
   * - an APB write or a hardware update of a triplicated register and an
       upset of one of its copies at the same edge
     - the write or update wins in all three copies, and the cycle of
       disagreement before it still counts in CNT_TMR
   * - the same bit of a triplicated register upset in two copies
     - the upset wins, see `Triplicated configuration`_
   * - the same bit of SPY_LANE upset in two copies in the two cycles
       before the edge at which a SPY_IN access would act
     - the access is held and acts on the new lane, see `Spy registers`_
   * - a copy disagreement counted at the edge at which CTRL.CNT_CLEAR
       clears the counters
     - the clear wins, as for every counter, but IRQ_STATUS.TMR is still set
   * - two register writes to the same address
     - APB serialises them, the later one wins
   * - a counted event at the edge at which CTRL.CNT_CLEAR clears the
       counters (one edge after the write completes)
     - the clear wins, so that event is not counted
   * - a status event and a W1C clear of its bit at the same edge
     - the event wins, so the bit stays set
   * - a frame that matches the freeze condition and an access to a spy
       buffer or record acted on at the freeze edge
     - PSLVERR, because the spy is still armed just before that edge
   * - SPY_CTRL.FREEZE acted on at the edge where a frame matches
     - one freeze, and the matching event is the selected event
   * - two frames that match the freeze condition
     - the first freezes the buffers, and the second is not captured
   * - SPY_COND, SPY_COND_ORBIT or SPY_FLAG_MASK written while armed
     - a frame whose last word is at edge t is tested against the values
       of the writes that the spy acts on at edge t or before, which are
       the writes that complete at edge t + 2 or before
   * - ARM or ARM_FRAME acted on at edge x and event starts around it
     - the first captured event is the first with E_k ≥ x
   * - an arm acted on while the frame of an event captured before it is
       sent, for example after a FREEZE in the middle of that frame
     - no word of that frame is stored from the arm edge on, and its record
       stays invalid
   * - capture and an APB access to a spy buffer or record
     - cannot happen, because the access is refused while armed
   * - playback and an APB access to SPY_IN
     - cannot happen, because the access is refused while PLAYING is set
   * - playback and an APB access to SPY_FRAME or RECORD while frozen
     - the access is served, and playback goes on
   * - ARM or START while playing, START while armed by ARM
     - PSLVERR, nothing changes
   * - ARM_FRAME while ARMED is set, or in a write that also sets ARM or
       FREEZE
     - PSLVERR, nothing changes
   * - ARM_FRAME while playing
     - served. The frame spy is armed alone, and the frames of the played
       events that it captures are stored with records whose words 2 and 3
       read 0
   * - START while the frame spy alone is armed
     - served. Playback starts as usual and capture goes on, so every played
       event whose start is registered while armed is captured
   * - a freeze, by a condition or by FREEZE, during playback
     - the buffers freeze as usual, and playback goes on unchanged
   * - the end of playback while the frame spy is armed
     - the frame spy stays armed, and capture goes on with the live events
   * - rst_n during playback with the frame spy alone armed
     - ARMED, FROZEN and FRAME_ONLY are cleared, every record is invalid, and
       playback ends without PLAY_DONE
   * - soft reset during playback with the frame spy alone armed
     - playback ends at the soft reset edge with PLAY_DONE, ARMED and
       FRAME_ONLY stay set, the events whose frames are not sent completely
       keep invalid records, and capture goes on with the next event, which
       is live
   * - STOP and the last event of the count
     - playback ends once, at the last event's end, with one PLAY_DONE
   * - soft reset during playback
     - playback ends at the soft reset edge with PLAY_DONE, and the next
       event is live
   * - soft reset while armed
     - capture goes on, and the events whose frames are not sent completely
       stay invalid. A frame whose last word is sent at edge a or a + 1 is
       complete, so its record becomes valid one edge after that word, and
       the frame is tested for the freeze condition
   * - resync during playback
     - playback goes on. Suppressed slot matches are not events and are
       not played

Triplicated configuration
-------------------------

Every register whose upset would change what the block computes, or when, is
held in three copies. The copies are voted bit by bit. The voted value drives
the block, answers APB reads and feeds the next-state logic. At every edge
each copy is written with the voted value, or with the new value when an APB
write or the hardware updates the register at that edge. An APB write
therefore loads the three copies at the same edge, and an upset of one copy
lasts until the next edge only.

The copies are the register ``q`` of the instances ``g_copy[0].u_copy``,
``g_copy[1].u_copy`` and ``g_copy[2].u_copy`` (module ``tcj_tmr_copy``) under
each instance of the table, where the paths start at ``tcj_top``. Bit 0 of
``q`` is bit 0 of the register value. To inject an upset, your testbench
changes ``q`` of one copy between two edges, through a bound force or a
public signal. Every copy of an instance has the full width and takes the
same reset value.

.. list-table:: Triplicated registers
   :header-rows: 1

   * - Register
     - Instance
     - Width
     - Value
   * - CTRL.PARITY_TEST
     - ``u_csr.u_cfg.u_tmr_parity_test``
     - 1
     - as read in CTRL[1]
   * - ORBIT_LENGTH
     - ``u_csr.u_cfg.u_tmr_orbit_length``
     - 12
     - as read
   * - SLOT
     - ``u_csr.u_cfg.u_tmr_slot``
     - log2(N_ETA/2)
     - as read
   * - IRQ_ENABLE
     - ``u_csr.u_cfg.u_tmr_irq_enable``
     - 11
     - as read
   * - thresholds of bank b (0 or 1)
     - ``u_csr.u_cfg.g_bank[b].u_tmr_thr``
     - 132
     - the fields of the threshold table below, packed
   * - STATUS.LIVE_BANK
     - ``u_csr.u_cfg.u_tmr_live_bank``
     - 1
     - as read
   * - bank lock (STATUS.ARM_PENDING, STATUS.IDLE_LOCKED)
     - ``u_csr.u_cfg.u_tmr_bank_state``
     - 3
     - [0] armed, [1] refilling, [2] cancelling, 0 when open
   * - ARM
     - ``u_csr.u_cfg.u_tmr_arm_orbit``
     - 32
     - the armed orbit, as read
   * - refill progress
     - ``u_csr.u_cfg.u_tmr_refill_seen``
     - 2
     - [0] calibration refill done, [1] jet refill done, since the swap
   * - ARM_PENDING seen by the event schedule
     - ``u_csr.u_cfg.u_tmr_schedule_armed``
     - 1
     - ARM_PENDING of the previous cycle
   * - refill request
     - ``u_csr.u_cfg.u_tmr_refill_req``
     - 1
     - high from the swap to the end of the refill
   * - soft reset request
     - ``u_csr.u_tmr_soft_reset``
     - 1
     - high in the cycle after a CTRL.SOFT_RESET write
   * - live ORBIT_LENGTH − 1
     - ``u_ctl.u_tmr_last_bunch``
     - 12
     - loaded from ORBIT_LENGTH at a resync edge
   * - live ORBIT_LENGTH / 2 (rounded down)
     - ``u_ctl.u_tmr_half_bunch``
     - 12
     - loaded from ORBIT_LENGTH at a resync edge
   * - live SLOT
     - ``u_ctl.u_tmr_slot``
     - log2(N_ETA/2)
     - loaded from SLOT at a resync edge
   * - SPY_LANE
     - ``u_spy.u_lane_select``
     - log2(N_PHI/4)
     - as read
   * - SPY_COND
     - ``u_spy.u_cond``
     - 14
     - [11:0] BUNCH, [12] BUNCH_EN, [13] ORBIT_EN
   * - SPY_COND_ORBIT
     - ``u_spy.u_cond_orbit``
     - 32
     - as read
   * - SPY_FLAG_MASK
     - ``u_spy.u_flag_mask``
     - 16
     - as read
   * - PLAY_CFG
     - ``u_spy.u_play_cfg``
     - 29
     - [7:0] FIRST_ROW, [12:8] EVENTS, [28:13] PASSES

The packed thresholds hold, from bit 131 down: JET_SEED_THR [131:116], HT_THR
[115:100], EG_SEED_THR [99:84], EG_CLUS_THR [83:68], EG_HOE_MAX [67:65],
EG_SHAPE_EN [64], EG_ISO_BASE [63:48], EG_ISO_SLOPE [47:40], TAU_CLUS_THR
[39:24], TAU_ISO_BASE [23:8] and TAU_ISO_SLOPE [7:0]. The bank lock has one
bit per phase. It is 0 when open, 1 while armed, 2 while the idle bank is
refilled and 4 for the one cycle after an accepted cancel. Bit 0 is
ARM_PENDING. The value 4 reads as IDLE_LOCKED without ARM_PENDING. At the next
edge it becomes 2 if the swap was taken at the cancel edge, and otherwise 0
with IRQ_STATUS.UNLOCK set.

The refill request to the datapath is held in a register of its own. It is set
together with the lock value 2 when the registers take a swap, and cleared when
the refill ends. The registers take a swap one edge after the event schedule
took it, and they test the ARM_PENDING that the schedule saw before that edge,
which is also held on its own. IDLE_LOCKED is set while any bit of the lock or
the refill request is set, and in the cycle in which the registers take a swap.

An upset of the same bit in two copies of the lock acts for one cycle, and
STATUS reads the upset value in that cycle. While the refill is requested, the
lock is 2 again at the next edge, so the refill goes on and no UNLOCK is set.
Otherwise the values 0 and 1 are taken as they are, and every other value acts
as 4. Bit 0 still reaches the event schedule for that cycle, and a swap that
the schedule takes at the next edge is taken by the registers one edge later,
with SWAP and the refill, after the UNLOCK of that value.

Note that SPY_COND and PLAY_CFG are packed in their copies, so the bit
positions of ``q`` differ from the register's. Everything else is held once.
This covers the counters, the sticky registers and IRQ_STATUS, the samples of
unit events, the state of an APB transfer, the registered answer and write
decision of a transfer, the copies of the counter clear, the bunch, orbit and
rotation counters and the rest of the datapath.

Voting and counting
~~~~~~~~~~~~~~~~~~~

Let one copy of a register change between edges t and t + 1, the other two
being intact. Then:

* the voted value does not change, so reads, ``irq`` and the datapath see no
  effect,
* at edge t + 1 the changed copy takes the voted value again (or the value of
  a write or update at that edge),
* CNT_TMR counts that cycle at edge t + 2, and IRQ_STATUS.TMR (bit 8) is set
  at edge t + 2, so a read that completes at edge t + 4 or later sees both.

In general, CNT_TMR adds one at edge e + 1 for every edge e at which any two
copies of any register of the table differ. It counts cycles, not registers or
bits, so upsets of several registers, or of different bits in different copies
of one register, in the same cycle add one. Each bit is voted on its own, so
all of them are corrected at the next edge. A copy that is held at a wrong
value for n edges counts n. CNT_TMR saturates at 2^32 − 1 and is cleared by
CTRL.CNT_CLEAR. ``irq`` follows IRQ_STATUS.TMR when IRQ_ENABLE.TMR is set.

The live ORBIT_LENGTH and SLOT copies in ``u_ctl`` are voted and corrected by
the same rule. Their disagreement reaches the registers one edge later, so
it counts at edge e + 2 for a disagreement at edge e.

When the same bit is upset in two copies in the same cycle, the upset wins.
The voted value takes the upset bit from that cycle on, the block acts on it
exactly as if it had been written, and at the next edge the third copy takes
it as well. The cycle is counted and IRQ_STATUS.TMR is set, which is the only
sign of it. For the bank pointer, the bank lock and the refill progress this
can swap the banks, start or end a lock, or end a refill early. Software that
sees TMR set should read back the configuration and rewrite what differs.

A copy changed while rst_n is low is reset at that edge and is not counted.
A soft reset keeps the copies and does not stop the voting or the count.

Keeping the copies apart
~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis merges flip-flops with equal inputs, which would leave one copy and
a voter reduced to a wire. Each copy is therefore an instance of
``tcj_tmr_copy``, whose hierarchy is kept through synthesis and layout. ``make
synth`` checks that the netlist holds three copy instances for every
triplicated register, each with one flip-flop per bit of the register, and
that the voter reads all three, and it fails otherwise.
