Tucuman-RDC interface specification
===================================

Tucuman-RDC is the read data path of one disk channel. It takes eight 6-bit
ADC samples per clock and delivers corrected 4,096-byte sectors on a 64-bit
AXI4-Stream master, with a status sideband, event pulses and an APB4 register
port. This note gives what is seen at the ports and registers, and every rule
a testbench needs to predict them. Numbers that appear as names (``L``,
``SNAP_LAT``) are constants of ``tcr_pkg`` and take the values given here.

This is version 1.3 of the specification. The ``ID`` register does not carry
the version.

Clock and reset
---------------

The block has one clock, ``clk``, the ADC clock divided by eight, and one
synchronous active-low reset, ``rst_n``. The APB4 port, ``read_gate``,
``zone_sel`` and ``m_axis_tready`` are synchronous to ``clk``. The drive
controller's disk sequencer runs on the channel clock, so there is no
synchronizer anywhere in the block and none is needed at its ports.

Cycles are numbered by the rising edge that ends them. A value "in cycle n"
is the value on the port during cycle n, sampled at the edge that ends it.

Reset:

- While ``rst_n`` is low, ``pready`` and ``m_axis_tvalid`` are low in every
  cycle, including the first, and no port accepts a transfer. Event pulses are
  low in every reset cycle.
- Reset ends all activity. Partial sectors are lost, both buffer slots are
  freed, every counter and register returns to its reset value, and the
  sequence number restarts at 0.
- After reset the register unit clears both banks of the zone table, which
  takes ``ZONE_CLEAR_CYCLES`` (64) cycles. During the clear ``pready`` stays
  low, so an APB access started in the first cycle after reset completes
  after the clear. ``STATUS.init_done`` is set when the clear ends.
- An access in progress when ``rst_n`` falls is held through the reset and
  completes after the post-reset clear, as an access made then.
- ``ZONE_VALID`` resets to 0, so a ``read_gate`` rise before software has
  validated a zone gives a zone error (see below).
- The AXI4-Stream receiver must share the block's reset. A reset in the middle
  of a packet leaves that packet without ``tlast``, and only a reset of the
  receiver closes it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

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
     - Eight ADC samples, two's complement; sample i in bits [6i+5:6i], sample 0 earliest
   * - ``read_gate``
     - in
     - 1
     - Read gate from the disk sequencer
   * - ``zone_sel``
     - in
     - 4
     - Zone of the next sector, sampled at each sector start
   * - ``m_axis_tdata``
     - out
     - 64
     - Corrected user data, user byte 8b+i of beat b in bits [8i+7:8i]
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tlast``
     - out
     - 1
     - Last of the 512 beats of a sector
   * - ``sts_fail``
     - out
     - 1
     - Sector could not be corrected; data is as received for failed interleaves
   * - ``sts_corrected``
     - out
     - 8
     - Symbols whose value the decoder changed
   * - ``sts_erasures``
     - out
     - 8
     - Erasures passed to the decoder
   * - ``sts_seq``
     - out
     - 16
     - Sector sequence number
   * - ``sts_overrun_before``
     - out
     - 1
     - At least one sector was dropped between the previous delivered sector
       and this one, in mark order
   * - ``evt_sync_found``
     - out
     - 1
     - One-cycle pulse, sync mark found
   * - ``evt_sync_timeout``
     - out
     - 1
     - One-cycle pulse, no qualification or no mark in time
   * - ``evt_sector_end``
     - out
     - 1
     - One-cycle pulse, a sector's data field was read whole
   * - ``evt_abort``
     - out
     - 1
     - One-cycle pulse, a sector was aborted by the read gate
   * - ``evt_overrun``
     - out
     - 1
     - One-cycle pulse, a sector was dropped because both buffer slots were busy
   * - ``evt_zone_error``
     - out
     - 1
     - One-cycle pulse, the selected zone is not valid
   * - ``tap_valid``
     - out
     - 1
     - Soft symbol tap, a symbol is presented
   * - ``tap_value``
     - out
     - 10
     - Tap symbol value as received
   * - ``tap_score``
     - out
     - 4
     - Tap symbol score
   * - ``tap_cand``
     - out
     - 1
     - Tap symbol is an erasure candidate
   * - ``tap_first``, ``tap_last``
     - out
     - 1 each
     - With symbol 0 and with symbol 3,439 of a sector
   * - ``tap_abort``
     - out
     - 1
     - One-cycle pulse, the sector on the tap ended early
   * - ``tap_seq``
     - out
     - 16
     - Sequence number of the sector on the tap
   * - ``tap_cap``
     - out
     - 6
     - Erasure cap of the sector on the tap
   * - ``paddr``
     - in
     - 14
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error, valid with ``pready``

The ``sts_*`` signals hold the status of the sector being output from its
first beat through its ``tlast`` beat. Reset clears them, and while
``m_axis_tvalid`` is low they keep the last sector's status. Receivers should
read them only with ``m_axis_tvalid`` high.

Sector format
-------------

A sector on the disk is a preamble, a 24-bit sync mark and a data field of
44,075 channel bits. Sectors read under one gate are separated by a gap of
64 or more bits of any content.

Bits are written as NRZ levels. A level is +1 or -1, written 1 or 0 as a bit.
The NRZI form of a sequence has a 1 where the level changes.

Preamble
   NRZ 1100 repeated (the 2T pattern), starting with 1. Its length is set by
   the writer; the nominal length is 512 bits.

Sync mark
   The NRZI pattern ``0x94882A`` (binary 1001 0100 1000 1000 0010 1010), sent
   most significant bit first, following the last preamble level. No two of
   its transitions are adjacent and none of its runs without a transition is
   longer than 5 bits, so the detector sees no 1T pulse in it. Every 24-bit
   window that starts in the preamble, at any of its four phases, and ends
   before the mark's last bit differs from the mark in at least 8 NRZI bits
   and from its NRZ levels of either polarity in at least 8 bits. A window
   that ends 1 to 7 bits after the mark's last bit differs from the mark, over
   the mark bits it holds, in at least 8 NRZI bits and 7 NRZ bits.

Data field
   215 EDC blocks of 205 bits. A block is 40 modulation codewords of 5 bits
   followed by one EDC parity word of 5 bits. The field's first bit follows the
   mark's last bit.

User data and symbols
~~~~~~~~~~~~~~~~~~~~~

The 4,096 user bytes form a bit stream of 32,768 bits, most significant bit
of each byte first: user bit n is bit 7 - (n mod 8) of byte n div 8. A 32-bit
pad field follows and holds the CRC-32 of the user bytes, most significant bit
first (bit 32,768 is CRC bit 31). The CRC is the IEEE 802.3 CRC-32 (reflected
polynomial 0xEDB88320, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF), the one
zlib computes.

The 32,800 bits form 3,280 data symbols of 10 bits. Symbol p holds bits 10p to
10p + 9, bit 10p being its most significant bit. Symbols 3,277 to 3,279 and the
two low bits of symbol 3,276 are pad bits.

