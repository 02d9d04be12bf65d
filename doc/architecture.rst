Tucuman-RDC architecture
========================

The block is the read data path of one disk channel. It takes eight ADC
samples per clock behind the analog front end and delivers corrected
4,096-byte sectors. There is one clock, the ADC clock divided by eight, and one
synchronous reset. The drive controller's sequencer runs on the same clock, so
the block has no clock crossing.

Data flow
---------

::

   adc_data ──► tcr_itr ──► tcr_eq ──► tcr_det ──► tcr_sync ──► tcr_moddec ──► tcr_rsdec ──► m_axis_*
   read_gate    interp.     FIR,       WSSD,       preamble,    4b/5b, EDC,     syndromes,     sts_*
                NCO,        gain, DC,  16-hyp.     mark,        symbols         CRC, slots,
                gearbox     slicer     mux chain   framing                      output at L
                   ▲                                  │ sync position
                   └──────────────────────────────────┘
                tcr_regs: APB4, zone table (shadow, active), snapshot, counters

Every unit from the gearbox on takes one word of eight bits per clock while
``valid`` is high. A word keeps its index through the chain, so word n at the
detector holds the decisions of the bits that were word n at the
interpolator. Only the AXI4-Stream output has flow control. A sector that
finds no free buffer slot is dropped whole and reported.

.. list-table::
   :header-rows: 1
   :widths: 15 45 20 20

   * - Unit
     - Job
     - In
     - Out
   * - ``tcr_itr``
     - 64-phase 8-tap interpolation on eight lanes, NCO, gearbox from seven
       or eight bits to full words, read gate and flush, sector starts,
       last-bit timing reference
     - ADC words
     - ``tcr_sample_if``
   * - ``tcr_eq``
     - 10-tap FIR per lane, gain, DC offset, ternary slicer
     - samples
     - ``tcr_eq_if``
   * - ``tcr_det``
     - Whitening signal space detector, threshold table per hypothesis, mux
       chain, ready marking
     - equalized words
     - ``tcr_det_if``
   * - ``tcr_sync``
     - Qualification, correlator, search window, sector state machine,
       framing and events
     - decisions
     - ``tcr_frame_if``
   * - ``tcr_moddec``
     - NRZI, rate-4/5 decode, EDC check, symbols in block order
     - framed words
     - ``tcr_sym_if``
   * - ``tcr_rsdec``
     - Syndromes, two buffer slots, CRC pass, output at L with status
     - symbols
     - AXI4-Stream
   * - ``tcr_regs``
     - APB4 slave, zone table, snapshot, counters
     - APB, events
     - ``tcr_snap_if``, ``tcr_cfg_if``

Sector timing
-------------

The read gate is sampled only in ``tcr_itr``. Each bit carries a gate flag
that tells whether the gate was still high in the cycle whose ADC word held the
bit's last interpolation tap. That cycle, c(k), is also the reference for the
output latency. The timing unit knows the sector's last data bit thousands of
clocks ahead from the sync position, pulses ``last_ref`` a fixed eight cycles
after c(k_last), and the decoder counts L from that pulse. The word stream can
then take any number of empty cycles without moving the first beat.

The gearbox emits words that mix bits of two interpolation cycles. We carry the
interpolation cycle per bit rather than a flag per word, because the lane of
the last bit decides which cycle is its own.

Sync mark
---------

We chose the mark for this detector. In 2,000 preambles at the SNR of BER
1e-3, the former mark (0xB6CD58) was decided wrong 2 to 9 times as often as
the middle of the data field, and only in its 1011011011 groups. Every missed
mark had 5 to 17 NRZI bits wrong, as level errors every third bit through a
group, each with reliability 15. These are the detector's long error events
on 1T pulses at density 2.0, which neither reliabilities nor a third
tolerated error catch. The other candidates were measured and ruled out:

- The loops were settled when the mark arrived, in misses as in hits (phase
  error rms 0.03 bit, frequency error rms 111 ppm, gain and DC within 2 LSB
  of the zone), so neither their settling nor the change from acquisition to
  tracking is the cause.
- The preamble's 64 bits before the mark had at most 4.4e-4 errors per bit,
  less than half the field's rate, so no error propagates from the preamble
  into the mark.
- The detector's cold start on its first ready word (6% errors over 64 bits)
  dies out more than 300 bits before the mark.

The mark is therefore free of adjacent transitions. Among such marks,
0x94882A keeps a distance of 8 to every preamble window, where the former
mark kept 5, and the correlator still accepts two errors. The price is that
coded data looks more like the mark, so a window in the data field matches
with a probability of 4.5e-4 instead of 5e-5. This matters only after a
missed mark, where about one such read in ten frames the sector late instead of
timing out (see the error table of the specification). Three accepted errors
would have found every mark at 24.21 dB, but at 2.5e-3 false matches per
window in coded data, and the requirements give two. ``make sync-target``
prints these figures.

