Top-level test plan
===================

The top-level testbench drives tcr_top at its ports only and checks what comes
out against the written user data and against the bit-exact twin of the
reference model, called over DPI. Nothing expected is taken from the design.
The same sources run in the simulator and in Verilator.

Testbench
---------

Cycles are counted from 0, reset cycles included. In cycle n the bench drives
ADC word n of the rendered track, and at the falling edge it samples every
port and steps the twin once with the values of the cycle: reset, ADC word,
``read_gate``, ``zone_sel``, the APB write completing in the cycle with its
``pslverr``, whether a ``tlast`` beat is accepted and whether
``evt_sync_found`` is high.

A read is placed on the track as follows. The test picks the rise cycle r and
the start phase φ_0, writes φ_0 into the zone, and renders the track so that
read bit 0 falls a few bits into the first preamble, optionally a fraction of
a bit off the bit centres and at a rate offset. With the timing loop open (off
in the zone, or frozen from the rise) read bit k of a zone with equalizer delay
d carries track bit b_0 + k − d, where d is the delay stated in the zone case
file, and the bench computes the last-tap cycle c(k) of every sector's last
data bit from r, φ_0 and ω in exact integer arithmetic.

With the loop closed the zero-phase start moves every later bit forward by up
to one bit, so the mapping of read bits to track bits is no longer known ahead.
The bench then estimates c(k) from the track position of the bit, which the
locked loop samples to within a small fraction of a bit, and takes the exact
value from the twin where a test needs it. The twin knows c(k) of every bit of
the next four ADC words, so a gate fall can still be placed on any cycle from
c(k_last) − 1 on.

Reads use SNR 100 dB, density 2.0, zero rate offset and the d20 zone unless a
test says otherwise. Zone 0 holds the d20 case and zone 1 the d24 case, both at
ω of the d20 case. The zone cases carry the loop settings of the table below,
so every test runs with the timing and equalizer loops closed unless it says
otherwise.

.. list-table::
   :header-rows: 1

   * - Field
     - kp_acq
     - ki_acq
     - kp_trk
     - ki_trk
     - lms_shift
     - gain_shift
     - dc_shift
     - track_delay
   * - d20, d24
     - 9
     - 6
     - 11
     - 9
     - 10
     - 7
     - 9
     - 0

Checks
------

The scoreboard takes the twin's oldest prediction for every sector that is
output and removes it at the ``tlast`` beat.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - First beat
     - Presented exactly in the twin's first-beat cycle, or in the cycle after
       the previous ``tlast`` acceptance if that comes later. A prediction
       whose cycle passes with ``m_axis_tvalid`` low fails at once.
   * - Latency from the ADC port
     - The twin's first-beat cycle equals its c(k_last) + 1,344. With the
       loop open, c(k_last) and D equal the values from the read geometry.
       With the loop closed, c(k_last) lies within one cycle of the estimate,
       and bit D was interpolated within half a bit of the track bit that the
       first data bit decides.
   * - Data
     - Every byte equals the twin's byte. Where the test expects clean data
       and the twin predicts a pass, it also equals the written byte, so a
       miscorrection that the twin shares is still caught.
   * - Status
     - ``sts_fail``, ``sts_corrected``, ``sts_erasures``, ``sts_seq`` and
       ``sts_overrun_before`` equal the twin's on every beat.
   * - Events
     - Pulse counts since reset equal the twin's. The twin counts an event
       when it frames the bits, so a difference may last 64 cycles before it
       fails. At the end of a test the counts must be equal. A zone error
       must pulse exactly in the cycle after its snapshot request.
   * - End of test
     - No prediction is left, the counters and ``EVT_STICKY`` over APB equal
       the bench's counts, ``STATUS`` reads idle with ``init_done``, and
       ``SYNC_POS`` holds D of the last sector when it was delivered.
       ``LOOP_FREQ``, ``EQ_GAIN``, ``EQ_DC`` and ``EQ_TAP`` equal the twin's,
       unless the last read ended with timing errors still due (see Limits).
       The counters are then cleared and read back as 0.
   * - Watchdog
     - Every test has a cycle budget, and every wait has a limit. A hang
       stops the run with the step that was waiting.