Reed-Solomon code
~~~~~~~~~~~~~~~~~

Symbols are elements of GF(2^10) built on the primitive polynomial
x^10 + x^3 + 1 (0x409), with α = x (the element 2). The code is four
interleaved shortened RS(860, 820) codes with generator
g(x) = (x - α^1)(x - α^2)...(x - α^40). It corrects any pattern of e errors and
s erasures in an interleave with 2e + s ≤ 40.

Data symbol p belongs to interleave p mod 4 at index j = p div 4 (0 to 819).
Each interleave's 40 check symbols are computed by systematic encoding: with
m(x) = Σ m_j x^(859 - j) over the 820 data symbols, the check polynomial is
m(x) mod g(x) = Σ c_k x^(39 - k), and c_k is check index k. On the disk the 160
check symbols follow the data symbols: disk symbol 3,280 + q is check index
q div 4 of interleave q mod 4. So disk symbol p (0 to 3,439) is, in its
interleave, the coefficient of x^(859 - p div 4).

These conventions are those of the Python package galois with
``GF(2**10, irreducible_poly=0x409)`` and first consecutive root 1, which
cross-checks the reference model. galois does not build RS(860, 820) directly,
because GF(2^10) has no element of order 860, so the cross-check uses its
RS(1023, 983) shortened to 820 data symbols, which is the same code.

Modulation code
~~~~~~~~~~~~~~~

The 3,440 symbols in disk order form a stream of 34,400 bits, each symbol most
significant bit first, which is cut into 8,600 nibbles, the first bit of the
stream being the most significant bit of nibble 0. Nibble v is written as the
NRZI codeword below, most significant bit first. The 16 codewords are the
5-bit words with no three consecutive ones that neither start nor end with two
ones, less 00000, in increasing order. The MTR rule (no three consecutive
transitions) thus holds across codeword boundaries, and no run without a
transition is longer than 8 bits.

.. list-table::
   :header-rows: 1

   * - Nibble
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - Codeword
     - 00001
     - 00010
     - 00100
     - 00101
     - 00110
     - 01000
     - 01001
     - 01010
     - 01100
     - 01101
     - 10000
     - 10001
     - 10010
     - 10100
     - 10101
     - 10110

Any other 5-bit word is invalid. It decodes to nibble 0 and makes the symbols
it reaches erasure candidates.

EDC parity word
~~~~~~~~~~~~~~~

Block i (0 to 214) holds codewords 40i to 40i + 39, which carry user nibbles
40i to 40i + 39, that is symbols 16i to 16i + 15. Its 205 bits are numbered 0
to 204 within the block, and b_i is the NRZ level of bit i (1 for +1). The
block's syndrome is the 3-bit value

   S = (Σ_{i=0..199} b_i·x^(204-i) mod (x^3 + x + 1)) XOR (Σ_{i=200..204} b_i·C_(i-200))

where a polynomial a_2·x^2 + a_1·x + a_0 is the value 4a_2 + 2a_1 + a_0, and the
parity word's bits carry the fixed columns C = (6, 3, 1, 4, 6). The parity word
at bits 200 to 204 is the smallest codeword, taken as a 5-bit number, that
makes S = 0. For each level before the parity word and each syndrome of bits
0 to 199 at least one codeword qualifies. The reader forms S on its NRZ
decisions, and a block with S ≠ 0 is an EDC failure.

The check detects every error pattern that spans at most 3 bits. At the SNR of
BER 1e-3 it detected 96% of the detector's error events in the model (``make
ber``), where the even and odd parities it replaces detected 86%. The columns
of bits 200 to 204 are not powers of x, because no degree-3 check by powers of
x can be met by a single codeword from the 16 for every syndrome.

Timing recovery
---------------

Position of each bit
~~~~~~~~~~~~~~~~~~~~

A read starts in the first cycle r in which ``read_gate`` is high while the
block is idle. The block is idle after reset and from the end of each flush.
Samples of the ADC word on the port in cycle r + ``ITR_START_DELAY`` (20) are
numbered 0 to 7, and earlier and later samples continue the numbering, so the
sample of lane i in cycle r + 20 + w has index 8w + i.

Bit k of the read (k = 0, 1, 2, ...) is interpolated at position
p_k = φ_0 + k·ω in sample units, where ω is the zone's ``omega`` field (Q2.24)
and φ_0 its ``start_phase`` field (Q0.24). Positions are exact Q2.24 sums, so
p_k carries 24 fraction bits and never rounds. With n = ⌊p_k⌋ and f the top six
bits of the fraction (the phase, 0 to 63), the bit's sample is

   y_k = sat8((Σ_{t=0..7} h[f][t]·x[n - 3 + t] + 32) >>> 6)

where x[m] is ADC sample m, h the 64 × 8 coefficient table and sat8 saturation
to -128 to 127. The table is part of this specification. Row f holds, for taps t = 0 to 7,
the sinc at offset u = t - 3 - f/64 times the Kaiser window
I_0(5·√(1 - (u / 4.5)²)) / I_0(5), so β = 5 over a half-width of 4.5 samples.
The row is scaled to sum to 256, each tap is rounded to the nearest integer
(ties to even), and the rounding residue is added to the largest tap. The
last tap of bit k is sample n + 4. The cycle in which the ADC word holding that
sample is on the port is the bit's last-tap cycle, c(k) = r + 20 +
⌊(n + 4) / 8⌋.

ω must lie between 1 and 8/7 (exclusive), and the outermost zone's ω, about
1.005, lies well inside. The formula above holds with the positions that the
timing loop sets. With the loop off or frozen from the read start, the
positions are p_k = φ_0 + k·ω for the whole read, as before.

Timing loop
~~~~~~~~~~~

ADC word m of a read is the word on the port in cycle r + 20 + m, and group m
is the set of bits whose last tap lies in it, so c(k) = r + 20 + m for every
bit k of group m. A(v) denotes the ADC word that holds the last tap of bit
8v + 7, the last bit of word v.

The loop acts once per ADC word. All quantities are integers; ⌊x / 2^s⌋ is an
arithmetic shift, which rounds toward minus infinity.

Positions
   p_0 = φ_0 at a read start. For a bit k of group m, p_(k+1) = p_k + σ_m,
   except for the last bit of the group, where p_(k+1) = p_k + σ_m + Z_m. σ_m
   is the step and Z_m ≥ 0 the kick of ADC word m, both in Q2.24. Every step
   of a group, the last one with its kick included, lies between 2^24 and
   S_MAX = 19,173,961, the largest Q2.24 value below 8/7, so every cycle yields
   seven or eight bits.

Step
   σ_m = clamp(⌊I_(m-2) / 2^16⌋ + P_m, 2^24, S_MAX), where P_m is the
   proportional term of ADC word m (zero in a word without an error) and
   I_(m-2) the integrator two ADC words before.

