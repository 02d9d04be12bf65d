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
   * - Erasure lists
     - In the cycle in which the modulation decoder hands the lists to the
       RS decoder (``sector_done`` of ``sym_bus`` in tcr_top), a probe takes
       each interleave's count and entries. When the sector's prediction
       reaches the head of the queue they are compared as sets with the
       twin's lists, entry by entry. A delivered sector whose lists were never
       compared fails.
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
   * - mark_errors
     - Two back-to-back sectors whose marks are written with 2 and 1 NRZI
       errors. Two errors invert the levels over a stretch of the mark, so
       only the NRZI distance finds it. Both sectors are delivered clean.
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
       sticky bit cleared in its event cycle, the timeout and abort counters,
       with exactly one timeout from a mark written with 3 errors.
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
     - 24 preambles at 24.21 dB with random phase and offset, each read
       falling about 300 bits into the data field. Marks, timeouts and
       ``SYNC_POS`` must equal the twin's, and the misses are listed
       (``+PREAMBLES=N`` runs more).
   * - sync_replay
     - The 18 preambles that missed the former mark 0xB6CD58 in ``make
       sync-target`` at 24.06 dB, one per seed 1 to 18, replayed with their
       seed, rise word, lead, phase and offset so that the ADC noise is the
       same. Each must be framed within half a bit of the track's first data
       bit, with events and ``SYNC_POS`` equal to the twin's.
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
   * - fail_erasures_41
     - 41 invalid codewords, each inside its own symbol of interleave 2 and
       on a nonzero nibble. The twin lists 40, the unlisted one is an error
       that the RS checks miss, and the CRC flags the sector. The other
       interleaves hold the written data.
   * - fail_errors_21
     - 21 symbol errors in interleave 1. That interleave fails and holds the
       data as read back, the others hold the written data, and
       ``sts_corrected`` is 0.
   * - fail_all_interleaves
     - 21 symbol errors in every interleave. All four fail, every user bit is
       as read back, and ``sts_corrected`` is 0.
   * - fail_miscorrection
     - 40 invalid codewords in interleave 3 and one symbol error outside
       them (design review R1). The twin lists exactly the 40 and passes
       every interleave, so only the CRC flags the sector. Interleaves 0 to 2
       hold the written data.
   * - fail_noise_burst
     - Noise of 10 ADC LSBs over twelve EDC blocks of the field
       (``+BURST_SIGMA`` and ``+BURST_BLOCKS`` change it). Every list fills
       to 40 and the sector fails at L after its last channel bit. No more
       than 16 of the received symbols from eight blocks after the burst on
       may differ from the written ones, which a slip of the loop in the
       burst would turn. The integrator is held on the burst's words, so the
       next sector under the gate is delivered with its data, and
       ``LOOP_FREQ`` equals the twin's at the end. Seeds 1 to 8.
   * - fail_b2b_full_rate
     - Four sectors under one gate with 64-bit gaps and ready high: failed,
       clean, failed, clean. No overrun, and the failed interleaves hold the
       data as read back.
   * - erase_edc_blocks
     - ``ERASE_CFG.thr_edc`` at 15, so every symbol of a failed block is a
       candidate. An EDC failure in the last block, in three consecutive
       blocks and in block 204, which holds the pad field, each with symbol
       errors inside, then a clean sector. Every field is followed by 8 bits
       without a transition (see Limits). The twin's lists must hold the
       failed blocks' symbols and every sector passes with the written data.
   * - erase_cap_ties
     - Four failed blocks at 100 dB give 16 candidates of equal score per
       interleave, and a cap of 6 must keep the first six. One error lies on
       a listed symbol and one on a candidate that the cap left out. The same
       blocks again with a noise burst of 8 ADC LSBs over 50 bits of the last
       one, whose candidates of lower score must each replace the latest
       entry of score 15, so every list keeps a run of ties from index 240.
       Then two sectors at 26 dB with ``thr_low`` at 7 and a cap of 12. The
       first has three failed blocks, and each of its lists must reach the
       cap.
   * - erase_invalid_words
     - Invalid codewords with the reset ``ERASE_CFG``: one inside a symbol,
       one across two symbols, two in one symbol, three in a row and one on a
       check symbol. The twin's lists must hold exactly the symbols that they
       reach.
   * - zone_rate_change
     - Zone 2 holds the d20 case at a bit rate 6% lower (design review R8).
       A read in zone 0, the gate low, a read in zone 2 whose back-to-back
       sector selects zone 0 and must keep zone 2's rate, and a read in zone
       0 again. ``LOOP_FREQ`` after each read lies within 300 ppm of the
       written rate.
   * - ber_point
     - Back-to-back sectors under one gate in zone d20 at the SNR of
       ``+SNR_CENTI`` (in 0.01 dB, 2,400 by default) with the loops closed,
       four sectors unless ``+SECTORS`` says otherwise. Every decision on
       ``det_bus`` in tcr_top must equal the twin's decision of the same
       read word. Each decision is placed on the track through the sample
       at which the twin interpolated its bit, less the equalizer delay, and
       those on data field bits are counted against the written levels. The
       log gives the bits and errors of each field and in total.
   * - det_mark_gap
     - ber_point at 23.0 dB with 16 sectors. With seed 1 the word that
       starts the seventh sector reaches the detector just before a gearbox
       cycle without a word, and the test fails if no such word comes. The
       detector checker requires every mark on ``det_bus`` to rise with its
       own word, and every decision must equal the twin's.

   * - gate_in_flush
     - Nine reads in a row. Each gate but the last falls in cycle f and is
       high again one to eight cycles later, a different flush cycle each
       time, so the next read starts at f + 9. The reads end in the mark
       search (found by polling ``STATUS.sync_state``), 6 cycles after the
       rise (before the first ADC word), in the preamble, and at random
       points up to 3,000 cycles after the rise. Only the last read, a clean
       sector, is delivered.
   * - rs_limit
     - ``ERASE_CFG`` with ``thr_low`` 15 and ``cap`` 30 lists the first 30
       indices of every interleave, and five symbol errors at indices 100 to
       128 of interleave 0 give 2e + s = 40. The sector must pass with the
       written data, ``sts_erasures`` 120 and ``sts_corrected`` 5. A second
       read with 21 symbol errors in interleave 1 must be flagged.
   * - step_clamps
     - Two back-to-back sectors in a zone with ω = 2^24 + 1,024, just above
       one sample per bit, where negative acquisition errors reach the lower
       step clamp, and two with ω = 19,126,233, just below 8/7. All four are
       delivered clean. A third read at the upper rate starts half a bit off
       the bit centres, so the first word of the zero-phase jump is cut at
       the upper clamp and the rest goes out in kicks of 0.003 samples. The
       jump then outlasts the preamble (with seed 1 the sector times out), so
       that read is checked against the twin alone.
   * - acq_timeout
     - ``SYNC_ACQ_LIMIT`` at 100 bits, below the qualification bit, gives
       one timeout in ACQUIRE and no mark. A clean read follows.
   * - abort_at_mark
     - Timing loop frozen from the rise. The lead is chosen so that the
       first data bit D shares its word with the mark's last bit, and the
       gate falls in c(D). The mark is found and the sector aborted. A clean
       read follows.
   * - eq_limits
     - Reads with ``eq_gain`` at 1,023, with front-end gain 0.22, with
       ``eq_dc`` at +127 and a −3 LSB front-end offset, with ``eq_dc`` at
       −128 and +3 LSB, and with ``lms_shift`` at 1. Data is checked against
       the twin only, and ``EQ_GAIN``, ``EQ_DC`` and ``EQ_TAP`` after each
       read must equal the twin's. The output saturates and LMS takes taps to
       their upper limit, but the gain and DC accumulators stay inside their
       ranges.
   * - s8_block_boundary
     - The written level of bit 204 of a block j is flipped, at a block
       chosen so that the MTR rule holds and the next block's first codeword
       is another valid word. The twin must show that block j failed, block
       j + 1 passed and only nibble 40(j + 1) was decoded wrong, so the test
       fails if it stops reaching the boundary case. The read is made with
       ``thr_edc`` at 15, where index 4(j + 1) must be on interleave 0's
       list, and with the reset ``ERASE_CFG``. In both, the lists handed to
       the RS decoder (probed at ``sector_done``) must equal the twin's entry
       by entry, and the sector must be delivered with the written data and
       at least one corrected symbol.
   * - false_frame_after_miss
     - Three reads of a sector whose mark is written with 3 NRZI errors, with
       ``SYNC_WINDOW`` at 65,535 so that the search runs on into the data
       field. The bench finds the late frame on the written track by the
       specification's rule (first word with a match, then the smallest
       distance, then the earliest bit), and the twin's D and ``SYNC_POS``
       must equal it. With the timing loop frozen and the gate falling 16
       cycles after the written field, the late field is aborted: one mark,
       one abort, no timeout, no sector end, nothing delivered, and
       ``CNT_ABORT`` and ``CNT_TIMEOUT`` as counted. With the gate held past
       the late field, that field is delivered with ``sts_fail`` set. The
       first read is repeated with the loop closed, where D may differ from
       the written track's by one bit. A clean read follows. With seed 7 the
       second late frame lies 137 bits after the mark, inside the reset
       window.
   * - b2b_track_delay
     - Three back-to-back sectors in zones 0, 1, 0 and in zones 1, 0, 1 at
       +1,000 ppm, with ``zone_sel`` changed in each gap. Each read is made
       twice on the same sectors and ADC words, with the other zone's
       ``track_delay`` at 200 and at 24 (or 24 and 200), and ``LOOP_FREQ``,
       ``EQ_GAIN``, ``EQ_DC`` and ``EQ_TAP`` after the read must equal the
       twin's and must not change. The first read made again with
       ``track_delay`` 200 in the read start's zone must change them. All 15
       sectors are delivered.
   * - track_delay_low
     - One sector read five times on the same ADC words at +1,000 ppm with
       ``track_delay`` 24, 0, 23, 25 and 255. The loop registers must equal
       the twin's after every read, those of 0 and 23 must equal those of
       24, and those of 25 must differ.
   * - acq_limit_edges
     - Timing loop frozen. ``SYNC_ACQ_LIMIT`` 0, 1 and 175 each give exactly
       one timeout, no mark and a ``CNT_TIMEOUT`` step of one, with
       ``STATUS.sync_state`` at WAIT_GATE_LOW after the timeout and at the
       end of a second sector under the same gate. A limit of 176 ends on
       the qualification bit (175) and the sector is delivered. A clean read
       follows.
   * - sync_window_zero
     - ``SYNC_WINDOW`` 0 with the timing loop frozen and closed. Each read
       times out once at the qualification bit, finds no mark and stays in
       WAIT_GATE_LOW over a second sector, as in acq_limit_edges. A clean
       read follows.
   * - qual_len_zero
     - ``SYNC_QUAL.len`` 0 with the timing loop frozen. The read starts in a
       run of 64 bits ahead of the preamble, so read bit 128, the first bit of
       the first ready word, breaks the alternation rule on the written track
       (no transition within 8 bits of it) and qualifies all the same. The
       preamble starts on read bit 144. With ``SYNC_WINDOW`` set so that the
       mark ends on q + window, the mark is found and D and ``SYNC_POS`` must
       be the written one. With a window one bit shorter, there is exactly one
       timeout, no mark, ``STATUS.sync_state`` at WAIT_GATE_LOW and a
       ``CNT_TIMEOUT`` step of one. A design that qualified on the first bit
       following the rule would find the mark in the second read, and one
       that qualified on read bit 0 would time out in the first. A clean read
       follows.
   * - b2b_request_after_abort
     - Zone 2 with the loop off at ω = 2^24 + 1 and φ_0 = 0, so that c(k) =
       r + 20 + ⌊(k + 4) / 8⌋. Reads of one sector with a lead-in of 100
       bits, the gate low for the single cycle f, 3 to 7 cycles before
       c(k_last). The sector must abort without a back-to-back request, and
       the read from f + 9 must use zone 2 from its own request in r + 1,
       while ``zone_sel`` selects zone 9 (not valid) or zone 5 (ω = 2^24 +
       2^20) from r + 2 to r + 30, over c(k_last) + 8. Each pass gives two
       marks, one abort, one sector end and no zone error or timeout, and
       the second sector is delivered clean at c(k_last) + L with
       ``LOOP_FREQ`` at zone 2's ω.
   * - mark_in_last_word
     - A lead-in of 104 bits puts the mark's last bit e = 639 on lane 7 of
       word 79, and the gate falls in c(e) − 8, so that word 79 is the
       read's last word. The mark is found, ``SYNC_POS`` reads 640 and the
       sector aborts. Falls in c(e) − 9 (no event) and c(e) − 7 (mark and
       abort) are made as well, each with the timing loop closed and frozen
       from the rise. c(e) and D come from the twin in a trial read on the
       same ADC words, and with the loop closed the lead-in moves by one bit
       where the mark is decided a bit early. Each fall is followed by reads
       of one, two and one sectors, all delivered clean.
   * - rise_after_detection
     - The gate is low for one cycle in A(w_d) − 1, A(w_d) and A(w_d) + 1,
       so the read ends before the zero-phase jump's first word, and the
       next read starts in f + 9 with the loop closed. Its sector must be
       delivered clean with no abort or timeout. A(w_d) comes from a trial
       read on the same ADC words. The jump starts in the ADC word of the
       bit before the first one interpolated away from φ_0 + kω, and A(w_d)
       lies 12 words earlier.
   * - apb_held_through_reset
     - An APB access is held through a reset that starts in its setup phase
       or in its first access cycle and lasts 1 to 6 cycles. The accesses
       are writes of ``SYNC_QUAL``, of ``ERASE_CFG`` byte 0 and of a zone
       shadow word, reads of ``ID``, ``SYNC_ACQ_LIMIT`` and the shadow word,
       a write to the active window and a read of an undefined address, with
       the registers set away from their reset values before each reset.
       Every access must complete after the zone table clear with the read
       data of the cleared registers, each write must take effect, and only
       the last two get ``pslverr``, changing nothing.
   * - rise_after_qualification
     - Read A runs with the loop closed at +400 ppm from 8 bits into the
       preamble, so that it qualifies in word w_q = 22, and the gate is low
       for one cycle f from A(w_q) to A(w_q) + 12. A(w_q) comes from the
       twin's positions in a trial read on the same ADC words. Read B rises
       in f + 9, 300 bits ahead of the next preamble, at 26 dB. Its erasure
       lists, status, ``SYNC_POS`` and ``LOOP_FREQ`` must equal the twin's
       and those of a reference read of B alone on the same ADC words, and
       its sector is delivered with the written data at c(k_last) + L.
   * - zone_error_after_pulse
     - Read A runs with the loop closed, and the gate is low for one cycle f
       in every cycle from A(w_d) + 14 to A(w_d) + 40, while acquisition
       errors are due. A's track goes on through f + 8, and ``zone_sel``
       selects zone 9 (not valid) for the request of read B in f + 10. B must
       give its zone error in f + 11 and no other event, and ``LOOP_FREQ``
       after B must hold the twin's value for A's last ADC word. A(w_d) is
       found as in rise_after_detection. A clean read follows.
   * - abort_before_field_end
     - The timing loop is frozen and the equalizer loops run. The gate falls
       and stays low in c(k_last) − j, for j = 0 to 6, one read each. Each
       read gives one mark, an abort within 32 cycles of the fall and no
       sector end or timeout. ``zone_sel`` selects zone 9 from f + 1 over
       c(k_last) + 8, so a snapshot request after the fall would give a zone
       error. ``EQ_GAIN``, ``EQ_DC``, every ``EQ_TAP`` and ``LOOP_FREQ`` must
       equal the twin's after each read. A clean read follows.
   * - mark_at_field_end
     - Zone 0 with the loop off at ω = 2^24 + 1 and φ_0 = 0, and
       ``SYNC_QUAL.len`` 0. A lead-in of 102 bits puts D on 638 and k_last
       on 44,712, lane 0 of its word. The gap is a run of the field's last
       level followed by the 2T pattern, which runs on into the next 512-bit
       preamble. Three reads take their data seeds from a generated case
       file, chosen so that the field's last bits lie within distance 2 of a
       mark form whose rest the gap holds, and a search from k_last + 1 would
       take k_last + 5, + 6 and + 7. The test checks this on the written
       track. The first sector carries 19 symbol errors per interleave, none
       in its last EDC block. The rest of the word of k_last counts as not
       ready, so the next sector qualifies in word w_s + 48 and its mark,
       about 600 bits after k_last, lies in the reset window, where a search
       from k_last + 1 would time out first. Each read gives two marks, two
       sector ends and no timeout, ``SYNC_POS`` reads the second sector's D,
       and both sectors are delivered with the written data, the first with
       ``sts_corrected`` 76, no erasures and ``sts_fail`` clear.
   * - detect_at_field_end
     - Zone 0 with the loop off at ω = 2^24 + 1 and φ_0 = 0, the d20 taps
       and detector, ``eq_gain`` 5 below the case, ``eq_dc`` −2,
       ``gain_shift`` 8, ``dc_shift`` 10 and ``lms_shift`` 12, with
       ``SYNC_QUAL.len`` 0 and ``SYNC_WINDOW`` 0x2000. Read bit 0 lies 300
       bits ahead of sector 0, whose preamble of 20, 16 or 17 bits puts
       k_last on lane 2, 6 or 7 and is too short for a detection. The 2T
       pattern is written under read bits 8(w_s − 4) − 4 to 8w_s − 1, so
       sector 0 is detected at w_s − 1, in the word of k_last, and its last
       EDC block fails. A 5,000-bit random gap without three transitions in
       a row, which the detector reads as written, and sector 1 follow. The
       bench finds both detections on the rendered samples (y_k = 4·x[k] at
       this rate and phase), and sector 0's data seeds come from a generated
       case file, because most fields hold four 2T-like words in a row.
       ``EQ_GAIN`` and ``EQ_DC`` are read in sector 0's field and every 100
       cycles from c(k_last) + 100 to 16 cycles before sector 1's first
       update, from its own detection, and must read the zone's values, as
       must the twin's. Both sectors are delivered with ``sts_fail`` clear,
       and their tap symbols and detector words must equal the twin's.
   * - acq_at_field_end
     - The layout of detect_at_field_end with ``kp_acq`` 9, ``kp_trk`` and
       ``ki_trk`` 0, and the track written 1/16 bit later than the
       positions, so that sector 0's jump J_0 from A(w_s − 1) + 12 is not
       zero. The gap holds random bits up to word w_s + 13 and the 2T
       pattern from there into sector 1's preamble, written 3/16 bit later
       still. Sector 0 acquires nothing after its jump, because its groups
       lie after w_s, so the twin's positions must equal the open loop's
       plus J_0, which the bench computes from the samples, up to sector 1's
       jump. Sector 1 is detected in w_s + 15 or later and acquires without
       ``ki_acq``, so ``LOOP_FREQ`` reads ω after each read. k_last lies on
       lanes 2 and 6, and both sectors are checked as in
       detect_at_field_end.

