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
the track seed, which a test can precede with bits that hold the last level.
A sector is the preamble (NRZ 1100 from its first bit), the sync mark in NRZI
from the last preamble level, and the 44,075-bit data field, which continues
from the last level of the mark. User byte 8g + i is byte i,
least significant first, of the g-th splitmix64 output seeded with the sector's
data seed. CRC, symbols, check symbols, codewords and parity words follow the
interface specification.

Faults are applied to a stored sector, which is then written again:

- A symbol fault XORs a disk symbol after encoding. The reported disk symbol
  includes it.
- A mark fault flips a given number of mark bits in a fixed order. The 8
  transitions come first, so up to 8 errors keep the MTR rule, and k flips
  give a mark distance of exactly k for k up to 5.
- A word fault replaces a field word (0 to 8,814, block i's parity word at
  41i + 40). Parity words that are not replaced are chosen from the written
  levels, so a replaced data word alone leaves every EDC check passing.
- An EDC fault writes a block's parity word as the smallest codeword that
  leaves the block's syndrome nonzero, so that block alone fails its check.
- A noise burst adds Gaussian noise of a given level to the samples of a
  range of track bits. It is drawn apart from the channel noise, so the rest
  of the track is unchanged.
- A level fault inverts the written level of a field bit after the parity
  words are chosen, so it acts as a decision error that no parity word has
  seen. The block-end form picks the first block, from a given one on, whose
  last bit can be inverted with the MTR rule kept and with the next block's
  first codeword turned into another valid one.

A gap is random, so the levels right after a data field can break the MTR
rule across the boundary. The detector then decides the field's last bit
wrong on some tracks, which fails block 214 without touching its data (seen in
``s8_block_boundary``, where the twin agrees).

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
0.4.11 (``make rs-vectors`` installs it in a virtual environment under the
build folder). galois does not accept RS(860, 820), so the script uses its
RS(1023, 983) shortened to 820 data symbols, the same code. The file holds the
generator, 16 codewords and 212 received words, each with its codeword, its
erasures, its syndromes and galois's decoding:

.. list-table::
   :header-rows: 1

   * - Class
     - (errors, erasures)
     - Words
   * - Within reach
     - (0, 0), (1, 0), (5, 0), (12, 0), (0, 1), (0, 20), (3, 7), (8, 15),
       (12, 14)
     - 62
   * - 2e + s = 40 exactly
     - (20, 0), (0, 40), (1, 38), (5, 30), (10, 20), (15, 10), (19, 2)
     - 68
   * - Beyond reach, random
     - (21, 0), (20, 1), (1, 39), (2, 37), (10, 21), (15, 11), (0, 41),
       (30, 0), (40, 0), (25, 20)
     - 70
   * - Beyond reach, within reach of another codeword
     - 21 errors, or 11 errors and 20 erasures, against a codeword that
       differs by a shifted generator
     - 12

dv/model/tcr_rs_check.c (run by ``make model-test``) checks the C encoder and
syndromes on every word, and runs the C decoder on every received word. The
decoder's failure flag and output word must equal galois's result, and its
count of changed symbols must equal the symbols galois changed. Within reach
both must return the written codeword.

galois reports success on 8 words of the (1, 39) class with a word whose
syndromes are not zero, having filled the erasures and left the error in
place. We take such a result as a failure that galois did not notice, so the
check requires the C decoder to fail there and keep the received word, and
counts the case apart. A galois success with a valid codeword other than the
written one (the 12 built words) must be matched exactly, because a
bounded-distance decoder has only one answer within reach.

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
aborts at the exact boundary, an invalid zone, a dropped sector, mark errors, a
reset and a decision error on a block's last bit), its closed-loop reads (rate
offsets, a frozen loop and a noise burst in the first of two sectors), and the
RS check.

Timing and equalizer loops
--------------------------