Integrator
   I is unsigned Q2.40. At a read start I = ω·2^16 for every ADC word before
   word 0, and a back-to-back sector start keeps it. In ADC word m,
   I_m = clamp(I_(m-1) + ΔI_m, I_lo, I_hi), with
   I_lo = max(2^40, ω·2^16 - ω·2^8) and
   I_hi = min((S_MAX + 1)·2^16 - 1, ω·2^16 + ω·2^8), ω being the read's omega
   field. The window of ±1/256 covers the ±2,000 ppm to be tracked twice over.

Error terms
   An error E applied in ADC word m gives P_m = ⌊E·2^12 / 2^kp⌋ and
   ΔI_m = ⌊E·2^20 / 2^ki⌋, with the shifts of the error's kind (``kp_acq``
   and ``ki_acq`` for acquisition, ``kp_trk`` and ``ki_trk`` for tracking). A
   shift of zero makes its term zero. At most one error falls in an ADC word.
   The loop fields are taken from the read start's snapshot and kept for every
   sector of the read, like ω. So is ``track_delay``, although it lies among
   the equalizer fields, because it belongs to the timing loop.

Loop off
   With ``kp_acq`` = 0 in the read start's snapshot the loop is off for the
   read: every ADC word is treated as frozen.

2T detection
^^^^^^^^^^^^

Detection works on the interpolator output y_k (y_k = 0 for k < 0). For word w,
with k = 8w + i and sums over i = 0 to 7:

- C_w = y_8w - y_(8w+2) + y_(8w+4) - y_(8w+6) and
  S_w = y_(8w+1) - y_(8w+3) + y_(8w+5) - y_(8w+7);
- M_w = |C_w| + |S_w|;
- N_w = Σ |y_k - y_(k-2)|;
- R_w = Σ |y_k + y_(k-2) - y_(k-1) - y_(k-3)|.

Word w is 2T-like if M_w ≥ 64, 5·M_w ≥ 2·N_w and 2·R_w ≤ N_w. The tests are
ratios and N_w and R_w ignore DC, so gain and DC errors do not matter. After
each sector start word w_s, the 2T preamble is detected at the first word
w_d ≥ w_s + 3 for which words w_d - 3 to w_d are all 2T-like. There is one
detection per sector.

Zero-phase start
^^^^^^^^^^^^^^^^

The detection run gives the quarter-rate DFT X = Σ C_w and Y = -Σ S_w over
words w_d - 3 to w_d, and the 2T phase is the angle of (X, Y). It is folded
into the first quadrant as (u, v) with a rotation r:

.. list-table::
   :header-rows: 1

   * - Condition
     - r
     - u
     - v
   * - X > 0, Y ≥ 0
     - 0
     - X
     - Y
   * - X ≤ 0, Y > 0
     - 1
     - Y
     - -X
   * - X < 0, Y ≤ 0
     - 2
     - -X
     - -Y
   * - X ≥ 0, Y < 0
     - 3
     - -Y
     - X

With a = min(u, v) and b = max(u, v), q_1 is the number of i in 0 to 31 with
1024·a ≥ T_i·b, where T_i = round(1024·tan((2i + 1)π/256)):

   13, 38, 63, 88, 114, 139, 165, 191, 217, 243, 270, 297, 324, 352, 381, 410,
   439, 469, 500, 531, 564, 597, 631, 666, 703, 740, 779, 820, 862, 905, 951, 999

The angle in 64ths of a quarter turn is q = 64 - q_1 if v > u and q = q_1
otherwise, and q = 0 if X = Y = 0. The jump is d = (64 - q) mod 64 in 64ths of
a bit, J = ⌊d·ω / 64⌋ in Q2.24, and after it the 2T samples lie at pattern
phase ρ = (r + 1) mod 4 if q ≠ 0 and ρ = r if q = 0. The jump moves every
later bit forward by J, which is less than one bit.

The jump starts in ADC word m_z = A(w_d) + 12:

- In word m_z the proportional term is x = min(⌊J / 8⌋, S_MAX -
  ⌊I_(m_z-2) / 2^16⌋) in place of any error, so every step of the group grows
  by x.
- Word m_z + 1 adds nothing.
- From word m_z + 2 on, the rest R = J - c·x, c being the number of bits of
  group m_z, goes out as kicks Z_m = min(R, S_MAX - ⌊I_(m-2) / 2^16⌋), each
  taken off R. The jump ends in the word m_e whose kick leaves R at zero
  (m_e = m_z + 2 if nothing is left).

Errors that fall in words m_z to m_e are dropped. If the timing freeze bit is
set in word m_z the jump is dropped, and that sector runs no acquisition.

Acquisition
^^^^^^^^^^^

The acquisition phase detector works on a two-sample value of each bit that is
exact for a sine at a quarter of the sample rate, which the 2T preamble is to
within the rate offset. With n = ⌊p_k⌋ and f the top six fraction bits of p_k,

   v_k = c_f·x[n] + c_(64-f)·x[n+1],  c_f = round(256·cos(πf / 128))

   c_0 to c_64: 256, 256, 256, 255, 255, 254, 253, 252, 251, 250, 248, 247,
   245, 243, 241, 239, 237, 234, 231, 229, 226, 223, 220, 216, 213, 209, 206,
   202, 198, 194, 190, 185, 181, 177, 172, 167, 162, 157, 152, 147, 142, 137,
   132, 126, 121, 115, 109, 104, 98, 92, 86, 80, 74, 68, 62, 56, 50, 44, 38,
   31, 25, 19, 13, 6, 0

The expected 2T pattern is e_k = +1 if (k + ρ) mod 4 = 0, e_k = -1 if it is 2,
and e_k = 0 otherwise. Group m gives the Mueller-Muller error

   E_m = Σ (v_k·e_(k-1) - v_(k-1)·e_k)

over the bits k of the group, where bit k - 1 may lie in group m - 1. The group
breaks the pattern if one of its bits has e_k = +1 and v_k ≤ 0, or e_k = -1 and
v_k ≥ 0.

Acquisition takes the groups m ≥ m_e + 2 whose first bit lies before bit 8·w_t
(tracking below) and before the next sector start's first bit. It ends at the
first group that breaks the pattern, which is the preamble's end, and that
group's error is not used. The error of group m is applied in ADC word m + 5.
Only the read's first sector uses ``ki_acq``. Back-to-back sectors take it as
zero, because they keep the frequency that tracking refined, and acquire the
phase alone.

Tracking
^^^^^^^^

Tracking starts at word w_t = w_q + max(``track_delay``, 24), where w_q is the
word that holds the qualification bit q (Sync and framing). Tracking words are
the words w_t ≤ w < w_s' (w_s' the next sector start word) whose own and
previous word's decisions are ready.

The tracking detector uses the equalized samples z_k and the expected samples
ẑ_k = Σ_(j=0..4) g_j·s(a_(k-j)), where a are the detector's decisions (taken as
0 before a read's first decision), s(1) = +1, s(0) = -1, and g_j the ``resp``
fields of the equalizer fields in use for word w. At a read start z_(-1) and
ẑ_(-1) are 0. Word w gives

   e_w = Σ_(i=0..7) (z_k·ẑ_(k-1) - z_(k-1)·ẑ_k),  k = 8w + i