The fail and erase tests read their sectors under one gate with ready high.
Every sector must start exactly at c(k_last) + L with ``sts_fail`` as the
stimulus demands, and the twin must agree. ``CNT_FAILED`` must rise by the
number of failed sectors, and the clean sector after a failed one must carry
the written data. In a failed interleave every user bit must equal the bit as
read back, which at 100 dB is the written symbol with its faults and 0 in a
nibble whose codeword was replaced by an invalid word. The twin alone
predicts the data of an interleave that the RS decoder miscorrects.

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

Cover points
------------

The cover points are cover properties in the checker tcr_cover_chk, which is
bound to tcr_top. Each point has a property of its own, because Verilator
ignores ``binsof``, returns 0 from ``get_coverage()`` and merges the points
of a generate loop into one. ``make coverage`` counts them in Verilator over
the regression, the system tests and the unit testbenches and prints every
point with its hits and the runs that hit it. A missed point fails the
target, and is a test to add.

Points that need internal signals take them through the bind statement
(sync state, mark distance, RS verdict, zone pending bits, NCO step, gearbox
leftover). A renamed signal then stops the build instead of losing the
point.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Point
     - Condition
     - Hit by
   * - c_sync_lane_0 to c_sync_lane_7
     - Mark found with its last bit in lane 0 to 7 (from ``first_bit`` of
       the sync result)
     - random, back_to_back and many others, each lane at least 19 times
   * - c_mark_errors_0 to c_mark_errors_2
     - Mark found at distance 0, 1 or 2
     - every test with a mark, mark_errors
   * - c_mark_window_last_bit
     - Mark ends on the last bit of the search window
     - corner_mark_window, mark_window_end
   * - c_end_in_acquire, c_end_in_search
     - Read ends in ACQUIRE or SEARCH (state back to IDLE)
     - most tests, gate_in_flush and registers
   * - c_abort_in_data
     - ``evt_abort``, a data field cut by the gate
     - gate_fall_sweep, gate_in_flush, abort_at_mark
   * - c_end_after_wait
     - Read ends in WAIT_GATE_LOW, after a timeout, zone error or abort
     - timeout_gate_held, acq_timeout, invalid_zone
   * - c_fall_in_start, c_fall_in_run, c_fall_after_zone_error
     - First low gate cycle f while the timing recovery waits for its first
       ADC word, runs, or holds after a zone error
     - gate_in_flush, most tests, invalid_zone
   * - c_gate_back_1 to c_gate_back_8
     - Gate high again in flush cycle f + 1 to f + 8
     - gate_in_flush
   * - c_step_at_min, c_step_at_max
     - NCO step (with the kick) at 2^24 or at S_MAX while the read runs
     - step_clamps, half_bit_phase
   * - c_leftover_0 to c_leftover_7
     - Gearbox holds 0 to 7 leftover bits when a group arrives
     - every test
   * - c_list_cap
     - An erasure list holds exactly ``ERASE_CFG.cap`` entries (40 at most)
     - corner_erasures_40, rs_limit
   * - c_pad_erasure
     - Index 819 (a pad symbol) on an erasure list
     - corner_pad_erasures
   * - c_rs_clean, c_rs_errors_only, c_rs_erasures_only,
       c_rs_errors_and_erasures
     - Interleave passes with no error and no erasure, with errors only,
       with erasures only, or with both
     - every test, corrupt_symbol, corner_erasures_40, full_rate_b2b
   * - c_rs_at_limit
     - Interleave passes with 2e + s = 40
     - corner_erasures_40, rs_limit
   * - c_rs_failed
     - Interleave fails
     - rs_limit
   * - c_overrun, c_backpressure
     - ``evt_overrun``, and ``m_axis_tvalid`` high with ``m_axis_tready`` low
     - overrun, corner_overrun, back_to_back
   * - c_zone_switch_b2b
     - Back-to-back request with a valid zone other than the previous
       sector's
     - zone_switch_b2b, corner_zone_switch, apb_commit_b2b
   * - c_commit_held, c_commit_at_snapshot
     - A pending zone in use, and a request for a pending zone (copied
       before its snapshot)
     - registers, apb_commit_b2b, counter_races