The twin follows the timing loop one ADC word at a time: the step from the
integrator two words back and the word's proportional term, the kick and the
clamps, the 2T detection, the zero-phase jump, Mueller-Muller acquisition on
the two-sample values, and tracking on the equalized samples and decisions,
with the integrator held on words whose residual reaches ``TRACK_HOLD``. It
takes the freeze bits as written over APB, the equalizer's in the last-tap
cycle of each word's last bit. The equalizer keeps its
accumulators and updates each word from the result of the word 20 words back.
The twin predicts ``LOOP_FREQ``, ``EQ_GAIN``, ``EQ_DC`` and ``EQ_TAP``, and the
last-tap cycle of every bit of the next four ADC words, so the testbench can
place gate falls on exact cycles with the loop closed. With ``kp_acq`` at 0, or
the timing loop frozen from the rise, the positions are those of the open loop,
which the self-test and the ``open_loop`` test check against the exact read
geometry.

The twin holds acquisition and tracking errors in separate queues and decides
on a tracking error's drop when its ADC word comes up. The errors of the last
20 tracking words before a back-to-back sector start are dropped, and the ADC
words they would fall in can hold the first acquisition errors of the new
sector. Such a word applies the acquisition error alone. Two errors left in
one ADC word after the drops stop the twin with an internal error, because the
specification allows at most one.

The loop filter of the timing unit has a testbench of its own
(dv/unit/itr_loop), because no top-level test drives the integrator to the
ends of its window. It applies random increments up to the full range at four
rates and compares ``LOOP_FREQ`` with a Q2.40 integrator clamped as the
specification says.

Where the specification leaves a choice the twin takes ``track_delay`` from the
read start's snapshot, a back-to-back sector start for the loops whenever the
previous field completes, and rotation 0 for X = Y = 0.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL of each
block with Verilator and counts the test plan's cover points (see the test
plan). It builds the channel's testbench, the retry decoder's testbench, the
system bench, the servo bench and the unit testbenches with
``--coverage-line`` and ``--coverage-user``, runs every line of
dv/tests.list, dv/retry_tests.list, dv/sys_tests.list and
dv/servo_tests.list that is not marked ``known`` and each unit testbench
with seeds 1 to 3, and merges the runs with ``verilator_coverage``. ``JOBS``
sets the parallel builds and runs (all cores by default).

The target fails if a build or a run fails, a run leaves no data file, the
merge fails, a summary line of ``verilator_coverage`` cannot be read, an
exclusion matches nothing, a block's lines or branches are under 90%, or a
cover point is missed that is not listed as unreachable. Each block is
reported per unit and in total.

- The instances of a module, and the same module in a unit testbench, are
  merged before counting, so a line is covered when any of them reaches it.
- Points are grouped into units by file name (``tcr_itr_*`` with
  ``tcr_itr`` and so on). Each unit's points and the total are written to a
  data file of their own, and the figures are ``verilator_coverage``'s
  summary of that file.
- Every point with its count is annotated into the sources under
  ``$(BUILD)/coverage/report/annotated``.

From an empty build folder the target took 1,399 s with eight jobs on a
shared machine under a load of 40 to 65, of which 814 s were the builds. With
the servo demodulator added it took 666 s from an empty build folder with
eight jobs under a load of up to 40, of which 386 s were the builds, and the
48 servo runs used 57 s of CPU time in all. The run time in CI is in the
README.

