Verification
============

The block is checked against one transaction-level reference model in C,
written from doc/interface.rst without reading the RTL. The SystemVerilog
testbench drives the block's ports from the model over DPI and compares what
comes out with the written user data and with the model's bit-exact twin.
Expected values never come from the design.

Writer and channel model
------------------------

The model writes a track of NRZ levels. A gap is a run of random levels from
the track seed. A sector is the preamble (NRZ 1100 from its first bit), the
sync mark in NRZI from the last preamble level, and the 44,075-bit data field,
which continues from the last level of the mark. User byte 8g + i is byte i,
least significant first, of the g-th splitmix64 output seeded with the sector's
data seed. CRC, symbols, check symbols, codewords and parity words follow the
interface specification.

Faults are applied to a stored sector, which is then written again:

- A symbol fault XORs a disk symbol after encoding. The reported disk symbol
  includes it.
- A mark fault flips a given number of mark bits in a fixed order. The 13
  transitions come first, so up to 13 errors keep the MTR rule.
- A word fault replaces a field word (0 to 8,814, block i's parity word at
  41i + 40). Parity words that are not replaced are chosen from the written
  levels, so only a replaced parity word can fail an EDC check.

The read-back signal adds ±1/(1 + (2(t − b)/density)²) for a transition into
bit b, with t in bit periods. Transitions more than 64 bits away are left out.
Bit b lies at ADC sample first_bit_sample + b·ω/(1 + ppm·10⁻⁶). The ADC value is
16·fe_gain·s + fe_dc + noise, rounded half away from zero and clipped to −32 to
31. Noise is white and Gaussian per sample, drawn from the seed and the sample
index.

We define the SNR as the energy of the isolated transition response,
(16·fe_gain)²·π·density/4, over the noise power in the Nyquist band of the bit
rate, σ²/ω. At 100 dB or more the noise is off.

Reed-Solomon cross-check
------------------------

scripts/gen_rs_vectors.py writes dv/tests/cases/rs_vectors.txt with galois
0.4.11: the generator, random codewords, and received words with erasures,
syndromes and galois's decoding. galois does not accept RS(860, 820), so the
script uses its RS(1023, 983) shortened to 820 data symbols, the same code.
dv/model/tcr_rs_check.c checks the C encoder and syndromes against the file.

Zone case files
---------------

scripts/gen_zone_cases.py fits the 10 equalizer taps to the response
16·(1, 1, 0, −1, −1) by least squares with the channel noise. It then whitens
the noise of three equalized samples (Section III of the whitening signal space
detector paper) and searches the bisectors of opposite-class point pairs for
the three filters and five thresholds with the largest margin. Before writing a
file it runs the fixed-point chain on a rendered track. Each file's comment
lines give its arguments, the equalizer delay and the check results. The
figures below come from those check runs, over 100,085 data bits each, with a
random start phase and ω = 1.005.

.. list-table::
   :header-rows: 1

   * - Zone
     - Density
     - Delay
     - No noise
     - 30 dB
     - 26 dB
     - 24 dB
     - 22 dB
     - 20 dB
   * - d20
     - 2.0
     - 3
     - 0
     - 0
     - 1.5e-4
     - 1.1e-3
     - 8.6e-3
     - 2.9e-2
   * - d24
     - 2.4
     - 3
     - 0
     - 0
     - 8.0e-5
     - 2.8e-3
     - 1.7e-2
     - 4.8e-2

Bit-exact twin
--------------

The twin takes the block's port activity cycle by cycle: reset, ADC word, read
gate, zone select, completed APB writes, ``tlast`` acceptances and
``evt_sync_found``. It follows the specification's rules for read starts,
flushes, snapshots and change-over words, and runs the interpolator, equalizer,
detector, sync, modulation decoder, syndromes and CRC on the resulting word
stream. For each sector it predicts the delivered bytes, the status and the
first-beat cycle. Slot ownership is decided at the port-visible
``evt_sync_found`` pulse, as the specification defines it.

``make model-test`` runs the writer self-test, the twin self-test on every zone
case file (single and back-to-back sectors, a zone switch, symbol errors,
aborts at the exact boundary, an invalid zone, a dropped sector, mark errors and
a reset), and the RS check.

Timing and equalizer loops
--------------------------

The twin follows the timing loop one ADC word at a time: the step from the
integrator two words back and the word's proportional term, the kick and the
clamps, the 2T detection, the zero-phase jump, Mueller-Muller acquisition on
the two-sample values, and tracking on the equalized samples and decisions. It
takes the freeze bits as written over APB, the equalizer's in the last-tap
cycle of each word's last bit. The equalizer keeps its
accumulators and updates each word from the result of the word 20 words back.
The twin predicts ``LOOP_FREQ``, ``EQ_GAIN``, ``EQ_DC`` and ``EQ_TAP``, and the
last-tap cycle of every bit of the next four ADC words, so the testbench can
place gate falls on exact cycles with the loop closed. With ``kp_acq`` at 0, or
the timing loop frozen from the rise, the positions are those of the open loop,
which the self-test and the ``open_loop`` test check against the exact read
geometry.

The loop filter of the timing unit has a testbench of its own
(dv/unit/itr_loop), because no top-level test drives the integrator to the
ends of its window. It applies random increments up to the full range at four
rates and compares ``LOOP_FREQ`` with a Q2.40 integrator clamped as the
specification says.

Where the specification leaves a choice the twin takes ``track_delay`` from the
read start's snapshot, a back-to-back sector start for the loops whenever the
previous field completes, and rotation 0 for X = Y = 0.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Make target
   * - Sync at the exact bit, 2,000 preambles, random phase, ±2,000 ppm,
       24.06 dB (BER 1e-3, zone d20)
     - at least 99.5%
     - 99.05% (1,981), missed
     - ``make sync-target``
   * - SNR at BER 1e-3, bit-exact chain against the floating-point receiver,
       zone d20, 1,057,800 bits per point
     - within 0.2 dB
     - 24.12 dB against 24.21 dB (0.10 dB better)
     - ``make ber``
   * - Error events that the EDC check detects, at BER 1e-3
     - not set
     - 96.4%
     - ``make ber``
   * - First beat after the last bit's last-tap cycle
     - fixed, at most 1,500
     - 1,344 in every test
     - ``make test``

Every sync miss is a mark decided with more than two bit errors: the
qualification never failed and the loop never lost lock in the run. The
detector's error events at BER 1e-3 are often longer than three bits (68% by
length), and a single such event in the 24 mark bits defeats a correlator that
tolerates two errors.