The first 256 data bits after the mark are still decided about 60% worse
than the middle of the field, and the timing loop causes it. Acquisition
ends where the mark breaks the 2T pattern, and tracking starts 24 words
after a qualification that noise delays, between 148 bits before and 102
bits after the mark, with its first correction about 20 words later. The
loop coasts meanwhile on the acquired frequency (error rms 111 ppm, up to
390 ppm). The timing phase error grows from 0.03 bit rms at the mark to
0.05 bit rms (0.19 bit at worst) 256 data bits later, against 0.015 bit in
the middle of the field. With the timing loop frozen on the bit centres the
excess disappears (8.4e-4 against 9.0e-4).

Closing the coast within the loop's delays does not remove the excess. We
ran ``make sync-target`` with 1,000 preambles at 24.21 dB on trial versions of
the twin. With acquisition running on to the preamble's end and tracking
taking over at once, the phase error at the mark fell to 0.026 bit rms, but
the first 256 data bits were decided at 1.65e-3 against 1.54e-3. Starting
tracking at the qualification word as well gave 1.63e-3. Tracking at its
gains needs longer than 256 bits to remove the frequency error that
acquisition leaves, and doubled gains for the first tracking words gained
little (1.51e-3) while larger steps unsettled the middle of the field.

Timing loop hold
----------------

A noise burst or a media defect in a data field makes the detector's
decisions wrong, and the tracking detector's error is then biased rather than
merely noisy. In ``fail_noise_burst`` (10 ADC LSB over twelve EDC blocks) the
integrator left the tracking loop's pull-in range during the burst, and the
loop slipped on to about -3,000 ppm by the end of the field. The burst sector
ended 8 or 9 clocks off its last channel bit, and the next back-to-back
sector, which acquires the phase alone, failed or found no mark.

The loop therefore holds every tracking word whose residual, the sum of
|z_k - ẑ_k| over the word, reaches 64. The equalizer forms these error terms
for its own loops already, and the result travels with the tracking error as
one flag, so no loop delay moves. A held word leaves the integrator alone and
moves the phase at a quarter of the tracking gain. The limit is a mean error
of 8 LSB per bit, a quarter of the target's level spacing, and at the SNR of
BER 1e-3 it holds about 2% of the tracking words (``make sync-target``). The
tracking error itself cannot tell a burst from ordinary noise, because its
spread in a burst overlaps the spread at that SNR.

The proportional term of a held word is the part we had to choose. With the
full term the burst's biased errors walk the phase, and bursts of twelve
blocks often slipped the rest of the field by a bit, which can move the
point at which the sector's failure is flagged. Without it the loop coasts on
its integrator, and a phase error large enough to hold every word would never
be corrected. A quarter of the term keeps the loop correcting in that case
and kept bursts of up to 30 blocks from slipping in the twin. Longer bursts
can still slip (README known issues).

Saving the integrator at each mark and restoring it for the next sector was
considered as well. It leaves the burst sector's own slip.

Zone snapshot
-------------

The register unit keeps 16 zones in two single-port SRAM banks. Software
writes the shadow bank and commits. Each sector start takes one snapshot of
the zone selected then, so every unit of a sector runs with one version of the
coefficients. Units change over to the new snapshot on fixed words after the
sector start rather than on cycles. A back-to-back sector therefore gives the
same results whatever the snapshot's exact timing, and the bit-exact twin can
follow it.

Decode schedule
---------------

Symbols reach the decoder as the modulation decoder releases each EDC block,
so the syndromes are ready about 60 cycles after the last bit. The correction
engine then takes the syndromes and erasure lists of the four interleaves in
turn. One key-equation solver builds the erasure locator and runs
Berlekamp-Massey in two-cycle steps, and one eight-way Chien and Forney
engine corrects the slot in place by read-modify-write. The CRC pass then runs
over the corrected data. The engine ends within a fixed 920 cycles of the
handoff and the first beat waits for L = 1,344 cycles after c(k_last), so the
latency does not depend on the error pattern.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Shape
     - Macro
   * - Buffer slots 0 and 1
     - 2 × 256 × 128
     - ``fakeram_256x128``
   * - Zone table, shadow and active
     - 2 × 64 × 256
     - ``fakeram7_64x256``

Each RAM sits behind ``tcr_ram_sp``, and rtl/sim holds our behavioral models
of the macros. Everything else is in flops.

Retry decoder
-------------

The retry decoder is a separate block with its own top, ``tcr_retry_top``,
for the second read of a sector that the channel failed. It listens to the
channel's soft symbol tap and has no other link to the channel.