which is applied in ADC word A(w + 20) + 9, unless a sector starts in words
w + 1 to w + 20. The loop thus holds from every sector start until its own
acquisition.

The same word gives the residual

   r_w = Σ_(i=0..7) |z_k - ẑ_k|,  k = 8w + i

A word with r_w ≥ ``TRACK_HOLD`` (64) is held, because its decisions do not
fit its samples, as in a noise burst or a media defect. A held word's error is
applied with ΔI = 0 and P = ⌊e_w·2^12 / 2^(kp + 2)⌋, kp being ``kp_trk``
(zero if ``kp_trk`` is zero). The integrator then keeps its frequency through
a defect, so the next sector starts from it, and the phase follows at a
quarter of the gain. Drops and frozen words apply to a held word's error as to
any other.

Freeze
^^^^^^

ADC word m is frozen if ``LOOP_CFG`` bit 0 is set in cycle r + 19 + m (set by
an APB write completed in an earlier cycle) or the loop is off. In a frozen
word P_m = 0, ΔI_m = 0, Z_m = 0, the errors falling in it are dropped, and an
unfinished jump keeps its rest for the next word that is not frozen. Frozen
from the read start, the loop keeps σ = ω and the positions of the open loop.

Loop delays
^^^^^^^^^^^

Every feedback of the timing and equalizer loops has the fixed delay below.
The acquisition loop, from a group to the step that its error changes, closes
in 5 ADC words, within the 6 that the architecture allows. The integrator
closes on itself in one ADC word and each equalizer accumulator in one word.

.. list-table::
   :header-rows: 1

   * - Feedback
     - From
     - Applied in
   * - Acquisition error (P and ΔI)
     - Group m
     - ADC word m + 5
   * - Tracking error (P and ΔI)
     - Word w
     - ADC word A(w + 20) + 9
   * - Integrator into the step
     - I_m
     - Step σ_(m+2)
   * - Zero-phase jump
     - Detection word w_d
     - ADC words from A(w_d) + 12
   * - Equalizer gain, DC and LMS
     - Word w
     - Word w + 20

Read end
^^^^^^^^

The loop runs until the read ends, whatever the sector state, so tracking goes
on through a timeout, an abort and WAIT_GATE_LOW. The last ADC word in which
it acts is the word on the port in cycle f + 8, the last cycle of the flush:

- An error due in that word or an earlier one is applied as usual, including
  its ΔI.
- An error due in a later ADC word is dropped. Such errors are the acquisition
  errors of the last groups and the tracking errors of words whose due word
  lies past cycle f + 8, and also those of words w for which word w + 20 is
  never emitted.
- A jump that has not ended is dropped with its rest.

Nothing is carried into the next read, which starts from I = ω·2^16.
``LOOP_FREQ`` holds ⌊I / 2^16⌋ of the read's last ADC word until the next read
start loads ω. A read whose gate falls before cycle r + 10, or that gets a zone
error, leaves ``LOOP_FREQ`` unchanged.

Words and the read gate
~~~~~~~~~~~~~~~~~~~~~~~

Bits are grouped in words of eight: word w holds bits 8w to 8w + 7, lane i
holding bit 8w + i. The word index counts from the read start and is the same
in every unit. Each bit carries a gate flag, 1 if ``read_gate`` was high in
every cycle from r through c(k).

``read_gate`` falling means a cycle f in a read in which it is low. The block
keeps interpolating through cycle f + ``FLUSH_CYCLES`` (8). It emits every word
whose eight bits all have c(k) ≤ f + 8, marks the last of them as the read's
end, and then emits no more words for that read. The block is idle from cycle f + 9. A rise
during the flush therefore starts a read at f + 9 if ``read_gate`` is high
then, or later at its next high cycle. The gate may be low for a single cycle,
but the next read starts no earlier than f + 9.

Sector start and zone snapshot
------------------------------

A sector start happens at a read start and, for a back-to-back sector, right
after the data field of the previous sector. Each sector start requests a
snapshot of one zone, in the request cycle:

- at a read start, cycle r + 1;
- back-to-back, cycle c(k_last) + ``B2B_REQ_DELAY`` (8), where k_last is the
  previous sector's last data bit, and only if ``read_gate`` has stayed high
  through that cycle. If the gate fell earlier, the read is ending and no
  snapshot is requested. After a field that completed, the next word is
  still a sector start word w_s, and the sector ends with the read without an
  event. After an aborted field no sector starts.

In the request cycle the register unit samples ``zone_sel`` and checks
``ZONE_VALID`` for that zone. If the zone is valid, the zone's four active
words are copied into the snapshot, which every unit uses for the whole sector,
within ``SNAP_LAT`` (16) cycles. If the zone has a commit pending, the copy from
shadow to active is made first, inside the same 16 cycles. If the zone is not
valid, ``evt_zone_error`` pulses in the request cycle + 1, no snapshot is
taken, and the block waits for ``read_gate`` to fall: no sector is searched
until the next read. At a read start no word is emitted, and the read still
ends by the flush rule, so the block is idle from f + 9.

``zone_sel`` may change at any time. It is used at the next request only, so a
change inside a sector takes effect at the next sector.

Units change over to a new snapshot at fixed words, so that results depend
on the words alone and not on cycles. The sector-start word w_s is word 0 at a
read start and, back-to-back, the word after the one holding the previous
sector's last data bit.

.. list-table::
   :header-rows: 1

   * - Unit fields
     - At a read start
     - Back-to-back
   * - Timing (ω, φ_0)
     - from bit 0
     - kept from the read start
   * - Equalizer
     - from word 0
     - from word w_s + ``EQ_SWITCH_WORDS`` (32)
   * - Detector table (words ready)
     - from word ``DET_READY_READ`` (16)
     - from word w_s + ``DET_READY_B2B`` (48)

Before its change-over word a unit keeps the previous sector's fields.

A back-to-back sector keeps the read's ω and bit positions: the channel rate
cannot change between two sectors under one gate. A zone change under one gate
changes the equalizer and detector fields but not the rate; a rate change needs
the gate low and a new rise.

Zone table
----------

The table holds 16 zones of four 256-bit words in two banks, shadow and
active. Software writes the shadow bank and commits a zone, which copies its
four words to the active bank at once. Snapshots read only the active bank.