Exclusions are listed with their reasons in dv/coverage_exclusions.txt. A
line names a file pattern, or a file and a function, whose lines the script
finds in the source so that edits elsewhere do not move them. We exclude the
behavioral SRAM models in rtl/sim and the functions that only build
localparam tables at elaboration (Chien, CRC and erasure locator tables,
syndrome roots, the mark's NRZ levels, the servo register masks). No logic
that runs in a cycle is excluded. The interpolator table
(rtl/tcr_interp_pkg.sv) holds constants only and has no coverage point. A
cover point that no run can reach is listed in the same file, as
``cover:BLOCK.POINT`` with its reason. The report shows it as listed, and a
hit on it fails the target.

The figures below are from ``make coverage`` on the present RTL, with 245
runs (107 channel lines, 37 retry lines, 19 system lines, 49 servo lines and
33 unit testbench runs), every one passing. The shared ``tcr_slot_rmw`` counts with
the channel, and the RS submodules that the retry decoder reuses count with
``tcr_rsdec``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - tcr_itr
     - 198 of 198 (100%)
     - 208 of 222 (93.7%)
   * - tcr_eq
     - 108 of 113 (95.6%)
     - 100 of 102 (98.0%)
   * - tcr_det
     - 107 of 107 (100%)
     - 102 of 102 (100%)
   * - tcr_sync
     - 48 of 48 (100%)
     - 71 of 72 (98.6%)
   * - tcr_moddec
     - 81 of 81 (100%)
     - 60 of 60 (100%)
   * - tcr_rsdec, tcr_slot_rmw
     - 133 of 133 (100%)
     - 188 of 188 (100%)
   * - tcr_regs
     - 75 of 76 (98.7%)
     - 83 of 84 (98.8%)
   * - tcr_top
     - 11 of 11 (100%)
     - 10 of 10 (100%)
   * - Channel total
     - 761 of 767 (99.2%)
     - 822 of 840 (97.9%)
   * - tcr_retry_capture
     - 20 of 20 (100%)
     - 38 of 38 (100%)
   * - tcr_retry_rank
     - 12 of 12 (100%)
     - 16 of 16 (100%)
   * - tcr_retry_engine
     - 10 of 10 (100%)
     - 12 of 12 (100%)
   * - tcr_retry_suspect
     - 25 of 25 (100%)
     - 40 of 40 (100%)
   * - tcr_retry_sched
     - 55 of 55 (100%)
     - 78 of 78 (100%)
   * - tcr_retry_out
     - 36 of 36 (100%)
     - 58 of 58 (100%)
   * - tcr_retry_regs
     - 10 of 10 (100%)
     - 42 of 42 (100%)
   * - tcr_retry_top
     - no line points
     - 4 of 4 (100%)
   * - tcr_tap
     - 2 of 2 (100%)
     - 26 of 26 (100%)
   * - Retry decoder total
     - 170 of 170 (100%)
     - 314 of 314 (100%)

All 50 channel cover points and all 18 retry decoder cover points are hit.
The retry decoder misses no line or branch, because ``counter_saturation``
presets its counters near 0xFFFFFFFF. The channel's points still missed
are:

- branches whose statement is a ``return`` in a function of tcr_itr_loop
  (below);
- the saturation of the equalizer's gain and DC accumulators and the lower
  tap limit, which eq_limits does not reach;
- the saturation of the run length in sync and framing's qualification;
- the reliability path of a boundary distance that overflows the scale
  multiplier in tcr_det_rel;
- the ``default`` of the zone table's operation case, which no encoding
  reaches.

Verilator 5.052 counts no hit on a branch or case item of a function whose
statement is a ``return``. For example, the ``return`` of the lower clamp in
``step_multiple`` (tcr_itr_loop) shows no hit although c_step_at_min is hit
918 times. The address table of tcr_regs and ``decode_word`` of tcr_moddec
were written with one ``return`` at their end, which Verilator counts, and
we keep the remaining points in the figures as missed rather than exclude
them.

The servo demodulator is a block of its own in the report. Its figures count
rtl/tcr_servo_*.sv over the servo bench with dv/servo_tests.list and over
the servo unit testbenches (servo_cordic, servo_path, servo_path_fast,
servo_regs and servo_seq). Only the register field masks of tcr_servo_regs
are excluded, a function that sets localparams. The servo bench is compiled
at -O0, because its tests become one coroutine of some 85,000 lines that
takes the compiler minutes at -Os. Its runs still take only a few seconds
each.

The figures below are from ``make coverage`` with the 49 servo lines and
15 servo unit testbench runs, every one passing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - tcr_servo_phase
     - 45 of 45 (100%)
     - 44 of 44 (100%)
   * - tcr_servo_corr
     - 29 of 30 (96.7%)
     - 44 of 44 (100%)
   * - tcr_servo_bits
     - 41 of 41 (100%)
     - 55 of 56 (98.2%)
   * - tcr_servo_cordic
     - 6 of 6 (100%)
     - 14 of 14 (100%)
   * - tcr_servo_seq
     - 52 of 52 (100%)
     - 109 of 110 (99.1%)
   * - tcr_servo_pes
     - 14 of 14 (100%)
     - 26 of 26 (100%)
   * - tcr_servo_regs
     - 37 of 37 (100%)
     - 64 of 64 (100%)
   * - Servo demodulator total
     - 224 of 225 (99.6%)
     - 356 of 358 (99.4%)

All 31 servo cover points that can be reached are hit. c_two_strobes
is listed as unreachable, because F is clamped to at most one cell per 4
samples and two window ends never fall in one clock (see the test plan). The
points still missed are:

- the upper saturation of a burst or block vector in tcr_servo_corr, which
  6-bit samples cannot reach within the longest burst window;
- the reliability cap of 255 in tcr_servo_bits, which no window of the
  channel model reaches, even at 16 samples per cell;
- the hold of the consecutive miss count at 15 in tcr_servo_seq. The miss
  that reaches MISS_LIMIT (15 at most) is lost, and SEARCH clears the count
  before another miss can come.

Detector BER on the design
--------------------------

The ber_point test reads back-to-back sectors through the whole design and
probes the detector's output, ``det_bus`` in tcr_top. Every decision must
equal the twin's, and each is placed on the track through the sample at which
the twin interpolated its bit, so a missed mark or a slipped bit does not
upset the count. ``make ber-rtl`` runs it at four SNR points around BER 1e-3
and compares the SNR at 1e-3 with that of the floating-point receiver, taken
from a run of the ber program in the same target.

Note that the two BER rows below measure different chains. ``make ber`` runs
the twin's detector on fixed timing and the zone's equalizer taps, while the
design reads with the timing and equalizer loops closed and every sector
framed, so the design's figure includes the effect of the loops.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Make target
   * - Sync at the exact bit, 2,000 preambles, random phase, ±2,000 ppm,
       floating-point model's SNR of BER 1e-3 measured in the run (24.21 dB,
       zone d20)
     - at least 99.5%
     - 99.85% (1,997)
     - ``make sync-target``
   * - The same at the bit-exact chain's SNR of BER 1e-3 (24.11 dB)
     - not set
     - 99.80% (1,996)
     - ``make sync-target``
   * - False mark matches per end bit, search windows before the mark's last
       bit, after it, and field bits 20,480 to 24,575
     - not set
     - 0 of 534,311, 4.0e-4 and 4.5e-4
     - ``make sync-target``
   * - SNR at BER 1e-3, bit-exact chain against the floating-point receiver,
       zone d20, 1,057,800 bits per point
     - within 0.2 dB
     - 24.11 dB against 24.21 dB (0.10 dB better)
     - ``make ber``
   * - SNR at BER 1e-3, design probed at the detector against the
       floating-point receiver, zone d20, loops closed, 1,057,800 bits per
       point at 23.5 to 25.0 dB, every decision equal to the twin's
     - within 0.2 dB
     - 24.14 dB against 24.21 dB (0.07 dB better)
     - ``make ber-rtl``
   * - Error events that the EDC check detects, at BER 1e-3
     - not set
     - 96.1%
     - ``make ber``
   * - First beat after the last bit's last-tap cycle
     - fixed, at most 1,500
     - 1,344 in every test
     - ``make test``
   * - Line coverage of the RTL, exclusions applied
     - at least 90%
     - 94.1% (717 of 762)
     - ``make coverage``
   * - Branch coverage of the RTL, exclusions applied
     - at least 90%
     - 97.4% (816 of 838)
     - ``make coverage``
   * - Cover points of the test plan hit
     - every point
     - 50 of 50
     - ``make coverage``