The checker bound to tcr_top asserts the port rules in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - a_quiet_in_reset
     - ``pready``, ``m_axis_tvalid`` and every event are low in each reset
       cycle, the first one included.
   * - a_payload_stable
     - A beat that is not accepted keeps ``m_axis_tvalid``, data, ``tlast``
       and status in the next cycle.
   * - a_tlast_position
     - ``tlast`` is high on beat 511 of every packet and on no other beat.
   * - a_status_held
     - Status is the same on every beat of a sector.
   * - a_payload_known, a_known_out_of_reset
     - No unknown value on the handshake, events, or a presented beat.
   * - a_single_cycle
     - Every event is a one-cycle pulse.
   * - a_overrun_with_mark
     - ``evt_overrun`` comes only with ``evt_sync_found``.
   * - a_slverr_with_ready, a_ready_in_access
     - ``pslverr`` only with ``pready``, and ``pready`` only in an access
       phase.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - single_sector
     - One sector delivered clean at L with one mark and one sector end.
   * - back_to_back
     - Four sectors under one gate with 64-bit gaps and a 70% random
       ``m_axis_tready``. Consecutive sequence numbers and exact first beats.
   * - zone_switch_b2b
     - Sectors in zones d20, d24, d20 at one rate, with ``zone_sel`` changed
       in each gap before the request. The read is made at 100 dB and again
       at 26 dB, where the raw errors differ between the zones, so the twin
       comparison shows which zone each sector used.
   * - mark_window_end
     - The smallest ``SYNC_WINDOW`` that finds the mark is bisected, each
       trial checked against the twin. The timing loop is frozen from each
       rise, so qualification must fall on read bit 175 (first ready word 16,
       run of 48). With that window the sector is delivered clean, and with
       one bit less the read times out.
   * - timeout_gate_held
     - A mark with 3 bit errors and the gate held through the next sector:
       one timeout, no mark, nothing delivered. A clean read follows.
   * - overrun
     - Ready held low until the fourth of five back-to-back marks: two
       overruns, sequence numbers n, n + 1, n + 4, ``sts_overrun_before`` on
       the third delivered sector only, data intact.
   * - gate_fall_sweep
     - One sector per read, the gate falling 1,500 cycles before c(k_last),
       1 before, at it, and 1, 2 and 30 cycles after, with c(k_last) taken
       from the twin. The first three abort with nothing output, the others
       are delivered at L. A clean read follows.
   * - reset_mid_output
     - Reset in the cycle of beat 0, 300 and 511, with an APB read of ``ID``
       and a ``read_gate`` rise in the first cycle after reset. The read
       completes after the zone table clear and the rise gives one zone
       error. The zones are written again and a clean read follows.
   * - apb_commit_b2b
     - Six back-to-back sectors alternating between two zones that differ in
       ``eq_dc``, at 26 dB so that each version gives its own data. Around
       every boundary a stream of shadow writes runs, and a commit of both
       zones lands at a different offset from the snapshot request (from
       −4 to +4 cycles over the seeds). Every sector must match the twin.
   * - invalid_zone
     - A zone error at a read start, at a back-to-back start through
       ``zone_sel``, and at a back-to-back start through ``ZONE_VALID``
       cleared during the sector. The next read is clean.
   * - latency
     - Three reads of three sectors with random phases, rise cycles and gaps
       of 64 to 200 bits. Every first beat is c(k_last) + L.
   * - corrupt_symbol
     - One corrupted symbol in a data symbol, a check symbol and a pad symbol
       of three sectors, then a clean sector. Each corrupted sector is either
       corrected (``sts_fail`` 0, at least one symbol corrected, written data)
       or flagged (``sts_fail`` 1), as the twin predicts.
   * - registers
     - Reset value of every register and of both zone windows, read-write
       fields under random strobes, writes to read-only registers ignored,
       ``pslverr`` for undefined and unaligned addresses and the active window, strobes in
       the shadow window, a commit to the zone in use held pending with
       ``pslverr`` on its shadow, a counter cleared in its update cycle and a
       sticky bit cleared in its event cycle, the timeout and abort counters.
   * - random
     - Two or three reads of one to three sectors with random phases, rate
       offsets within ±2,000 ppm, gaps, zones, zone switches, ready patterns,
       corrupted symbols, corrupted marks, invalid zones at a back-to-back
       start and gate falls inside a sector.
   * - rate_offset
     - Two back-to-back sectors at +2,000 ppm and two at −2,000 ppm, so the
       gearbox checkers see both ends of the range. ``LOOP_FREQ`` after each
       read lies within 300 ppm of the written rate.
   * - half_bit_phase
     - Bit 0 half a bit off the written bit centres, at 0 and +2,000 ppm.
   * - front_end
     - Front-end gain 0.85 and DC offset +1 ADC LSB. ``EQ_GAIN`` ends within
       5% of the zone gain over 0.85, and ``EQ_DC`` within 1.5 LSB of the
       offset that the taps and gain in use pass (4 LSB per ADC LSB times the
       tap sum and gain).
   * - eq_misset
     - The zone's taps at 0.8 and gain at 1.2, then taps 2 and 7 at 60% as
       well. The main tap times the gain ends within 5% of the design, and
       LMS moves taps 2 and 7 at least 5 LSB towards the design in a sector.
   * - b2b_phase_step
     - Two back-to-back sectors at +1,000 ppm, the second written half a bit
       later (the ADC stream is spliced in the gap from a second rendering).
   * - loop_freeze
     - The timing loop frozen in the data field holds ``LOOP_FREQ`` for 1,500
       cycles, at the twin's value. Frozen from the rise it keeps the open
       loop's positions (exact geometry) and ``LOOP_FREQ`` at ω. The
       equalizer loops frozen from the rise keep the zone's taps, gain and
       DC offset.
   * - open_loop
     - ``kp_acq`` and the adaptation shifts at 0: three back-to-back sectors
       checked against the exact read geometry, ``LOOP_FREQ`` at ω.
   * - eq_freeze
     - The equalizer loops frozen in the data field, gain step at shift 6:
       the registers hold, equal the twin's while frozen, and match it again
       after the release.
   * - eq_freeze_mid_read
     - The equalizer loops adapting with gain shift 5 are frozen by a write
       about 2,000 cycles into the data field, at a random cycle. The
       registers equal the twin's once frozen and after the read, and hold in
       between. The sector is checked against the twin. A freeze taken one
       cycle early or late changes ``EQ_GAIN``.
   * - loop_after_timeout
     - A mark with 3 bit errors times out after qualification, so tracking
       runs on to the gate fall. The loop registers at the quiet point must
       equal the twin's.
   * - sync_preambles
     - 24 preambles at 24.06 dB with random phase and offset, each read
       falling about 300 bits into the data field. Marks, timeouts and
       ``SYNC_POS`` must equal the twin's, and the misses are listed
       (``+PREAMBLES=N`` runs more).
   * - reset_phases
     - ``rst_n`` alone is pulsed for three cycles in the preamble, the mark
       search, the data field, the decode (600 cycles after c(k_last)) and
       the output (beat 100) of the first of two back-to-back sectors. The
       first two phases are found by polling ``STATUS.sync_state``. In the
       first cycle after reset an APB read starts, ``read_gate`` rises and
       ``m_axis_tready`` returns. ``pready``, ``m_axis_tvalid`` and the
       events must be low in every reset cycle, nothing of the read is
       delivered, the APB read completes after the zone table clear, the
       rise gives a zone error, and the counters, ``SYNC_POS`` and both zone
       windows read 0. A clean read follows each reset.
   * - corner_mark_window
     - ``SYNC_WINDOW`` set from the read geometry so that the mark ends on
       the window's last bit (timing loop frozen, qualification on bit 175).
       The sector is delivered clean, and one bit less times out.
   * - corner_erasures_40
     - ``ERASE_CFG.thr_low`` at 15 makes every symbol a candidate, with
       ``cap`` at 40 and at 63. The twin must list exactly 40 erasures in
       every interleave, and the sector must pass clean with
       ``sts_erasures`` 160 and ``sts_corrected`` 0.
   * - corner_pad_erasures
     - Invalid codewords on the pad field (nibbles 8,192 and 8,197 in one
       sector, 8,190 to 8,199 in the next). Index 819 must be on the twin's
       list in every interleave, and both sectors must pass with the
       written data.
   * - corner_zone_switch
     - Three back-to-back sectors at 26 dB. ``zone_sel`` changes to zone 1
       in the second sector's request cycle, which takes it, and back to
       zone 0 one cycle after the third sector's request, which does not.
       Every first beat is at c(k_last) + L.
   * - corner_overrun
     - Ready held low until the third of four marks, then random at 50%.
       One overrun, sequence numbers n, n + 1, n + 3, ``sts_overrun_before``
       on the third delivered sector only, data intact.
   * - full_rate_b2b
     - Eight sectors under one gate with 64-bit gaps and ready high. Four
       sectors carry six symbol errors and three carry five invalid
       codewords (one sector has both). Every sector is delivered in
       sequence without failure at exactly c(k_last) + L, with no overrun.
       The log gives the sectors delivered and the cycles from the rise to
       the last ``tlast``.
   * - counter_races
     - A clear of ``CNT_CORRECTED``, ``CNT_ERASURES`` and
       ``CNT_DELIVERED`` completing in the ``tlast`` cycle of the second,
       third and fourth of four sectors must leave that sector's amount. A
       W1C of ``EVT_STICKY`` completing in the zone error cycle, at a read
       start and at a back-to-back start, must leave only the zone error
       bit. A ``ZONE_COMMIT`` write completing in the read start's request
       cycle and in a back-to-back request cycle is taken by the next
       snapshot only, which the twin shows at 26 dB with versions of the
       zone that differ in ``eq_dc``.