Sync target
-----------

``tcr_sync_target`` first measures the SNR at which the floating-point model
and the bit-exact chain give BER 1e-3, with the same track, seeds and code as
``make ber``, and then runs 2,000 reads through the twin alone at each of the
two. Each read starts 4 to 24 bits into a 512-bit preamble at a random phase
and an offset drawn uniformly within ±2,000 ppm, and its rise sees the same
ADC word of the channel's noise, so a read's noise depends on its seed alone.
A read ends 256 data bits after the mark. A mark counts when bit D was
interpolated within half a bit of the track's first data bit and at most 16 of
the next 256 data bits are wrong. The target is judged at the floating-point
model's SNR. Every miss is listed with its seed, lead, phase and offset, and
classed as no qualification, lock lost (bit phase error above 0.25 at the
qualification), mark errors, or a mark at a wrong bit.

At the first SNR the program also prints the decision error rate by track bit
from 64 bits before the mark to 256 bits after it, beside the rate in field
bits 20,480 to 24,575 of every tenth read, and the timing phase and frequency
error, gain and DC as the mark's last bit is decided. It counts the false
matches at every other end bit of each search window, before and after the
mark's last bit, and at every end bit of the field's middle window, and gives
the exact match probability of a uniformly random window.

Arguments select fewer reads (``preambles=``, ``first=``, ``seed=``), a given
SNR (``snr=``), the rise word (``rise=``), reads on the bit centres with the
timing loop frozen (``mode=ideal``) or starting 8 to 64 bits before the
preamble (``mode=gap``), and the decisions of each read around the mark
(``dump``). sync_preambles repeats a reduced set against the design, and
sync_replay replays single reads.