.. list-table:: Zone word fields (offsets into the 1,024-bit zone; word w holds bits 256w to 256w + 255)
   :header-rows: 1
   :widths: 20 12 10 58

   * - Field
     - Offset
     - Width
     - Meaning
   * - ``omega``
     - 0
     - 26
     - ADC samples per bit, unsigned Q2.24
   * - ``start_phase``
     - 26
     - 24
     - φ_0, position of bit 0, unsigned Q0.24
   * - ``kp_acq``, ``ki_acq``, ``kp_trk``, ``ki_trk``
     - 50, 55, 60, 65
     - 5 each
     - Timing loop gain shifts; zero turns the term off, and ``kp_acq`` = 0 the loop
   * - ``eq_tap[t]``, t = 0..9
     - 70 + 10t
     - 10 each
     - Equalizer taps, signed Q2.8
   * - ``eq_gain``
     - 170
     - 10
     - Equalizer gain, unsigned Q2.8
   * - ``eq_dc``
     - 180
     - 8
     - DC offset added after the gain, signed, output LSBs
   * - ``slice_thr``
     - 188
     - 8
     - Tentative slicer threshold, unsigned
   * - ``lms_shift``, ``gain_shift``, ``dc_shift``
     - 196, 200, 204
     - 4 each
     - Adaptation step shifts; zero turns the loop off
   * - ``track_delay``
     - 208
     - 8
     - Words from qualification to tracking, taken from the read start's
       snapshot only. Values below 24 act as 24
   * - ``det_q[m][j]``, m, j = 0..2
     - 256 + 10(3m + j)
     - 10 each
     - Boundary filter coefficients, signed Q3.7
   * - ``det_thr[c][b]``, c = 0..1, b = 0..4
     - 346 + 12(5c + b)
     - 12 each
     - Boundary thresholds, signed, equalizer output LSBs
   * - ``resp[i]``, i = 0..4
     - 466 + 8i
     - 8 each
     - Equalized response g_i to an NRZ level, signed, output LSBs
   * - ``dtab[c]``, c = 0..1
     - 512 + 32c
     - 32 each
     - Decision table of case c
   * - ``rel_scale[b]``, b = 0..4
     - 576 + 8b
     - 8 each
     - Reliability scale per boundary
   * - ``rel_shift``
     - 616
     - 4
     - Reliability shift

All other bits are reserved, written as zero and ignored. Per-zone case files
with the fields for the test channel are generated by
``scripts/gen_zone_cases.py`` into ``dv/tests/cases``.

Equalizer
---------

Bit k's equalized sample is

   z_k = sat8((((Σ_{t=0..9} eq_tap[t]·y_{k-t})·eq_gain + 2^15) >>> 16) + eq_dc)

where y_{k-t} for k - t < 0 is 0. Samples before a back-to-back sector start are
the previous bits of the read. The tentative decision of bit k is +1 if
z_k > slice_thr, -1 if z_k < -slice_thr, and 0 otherwise. The taps, gain and DC offset of word k's equation are those in use for the
word that holds bit k, as the adaptive loops below set them.

Adaptive loops
~~~~~~~~~~~~~~

The equalizer keeps its taps, gain and DC offset in accumulators with 16 bits
below each field's LSB: A_t (signed, 26 bits), G (unsigned, 26 bits) and D
(signed, 24 bits). The values in use are ⌊A_t / 2^16⌋, ⌊G / 2^16⌋ and
⌊D / 2^16⌋. On its change-over word a sector's snapshot loads
A_t = ``eq_tap[t]``·2^16, G = ``eq_gain``·2^16 and D = ``eq_dc``·2^16, so every
sector restarts from its zone.

Word w whose own and previous word's decisions are ready gives, with
e_k = z_k - ẑ_k (ẑ as in Tracking), y the equalizer's input samples, sums
over k = 8w to 8w + 7, and sgn(0) = 0:

- gain error E_g = Σ sgn(ẑ_k)·e_k;
- DC error E_d = Σ e_k;
- LMS sums S_t = Σ sgn(e_k)·sgn(y_(k-t)), t = 0 to 9.

When word v enters, the result of word w = v - 20 updates the accumulators,
and word v uses the updated values. The update is made only if:

- the 2T preamble of the sector that contains word v was detected at w_d, and
  w ≥ w_d + 4;
- w is not before the change-over word in effect for word v;
- the loop's freeze bit is clear in cycle c(8v + 7), the last-tap cycle of
  word v's last bit (set by an APB write completed in an earlier cycle), and
  its shift field is not zero;
- for LMS, w lies in the data field of its sector, from word ⌈D/8⌉ + 4 to word
  ⌊(D + 44,075)/8⌋ - 1, D being the sector's first data bit.

The updates are A_t ← sat(A_t - S_t·2^(16 - ``lms_shift``)),
G ← sat(G - ⌊E_g·2^16 / 2^``gain_shift``⌋) and
D ← sat(D - ⌊E_d·2^16 / 2^``dc_shift``⌋), each saturated to its accumulator's
range. On a change-over word the snapshot load replaces the update. Gain and
DC run from the preamble on, LMS in the data field only, and all three hold
from each sector start until its 2T detection.

The freeze bits (``LOOP_CFG`` bits 1 to 3) can be written at any time,
including in the middle of a data field. A write that completes in cycle n
freezes, or releases, the updates of the words v with c(8v + 7) > n and
leaves those of earlier words as they were. A frozen loop keeps its
accumulator, so the values in use and ``EQ_GAIN``, ``EQ_DC`` and ``EQ_TAP``
hold until the release or the next change-over word.

Detector
--------

The detector decides the NRZ level a_k of every bit from z_k, z_{k+1} and
z_{k+2} and its own four previous decisions. Three boundary filters give

   F_m(k) = Σ_{j=0..2} det_q[m][j]·z_{k+j},  m = 0, 1, 2

in units of 2^-7 output LSB. Boundaries 0 and 1 use filter 0, boundaries 2 and 3
filter 1, boundary 4 filter 2 (m(b)). The hypothesis h is the 4-bit number
whose bit i - 1 is the decision of bit k - i (1 for +1), i = 1 to 4, and its
case is c = bit 0 of h. With s(1) = +1 and s(0) = -1, each hypothesis has the
thresholds

   T[h][b] = det_thr[c][b]·2^7 + Σ_{j=0..2} det_q[m(b)][j]·Σ_{i=1..4, i+j≤4} resp[i+j]·s(h bit i-1)

Equalized samples after the last word of a read are taken as 0. Comparator b
gives y_b = 1 if F_m(b)(k) ≥ T[h][b] and 0 otherwise, and the
decision is bit y of ``dtab[c]`` with y = {y_4, y_3, y_2, y_1, y_0}, read as 1
for +1. The hypothesis of bit k is formed from the block's own decisions.
Before the first decision of a read, the previous decisions are taken as 0
(level -1).

Reliability
~~~~~~~~~~~

With h the hypothesis that the mux
chain selected for bit k, c its case and y its comparator code, boundary b
bounds the decision if flipping y_b alone changes it, that is if bit y and bit
y XOR 2^b of ``dtab[c]`` differ. Its scaled margin is

   μ_b = min(15, (|F_m(b)(k) - T[h][b]|·rel_scale[b]) >> (7 + rel_shift))