::

   s_sym_* ──► tcr_retry_capture ──► slot RAMs (2) ─────────────────► tcr_retry_out ──► m_axis_*, sts_*
               protocol, slots,      syndromes, pad (per slot)         corrections (RMW),
               fill, syndromes  ──►  tcr_retry_rank ──► tcr_retry_sched ──► CRC pass, beats
                                     40 per interleave  trials, passes,
                                                        tcr_retry_suspect, tcr_retry_engine
               tcr_retry_regs: APB4, table, counters, events

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job
   * - ``tcr_retry_capture``
     - Input rules, slot take and drop, overrun flag, per-slot snapshot of the
       configuration, symbols into the slot through ``tcr_rsdec_fill``,
       syndromes through ``tcr_rsdec_syn`` with a copy per slot, candidate
       counts, rank keys
   * - ``tcr_retry_rank``
     - Eight sorted lists (two slots, four interleaves) of 40 entries. A new
       key is compared with all 40 entries at once and inserted after every
       entry with a key not above its own, one symbol a cycle
   * - ``tcr_retry_sched``
     - Sector queue, trial and iteration sequence, both passes, accepted
       corrections (4 × 40 in flops), write and removal jobs, CRC requests,
       status
   * - ``tcr_retry_engine``
     - One trial: ``tcr_rsdec_kes`` and ``tcr_rsdec_chien`` unchanged from the
       read channel, then the judging and the margin test
   * - ``tcr_retry_suspect``
     - Suspect list as a merge of up to six sorted streams (each source
       interleave at each offset in the window), deduplicated as it runs,
       then the rank entries that are not suspects, one a cycle
   * - ``tcr_retry_out``
     - Read-modify-write of corrections into the slot and the pad through
       ``tcr_slot_rmw`` (shared with the read channel's fix-up), CRC pass
       through ``tcr_rsdec_crc``, beats in decode order
   * - ``tcr_retry_regs``
     - APB4 registers, counters and sticky events

Corrections are written into the slot in place once a pass ends. A removal
after a CRC mismatch writes the same values again, because a correction is
an XOR. The slot therefore always holds the received data plus the
corrections of the kept interleaves, and no copy of the sector is needed.

A trial takes 232 to 272 cycles (solver 122, Chien and Forney with its drain
up to 152), a suspect order 44 to about 90, a write job of 160 corrections
that all straddle two words 643, and a CRC pass 259. A sector that trial 0
decodes takes about 1,290 cycles from its decode start to its first beat,
well inside one sector time, so such sectors run back to back at full rate.
The bounds in the retry decoder specification (section Timing) leave margin over
these figures, and the bound checkers assert them in every test.

Both slots use the ``fakeram_256x128`` macro of the read channel's buffer.

Servo demodulator
-----------------

The servo demodulator is a third block with its own top, ``tcr_servo_top``,
its own APB4 port and file list (``rtl/tcr_servo.f``). It shares the common
package with the read channel and has no RAM. Its behaviour at the ports is
the servo specification (``doc/servo.rst``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Job
   * - ``tcr_servo_phase``
     - Cell phase of lanes -1 to 8 a clock ahead of the samples, sine
       addresses, block ends, bit windows and anchors against the grid,
       burst windows against the wedge reference, the field end four clocks
       ahead, and the coasting phase
   * - ``tcr_servo_corr``
     - Products with the 2T tables, adder trees, block sums, the level and its
       compare, burst window sums and the scaled vectors
   * - ``tcr_servo_bits``
     - Window sums, decisions and reliabilities (two slots a clock), the SAM
       correlator with its SEARCH and TRACK rules, and the Gray field
   * - ``tcr_servo_cordic``
     - Vectoring CORDIC of 16 stages, one iteration each, one vector a clock
   * - ``tcr_servo_seq``
     - Timebase, modes, restarts, the snapshot, qualification run and grid
       timing, the SAM window, miss and lost, period estimate and prediction,
       gate edges, wedge numbers, result timing and the events
   * - ``tcr_servo_pes``
     - Amplitudes, N and Q, two restoring dividers, result assembly
   * - ``tcr_servo_regs``
     - APB4 registers, the zone table, last result and holding set, counters
       and sticky events

The zone entry and registers are taken two clocks before a rise, and the
zone table is looked up with a registered ``zone_sel``. Both keep the APB port
and the zone mux away from the lane phases, which must be ready a clock
ahead of the samples. A ``zone_sel`` change restarts SEARCH, so within five
clocks of any rise the registered and the live value are the same.

The CORDIC was first built with two iterations a stage, as planned. Its two
22-bit adds in series missed 2,590 ps by 120.7 ps in synthesis, so each stage
now does one. To keep GRID_LATENCY at 24 clocks, the sequencer sends the
block pair to the CORDIC in its ``block_done`` clock, and the CORDIC's output
is its last stage.

Verification
------------

A C reference model is driven over DPI. Its writer builds sectors from user
data (CRC, RS encoding, modulation and EDC words, sync mark, preamble), its
channel renders them through a Lorentzian response with noise and an ADC, and
its bit-exact twin follows the specification to predict every delivered byte,
status and first-beat cycle from the port activity alone. Reed-Solomon
encoding is cross-checked against the Python package galois, and a NumPy script
designs each zone's equalizer and detector coefficients into committed case
files. The SystemVerilog testbench runs the top-level tests against both.