A counter is updated at the end of the cycle in which its ``tlast`` beat is
accepted or its event pulses, so its new value is read from the next cycle
on. A clearing write completing in that same cycle leaves the update, and so
does a W1C write of ``EVT_STICKY`` completing in the pulse cycle.

Corner cases
------------

The five corner cases of the requirements are covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Corner case
     - Tests
   * - Sync mark ending on the last bit of the search window
     - corner_mark_window, mark_window_end
   * - Exactly 40 erasures and no errors in an interleave
     - corner_erasures_40
   * - Erasures on the pad bits (symbols 3,276 to 3,279)
     - corner_pad_erasures
   * - Zone switch between back-to-back sectors
     - corner_zone_switch, zone_switch_b2b
   * - Output backpressure beyond the buffer
     - corner_overrun, overrun

Sync target
-----------

``tcr_sync_target`` runs 2,000 reads through the twin alone at the SNR at
which the zone's detector gives BER 1e-3 (24.06 dB for d20 from ``make
ber``). Each read starts 4 to 24 bits into a 512-bit preamble at a random
phase and an offset drawn uniformly within ±2,000 ppm, and ends 256 data bits
after the mark. A mark counts when bit D was interpolated within half a bit of
the track's first data bit and at most 16 of the next 256 data bits are wrong.
Every miss is listed with its seed, phase and offset, and classed as no
qualification, lock lost (bit phase error above 0.25 at the qualification),
mark errors, or a mark at a wrong bit. The argument ``ideal`` reads on the bit
centres at the zone's rate with the timing loop frozen, to separate the
detector's own mark errors from the loops, and ``gap`` starts each read 8 to
64 bits before the preamble. sync_preambles repeats a reduced set against the
design.