Detector BER target
-------------------

``make ber-rtl`` runs ber_point with seed 1 and 24 sectors (1,057,800 data
bits) at 23.5, 24.0, 24.5 and 25.0 dB, two points at a time. The SNR at BER
1e-3 is interpolated with log BER linear in SNR between the two points that
bracket it, and compared with the floating-point receiver's SNR at 1e-3 from
the ber program of ``make ber``, which the target builds and runs itself. The
target fails if a point fails or leaves no result line, if any decision
differs from the twin's, if no two points bracket 1e-3, or if the two SNRs
are more than 0.2 dB apart. ``BER_RTL_POINTS`` and ``BER_RTL_SECTORS`` change
the points and the sectors per point. A full run takes about a minute on two
cores.

Running
-------

``scripts/run_test.sh TEST [SEED]`` builds once under build/ and runs one test
in the simulator; ``-v`` runs it in Verilator and ``-r`` starts the design
from a random state. The exit status is the verdict and the log is
build/sim/TEST.SEED.log (TEST.SEED.random.log with ``-r``). Plusargs given
after the seed (``+SNR_CENTI=2350``) are passed to the test and named in the
log file (ber_point.1.SNR_CENTI-2350.log). dv/tests.list
holds the regression, one test and seed a line, and a line may end in marks.
``known`` marks a listed failure, which is run and reported but does not fail
the list. ``random-start`` runs the line with ``-r``, and single_sector,
back_to_back, reset_phases and random run that way on seeds of their own.
Each test runs in 10 to 30 seconds in the simulator. The Verilator build takes
a few minutes on eight cores.

Limits
------

- ``pslverr`` on the shadow of a pending zone is checked only where the
  outcome is certain (registers). Elsewhere the twin is given the
  ``pslverr`` seen and follows it.
- The cover points of tcr_top_chk are counted only where the simulator
  reports them. Those of tcr_cover_chk are counted by ``make coverage``.
- After a read that ends with timing errors still due, the other tests skip
  the loop registers, and only loop_after_timeout compares them.
- The erasure lists of a dropped sector are not compared, because the twin
  keeps no prediction for it.
