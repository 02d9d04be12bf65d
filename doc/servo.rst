Tucuman-RDC servo demodulator specification
===========================================

The servo demodulator (``tcr_servo_top``) reads the servo wedges that
interrupt every track. It takes the same eight 6-bit ADC samples per clock as
the read channel, finds each wedge's servo address mark (SAM) at the exact
bit, decodes the Gray-coded track number and the wedge number, measures four
position bursts and forms the normalized position error signals (PES). It
also drives the servo gate. Once a SAM has been found, the gate of the next
wedge rises and falls in clocks that follow from that SAM's sample time and
the wedge period, and the result of every wedge comes a fixed number of
clocks after its last burst.

The block is usable alone. It has its own flat ports, its own APB4 register
port and its own file list (``rtl/tcr_servo.f``). It shares only the common
package with the read channel, and it has no RAM. Names in capitals are
constants of ``tcr_servo_pkg`` or register fields, and constants take the
values given here. Every arithmetic step below is exact, so a bit-exact model
can be written from this document alone.

This is version 1.1 of the servo demodulator specification.

Clock and reset
---------------

The block has one clock, ``clk`` (the channel clock, the ADC clock divided by
eight, constrained at 2,590 ps), and one synchronous active-low reset,
``rst_n``.

- Clocks are numbered from the first rising edge at which ``rst_n`` is high:
  that clock is clock 0. "In clock n" means during the cycle that ends with
  edge n, so an input is sampled and a registered output is seen in the same
  numbered clock.
- While ``rst_n`` is low, ``servo_gate``, ``srv_valid``, every event pulse
  and ``pready`` are low, and no input is taken.
- Reset ends all activity. Every register, counter and sticky bit returns to
  its reset value, a result in flight is lost and the block is IDLE.