Running
-------

``scripts/run_test.sh TEST [SEED]`` builds once under build/ and runs one test
in the simulator; ``-v`` runs it in Verilator and ``-r`` starts the design
from a random state. The exit status is the verdict and the log is
build/sim/TEST.SEED.log. dv/tests.list holds the regression, one test and
seed a line. Each test runs in a few seconds in the simulator, and the list in
about a minute. The Verilator build takes under a minute on eight cores.

Limits
------

- ``pslverr`` on the shadow of a pending zone is checked only where the
  outcome is certain (registers). Elsewhere the twin is given the
  ``pslverr`` seen and follows it.
- The cover points of the checker are counted only where the simulator
  reports them.
- After a read that ends with timing errors still due, the other tests skip
  the loop registers, and only loop_after_timeout compares them.
- With seed 3, counter_races fails on the first sector of the commit step.
  A ``ZONE_COMMIT`` write completing in the read start's request cycle, or
  one cycle later, must not reach that sector's snapshot, and the twin
  decodes it with the old zone version. The design's ``sts_erasures``
  differs from the twin's (8 against 10), while a commit completing one
  cycle before the request gives a match.
- Reads start a few bits into the first preamble. A read that starts in the
  gap can have its 2T detection straddle the preamble's start, and the
  sync target measures that case separately.