and the bit's reliability is the smallest μ_b over the bounding boundaries, or
15 if none bounds it. Error propagation then limits it: if the decision under
the hypothesis h XOR 1 (the previous decision flipped) differs from the
decision under h, the reliability is at most the previous bit's reliability
after its own limit. The decision under h XOR 1 is the candidate from the
comparators of h XOR 1 and the table of case c XOR 1. The previous bit of a
word's lane 0 is lane 7 of the previous word.
Zero is the least reliable value. A bit of a word that is not ready has
reliability 0.

The detector's words are marked not ready from a sector start until its
threshold table has been expanded from the new snapshot, and sync and framing
neither qualify nor search them. Decisions of words that are not ready are 0
(level -1), and later hypotheses use them as such.

Sync and framing
----------------

States: IDLE, ACQUIRE, SEARCH, DATA and WAIT_GATE_LOW. ``STATUS.sync_state``
shows the state (0 to 4 in that order).

Qualification
   In ACQUIRE, the run length counts consecutive bits of ready words whose
   tentative decision t_k is nonzero and equal to -t_{k-2}. The preamble is
   qualified at the bit at which the run reaches ``SYNC_QUAL.len``. A bit
   that breaks the rule sets the run to 0, and so does every bit of a word
   that is not ready (t_{k-2} is still the bit's own tentative decision). With
   a length of 0 the first ACQUIRE bit that lies in a ready word qualifies,
   whatever its tentative decision. For a back-to-back sector the bits
   after k_last in the word that holds k_last count as bits of a word that
   is not ready, because a word frames bits of one field only. So q lies in
   a ready word after w_s, and no mark ends in the word that holds k_last.
   ACQUIRE lasts at most ``SYNC_ACQ_LIMIT`` bits counted from its first bit
   (bit 0 of the read, or k_last + 1 back-to-back), words not ready included,
   and a qualification on the limit's last bit counts. If the preamble is not
   qualified by then, the sector times out. A limit of 0 acts as 1.

Search
   Let q be the qualification bit. The mark is searched at every end bit e with
   q < e ≤ q + ``SYNC_WINDOW``, so the window's last bit is included. The
   distance at e is the smallest of three counts: the bits in which the NRZI
   of the decisions x_{e-23} ... x_e (x_k = a_k XOR a_{k-1}) differ from the
   mark, and the bits in which the decisions a_{e-23} ... a_e differ
   from the mark's NRZ levels written after a level of 0, or from their
   complement (the first bit against the most significant bit in each case).
   The mark matches at e if the distance is at most 2, so two decision
   errors anywhere in the mark, or a run of decision errors, still find it at
   the exact bit, while a window over the preamble needs at least four
   decision errors to match (six in the NRZ forms). Where several end bits of
   one word match, the one with the smallest distance is taken, then the
   earliest. If no end bit in the window matches, the sector times out at bit
   q + window. The search covers every emitted word, whatever its gate flags.

Data
   The first data bit is D = e + 1, and the field is bits D to D + 44,074.
   ``SYNC_POS`` shows D, and ``evt_sync_found`` pulses once per mark found.
   When the last data bit has been framed, ``evt_sector_end`` pulses and the
   state returns to ACQUIRE for a back-to-back sector.

Sector end and abort
   A sector is aborted if any bit of its data field has its gate flag at 0,
   that is if ``read_gate`` fell in or before the last-tap cycle of the last
   data bit. ``evt_abort`` pulses, nothing of that sector is output, its
   buffer slot is freed, and the state goes to WAIT_GATE_LOW. A gate that falls
   after the last data bit's last-tap cycle ends the read normally: the sector
   is output, and ACQUIRE or SEARCH ends without an event.

Timeout
   ``evt_sync_timeout`` pulses once and the state goes to WAIT_GATE_LOW, where
   it stays, whatever the data, until the read ends. No search is made over the
   missed sector or any later one under the same gate.

The read's end returns every state to IDLE. A read that ends in ACQUIRE or
SEARCH gives no event.

Each of ``evt_sync_found``, ``evt_sync_timeout``, ``evt_sector_end`` and
``evt_abort`` comes once, in the order of the bits that cause it, within 32
cycles after the last-tap cycle of that bit (the mark's last bit, the bit at
which the limit or window runs out, the field's last bit). Events whose
bits lie in one word come in the same cycle. ``evt_abort`` comes within 32
cycles after the gate's fall f, and in the cycle of its sector's
``evt_sync_found`` at the earliest.

Modulation decoder
------------------

The field's bits are converted to NRZI with the mark's last decision as the
previous level, cut into 5-bit codewords, decoded with the table above, and
every 41st codeword is removed as the EDC parity word after the block check.
Nibbles form the symbols in disk order. Symbols reach the RS decoder at most one
per cycle, each EDC block's 16 symbols after its parity word has been checked,
in symbol order.

Erasure marking follows these rules.

- An NRZI bit is formed from two decisions, and its reliability is the lower
  of their two reliabilities. For the field's first bit the earlier decision
  is the mark's last one. A codeword's reliability is the lowest reliability
  of its five NRZI bits. A symbol's score is the lowest reliability of the
  codewords that carry any of its bits (three codewords, because a symbol
  spans 2.5 nibbles).
- A symbol is a candidate if an invalid codeword carries any of its bits, or
  its score is at most ``ERASE_CFG.thr_low``, or its score is at most
  ``ERASE_CFG.thr_edc`` and its block failed the EDC check. The first symbol
  of block i (symbol 16i, i ≥ 1) is also a candidate if its score is at most
  ``thr_edc`` and block i - 1 failed. A wrong decision on bit 204 of block
  i - 1 fails that block and corrupts the first nibble of block i, whose own
  check still passes. Block 0 takes no failure from the sector before it,
  and a failure of block 214 marks nothing beyond its own symbols.
- Each interleave keeps a list of at most ``ERASE_CFG.cap`` candidates (40 if
  the field is larger). Candidates are offered in symbol order. While the list
  is not full a candidate is appended. When it is full, a candidate replaces the
  entry with the highest score only if its own score is strictly lower. Among
  entries of equal highest score the latest offered one is replaced. Ties
  therefore keep the earlier symbols.
- Pad symbols are treated like every other symbol.
- The lists go to the RS decoder with the sector's last symbol and are cleared
  at each sector start and on an abort. The order of the entries in a list is
  not specified.
- ``ERASE_CFG`` is taken once per sector, at its mark, and must only be
  changed while no read is active.

Reed-Solomon decoder and output
-------------------------------

Buffer slots
~~~~~~~~~~~~

The decoder owns two buffer slots of 4,096 bytes. When a mark is found (the
cycle of ``evt_sync_found``) the sector takes a free slot. A slot is busy from
that cycle through the cycle in which the ``tlast`` beat of its sector is
accepted, or through the sector's abort. If both slots are busy, the sector is
dropped whole: ``evt_overrun`` pulses in the same cycle as ``evt_sync_found``,
``CNT_OVERRUN`` counts it, and none of its data is output. The flag
``sts_overrun_before`` goes to the first sector that takes a slot after the
drop. If that sector is aborted, the flag passes to the next sector that takes
a slot. A slot freed by a ``tlast``
acceptance in the cycle of a mark is still busy in that cycle.

The sequence number counts every mark found since reset, from 0, modulo 2^16.
A sector's ``sts_seq`` is the count at its mark, so dropped sectors leave a gap.

Decoding
~~~~~~~~

Syndromes of the four interleaves are computed as the symbols arrive and
handed to the correction engine at the sector's last symbol. After the
correction, the CRC-32 of the slot's 4,096 bytes is compared with the pad field
as corrected, and a mismatch sets ``sts_fail``. The engine decodes each
interleave as follows. Let r_n be the
received coefficient of x^n (n = 859 - j for index j), S_m = r(α^m) for
m = 1 to 40, S(x) = Σ S_m x^(m-1), and let the erasure list hold s distinct
indices with locators X = α^n.

1. The erasure locator is Γ(x) = Π (1 - X x) over the list.
2. Berlekamp-Massey runs from Λ = Γ with register length s for steps s + 1 to
   40, so there are always 40 steps in all, and gives the locator Λ(x) up to a
   nonzero factor.
3. The evaluator is Ω(x) = S(x)·Λ(x) mod x^40.
4. A root is a position n in 0 to 859 with Λ(α^-n) = 0. Its error value is
   Ω(α^-n) / Λ'(α^-n).
5. The interleave fails if the number of roots differs from the actual degree
   of Λ, if 2·deg Λ - s > 40, if a root has Λ'(α^-n) = 0, or if the list holds
   an index twice. A failed interleave keeps its received symbols. Otherwise
   every root's symbol is corrected by adding its error value.

Data symbols are corrected in the slot, pad bits in the pad field, and check
symbols only count. ``sts_corrected`` is the number of roots with a nonzero
error value over the interleaves that did not fail, check symbols included.
``sts_erasures`` is the total length of the four erasure lists, whether the
sector fails or not. The engine's work ends a fixed 920 cycles after the
handoff at the latest, and the CRC pass follows, so the first beat at L never
waits for it. ``sts_fail`` is
set if any interleave fails or the CRC does not match.

Latency
~~~~~~~

The first beat of a sector whose data field ends at bit k_last is presented
(``m_axis_tvalid`` high with beat 0) in cycle c(k_last) + L, with
L = ``LATENCY_L`` = 1,344, whatever the error pattern, and with its status. If
the previous sector is still being output in that cycle, the first beat follows
in the cycle after the previous sector's ``tlast`` beat is accepted. The 512
beats go out at one per cycle while ``m_axis_tready`` is high. AXI4-Stream rules
hold: once ``m_axis_tvalid`` is high, it and ``m_axis_tdata``, ``m_axis_tlast``
and ``sts_*`` stay unchanged until the beat is accepted.

Soft symbol tap
~~~~~~~~~~~~~~~

The tap is a registered copy of the symbol stream that the modulation decoder
hands the RS decoder, for a retry decoder that listens during a second read.
A symbol that reaches the RS decoder in cycle n is presented on the tap in
cycle n + 1 with ``tap_valid`` high, its value, score and candidate flag (the
score and the candidate rule of section Modulation decoder). The tap's latency
is not otherwise specified. Each symbol comes within 64 cycles after the
last-tap cycle of its EDC block's last bit. Symbols come in
disk order, at most one per cycle, ``tap_first`` with symbol 0 and
``tap_last`` with symbol 3,439. ``tap_seq`` is the sector's ``sts_seq`` and
``tap_cap`` is ``ERASE_CFG.cap`` as taken at its mark, above 40 shown as 40.
Both are held with every symbol of the sector. An abort of the sector in the
modulation decoder (a read gate fall in the data field) gives one
``tap_abort`` pulse one cycle later, in a cycle without a symbol. Before ``tap_abort`` the tap
carries a prefix of the sector's symbols, which may end inside an EDC block.

The tap has no ready. It carries every sector whose mark is found, also one
that the RS decoder drops with an overrun. It is driven only while
``TAP_CTRL.enable`` is set: every tap output in cycle n + 1 is 0 unless the
bit is set in cycle n. A write to the bit completes in its access cycle, so it
acts from the second cycle after that. Every tap output is 0 in every reset
cycle, the first included. Turning the tap on or off in mid-sector
gives a listener a partial sector, which the retry decoder drops as a protocol
error or ignores until the next first symbol. A reset of the channel in
mid-sector gives no ``tap_abort`` either, so the listener sees the sector stop
before its last symbol.

Registers
---------

All registers are 32 bits at word addresses. Reserved bits read as 0 and
ignore writes. ``pstrb`` selects the bytes written in RW registers and in the
zone shadow window; the counters and W1C, W1S registers act on the full write.
``pslverr`` is set with ``pready`` for an access to an undefined address, a
access whose ``paddr[1:0]`` is not 0, a
write to the active zone window, and a write to the shadow words of a zone
whose commit is pending. An access with ``pslverr`` changes nothing. A write to
a read-only register with no other action is ignored without error.
``pprot`` is ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x54435244
     - Block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0x0
     - [0] ``init_done``, [3:1] ``sync_state``
   * - 0x008
     - ``EVT_STICKY``
     - W1C
     - 0x0
     - Sticky events: [0] sync found, [1] sync timeout, [2] sector end, [3] abort, [4] overrun, [5] zone error
   * - 0x010
     - ``ZONE_VALID``
     - RW
     - 0x0
     - [15:0] one bit per zone
   * - 0x014
     - ``ZONE_COMMIT``
     - W1S
     - 0x0
     - [15:0] write 1 to commit a zone; reads the pending bits
   * - 0x020
     - ``SYNC_QUAL``
     - RW
     - 0x30
     - [7:0] ``len``, qualification run in bits
   * - 0x024
     - ``SYNC_ACQ_LIMIT``
     - RW
     - 0x800
     - [15:0] bits
   * - 0x028
     - ``SYNC_WINDOW``
     - RW
     - 0x200
     - [15:0] bits
   * - 0x02C
     - ``ERASE_CFG``
     - RW
     - 0x2826
     - [3:0] ``thr_edc``, [7:4] ``thr_low``, [13:8] ``cap`` (above 40 acts as 40)
   * - 0x030
     - ``LOOP_CFG``
     - RW
     - 0x0
     - [0] freeze timing, [1] freeze gain, [2] freeze DC, [3] freeze LMS
   * - 0x034
     - ``TAP_CTRL``
     - RW
     - 0x0
     - [0] ``enable``, drive the soft symbol tap
   * - 0x040
     - ``SYNC_POS``
     - RO
     - 0x0
     - [26:0] D of the last mark found
   * - 0x044
     - ``LOOP_FREQ``
     - RO
     - 0x1000000
     - [25:0] timing step integrator ⌊I / 2^16⌋, Q2.24
   * - 0x048
     - ``EQ_GAIN``
     - RO
     - 0x0
     - [9:0] equalizer gain in use
   * - 0x04C
     - ``EQ_DC``
     - RO
     - 0x0
     - [7:0] equalizer DC offset in use, two's complement
   * - 0x050 to 0x074
     - ``EQ_TAP``
     - RO
     - 0x0
     - [9:0] tap t at 0x050 + 4t, two's complement
   * - 0x080
     - ``CNT_CORRECTED``
     - WC
     - 0x0
     - Corrected symbols
   * - 0x084
     - ``CNT_ERASURES``
     - WC
     - 0x0
     - Erasures passed to the decoder
   * - 0x088
     - ``CNT_FAILED``
     - WC
     - 0x0
     - Delivered sectors with ``sts_fail``
   * - 0x08C
     - ``CNT_DELIVERED``
     - WC
     - 0x0
     - Delivered sectors
   * - 0x090
     - ``CNT_TIMEOUT``
     - WC
     - 0x0
     - Sync timeouts
   * - 0x094
     - ``CNT_OVERRUN``
     - WC
     - 0x0
     - Dropped sectors
   * - 0x098
     - ``CNT_ABORT``
     - WC
     - 0x0
     - Aborted sectors
   * - 0x1000 to 0x17FC
     - ``ZONE_SHADOW``
     - RW
     - 0x0
     - Zone z, word w, bits [32d+31:32d] at 0x1000 + 0x80z + 0x20w + 4d
   * - 0x1800 to 0x1FFC
     - ``ZONE_ACTIVE``
     - RO
     - 0x0
     - Active bank, same layout at 0x1800

Counters (WC) are 32 bits and saturate at 0xFFFFFFFF. Reads do not change
them, and a write of any value clears a counter. Counters of delivered sectors, failed sectors, corrected
symbols and erasures take the new value at the clock edge that ends the cycle
in which a sector's ``tlast`` beat is accepted, and sync timeouts, overruns and
aborts at the edge that ends their event pulse, so a read in the next cycle
returns it. Where a clearing write completes in the cycle of an update, the
counter ends at the update's amount, so no event is lost.

``EQ_GAIN``, ``EQ_DC`` and ``EQ_TAP`` show the values in the cycle of the read
access, and ``LOOP_FREQ`` shows ⌊I / 2^16⌋ as it was one cycle earlier. The
equalizer values change with every adapted word, so a set read during a read is
coherent only with the loops frozen.

``EVT_STICKY`` bits are set at the edge that ends the event pulse. A W1C write
that completes in the cycle of a new event leaves the bit set.

Zone table access
~~~~~~~~~~~~~~~~~

APB accesses to the zone windows insert wait states. A write is a
read-modify-write of the 256-bit shadow word. The zone table serves, in order of
priority, the post-reset clear, snapshot requests with their commit copy, commit
copies, then APB accesses. An APB access waits with ``pready`` low while a
higher-priority operation runs. A snapshot is never delayed by an APB access.

A commit (``ZONE_COMMIT`` bit z written 1) sets zone z pending. A pending zone
that is not in use is copied to the active bank at once, and its pending bit
clears when the copy ends. A copy takes 6 cycles, and zones committed together
are copied one after another, so a commit of all 16 zones ends within 96
cycles unless snapshots intervene. The zone in
use is the zone of the latest snapshot while a read is active. A pending zone in
use is copied at the next sector start that selects it, before that snapshot, or
at once when it stops being in use. While zone z is pending, a write to its
shadow words gets ``pslverr`` and is dropped, so an update is never applied half
done. Software polls ``ZONE_COMMIT`` until the bit clears before writing that
zone again. Writing 1 to a pending zone's bit has no further effect.

A ``ZONE_VALID`` write, a commit and a shadow write take effect for snapshots
requested after their access cycle. ``SYNC_QUAL``, ``SYNC_ACQ_LIMIT`` and
``SYNC_WINDOW`` must only be changed while no read is active.

APB access time
~~~~~~~~~~~~~~~

The address is decoded in the setup phase, so every access phase must follow a
setup phase, as APB4 requires. Once the post-reset clear has ended, an
access to a global register and an access that gets ``pslverr`` complete in
their first access cycle, with no wait state. A zone window access that finds
the table idle completes in its fourth access cycle.

Every APB access completes within ``APB_DONE_MAX`` (350) cycles, counted from
its first access cycle and including the cycle in which ``pready`` is high, as
long as ``rst_n`` stays high. The bound is the worst case at the zone table:

- the operation already running (5 cycles)
- copies of all 16 zones (6 cycles each)
- snapshot requests (7 cycles each), at most one every 10 cycles, the spacing
  of sector starts under one-cycle ``read_gate`` pulses
- the access itself (4 cycles)

An access that starts during the post-reset clear completes within the same
bound.

Errors and mode changes
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - ``read_gate`` rises, valid zone
     - Snapshot, bits from r + 20, ACQUIRE
   * - ``read_gate`` rises, invalid zone
     - ``evt_zone_error``, no sector until the next read
   * - No qualification within ``SYNC_ACQ_LIMIT``
     - ``evt_sync_timeout``, counter, wait for the read to end
   * - No mark within ``SYNC_WINDOW`` after qualification
     - ``evt_sync_timeout``, counter, wait for the read to end
   * - Mark ends on the window's last bit
     - Accepted
   * - Mark missed, and a window in the data field after it matches (false
       frame)
     - Framed F bits late. If the gate falls before the late last data bit's
       last-tap cycle, ``evt_abort``, counter, nothing output. Otherwise the
       sector is decoded as framed and output at L after its late last bit,
       where the RS and CRC checks flag it, and a back-to-back sector starts
       F bits into the next preamble
   * - Gate falls before the data field
     - If the flush emits the mark's last bit, ``evt_sync_found`` and, in the
       same cycle or later, ``evt_abort``, slot freed. Otherwise the read ends
       after the flush with no event
   * - Gate falls in or before the last data bit's last-tap cycle
     - ``evt_abort``, counter, slot freed, nothing output
   * - Gate falls after the last data bit's last-tap cycle
     - Sector completes and is output at L
   * - ``zone_sel`` changes inside a sector
     - Used from the next sector start
   * - Zone switch between back-to-back sectors
     - Each sector uses its own zone's snapshot, rate unchanged
   * - Invalid zone at a back-to-back sector start
     - ``evt_zone_error``, no search until the next read
   * - Commit to the zone in use
     - Applied at the next sector start that selects it, or when it is no longer in use
   * - Both slots busy at a mark
     - Sector dropped, ``evt_overrun``, counter, ``sts_overrun_before`` on the next sector that takes a slot and is not aborted
   * - ``m_axis_tready`` low
     - Output stalls; decoding goes on into the other slot
   * - Uncorrectable interleave or CRC mismatch
     - ``sts_fail``, data as received for failed interleaves, counter
   * - Reset in mid-traffic
     - Everything idle, ``m_axis_tvalid`` low in every reset cycle, zone table cleared again