- The scores of the candidates are not visible at the ports or through the
  twin's interface. erase_cap_ties therefore checks the replacement rule
  only through its outcome (ties kept from the earliest, entries from the
  burst), and at 26 dB only that every list reaches the cap. The twin's
  self-test checks the rule against a second implementation.
- A random gap that breaks the MTR rule right after a field can turn the
  decisions of the field's last bits at 100 dB, which carry block 214's
  parity word. We saw a clean sector fail that block's check
  (erase_cap_ties seed 3) and a failing parity word read as passing
  (erase_edc_blocks seed 12 before the quiet field end). The
  specification allows a gap of any content.
- Reads start a few bits into the first preamble. A read that starts in the
  gap can have its 2T detection straddle the preamble's start, and the
  sync target measures that case separately.

Retry decoder
-------------

The retry decoder has a testbench of its own (tb_retry, in dv/retry) that
drives tcr_retry_top at its ports. Every sector is a handle of the reference
model. Directed sectors start from a clean sector whose symbols, scores and
candidate flags the test changes, and random sectors are read through the
channel model at an SNR below the channel's BER 1e-3 point. The scoreboard
decodes each captured sector with the model, using the cap and the
configuration of its first symbol, and compares the data, the status sideband,
the output order and the counters. Directed sectors also carry the status
worked out by hand from the specification's rules, and the two must agree.

Stimulus is varied as follows:

- Symbols arrive at the channel's pace, one per cycle, with random gaps, or in
  dense and sparse runs.
- ``m_axis_tready`` is high, random, held in long runs, or low.
- A sector may end early, lack its last symbol, be cut by a first symbol or
  an abort, or be dropped for lack of a slot.
- Resets fall in capture, decode and output, and registers are written in
  mid-capture and mid-decode.

The system bench (``scripts/run_test.sh -b sys``) runs the read channel with
the retry decoder on its soft symbol tap, with dv/sys_tests.list. The retry
unit testbenches under dv/unit test capture, ranking and the scheduler alone.
dv/retry_tests.list holds the retry regression, run by
``scripts/run_tests.sh -b retry``.

Three directed tests reach register and reset cases that the stimulus above
leaves out.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - counter_saturation
     - A write clears a counter, so the testbench presets the counters by
       forcing and at once releasing the counter vector of tcr_retry_regs in
       the first cycle after a reset, and reads them back. From one below
       the top (``CNT_FAILED`` at the top, ``CNT_TRIALS`` two below), an easy
       sector, recovered and failed rt1 sectors and three overruns bring
       every counter to 0xFFFFFFFF, and later updates leave it there. A clear
       in the update cycle of ``CNT_DROPPED``, ``CNT_CAPTURED`` and
       ``CNT_TRIALS`` at the top leaves 1, 1 and 4. Writes with any data and
       strobes then clear every counter, and an rt1 sector counts from 0.
   * - reset_apb_setup
     - The setup phase of an APB access lies in the last cycle of a
       three-cycle reset and its access phase in the first cycle after it.
       The reset cycle must show ``pready`` low and ``prdata`` 0, and the
       access phase must have ``pready`` high and ``pslverr`` low. Reads
       return the reset values of ``RETRY_CFG``, ``TRIAL_COUNT`` and ``ID``
       written or held before the reset, and a write of ``TRIAL_COUNT``
       takes effect. A write clearing ``CTRL.enable`` whose access phase
       meets a first symbol leaves that sector captured and the next one
       ignored.
   * - sys_retry_enable
     - System bench. Four defect sectors that the channel fails are read
       back to back. ``CTRL.enable`` is cleared at tap symbol 1,500 of the
       first and set at symbol 1,500 of the third. The first and fourth are
       recovered with the written data and equal the model, the second and
       third are neither captured nor delivered, and no event pulses.
       ``CNT_CAPTURED`` reads 2, and a second read of two sectors with the
       enable set is recovered whole. The bench follows ``CTRL.enable``
       from the end of each write's access cycle.

Retry cover points
~~~~~~~~~~~~~~~~~~

The retry cover points are cover properties in tcr_retry_cover_chk, which is
bound to tcr_retry_top in the retry and system benches. ``make coverage``
counts them over the retry list, the system list and the unit testbenches, and
fails on a missed point. Points on trials and suspects take the trial engine's
and the suspect unit's ports through the bind statement.

A table trial counts as plain when its erasures are the first k entries of a
rank list of the sector, and as a suspect trial otherwise. A suspect entry
whose suspects change nothing is therefore counted as plain. The suspect count
is worked out in the checker from the stored corrections by the
specification's rule, because the suspect order hides suspects past 40. A
reset phase is the state in the cycle before the first reset cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Point
     - Condition
     - Hit by
   * - c_accept_trial0, c_accept_plain, c_accept_suspect
     - Trial 0, a plain table trial or a suspect table trial accepted
     - every test (trial 0), rt1, rt3, rt4 (plain), window, suspect_cap,
       sys_retry_read (suspect)
   * - c_provisional_reopened
     - The first CRC of a decode mismatches after a provisional acceptance,
       and the corrections are removed
     - rt1, rt4, reopen_crc, table_range, mix
   * - c_crc_fail_after_reopen
     - The CRC mismatches again after the second pass
     - reopen_crc
   * - c_window_0 to c_window_3
     - A decode starts with ``RETRY_CFG.window`` at 0, 1, 2 or 3
     - window, and every test at window 1
   * - c_suspects_at_cap
     - A suspect order formed with at least 40 suspects
     - suspect_cap, sys_low_snr
   * - c_protocol_last_early, c_protocol_last_missing,
       c_protocol_first_in_sector
     - ``evt_protocol`` for a last symbol before 3,439, for symbol 3,439
       without last, and for a first symbol in a sector
     - protocol, abort, overrun, mix
   * - c_overrun
     - ``evt_overrun``
     - overrun, backpressure, sys_fragment_slot
   * - c_backpressure_slots_busy
     - ``m_axis_tvalid`` high with ``m_axis_tready`` low while both slots are
       busy
     - backpressure, overrun, sys_corrected_b2b
   * - c_reset_in_capture, c_reset_in_decode, c_reset_in_output
     - Reset asserted in mid-sector at the input, during a decode, or with
       ``m_axis_tvalid`` high
     - reset_capture, reset_decode, sys_retry_reset

Two tests build the sectors that these points need:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - reopen_crc
     - Interleave 0 is built as in rt1, so trial 0 miscorrects it with 40
       erasures and accepts it provisionally. Interleave 1 holds
       x^400·g(x), a codeword of weight 41, on three of its positions and
       has the other 38 as candidates, so trial 0 lands on the wrong
       codeword with 2d − k = 38 and accepts it outright. The CRC fails,
       interleave 0 is reopened and recovered by plain k = 32, and the CRC
       fails again. A second sector with ``TRIAL_COUNT`` 0 leaves interleave
       0 open after the reopen.
   * - suspect_cap
     - Interleaves 0 to 2 correct 15 errors each at indices of their own, which
       gives interleave 3 90 suspects at window 3. Its 25 errors lie on the 25
       lowest suspects, so trial 0 and every plain entry fail and the suspect
       entry k = 36 accepts it. The same sector at window 1 has 30 suspects.