With the former mark (0xB6CD58, two errors tolerated) the same program gave
99.15% at 24.21 dB and 98.95% at 24.12 dB, every miss a mark decided with 5
to 17 NRZI bits wrong. The architecture notes give the cause. With the
loop delays of the pipelined timing unit, the misses at 24.21 dB are seeds
100561 and 100880 (no mark, 6 NRZI bits wrong) and seed 101150 (+1,708 ppm),
whose mark is found with no bit wrong but at a wrong bit. At 24.11 dB the
misses are seeds 100228, 100561, 100880 and 101943, each with 6 NRZI bits
wrong.

Formal proofs
-------------

The proofs run in SymbiYosys with Yosys's ``read_slang`` frontend. Each one is
a harness in ``formal/`` (``tcr_*_fv.sv``) that instantiates units of ``rtl/``
unchanged, drives their inputs with free values under the assumptions listed
below, and checks immediate assertions, with helper registers where a property
spans cycles. The sizes are those of ``tcr_pkg``. The harnesses leave out what
a property does not read: sample values are kept modulo 16, the slot and zone
RAMs are cut to free outputs, the slot harness cuts the first-beat wait
counter, and the correction engine's data path drops out because only its
schedule is observed.

``make formal`` runs every ``formal/*.sby`` file and the M18 equivalence proof,
three at a time (``FORMAL_JOBS``), each in its own folder under
``$(BUILD)/formal``. A proof that fails, ends undecided or does not run fails
the target. The times below are from one run of ``.ci/run``'s package
installs and ``make formal`` in a fresh clone on this machine, with three
jobs, which took 3 minutes 17 seconds in all. The environments of the
k-induction proofs were also checked by hand with cover runs (a syndrome
handoff, a decode result, an output read, an overrun and a zone access of four
cycles, each reached from reset), which ``make formal`` does not repeat.

.. list-table::
   :header-rows: 1
   :widths: 18 16 40 16 10

   * - Proof
     - Units
     - Property
     - Kind
     - Time
   * - ``tcr_itr_gearbox``
     - ``tcr_itr_gearbox``
     - Every lane output leaves once and in order, at the word and lane of its
       bit index. No complete word is held back, the read end marks the last
       word of the read, and no word follows it.
     - Unbounded (abc pdr)
     - 25 s
   * - ``tcr_rsdec_slots``
     - ``tcr_rsdec_ctrl``, ``_fill``, ``_out``
     - A mark takes a free slot, or with both busy is dropped with
       ``evt_overrun`` and leaves both alone. Symbols, slot writes and
       correction write-backs reach only the slot of their own sector, which
       the output does not own. The output reads only decoded slots. No slot
       has two owners, and a slot is freed only by the acceptance of its
       ``tlast`` beat or by its sector's abort.
     - Unbounded (k-induction, depth 4, yices)
     - 3 s
   * - ``tcr_rsdec_axis``
     - as above
     - While ``m_axis_tvalid`` is high and ``m_axis_tready`` low, ``tvalid``,
       ``tdata``, ``tlast`` and every ``sts_*`` signal hold.
     - Unbounded (abc pdr)
     - 3 s
   * - ``tcr_rsdec_progress``
     - ``tcr_rsdec_ctrl``, ``_syn``, ``_corr``, ``_crc``
     - The decode of a sector ends at least 32 cycles before its first beat.
     - Unbounded (k-induction, depth 3, yices)
     - 16 s
   * - ``tcr_moddec_erase``
     - ``tcr_moddec_erase``
     - The list never holds more than the cap, its entries are exactly the
       first ``count`` slots and distinct symbols, a candidate is appended
       while there is room, and on a full list it replaces the entry of
       highest score (the latest offered among equals) only if its own score
       is strictly lower.
     - Bounded, depth 24 (yices)
     - 120 s
   * - ``tcr_regs_refuse``
     - ``tcr_regs``
     - A write to the shadow words of a zone with a commit pending completes
       with ``pslverr``, requests nothing from the zone table and commits
       nothing. A shadow write to a zone without a pending commit gets no
       ``pslverr``.
     - Unbounded (abc pdr)
     - 3 s
   * - ``tcr_regs_wait``
     - ``tcr_regs``
     - Every APB access completes within 113 access cycles, the completing
       one included.
     - Unbounded (k-induction, depth 3, yices)
     - 3 s
   * - ``tcr_servo_gate``
     - ``tcr_servo_seq``
     - The gate is low in the clock after burst D's end, a TRACK rise comes
       exactly at its computed clock (or RESTART_LOW after the fall with the
       late event), and a restart holds the gate low for RESTART_LOW clocks
       and rises in SEARCH in the next.
     - Unbounded (k-induction, depth 8)
     - 26 s
   * - ``tcr_servo_result``
     - ``tcr_servo_seq``
     - A wedge ends only in TRACK, the deliver and the result event come
       exactly at W + 47 and W + 48 and never otherwise, a TRACK wedge's gate
       falls only at its end or an enable clear, and nothing follows an
       enable clear.
     - Unbounded (abc pdr)
     - 9 s
   * - ``tcr_servo_mode``
     - ``tcr_servo_seq``
     - No TRACK wedge is cut short, lost comes with a miss exactly when the
       misses in a row reach MISS_LIMIT (0 as 1), and a lost wedge's fall
       leads to SEARCH.
     - Unbounded (k-induction, depth 8)
     - 2 s
   * - ``tcr_servo_hold``
     - ``tcr_servo_regs``
     - A RESULT0 read returns word 0 of the current result, and RESULT1 to
       RESULT8 return the set copied at the last RESULT0 read whatever
       results land between the reads.
     - Unbounded (abc pdr)
     - 12 s
   * - ``mutant-M18``
     - ``tcr_rsdec_chien``
     - Mutant M18 is equivalent to the original module.
     - Yosys equivalence checking
     - 165 s

Assumptions
~~~~~~~~~~~

Every proof starts from reset. The environment of each harness is restricted
as follows, and the checkers assert each of these rules in every simulation
(the ``a_fv_*`` assertions, listed under Checkers).

- Gearbox: a read's first group holds three or four bits and every later one
  seven or eight, groups come every cycle from the first to the final one, a
  read start comes with no group in the NCO (the previous read's final group
  may still be in the group stage), the read's first group comes six or more
  cycles after its start, and the lane outputs of a group arrive four cycles
  after its group stage (``PLAN_DELAY`` as ``tcr_itr`` sets it).
- Buffer slots and stream: at most two sectors are in the symbol stream, a
  mark comes only after the open sector's ``last_ref``, ``last_ref`` comes
  once per sector, ``sector_done`` comes with it or later and an abort only
  before it, no symbol comes in the cycle of a sector end, and ``sector_done`` comes only while the correction
  engine is idle. The engine's result may come after any delay.
- Decode schedule: the same stream rules, with ``sector_done`` at most 122
  cycles after the sector's ``last_ref`` (32 or 33 cycles in the top-level
  tests, up to 58 in the ``tcr_rsdec`` testbench). The tlast acceptance of a
  slot is taken only after its first beat.
- Erasure lists: offers to one list come at least four cycles apart, clears
  included, in rising symbol order, and the cap changes only around a sector
  start, before the clear.
- Registers: the APB master keeps the APB4 rules, may hold an access through
  a reset or drop it, and snapshot requests come at least 128 cycles apart.
- Servo sequencer: reset first, enable set and clear as the edges of an
  enable bit, CORDIC results exactly CORDIC_LAT after each block request,
  and burst D's end at most once per wedge, with the gate high, at least five
  clocks after the wedge reference and with no earlier result in flight (the
  field limits). The rise target is taken from the sequencer's own
  prediction register, so the prediction arithmetic is checked by simulation
  only.

Decode schedule
~~~~~~~~~~~~~~~

The correction engine hands over a fixed 920 cycles after the syndrome
handoff and the CRC pass takes 259 cycles more, so the decode of a sector ends
1,182 cycles after its ``sector_done``. The first beat comes 1,336 cycles after
``last_ref``. The decode therefore ends 154 - d cycles before the first beat,
d being the distance from ``last_ref`` to ``sector_done``. The proof allows d
up to 122 and so shows the required margin of 32 cycles. In the top-level
tests d is 32 or 33, which gives a margin of 121 cycles. That
the engine's own work ends within its 920 cycles is checked in simulation
(``a_corr_idle_at_done``), not proved.

APB access time
~~~~~~~~~~~~~~~

The interface specification gives no bound on APB wait states, so we prove one.
The proof bounds the work the zone table still owes ahead of an access: the
rest of the post-reset clear, the operation running, 6 cycles for each pending
zone, a waiting snapshot, one more snapshot request with its request cycle, and
3 cycles for the access itself. The worst case, 16 pending zones with a
snapshot waiting and another requested, gives 112 wait states. Global
registers and refused accesses complete in their first access cycle once the
clear has ended.

Read starts can follow each other 10 cycles apart (a gate high for one cycle,
then the flush), and the ``invalid_zone`` test has requests 46 cycles apart.
Such requests can delay a zone window access further, and the bound is not
proved for them. The checker asserts the 113-cycle bound only where no two
snapshot requests came closer than 128 cycles in the preceding 240 cycles.

Mutants M18 and M19
~~~~~~~~~~~~~~~~~~~

Every row of ``dv/mutants.tsv`` is a deliberate test bug, applied to a copy of
its file and never to ``rtl/``. ``formal/tcr_mutant_equiv.py`` applies a row to
a copy under the build folder and compares the module built from the copy with
the original, using Yosys's ``equiv_make``, ``equiv_struct``, ``equiv_simple``
and ``equiv_induct``. M18 (``tcr_rsdec_chien``) is proved equivalent and
``make formal`` repeats the proof. ``mutants.py`` knows only tested and waived
rows, so the M18 row keeps its waiver with the proof named as the reason.

M19 (``tcr_det_table``) is not proved. The same check left 79 of 3,052
equivalence points unproven in two minutes, and eqy, which splits the design
into about 1,400 partitions and proves each by SAT, did not finish in 20
minutes. Its waiver stands with the reason in the table.

Checkers
~~~~~~~~

The same properties run as concurrent assertions in the bound checkers, in
a block headed ``FORMAL PROPERTIES`` at the end of each checker module. They
reach into the bound unit by hierarchical names.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Assertions
   * - ``tcr_itr_chk``
     - ``a_fv_gearbox_words``, ``a_fv_gearbox_order`` (a model queue of the
       packed lane outputs), ``a_fv_gearbox_after_end``,
       ``a_fv_gearbox_flush``, and the assumptions ``a_fv_gearbox_counts``,
       ``a_fv_gearbox_start`` and ``a_fv_gearbox_first_group``
   * - ``tcr_rsdec_chk``
     - ``a_fv_mark_takes_free``, ``a_fv_overrun_leaves_slots``,
       ``a_fv_one_owner``, ``a_fv_owned_busy``,
       ``a_fv_freed_by_tlast_or_abort``, ``a_fv_tlast_of_decoded``,
       ``a_fv_decode_margin``, and the assumptions
       ``a_fv_done_after_last_ref``, ``a_fv_symbol_alone`` and
       ``a_fv_abort_before_last_ref``. The AXI4-Stream hold is the existing
       ``a_payload_held``, and the existing ``a_write_not_read``,
       ``a_read_decoded``, ``a_symbol_into_busy``, ``a_stream_depth`` and
       ``a_handoff_idle`` cover the rest of the slot rules
   * - ``tcr_moddec_chk``
     - Per list: ``a_fv_list_cap``, ``a_fv_list_entries``,
       ``a_fv_list_append``, ``a_fv_list_replace``, and the assumptions
       ``a_fv_list_order``, ``a_fv_list_gap`` and ``a_fv_list_cap_stable``
   * - ``tcr_regs_chk``
     - ``a_fv_pending_write_refused``, ``a_fv_shadow_write_taken`` and
       ``a_fv_access_time``

Retry decoder
-------------

The retry decoder has its own reference model, written from the retry
decoder specification without reading its RTL, and its own top-level
testbench, written from the specification and the top's ports by a second
engineer who did not read the RTL either.

Model
~~~~~

``dv/model/tcr_retry_model.c`` keeps sectors as handles. A clean sector is
random user data with its CRC and check symbols, every symbol received as
written with score 15 and no candidate. A read sector goes through the
channel model and the bit-exact detector chain at fixed timing (the chain of
``make ber``), and its values, scores and candidate flags follow the
modulation decoder's rules with ``ERASE_CFG`` at its reset value. On 40 read
sectors they equal the twin's, erasure lists included. The trial decode is
written from the RS decode steps 1 to 5 of the interface specification, and
``tcr_rm_channel_fail`` uses the read channel model's own decoder, so the two
check each other. The model's self-test in ``make test`` runs trial 0 against
the channel decode on 160 read sectors at three caps, and the design review
cases RT1 to RT6 with their variants.

Testbench
~~~~~~~~~

The bench in ``dv/retry/`` drives the symbol ports at channel rate or denser,
an APB4 master and an AXI4-Stream sink with random or long backpressure. Its
scoreboard predicts capture, slots, drops, events, the overrun flag, the
delivery order, counters, sticky bits and ``STATUS`` cycle by cycle. Every
delivered beat and status field is compared with ``tcr_rm_decode`` on the
symbols seen at the ports, with the configuration and cap of the sector's
first symbol, and every sector delivered without ``sts_fail`` must equal the
written data. The bench also checks the decode-time bound of the
specification, the AXI4-Stream hold rules and that the outputs are quiet in
reset. The directed sectors of the design review cases carry a status worked
out by hand from the trial rules, which model and design both meet.

``dv/retry_tests.list`` runs 35 lines: the cases RT1 to RT5 (RT6 inside
``rt2``), a CRC failure after the reopen, suspects at the cap, table entries out of range and CAND, every window, exactly 40
erasures, errors on pad and check symbols, every protocol error, aborts,
overruns, backpressure beyond both slots, reset in capture and in decode, an
access and a first symbol in the first cycle after reset, full-rate sectors,
the enable, the registers, random read sectors at 23.30, 23.40 and 23.50 dB
with the default table, and mixed traffic with configuration writes. One line
starts the design from a random state.

The system bench (``-b sys``) is the channel's bench with ``tcr_retry_top``
on the tap, built with ``TCR_SYSTEM``. ``dv/sys_tests.list`` covers a sector
that the channel fails and the retry decoder recovers, back-to-back sectors
that the channel corrects and the retry decoder delivers equal, a channel cap
of 20, a channel reset and tap changes in mid-sector, a fragment while the
other slot is held, sectors at 23.3 dB and a reset of the retry decoder
alone. Unit testbenches check the scheduler (syndromes from the bench's own
field arithmetic, expected status worked out by hand), the rank lists
(against a plain sort) and capture (slot words, pad, syndromes and lists
computed in the bench).

Counter saturation, an APB access whose setup phase falls in reset and
``CTRL.enable`` in the system bench are tested (``counter_saturation``,
``reset_apb_setup``, ``sys_retry_enable``). Not tested: the system bench on a
netlist.

Servo demodulator
-----------------

The servo model (``dv/model/tcr_servo_chan.c``) writes the servo field of the
servo specification cell by cell, with random data between wedges, and reads
it back through a Lorentzian response of PW50 1.25 cells sampled at the
zone's samples per cell, with a cell rate offset, a random start phase, burst
amplitudes max(0, 1 − |y − c|) for the head position y and the burst centres
c (+0.5, −0.5, +0.75 and −0.25 track), white noise under the read channel's
SNR definition and the 6-bit ADC. A retune keeps the cell position
continuous, as the synthesizer does at a zone change. The floating-point
side gives each burst's amplitude from the noiseless readback over whole
fundamental periods, the normalized PES from them, and the biphase bit error
rate with ideal timing, from which ``make servo-target`` finds the SNR of
BER 1e-3.

The servo twin (``dv/model/tcr_servo_twin.c``) was written from the servo
specification alone. It takes the port activity clock by clock (samples,
``zone_sel`` and the APB access that completes) and gives every output of
that clock. Its self-test checks it against fields it writes itself, with the
anchors, Gray fields, results and gate edges worked out from the written
positions.

The servo bench (``-b servo``) drives the same inputs into the design and the
twin and compares the gate, the result pulse and every result field, every
event and every register read in every clock, reset clocks included. STATUS
and PERIOD_EST reads are compared only away from a change, because their
update clock is left open. Each directed test also checks its own outcome by
hand (anchors at ±SAM_TOL, the gate's fall 47 clocks before its result, the
TRACK rise from the prediction and GATE_LEAD, flags and counts), so a twin
that shares a mistake with the design can still be caught. The tests and
their purpose are in the test plan. Unit testbenches check the sample path
against a reference in the bench (at 8 and at 3 samples per cell), the
sequencer with hand-driven detections, the CORDIC and the dividers against
integer arithmetic in the bench, and the registers.