- There is no initialization after reset. An APB access in clock 0 is served
  as in any other clock. An access whose setup phase or first access cycle
  falls in reset is held by the low ``pready`` and completes in clock 0.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 65

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Channel clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``adc_data``
     - in
     - 48
     - Eight ADC samples, two's complement; sample i in bits [6i+5:6i],
       sample 0 earliest (the read channel's lane order)
   * - ``zone_sel``
     - in
     - 4
     - Zone in use, a level
   * - ``servo_gate``
     - out
     - 1
     - Servo gate
   * - ``srv_valid``
     - out
     - 1
     - One-clock result pulse. The ``srv_*`` fields below are registers that
       change only in a clock with ``srv_valid`` high, and are 0 after reset
   * - ``srv_found``
     - out
     - 1
     - The SAM was found
   * - ``srv_coasted``
     - out
     - 1
     - The SAM was missed and the wedge was placed from its prediction
   * - ``srv_lost``
     - out
     - 1
     - This miss reached MISS_LIMIT, SEARCH follows
   * - ``srv_zone_change``
     - out
     - 1
     - ``zone_sel`` changed while the wedge's gate was high, SEARCH follows
   * - ``srv_restart``
     - out
     - 1
     - ``CTRL.search`` was written while the wedge's gate was high, SEARCH
       follows
   * - ``srv_parity_err``
     - out
     - 1
     - The Gray field's parity failed (found wedges only)
   * - ``srv_wedge_mismatch``
     - out
     - 1
     - The decoded wedge number differs from the expected one
   * - ``srv_zero_den``
     - out
     - 1
     - A + B or C + D is zero
   * - ``srv_mode``
     - out
     - 2
     - Mode at the wedge's rise: 1 SEARCH, 2 TRACK
   * - ``srv_zone``
     - out
     - 4
     - Zone taken at the wedge's rise
   * - ``srv_track``
     - out
     - 20
     - Track number, binary
   * - ``srv_wedge``
     - out
     - 10
     - Wedge number
   * - ``srv_rel_min``
     - out
     - 8
     - Smallest bit reliability in the Gray field
   * - ``srv_a``, ``srv_b``, ``srv_c``, ``srv_d``
     - out
     - 16 each
     - Burst amplitudes, unsigned
   * - ``srv_n``, ``srv_q``
     - out
     - 17 each
     - A − B and C − D, two's complement
   * - ``srv_pes_n``, ``srv_pes_q``
     - out
     - 16 each
     - N / (A + B) and Q / (C + D), two's complement with 14 fraction bits
   * - ``srv_anchor``
     - out
     - 32
     - Anchor, low 32 bits of the sample time
   * - ``srv_interval``
     - out
     - 32
     - Measured anchor-to-anchor interval in samples, 0 where none was
       measured
   * - ``evt_sam_found``, ``evt_result``, ``evt_miss``, ``evt_lost``,
       ``evt_search_timeout``, ``evt_late_gate``, ``evt_zone_change``
     - out
     - 1 each
     - Event pulses (section Events)
   * - ``paddr``
     - in
     - 10
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - Write data
   * - ``pstrb``
     - in
     - 4
     - Byte strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     - Read data
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - Access completion and error

Servo field
-----------

The servo pattern is written at one cell rate on the whole surface. A cell is
one unit of NRZ magnetization (+1 or −1). A data bit is biphase: it takes two
cells with a transition between them, and the transition's polarity is the
bit. Bit 0 is written as cells (+1, −1) and bit 1 as (−1, +1). A positive
transition reads back as a positive pulse, so bit 1 gives a positive
matched-filter sum at its mid-bit.

The field, in write order:

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Part
     - Length in cells
     - Content
   * - Preamble
     - PRE, a multiple of 4
     - PRE / 2 biphase bits 0, 1, 0, 1 and so on, which is the 2T pattern
       (+1, −1, −1, +1) of period 4 cells
   * - SAM
     - 32
     - 16 biphase bits, SAM_PATTERN bit 15 first
   * - Gray field
     - 62
     - 31 biphase bits: the 20-bit Gray-coded track number (most
       significant bit first), the 10-bit binary wedge number (most
       significant bit first) and one even parity bit over those 30 bits
   * - Pad
     - PAD
     - 2T pattern
   * - Burst A, gap, burst B, gap, burst C, gap, burst D
     - BURST each, a multiple of 4, GAP between bursts
     - 2T pattern in the bursts, no transition in the gaps

Every data bit's mid-bit transition lies on the preamble's 2-cell grid of
transitions, so the grid that the preamble gives is the grid of the data
bits. The bursts are written at four radial offsets: the centre of burst A
lies half a track above the track centre, B half a track below, C three
quarters of a track above and D one quarter below. N = A − B is then linear
across the track centre and Q = C − D across the quarter-track point.

The demodulator does not need PRE, because qualification runs over whatever
passes, so PRE has no register. It sets only the field limits below.

Sampling and phase
------------------

Sample time
~~~~~~~~~~~

The timebase counts samples. In clock n, lane l holds sample t = 8n + l. The
timebase is 40 bits wide and wraps. Every compare of two sample times below
takes their difference modulo 2^40 as a signed number.

Cell phase
~~~~~~~~~~

The zone entry gives the cell frequency F in cells per sample as an unsigned
fraction with 24 fraction bits (ZONE_FREQ). The range is 2^20 to 2^22, 4 to
16 samples per cell. A value below 2^20 is taken as 2^20 and a value above
2^22 as 2^22, so a misprogrammed zone cannot stop the phase. F is the
clamped value wherever it is used below. The local phase of sample t is

  p(t) = ((t − t0) × F) mod 2^36

in units of 2^−24 cell, so p counts cells modulo 4,096. t0 is the first
sample of the gate's rise clock (section Modes), and the phase restarts there
at every rise. p(t) is also defined for samples before t0 by the same
formula.

Sine table
~~~~~~~~~~

The reference address of sample t is a(t) = p(t)[25:20], 64 steps a period of
4 cells. Two 8-bit signed tables give the reference:

- COS[a] = round(127 × cos(2πa / 64))
- SIN[a] = round(127 × sin(2πa / 64))

with rounding half away from zero. COS[0..15] is 127, 126, 125, 122, 117,
112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, and the rest follows from the
symmetry of cosine. Products x(t) × COS[a(t)] and x(t) × SIN[a(t)] are 14-bit
signed.

Preamble qualification and grid
-------------------------------

Blocks
~~~~~~

Block b holds the samples with 16b ≤ p(t)/2^24 < 16b + 16, so the first block
starts at the rise. Its sums are

- I_b = Σ x(t) × COS[a(t)]
- Q_b = Σ x(t) × SIN[a(t)]

over the block's samples (at most 256, so the sums fit in 23 bits signed).
Block b ends in clock E_b, the clock that holds its last sample.

Qualification
~~~~~~~~~~~~~

The level of a block is computed as follows, all values unsigned and every
shift a truncation:

1. mx = max(|I_b|, |Q_b|), mn = min(|I_b|, |Q_b|), est = mx + (mn >> 1).
2. e16 = min(est >> 6, 65535) and f16 = min(F >> 6, 65535).
3. level = (e16 × f16) >> 12, 20 bits.

The level is close to 1,016 times the amplitude of the 2T fundamental in ADC
steps, whatever the zone. A block qualifies when level ≥ QUAL_THR. A run
counter counts consecutive qualified blocks and is cleared by a block that
does not qualify.

Grid
~~~~

When a block b ends with the run counter at QUAL_COUNT or more and no grid is
pending or active (below), the grid is set from blocks b − 1 and b. The vector

  ((I_{b−1} + I_b) >>> 4, (Q_{b−1} + Q_b) >>> 4)

saturated to 20 bits signed goes through the CORDIC (section CORDIC), whose
phase θ (16 bits, a full turn is 65,536) gives the grid offset

  δ = (θ << 10) mod 2^26

in units of 2^−24 cell, modulo 4 cells. The written pattern's positive
transitions lie at p ≡ δ modulo 4 cells, and its mid-bit transitions at
p ≡ δ modulo 2 cells. QUAL_COUNT below 2 acts as 2 and above 8 as 8.

In every mode the grid is pending from clock E_b and active from clock E_b +
GRID_LATENCY. Blocks that end in a clock in which the grid is pending or
active are not counted. In TRACK, and in a wedge whose SAM has been found,
the grid stays active until the wedge ends. In SEARCH it is dropped when the
SAM search ends without a SAM (section SAM). The run counter is cleared in
that clock, and blocks that end in it are not counted either, so QUAL_COUNT
new blocks are needed.

Bits
----

Windows and strobes
~~~~~~~~~~~~~~~~~~~

Once a grid offset δ has been computed, every sample of the wedge, before
and after the clock in which the grid becomes active, has the offset

  r(t) = (p(t) − δ + 2^23) mod 2^25

(in 2^−24 cell, modulo 2 cells). A sample is in a bit window when r(t) <
2^24, so each window spans half a cell either side of a grid point, and
windows are separated by one cell. A window's first sample is a sample with
r(t) < 2^24 whose predecessor has r(t − 1) ≥ 2^24, both computed from the same
δ. Bits are decided only for windows whose first sample lies at or after the
first sample of the clock in which the grid becomes active. The strobe of a
window is its last sample, and the window ends in clock D, the clock that
holds that sample. Window ends are 2 cells apart, at least 8 samples, so at
most one window ends in one clock.

Decision
~~~~~~~~

The sum s of x(t) over the window's samples gives the bit, 1 if s > 0 and 0
otherwise, and the reliability min(|s|, 255).

Anchor
~~~~~~

The anchor of a window is the first sample of the window with r(t) ≥ 2^23,
the first sample at or after its grid point. Its grid point phase is
p_g = (p(A) − r(A) + 2^23) mod 2^36.

SAM
~~~

The bits since the grid became active are counted from 1. From the 16th bit
on, the last 16 bits (the newest as bit 0) are compared with SAM_PATTERN at
every bit, and the bit matches when they differ in at most SAM_ERRORS places
(3 acts as 2). A matching bit is the SAM's last bit, and its window's anchor
is the wedge's anchor A.

- In SEARCH the bits 16 to 15 + SAM_SEARCH are tested (SAM_SEARCH 0 acts as
  1). The first match is the SAM. If none of them matches, the search ends in
  the window end clock of the last tested bit, the grid is dropped and
  qualification starts again.
- In TRACK every bit is tested, and the first match whose anchor lies within
  ±SAM_TOL samples of the predicted anchor P (section TRACK) is the SAM.
  Matches outside that window are ignored.

The SAM found in clock D (its window end clock) gives ``evt_sam_found`` in
clock D + SAM_LATENCY.

Gray field
~~~~~~~~~~

The 31 bits after the SAM are the Gray field, g[0] first. The track number
is converted to binary most significant bit first, t[19] = g[0] and t[i] =
t[i+1] XOR g[19 − i]. The wedge number is g[20] (most significant) to g[29].
Parity fails when the XOR of all 31 bits is 1. ``srv_rel_min`` is the
smallest reliability of the 31 bits.

Bursts and PES
--------------

Wedge phase
~~~~~~~~~~~

Once a wedge has its anchor, every sample has the wedge phase

  w(t) = (p(t) − p_ref) mod 2^36, read as signed,

with p_ref = p_g of the SAM for a found wedge. For a coasted wedge p_ref =
p(P_s), where P_s is the later of floor(P / 256) and the first sample of the
rise clock. After a late rise that comes after floor(P / 256), the coasted
windows are therefore placed later than the prediction. w is 0 at the SAM's last mid-bit, the Gray field ends at w = 63 cells
and burst A starts at S_0 = 63 + PAD.

Burst windows
~~~~~~~~~~~~~

Burst i (0 to 3 for A to D) starts at S_i = 63 + PAD + i × (BURST + GAP)
cells, and its window is

  S_i + 2 ≤ w(t) / 2^24 < S_i + BURST − 2

so it spans BURST − 4 cells, a whole number of fundamental periods. BURST
here, in S_i and in the field limits is the effective value: the register
with its low two bits cleared, and 8 if that is below 8. The window sums are
I_i = Σ x(t) × COS[a(t)] and Q_i = Σ x(t) × SIN[a(t)], with a(t) from the
local phase p(t).

The windows take samples from clock X on, where X = D + SAM_LATENCY for a
found wedge and X = c_x + SAM_LATENCY for a coasted one (section TRACK).
Window samples in earlier clocks are not summed. The field limits keep every
window after X; where they are broken, a window can lose samples. The vector (I_i >>> 6, Q_i >>> 6), saturated to 20 bits
signed, goes through the CORDIC, and the burst amplitude is its magnitude
shifted right by 5, saturated to 16 bits.

Burst D's window ends in clock W, the clock that holds its last sample, or
in clock X + END_LEAD if that clock is later. The gate falls in clock W + 1
and the result comes in clock W + RESULT_LATENCY. Within the field limits
burst D's window always ends later than X + END_LEAD.

PES
~~~

- N = A − B and Q = C − D, 17 bits signed.
- PES_N = N / (A + B): if A + B is 0, PES_N is 0 and ``srv_zero_den`` is set.
  Otherwise q = floor(|N| × 2^14 / (A + B)), computed by restoring division
  one quotient bit a clock, and PES_N is q with the sign of N. PES_Q is
  formed from Q and C + D the same way, and either zero denominator sets
  ``srv_zero_den``.

CORDIC
~~~~~~

The CORDIC works on 22-bit signed x and y and a 16-bit angle z.

1. Input (x0, y0), 20 bits signed, sign-extended. If x0 < 0, x = −x0, y =
   −y0 and z = 32,768; otherwise x = x0, y = y0 and z = 0.
2. For i = 0 to 15: if y ≥ 0, then x ← x + (y >>> i), y ← y − (x >>> i)
   and z ← z + ATAN[i]; otherwise x ← x − (y >>> i), y ← y + (x >>> i) and
   z ← z − ATAN[i]. Both updates use the values before the step, >>> is an
   arithmetic shift (floor), and z wraps modulo 2^16.
3. The magnitude is the final x and the phase the final z.

ATAN[0..15] = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1,
1, 0. The magnitude carries the CORDIC gain of about 1.6468, which the PES
ratios cancel.

Modes
-----

The block is IDLE, SEARCH or TRACK. The zone entry and every format, window
and threshold register are taken at each gate rise, so a write changes only
later wedges. They are taken in the second clock before the rise clock, so a
write that completes three or more clocks before the rise clock is taken and a
later one is not. ``zone_sel`` is taken in the same clock.

IDLE
~~~~

The gate is low and nothing is processed. Setting ``CTRL.enable`` in clock c
starts SEARCH as a restart request in clock c.

Restart
~~~~~~~

A restart request in clock c drops the gate in clocks c + 1 to c + RESTART_LOW
and raises it in clock c + RESTART_LOW + 1 in SEARCH. Everything of the
SEARCH wedge in progress is dropped. A result of an earlier wedge still in
flight is delivered. The requests are:

- a change of ``zone_sel``, seen in the first clock c that holds the new
  value, with ``evt_zone_change`` in clock c + 1;
- a write of 1 to ``CTRL.search`` completing in clock c;
- a SEARCH timeout (below), with ``evt_search_timeout`` in clock c + 1;
- ``CTRL.enable`` set from IDLE.

In TRACK a request while the gate is high lets the wedge finish (section Mode
changes in TRACK).

SEARCH
~~~~~~

The gate rises and stays high, and qualification, grid and SAM search run
over whatever passes. The first SAM found anchors the wedge. The mode becomes
TRACK in clock D + SAM_LATENCY, and the wedge goes on as a TRACK wedge with
its Gray field and bursts. It is the first wedge of the TRACK run. Its result
has ``srv_mode`` 1. A restart request in a clock before D + SAM_LATENCY
drops the SAM with the rest of the SEARCH wedge, and no ``evt_sam_found``
comes. A request in clock D + SAM_LATENCY or later meets a TRACK wedge.

If SEARCH_LIMIT is not 0 and no ``evt_sam_found`` has come by the clock
c_r + 64 × SEARCH_LIMIT − 1, where c_r is the SEARCH rise clock, that clock
is a timeout restart request. A restart request clears the timer, which then
counts from the next SEARCH rise.

TRACK
~~~~~

The timing keeps a period estimate T (samples, 8 fraction bits) and a
predicted anchor P (sample time, 8 fraction bits).

- T is loaded from ZONE_PERIOD on entry to TRACK, from the values taken at
  the SEARCH rise. When a wedge is found and the wedge before it in the same
  TRACK run (the SEARCH wedge included) was found too, T becomes (A − A_prev) × 256, and ``srv_interval``
  is A − A_prev. Otherwise ``srv_interval`` is 0.
- When a wedge is found, the next P = A × 256 + T, with T after its update.
  When a wedge is missed, the next P = P + T.
- The next rise target is R = floor(P / 256) − GATE_LEAD, computed at the
  anchor or the miss from the values taken at the current wedge's rise.
- The gate falls in clock f (section Bursts). The next gate rises in the first
  clock n ≥ f + RESTART_LOW with 8n + 7 ≥ R. If 8(f + RESTART_LOW) > R, the
  rise time had passed before the earliest allowed rise, the gate rises in
  clock f + RESTART_LOW, and ``evt_late_gate`` is high in that clock.
- A SAM must be found with |A − floor(P / 256)| ≤ SAM_TOL. The search window
  closes in clock c_x, the clock that holds sample floor(P / 256) + SAM_TOL +
  16, or the rise clock if that is later. Before T has been measured, a
  coasted wedge's windows are placed from the programmed period, so at
  ±1,000 ppm they can fall partly into the gaps. A wedge without a SAM by then is
  missed, with ``evt_miss`` in clock c_x + SAM_LATENCY.
- A missed wedge coasts. Its bursts are placed from p_ref = p(P_s) (section
  Wedge phase), and its result has ``srv_coasted`` set, ``srv_track`` 0,
  ``srv_rel_min`` 0, ``srv_anchor`` floor(P / 256) and ``srv_wedge`` the
  expected wedge number (0 if none is held).
- A counter of consecutive misses is raised by every miss and cleared by every
  found wedge and on entry to SEARCH. A miss that leaves it at or above
  MISS_LIMIT (0 acts as 1) is lost: ``evt_lost`` comes with its ``evt_miss``, the wedge
  coasts to its end, its result has ``srv_coasted`` and ``srv_lost`` set, and
  SEARCH starts from its fall.

Wedge numbers
~~~~~~~~~~~~~

The timing keeps an expected wedge number E and a flag that E is held. E
advances to 0 when E + 1 ≥ WEDGE_COUNT and to E + 1 otherwise (WEDGE_COUNT 0
acts as 1,024). A decoded number is loaded and compared as it is.

- Entry to SEARCH clears the flag.
- A found wedge with good parity while no E is held loads E with its wedge
  number, unchecked.
- A TRACK wedge other than the one that entered TRACK advances E by one while
  E is held, found or missed, before the check. A found wedge with good
  parity is then compared with E, and a difference sets
  ``srv_wedge_mismatch``. E keeps counting after a mismatch.
- A parity error leaves E as advanced, without a check.

Mode changes in TRACK
~~~~~~~~~~~~~~~~~~~~~

A TRACK wedge is never cut short.

- A ``zone_sel`` change or a ``CTRL.search`` write in a clock in which the
  gate is high lets the wedge finish. Its result has ``srv_zone_change``,
  ``srv_restart`` or both set, one for each kind of request seen while its
  gate was high, and SEARCH starts from the fall: the gate is low in clocks f
  to f + RESTART_LOW − 1 and rises in clock f + RESTART_LOW. Further requests
  while the gate is high add only their flag and event.
- A request while the gate is low in TRACK is a restart request in that
  clock.
- Any further request before the SEARCH rise restarts the count from the
  later request.

Enable
~~~~~~

Clearing ``CTRL.enable`` in clock c drops the gate in clock c + 1. The wedge
in progress and any result in flight are dropped, no result or event comes
from clock c + 1 on, and the block is IDLE. Requests while IDLE are ignored
and give no events. The clock in which ``CTRL.enable`` is set is still IDLE,
so a ``zone_sel`` change in that clock is not seen.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Constant
     - Value
     - Meaning
   * - GRID_LATENCY
     - 24
     - Clock in which the grid becomes active, after the qualifying block's
       end clock E_b
   * - SAM_LATENCY
     - 8
     - ``evt_sam_found`` after the SAM's window end clock, and ``evt_miss``
       after the window close clock c_x
   * - RESULT_LATENCY
     - 48
     - ``srv_valid`` after clock W, the end clock of burst D's window
   * - END_LEAD
     - 5
     - Earliest end clock W of burst D's window after the clock X from which
       the burst windows take samples
   * - RESTART_LOW
     - 4
     - Clocks the gate stays low at a restart, and the fewest between a fall
       and the next rise

Results and events
------------------

Every wedge that the gate opens for in TRACK, and every SAM found in SEARCH,
gives exactly one result, in clock W + RESULT_LATENCY. A found and a coasted
wedge deliver at the same point relative to their windows. ``srv_anchor`` is
A (or floor(P / 256)) modulo 2^32.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Event
     - High in clock
   * - ``evt_sam_found``
     - D + SAM_LATENCY of the SAM's window
   * - ``evt_result``
     - With ``srv_valid``
   * - ``evt_miss``
     - c_x + SAM_LATENCY
   * - ``evt_lost``
     - With the ``evt_miss`` of the miss that reaches MISS_LIMIT
   * - ``evt_search_timeout``
     - c + 1 for the timeout request in clock c
   * - ``evt_late_gate``
     - The late rise clock
   * - ``evt_zone_change``
     - c + 1 for the change seen in clock c, outside IDLE

Events of different causes are independent, so two can be high in one clock.

Field limits
------------

With s samples per cell (s = 2^24 / F), a field is found at the exact bit
with good margins when all of these hold. A field that breaks them can be
missed, and it is never anchored at a place other than a SAM match.

- PRE ≥ 16 × (QUAL_COUNT + 1) + ceil(8 × GRID_LATENCY / s) + 2, so that
  QUAL_COUNT whole blocks lie in the preamble wherever the rise falls, and the
  grid is active before the SAM's first bit. At 4 samples per cell and
  QUAL_COUNT 4 this is 130, so 132.
- GATE_LEAD ≥ s × (PRE + 31) + SAM_TOL + 8, so the gate rises before the
  preamble starts.
- SAM_SEARCH ≥ PRE / 2 + 16, so the SAM lies inside the first search after a
  qualification.
- SAM_TOL ≥ MISS_LIMIT × ceil(10^−3 × period) + 2, so MISS_LIMIT − 1 coasted
  wedges at ±1,000 ppm keep the next SAM inside its window.
- s × (65 + PAD) ≥ SAM_TOL + 16 + 8 × (SAM_LATENCY + 2), so the SAM decision
  or the miss comes before burst A's window.
- 63 + PAD + 4 × BURST + 3 × GAP ≤ 2,000, so the wedge phase does not wrap.
- The wedge period exceeds the field by more than GATE_LEAD plus
  8 × (RESULT_LATENCY + RESTART_LOW) samples, so one result is in flight at
  a time.

Target
------

The SAM must be found at the exact bit, with its anchor less than one cell
from the first sample at or after the SAM's last mid-bit, in at least 99.9%
of 2,000 wedges read in SEARCH with random phase, a cell rate offset within
±1,000 ppm and a random off-track position within ±0.5 track, at the SNR at
which the model's biphase bit error rate is 10^−3. That SNR is computed in
the same run. Misses are listed.

Registers
---------

All registers are 32 bits at word addresses. Reserved bits read as 0 and
ignore writes. ``pstrb`` selects the bytes written in RW registers; CTRL,
EVENTS and the counters act on the full write. Every access completes in its
first access cycle (``pready`` high, no wait state). ``pslverr`` is set with
``pready`` for an undefined address and for an access whose ``paddr[1:0]`` is
not 0, and such an access changes nothing. A write to a read-only register is
ignored without error.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 16 50

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x54435356
     - Block identification
   * - 0x004
     - CTRL
     - RW, W1
     - 0
     - [0] ``enable``, [1] ``search`` (write 1 to restart SEARCH, reads 0)
   * - 0x008
     - STATUS
     - RO
     - 0
     - [1:0] mode (0 IDLE, 1 SEARCH, 2 TRACK), [2] gate, [7:4] consecutive
       misses (holds at 15), [8] expected wedge number held, [25:16]
       expected wedge number (not specified while [8] is clear)
   * - 0x00C
     - PERIOD_EST
     - RO
     - 0
     - [27:0] period estimate T, 8 fraction bits
   * - 0x010
     - FORMAT
     - RW
     - 0x00082010
     - [7:0] PAD, [15:8] BURST, [23:16] GAP, in cells
   * - 0x014
     - SAM
     - RW
     - 0x0100F1A4
     - [15:0] SAM_PATTERN, [25:16] WEDGE_COUNT
   * - 0x018
     - QUAL
     - RW
     - 0x40141F40
     - [15:0] QUAL_THR, [19:16] QUAL_COUNT, [21:20] SAM_ERRORS, [31:24]
       SAM_SEARCH
   * - 0x01C
     - WINDOW
     - RW
     - 0x04003080
     - [11:0] SAM_TOL in samples, [15:12] MISS_LIMIT, [31:16] SEARCH_LIMIT in
       units of 64 clocks (0 disables the timeout)
   * - 0x020
     - GATE_LEAD
     - RW
     - 0x00000800
     - [19:0] GATE_LEAD in samples
   * - 0x024
     - EVENTS
     - W1C
     - 0
     - Sticky: [0] SAM found, [1] result, [2] miss, [3] lost, [4] search
       timeout, [5] late gate, [6] zone change
   * - 0x028
     - TB_LO
     - RO
     - 
     - Timebase bits [31:0]; the read copies bits [39:32] for TB_HI
   * - 0x02C
     - TB_HI
     - RO
     - 0
     - [7:0] timebase bits [39:32] copied by the last TB_LO read
   * - 0x030
     - CNT_WEDGES
     - RO, W clears
     - 0
     - Results delivered
   * - 0x034
     - CNT_SAMS
     - RO, W clears
     - 0
     - SAMs found
   * - 0x038
     - CNT_MISSES
     - RO, W clears
     - 0
     - Missed wedges
   * - 0x03C
     - CNT_PARITY
     - RO, W clears
     - 0
     - Results with ``srv_found`` and ``srv_parity_err`` set
   * - 0x040
     - CNT_LOST
     - RO, W clears
     - 0
     - Lost events
   * - 0x080
     - RESULT0
     - RO
     - 0
     - [0] found, [1] coasted, [2] lost, [3] zone change, [4] restart, [5]
       parity error, [6] wedge mismatch, [7] zero denominator, [9:8] mode,
       [13:10] zone, [23:16] smallest reliability. The read copies RESULT0 to
       RESULT8 into the holding set
   * - 0x084
     - RESULT1
     - RO
     - 0
     - Holding set: [19:0] track, [29:20] wedge
   * - 0x088
     - RESULT2
     - RO
     - 0
     - Holding set: [15:0] A, [31:16] B
   * - 0x08C
     - RESULT3
     - RO
     - 0
     - Holding set: [15:0] C, [31:16] D
   * - 0x090
     - RESULT4
     - RO
     - 0
     - Holding set: N, sign-extended
   * - 0x094
     - RESULT5
     - RO
     - 0
     - Holding set: Q, sign-extended
   * - 0x098
     - RESULT6
     - RO
     - 0
     - Holding set: [15:0] PES_N, [31:16] PES_Q
   * - 0x09C
     - RESULT7
     - RO
     - 0
     - Holding set: anchor
   * - 0x0A0
     - RESULT8
     - RO
     - 0
     - Holding set: interval
   * - 0x100 + 8z
     - ZONE_FREQ[z]
     - RW
     - 0x00200000
     - [23:0] F of zone z (z = 0 to 15)
   * - 0x104 + 8z
     - ZONE_PERIOD[z]
     - RW
     - 0x007D0000
     - [27:0] wedge period of zone z in samples, 8 fraction bits

The default FORMAT is PAD 16, BURST 32 and GAP 8 cells. The default SAM
pattern 0xF1A4 differs in at least 7 places from every 16-bit window that
overlaps the preamble. The other defaults are QUAL_THR 8,000, QUAL_COUNT 4,
SAM_ERRORS 1, SAM_SEARCH 64, SAM_TOL 128, MISS_LIMIT 3, SEARCH_LIMIT 1,024,
GATE_LEAD 2,048, 8 samples per cell and a period of 32,000 samples.

Counters are 32 bits, hold at 0xFFFFFFFF and are cleared by any write. A
counter or sticky bit takes its event at the end of the event's clock, so a
read in that clock returns the value before the event. The update clocks of
STATUS and PERIOD_EST are not specified, so a read near a change can return
the old or the new value. The timebase read by TB_LO in clock n is 8n, the
sample time of lane 0.

Last result
~~~~~~~~~~~

The last-result set holds the fields of the most recent result. It is
loaded in the clock in which ``srv_valid`` is high, so a register read in
that clock already sees the new result. A read of RESULT0 returns word 0 of
the set and copies the whole set into the holding set, from which RESULT1 to
RESULT8 are read. A result that lands between the read of RESULT0 and the
reads of the other words does not change them.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one clock
     - Outcome
   * - A counter's increment and a write to it
     - The write wins, the counter reads 0 from the next clock
   * - An event and the W1C write of its sticky bit
     - The bit stays set
   * - A result and a RESULT0 read
     - The read returns and holds the new result
   * - A result and a read of RESULT1 to RESULT8
     - The read returns the holding set, unchanged by the result
   * - A write to a format, window, threshold or zone register in one of the
       two clocks before a gate rise, or in the rise clock
     - The rise takes the old value, the next rise takes the new one
   * - A ``zone_sel`` change or ``CTRL.search`` write and a gate rise in TRACK
     - The gate is high in that clock, so the wedge finishes and SEARCH
       follows from its fall
   * - ``CTRL.enable`` cleared and any other request
     - The block is IDLE, the others are ignored
   * - A timeout and another restart request
     - One restart, each request gives its own event
   * - ``evt_sam_found`` and the timeout in the same clock
     - The SAM wins, no timeout
   * - A SAM found in SEARCH and a restart request before its
       ``evt_sam_found``
     - The restart wins, the SAM is dropped without an event
   * - A ``zone_sel`` change or ``CTRL.search`` write in the clock of
       ``evt_sam_found``
     - The wedge is a TRACK wedge, it finishes and SEARCH follows its fall
   * - Two requests while the gate is high in TRACK
     - Both flags are set, the SEARCH rise follows the fall