Retry coverage
~~~~~~~~~~~~~~

``make coverage`` builds the retry bench and the system bench next to the
channel's and the unit testbenches, and runs dv/retry_tests.list,
dv/sys_tests.list and the retry unit testbenches with the channel's runs. The
retry decoder's figures count rtl/tcr_retry_*.sv and rtl/tcr_tap.sv, and every
other file of rtl/ counts with the channel. tcr_slot_rmw is shared by the two
blocks and counts with the channel. The Reed-Solomon submodules that the retry
decoder instantiates count with tcr_rsdec, merged over both blocks. The target
fails if either block is under 90% of its lines or branches, or if a cover
point of either checker is missed. No line of the retry decoder is excluded.

The figures below are from ``make coverage`` with the 35 retry lines, the 17
system lines, the 100 channel lines and 18 unit testbench runs, every one
passing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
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
     - 41 of 42 (97.6%)
   * - tcr_retry_top
     - none
     - 4 of 4 (100%)
   * - tcr_tap
     - 2 of 2 (100%)
     - 26 of 26 (100%)
   * - Retry decoder
     - 170 of 170 (100%)
     - 314 of 314 (100%)
   * - Read channel
     - 760 of 766 (99.2%)
     - 819 of 838 (97.7%)

All 18 retry cover points and all 50 channel cover points are hit. The retry
counters' saturation, which a counter reaches only after 2^32 events, is
reached by presetting the counters in ``counter_saturation``.

The run took 1,399 s with ``JOBS=8`` on a shared machine under a load of 40 to
65, of which 814 s were the builds. The simulation runs used 1,701 s of CPU
time in all, and the longest was mix with seed 3 at 116 s. We have not timed
the target on eight free cores.

Servo demodulator
-----------------

The servo demodulator has a testbench of its own (tb_servo, in dv/servo) that
drives tcr_servo_top at its ports. In every clock the bench drives eight
samples from the servo channel model, ``zone_sel`` and at most one APB access.
It steps the bit-exact twin with the same inputs, including the access phase
that completes in the clock, and compares the outputs of that clock with the
twin's as follows:

- ``servo_gate``, ``srv_valid`` and every event are compared in every clock,
  reset clocks included.
- Every ``srv_*`` field is compared in each result clock, and the design's
  fields must hold between results.
- ``pslverr`` is compared on every access and ``prdata`` on every read.
  ``pready`` must be high in every access phase and low in reset.

The specification leaves the update clocks of ``STATUS`` and ``PERIOD_EST``
open, so a read of either is compared only when the twin shows no gate edge,
event, result or register write within 64 clocks of it. Nothing expected is
taken from the design. An error names the clock, the field, the twin's value
and the design's, and a test stops after eight.

Wedges are written at fixed cell positions, so their period in samples follows
the rate offset of the disk. A test that needs an anchor at a given sample
reads the twin's floor(P) after the previous SAM or miss and places the SAM's
last mid-bit half a sample before that sample. Unless a test says otherwise
the disk and the registers are set as follows, which meets the field limits
from 6 to 12 samples per cell:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Samples per cell, SNR
     - 8, 30 dB
   * - PRE, PAD, BURST, GAP
     - 116, 16, 32 and 8 cells
   * - Wedge period
     - 1,500 cells (800 in sv5, 900 in servo_pes)
   * - QUAL_THR, QUAL_COUNT, SAM_ERRORS, SAM_SEARCH
     - 8,000, 4, 1, 80
   * - SAM_TOL, MISS_LIMIT, SEARCH_LIMIT
     - 64 samples, 3, 1,024
   * - GATE_LEAD, WEDGE_COUNT
     - 2,048 samples, 256

Besides the twin comparison every directed test checks its outcome by hand
from the specification's rules, so that a mistake shared by the twin and the
design still shows. The checks that most tests share are these:

- A found wedge carries the written track and wedge number, and its anchor
  is the first sample after its SAM's last mid-bit, within one sample.
- A measured interval lies within 2 samples of the written period.
- Every result has a gate fall RESULT_LATENCY − 1 clocks before it.
- Every TRACK rise lies in the clock that the gate rule gives from the twin's
  floor(P) after the previous SAM or miss and from the gate lead that the
  previous rise took, and ``evt_late_gate`` comes exactly with a late rise.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - track_train
     - 16 wedges at a random rate offset within ±500 ppm with random data,
       tracks and off-track positions. The first is found in SEARCH
       (``srv_mode`` 1, no interval) and the others in TRACK with an
       interval. No miss, lost, late gate or timeout. The counters and
       ``STATUS`` read back as counted.
   * - search_data
     - SEARCH runs over three wedge periods of data at ``QUAL_THR`` 6,000
       before the first wedge. Every wedge is found at its SAM, the first
       one in SEARCH, and no SAM is found in the data.
   * - sam_window
     - Anchors placed at floor(P) + SAM_TOL and floor(P) − SAM_TOL are
       found there. At SAM_TOL + 1 and −SAM_TOL − 1 the wedge is missed and
       coasts with ``srv_anchor`` floor(P). Two misses, no lost event.
   * - sam_errors
     - At ``SAM_ERRORS`` 2, SAMs with one and two bit errors are found at
       their written anchor, in SEARCH and in TRACK, and SAMs with three are
       missed and coast with the expected wedge number. ``SAM_ERRORS`` 3,
       written between wedges 6 and 7, acts as 2. Two misses, no lost event.
   * - coast_ppm
     - At +1,000 ppm (odd seeds) or −1,000 ppm (even seeds), a wedge without
       preamble and SAM, two consecutive SAMs with 4 bit errors and one more
       missing SAM. Exactly those wedges coast, with the expected wedge
       number, an anchor within SAM_TOL of the written SAM and a burst sum
       above 85% of the found wedges' mean. Four misses, no lost event.
   * - lost_reacquire
     - Three missing wedges at ±1,000 ppm. The third is lost, with
       ``evt_lost`` in its ``evt_miss`` clock and ``srv_lost`` on its result
       alone. The gate is low for RESTART_LOW clocks from its fall, and the
       next wedge is found in SEARCH without an interval or a wedge-number
       flag.
   * - zone_search
     - Two ``zone_sel`` changes in SEARCH two clocks apart, with the ADC
       clock retuned from 8 to 10 and then 6 samples per cell. Each gives
       ``evt_zone_change`` one clock later, the gate stays low until
       RESTART_LOW + 1 clocks after the second, and every wedge is found in
       zone 2.
   * - zone_track
     - A zone change from 8 to 10 samples per cell with the gate low after
       wedge 4 restarts at once, and wedge 5 is found in SEARCH in zone 1. A
       change back with the gate high after the SAM of wedge 9 lets it
       finish with ``srv_zone_change`` and zone 1, SEARCH rises RESTART_LOW
       clocks after its fall, and wedge 10 is found in zone 0.
   * - enable_clear
     - ``CTRL.enable`` cleared after the SAM of wedge 3 drops the gate in the
       next clock, with no result or event until it is set again. A zone
       change and a ``CTRL.search`` write while IDLE give nothing. Set again,
       the gate rises RESTART_LOW + 1 clocks later. A clear 20 clocks after
       a fall drops the result in flight.
   * - enable_search
     - ``CTRL.search`` in SEARCH with the gate low (in the enable's restart)
       and with it high. ``CTRL.enable`` cleared in SEARCH two clocks after
       the second, with the gate low, and again with the gate high. Each
       clear drops the gate in the next clock with no event, and a train is
       found after the last enable, the first wedge in SEARCH.
   * - enable_gray
     - A SEARCH wedge at 8 samples per cell, found by a reference run whose
       samples later runs repeat after a reset. Each later run clears
       ``CTRL.enable`` in one clock c from the 27th bit of the Gray field to
       8 clocks after its 31st. The gate falls in clock c + 1, no result or
       event comes from c + 1 on, and the SAM event comes in the clock of
       the reference run.
   * - ctrl_search
     - ``CTRL.search`` written in the preamble of the first wedge in SEARCH
       and between wedges in TRACK. Each restart holds the gate low for
       RESTART_LOW clocks, the first result after the second is in SEARCH,
       no result is flagged and ``CTRL.search`` reads 0.
   * - reg_writes
     - ``FORMAT`` with PAD + 8 written after the SAM of wedge 4 and the
       correct value written in the clock before the rise of wedge 6.
       Wedges 5 and 6 lose more than 10% of their burst sum and wedges 4 and
       7 do not. A ``WINDOW`` write in mid-wedge and a ``QUAL`` write just
       after a rise change nothing.
   * - late_gate
     - ``GATE_LEAD`` set to the period less 1,000 samples between wedges 2
       and 3 and back to 2,048 in the gate of wedge 7. Exactly five late
       rises, each RESTART_LOW clocks after the fall.
   * - late_coast
     - ``ZONE_PERIOD`` written as 1,000 samples against a period of 12,000.
       After each wedge found in SEARCH the next three TRACK rises are late
       and come after floor(P), so those wedges coast from their rise with
       anchors 1,000 samples apart. The third is lost, and SEARCH finds the
       next written wedge. Nine late rises and three lost events.
   * - parity_wedge
     - ``WEDGE_COUNT`` 200 with a wrap in the train. A flipped parity bit
       gives ``srv_parity_err`` alone, a wrong wedge number gives
       ``srv_wedge_mismatch`` and the next wedge none, and both errors in one
       wedge give the parity flag alone. ``CNT_PARITY`` reads 2.
   * - zero_den
     - Two wedges written without bursts at 200 dB (noise off) have
       ``srv_zero_den`` set, B and C 0, and PES 0 where its denominator is 0.
   * - low_rate
     - 16 samples per cell, with ``ZONE_FREQ`` written for 20 (below the
       range, so it is clamped), BURST 248, GATE_LEAD 2,600, ``QUAL_COUNT`` 1
       (acts as 2) and ``MISS_LIMIT`` 0 (acts as 1). The one missing SAM is
       lost at its first miss, and the next wedge is found in SEARCH.
   * - qual_long
     - ``QUAL_COUNT`` 12 with PRE 172 and ``SAM_SEARCH`` 110. The preamble
       holds the 8 blocks that the clamp asks for but not 12, and every
       wedge is found.
   * - pes_sweep
     - Off-track positions −0.5, −0.25, 0, 0.25 and 0.5 track, two wedges
       each at 40 dB. The mean PES_N and PES_Q lie within 0.05 of the float
       model's.
   * - servo_pes
     - The same from −0.5 to +0.5 track in steps of 0.05, three wedges a
       point, printing one ``SERVO PES`` line a point with the design's PES,
       the float model's and their differences. The table has no target.
   * - reset_wedge
     - A three-clock reset 20 clocks after a SAM and a two-clock reset with a
       result in flight. Nothing of the cut wedges is delivered, every
       register reads its reset value, and the block reacquires once
       enabled.
   * - first_access
     - APB accesses whose setup phase is the last reset clock and whose
       access phase is clock 0: ``ID`` and ``FORMAT`` read their reset
       values, a ``GATE_LEAD`` write takes effect, ``CTRL.enable`` raises
       the gate in clock 5, and ``TB_LO`` reads 0 in clock 0 and 8n in clock
       n.
   * - counters
     - A parity error, two missing wedges at MISS_LIMIT 2 (one lost) and a
       zone change. The counters and ``EVENTS`` read as counted, W1C clears
       only the bits written, a counter clear in the clock of its increment
       reads 0 and a W1C in the clock of its event leaves the bit set.
   * - apb_errors
     - Reads and writes of undefined and misaligned addresses give
       ``pslverr`` and change nothing (a misaligned ``CTRL`` write raises no
       gate). Writes of ``ID`` and ``STATUS`` give no error.
   * - registers
     - Reset values, field masks of all RW registers, byte strobes, ``CTRL``
       acting on the full write, and ``TB_LO`` at four random clocks.
   * - meetings
     - Requests placed against the clock s of the first ``evt_sam_found`` in
       SEARCH, found by a reference run whose samples later runs repeat
       after a reset. A zone change in clock s meets a TRACK wedge, which
       finishes with ``srv_zone_change`` before SEARCH rises. A
       ``CTRL.search`` write in clock s − 1 drops the SAM without
       ``evt_sam_found``. A timeout placed in clock s gives no timeout event
       and the wedge is found. A timeout and a zone change in one clock give
       both events and one restart.
   * - random_mix
     - 30 wedges at a random offset within ±1,000 ppm and 20 to 30 dB, with
       SAM errors, missing SAMs, flipped parity, wrong wedge numbers and
       erased bursts at random. Between and inside the wedges come
       ``GATE_LEAD`` and ``SAM_TOL`` writes, ``CTRL.search`` writes, zone
       changes with and without a retune to 10 samples per cell, result and
       counter reads and W1C writes. The twin decides every outcome. Found
       wedges with good parity carry what was written, and every result has
       its gate fall.
   * - sv1
     - Design review SV1. 32 wedges at ±1,000 ppm by seed, one SAM in ten
       with 6 bit errors, MISS_LIMIT 3, a wedge-number wrap, and a
       ``CTRL.search`` restart between wedges 19 and 20. Exactly three
       misses and no lost event, the coasted wedges' bursts equal the
       twin's and hold 85% of the found wedges' sum, and no wedge-number or
       parity flag anywhere, checked on the wedge after each coast and on
       the two after the reacquisition.
   * - sv2
     - Design review SV2. A zone change in SEARCH 300 clocks after the
       enable retunes to 10 samples per cell, and the next wedge is found
       with the new entry (``srv_zone`` 3). With ``QUAL_THR`` 0xFFFF and
       ``SEARCH_LIMIT`` 16, timeouts come every 1,024 clocks after the rise
       and a wedge passes unfound. A threshold written in mid-SEARCH is
       taken at the next timeout's rise, and the wedge placed after it is
       found.
   * - sv3
     - Design review SV3. ``GATE_LEAD`` written one, two and three clocks
       before a rise and at a random point between wedges, each applied from
       the rise that takes it (only a write three or more clocks before the
       rise is taken). ``ZONE_FREQ`` changed to 6
       samples per cell in the clock before the rise of wedge 13 leaves it
       found and misses wedge 14, and the value restored at a random point
       applies to wedge 15. A lead longer than the period allows gives three
       late rises.
   * - sv4
     - Design review SV4. A lost wedge, a zone change after the SAM of wedge
       9 and a ``CTRL.search`` write after the SAM of wedge 13. Each wedge
       finishes with its flag, no fall comes before its own, SEARCH rises
       RESTART_LOW clocks after the fall, and the next wedge is found in
       SEARCH. Both edges of the other wedges follow the TRACK rule.
   * - sv5
     - Design review SV5. ``RESULT0`` and then ``RESULT1`` to ``RESULT8``
       read back to back, started at each offset from −12 to +12 clocks
       around ``srv_valid``, one offset a wedge. Every set equals one result
       of the twin, the new one from offset 0 on and the previous one before.

``scripts/run_test.sh -b servo TEST [SEED]`` runs one test, and
dv/servo_tests.list holds the servo regression, run by ``scripts/run_tests.sh
-b servo``. track_train also runs from a random start state. Each run takes 3
to 8 s in the simulator and about a second in Verilator, whose build takes
four to five minutes. The servo_pes lines can be collected with ``grep "^SERVO
PES"`` from its log.

We know of these limits:

- The anchor of a placed wedge is exact only while the grid estimate lies
  within half a sample of the written grid, which holds at 30 dB.
- Erased bursts read with noise give small nonzero amplitudes, so zero_den
  runs with the noise off.
- Wedges after a late rise are compared with the twin only, because the long
  gate can set a grid on the data before their preamble.

Servo cover points
~~~~~~~~~~~~~~~~~~

The servo cover points are cover properties in tcr_servo_cover_chk, which is
bound to tcr_servo_top in the servo bench. ``make coverage`` counts them over
dv/servo_tests.list and fails on a missed point. Points on modes, requests,
bit decisions and the SAM take the sequencer's and the bits unit's signals
through the bind statement.

A request counts in the mode and gate state of its own clock. Requests that
meet a clear of ``CTRL.enable`` are left out, because the clear wins. The bit
errors of a SAM are counted in the checker from its own copy of the decided
bits, against the SAM_PATTERN of the wedge.

Some mode changes have no point with the gate low. A SAM, a lost miss and a
SEARCH timeout all come while the gate is high, so SEARCH to TRACK, TRACK to
SEARCH by lost and the timeout restart are covered with the gate high only.
The enable bit is already 0 in IDLE, so the IDLE point is a ``CTRL`` write of
0 there.

c_two_strobes cannot be hit. Window ends lie 2 cells apart, and F is clamped
to at most one cell per 4 samples, so two window ends are at least 8 samples
apart and never fall in one clock. The point stays in the checker to show
this. It is listed with its reason in dv/coverage_exclusions.txt, the report
shows it as listed, and a hit would fail the target. The bits unit's second
decision slot is exercised by the servo_path_fast unit testbench at 3 samples
per cell instead.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Point
     - Condition
     - Hit by
   * - c_mode_idle, c_mode_search, c_mode_track
     - The mode is IDLE after being active, SEARCH, or TRACK
     - enable_clear, enable_search, registers (IDLE), every wedge test
   * - c_search_to_track
     - The mode goes from SEARCH to TRACK (a SAM, gate high)
     - every wedge test
   * - c_track_lost
     - ``evt_lost``, so SEARCH follows the fall (gate high)
     - lost_reacquire, low_rate, late_coast, counters, sv4
   * - c_track_zone_gate_high, c_track_zone_gate_low
     - A ``zone_sel`` change in TRACK with the gate high (the wedge
       finishes) or low (restart at once)
     - zone_track, sv4, meetings, counters, random_mix
   * - c_track_search_gate_high, c_track_search_gate_low
     - A ``CTRL.search`` write in TRACK with the gate high or low
     - ctrl_search, sv1, sv2, sv4, random_mix
   * - c_search_zone_gate_high, c_search_zone_gate_low
     - A ``zone_sel`` change in SEARCH with the gate high or low
     - zone_search, sv2, meetings, random_mix
   * - c_search_search_gate_high, c_search_search_gate_low
     - A ``CTRL.search`` write in SEARCH with the gate high or low
     - ctrl_search, meetings, enable_search
   * - c_search_timeout
     - A SEARCH timeout request (gate high)
     - sv2, meetings
   * - c_clear_idle
     - A ``CTRL`` write of enable 0 in IDLE
     - enable_clear
   * - c_clear_search_gate_high, c_clear_search_gate_low
     - ``CTRL.enable`` cleared in SEARCH with the gate high or low
     - enable_search, registers
   * - c_clear_track_gate_high, c_clear_track_gate_low
     - ``CTRL.enable`` cleared in TRACK with the gate high or low
     - enable_clear
   * - c_restart_enable, c_restart_zone, c_restart_search, c_restart_timeout
     - A SEARCH restart by ``CTRL.enable`` set, a zone change,
       ``CTRL.search`` or a timeout
     - every test that enables, zone_search, zone_track, ctrl_search, sv2,
       meetings
   * - c_coast, c_lost
     - A result with ``srv_coasted`` and not ``srv_lost``, a result with
       ``srv_lost``
     - coast_ppm, sam_window, sam_errors, sv1 (coast), lost_reacquire,
       low_rate, late_coast, sv4 (lost)
   * - c_late_gate
     - ``evt_late_gate``
     - late_gate, sv3, late_coast
   * - c_sam_errors_0, c_sam_errors_1, c_sam_errors_2
     - A SAM taken whose 16 bits differ from SAM_PATTERN in 0, 1 or 2 places
     - every wedge test (0), sam_errors (1 and 2)
   * - c_two_strobes
     - Two bit-window ends in one clock while the gate is high
     - not reachable, listed
   * - c_zero_den
     - A result with ``srv_zero_den``
     - zero_den
   * - c_result0_read_at_valid
     - A ``RESULT0`` read in the ``srv_valid`` clock
     - sv5
