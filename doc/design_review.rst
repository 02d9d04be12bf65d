Design review findings
======================

The plan was reviewed before any RTL by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan and the requirements
added the S cases, the review of the sync mark change the SY cases, and the
review of the timing loop hold the TL cases, and the review of the
back-to-back qualification change the BQ cases. Each
fix below is part of the architecture and of doc/interface.rst. The last
column names the top-level test (``+TEST=`` name in dv/tests.list) or run that
covers the case, or says plainly that nothing covers it yet.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - 40 erasures and one error outside them pass every RS check, so a wrong
       sector goes out unflagged
     - high
     - CRC-32 of the user data in the pad field, checked on the corrected slot
       before the first beat
     - ``fail_miscorrection``, ``fail_erasures_41`` and ``fail_noise_burst``
       (every RS check passes and the CRC flags the sector at L),
       ``fail_errors_21``, ``fail_all_interleaves`` and ``fail_b2b_full_rate``
       (failed interleaves), and the decoder's unit testbench
   * - R2
     - Gate falling just after the last bit aborts a whole sector, or leaves
       look-ahead words undrained so the sector never completes
     - high
     - Gate sampled once and carried per bit, fixed flush, abort only if the
       gate fell in or before the last bit's last-tap cycle, lists and
       syndromes cleared on abort
     - ``gate_fall_sweep``
   * - R3
     - Overrun-before flag lands on a sector that precedes the loss
     - medium
     - Flag on the next sector accepted into a slot, sequence number counts
       every mark found
     - ``overrun``
   * - R4
     - A zone rewrite or a unit's load between APB writes runs a sector with
       mixed coefficient versions
     - medium
     - Shadow and active banks, commit, one snapshot per sector, validity
       checked at every sector start, table cleared after reset
     - ``apb_commit_b2b``, ``invalid_zone``
   * - R5
     - Output latency takes two values because the gearbox holds some bits a
       clock
     - medium
     - L counted from the ADC cycle of the last bit's last tap
     - ``latency`` (many phases and start cycles)
   * - R6
     - Timing acquisition from a random phase needs 105 to 150 clocks, the
       preamble lasts 32
     - high
     - Zero-phase start, short acquisition loop, nominal preamble 512 bits
     - ``make sync-target`` (99.85% with the mark of SY1), ``rate_offset``,
       ``half_bit_phase``
   * - R7
     - EDC-dependent candidates arrive 16 at once and after the lists were to
       be handed off
     - medium
     - Hold each block's symbols until its parity word is checked, release one
       per cycle, hand off after the last block
     - ``erase_edc_blocks`` (EDC failures in the last block, in consecutive
       blocks and in the pad block), ``erase_cap_ties``,
       ``erase_invalid_words``, the lists compared entry by entry with the
       twin at every handoff in every test, and the twin self-test's cap and
       tie cases
   * - R8
     - A back-to-back zone switch to another bit rate cannot be followed in the
       gap
     - medium
     - A back-to-back switch keeps the rate, a rate change needs the gate low
     - ``zone_switch_b2b`` (one rate), ``zone_rate_change`` (a read at a 6%
       lower rate after the gate went low, with a back-to-back switch that
       keeps that rate)
   * - R9
     - After a missed mark the search re-arms over data and falsely qualifies
     - medium
     - Timeout waits for the read to end, with exactly one event
     - ``timeout_gate_held``
   * - R10
     - Reset in mid-packet leaves the AXI4-Stream packet open at a receiver
       that was not reset
     - medium
     - ``m_axis_tvalid`` low in every reset cycle, receiver shares the reset
     - ``reset_mid_output``
   * - R11
     - 384 MHz constraint is 13 ps longer than the outermost zone's ADC clock
       divided by eight
     - low
     - Clock constrained at 2,590 ps
     - ``make synth`` at 2,590 ps (results in the README)
   * - S1
     - A back-to-back sector gets no zero-phase start, and the loop runs on the
       gap at acquisition gain, so a sector written at another phase can miss
       sync
     - high
     - Loops hold after every sector start until the preamble is detected,
       then a zero-phase start that keeps the frequency
     - ``b2b_phase_step`` (second sector written half a bit off)
   * - S2
     - The ternary slicer ignores the response tail, so LMS and the tracking
       detector see errors on a clean signal and drift
     - medium
     - Full response g0 to g4 in the zone, errors formed from detector
       decisions through it
     - ``eq_misset``, ``front_end``
   * - S3
     - A shadow write after a pending commit is copied with the older words,
       so a sector runs a half-applied update
     - medium
     - Shadow writes to a pending zone get ``pslverr``, pending bits readable
     - ``registers``, ``apb_commit_b2b``
   * - S4
     - One waited flag per word cannot tell which clock interpolated the last
       bit, so L varies with the lane of the last bit
     - medium
     - L defined per bit from its own last-tap cycle, the timing unit tracks it
       per lane
     - ``latency``
   * - S5
     - Clamping only the loop integrator lets a proportional correction put a
       ninth bit into one clock
     - medium
     - Total step clamped to [1, 8/7), zero-phase start moves only forward
     - Clamp and seven-or-eight assertions in the timing checker, run in every
       test; ``rate_offset`` at both offset extremes
   * - S6
     - A detector error event of two isolated decision errors inside the sync
       mark is four NRZI differences, so the NRZI correlator misses the mark
       (seen in ``apb_commit_b2b`` seed 1 at 26 dB)
     - medium
     - Distance is the smallest of the NRZI and the NRZ counts of either
       polarity. The NRZ-only form was reviewed first and rejected, because a
       run of three errors is three NRZ differences but two NRZI ones
     - ``apb_commit_b2b`` seed 1, the sync target
   * - S7
     - The even and odd parities of an EDC block miss the detector's frequent
       events (errors at k and k+2, four errors spaced 3 apart), so 14% of
       error events at BER 1e-3 pass the EDC unflagged
     - medium
     - Degree-3 syndrome by powers of x modulo x^3 + x + 1 over bits 0 to
       199 and fixed columns for the parity word, detecting 96% of events.
       The first proposal, divisibility by x^3 + x^2 + x + 1, was reviewed and
       dropped for the stronger check
     - ``make ber`` (detection share), ``make model-test``
   * - S8
     - A decision error on the last bit of a block fails that block, whose
       codewords are all correct, while the next block passes with a wrong
       first nibble (the NRZI of its first bit is wrong)
     - low
     - An NRZI bit takes the lower reliability of its two decisions, the
       mark's last one for the field's first bit, so the next block's first
       symbol scores the wrong decision. That symbol is a candidate at
       ``thr_edc`` when the block before it failed. The flag of the previous
       block is kept at each load of the hold buffer, so release order, list
       insertion rate, handoff and L are unchanged. Checking the boundary bit
       in the EDC instead was rejected, because it changes the parity words
       and the S7 detection figures
     - ``s8_block_boundary``, the twin self-test's block-boundary read, and
       the moddec checker's boundary candidate assertion
   * - S8-a
     - The directed test's flip of bit 204 writes three transitions in a row
       for 99 of the 256 pairs of parity word and next codeword (parity
       word 00010 then 00001 gives 00011 10001). The detector cannot return
       that sequence, the error may move into block j + 1, which then fails
       on its own, and the test passes without the boundary case while the
       twin still agrees
     - low
     - The writer flips only a block whose flipped track keeps the MTR rule
       and whose next codeword stays valid. The test checks in the twin that
       block j failed, block j + 1 passed and only nibble 40(j + 1) was
       decoded wrong
     - ``s8_block_boundary``, the writer self-test's block-end flip
   * - SY1
     - The sync mark change first raised the tolerance to three errors, which
       the requirements do not give and target 1 does not need (the new mark
       at two errors found 1,998 of 2,000), while it multiplied false matches
       in coded data by about 5 (2.3e-3 against 4.3e-4 per end bit)
     - medium
     - Tolerance kept at two errors with the new mark 0x94882A
     - ``make sync-target`` at both SNRs; ``mark_errors``
   * - SY2
     - A missed mark followed by a matching window in the data field frames
       the sector up to about 228 bits late. On the last sector of a read the
       gate then falls inside the late field, so the sector is aborted with
       ``evt_abort`` instead of a timeout. Held for a back-to-back sector, the
       late start cuts into the next preamble. The proposal also put the rate
       at a third of missed marks from 180 end bits, where 228 are searched
     - medium
     - Both outcomes stated in the specification's error table. With two
       errors about 9% of missed marks frame late (4.0e-4 per end bit after
       the mark). The search window's default is unchanged
     - ``make sync-target`` (false matches after the mark). No test misses a
       mark and frames in the data yet
   * - SY3
     - Tests that force a timeout with one error beyond the tolerance can
       frame falsely in the data after the mark, and the twin agrees, so the
       test no longer checks a timeout
     - medium
     - Each forced-timeout test asserts exactly one ``evt_sync_timeout``
     - ``timeout_gate_held``, ``registers``, ``loop_after_timeout``
   * - SY4
     - The proposal said a window over the preamble needs five decision
       errors to match. One level error flips two adjacent NRZI bits, so four
       errors are enough (errors at levels 4, 6, 15 and 16 of a window ending
       142 bits before the mark leave NRZI distance 2)
     - low
     - The specification gives four (six in the NRZ forms), checked by an
       exhaustive search over error patterns
     - The twin's self-test (``make test``) searches every window ending
       before the mark's last bit at the four preamble phases, with up to six
       level errors, and requires the minimum to be exactly four (six in the
       NRZ forms)
   * - TL1
     - The first hold plan zeroed only ΔI on held words. A burst's biased
       tracking errors then still reach the phase through P (about 7e-4 bit
       per word), so a burst of 10 LSB longer than about 20 blocks slips the
       rest of the field by whole bits, and in about one slip in eight the
       failure is flagged a clock away from L. The plan's own checks allowed
       a clock either way and could not see it
     - medium
     - A held word applies P at a quarter (shift kp_trk + 2) and no ΔI, so
       the phase is still corrected when a large phase error itself holds
       every word, and no bound on the coast is needed. The proposed P = 0
       would coast without correction. No slip in the twin for bursts of up
       to 30 blocks, and bursts of 60 and 100 blocks can still slip (README
       known issues)
     - ``fail_noise_burst`` seeds 1 to 8 and the twin's burst read in
       ``make model-test``, both with the received symbols after the burst
       compared with the written ones at zero shift
   * - TL2
     - The plan required the BER and sync figures to stay or improve with no
       tolerance, while its own middle-of-field rate rose by 1% within the
       noise, and it compared 1,000 preambles, whose 998 hits cannot show the
       99.5% target
     - low
     - The comparison runs on the full 2,000 preambles with the same seeds,
       and the design's BER is judged against target 3 and the spread of its
       error count
     - ``make sync-target``, ``make ber-rtl``
   * - BQ1
     - With ``SYNC_QUAL.len`` of 6 or less a back-to-back sector qualified in
       the word that holds k_last and matched a mark made of the field's last
       bits and the gap's first bits there. The new field started in the word
       that ends the old one, whose last lanes were lost, so a sector within
       2e + s ≤ 40 failed with 16 erasures
     - high
     - The bits after k_last in its word count as not ready, so q lies in a
       ready word after w_s and no word frames two fields. The first draft
       refused only the mark there and claimed the earliest match in the first
       ready word after w_s, which is false because not-ready bits decide 0
     - ``mark_at_field_end`` (marks ending on lanes 5, 6 and 7 after k_last),
       ``a_nothing_at_field_end`` and ``a_one_field_per_word`` in every test
   * - BQ2
     - Refusing only the mark left q in the word that holds k_last. With
       length 0 and a window of 400 bits, a sector whose k_last lies on lane 3
       timed out at k_last + 401, while on lane 7 q fell after w_s and the
       mark at k_last + 600 was found, so the outcome hung on the lane
     - medium
     - Fixed by the BQ1 rule, which places q after w_s on every lane
     - ``mark_at_field_end``
   * - BQ3
     - With the gate falling in c(k_last) + 2, a back-to-back acquisition
       limit of a few bits runs out at an emitted bit. Timeout then predicts
       ``evt_sync_timeout``, while Sector start and zone snapshot and Sector
       end and abort predict no event
     - medium
     - None in this version, listed in the README
     - Not covered
   * - BQ4
     - A zone error at a back-to-back start and a timeout of the same sector
       (window 1, or a window running out in the not-ready words after the
       error) have no stated outcome, order or count
     - medium
     - None in this version, listed in the README
     - Not covered
   * - BQ5
     - Events caused by bits of one word (a sector end and a timeout, a mark
       and an abort) had no stated same-cycle order
     - low
     - Events whose bits lie in one word come in the same cycle
     - ``mark_in_last_word`` (mark and abort). A sector end with a timeout in
       one word is not tested
   * - BQ6
     - No shortest preamble is given for back-to-back sectors. With a 64-bit
       gap and the default length of 48, a preamble under about 375 bits
       cannot qualify in ready words and always times out
     - low
     - None in this version, listed in the README
     - Not covered

Retry decoder
-------------

The retry decoder's plan was reviewed once before its RTL by a reviewer who
had the requirements, the plan and the read channel's released
specification. The RT rows below are part of doc/retry.rst. The tests named
are lines of dv/retry_tests.list (``-b retry``) and dv/sys_tests.list
(``-b sys``), and the retry model's self-test runs in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RT1
     - 45 candidates in an interleave and one error outside the 40 erased.
       Trial 0 repeats the channel's miscorrection, the CRC fails and the
       decode ends, although a trial with fewer erasures would correct it
     - high
     - Trial 0 acceptance below the margin is provisional. On a CRC mismatch
       provisional interleaves are reopened, their corrections removed, and
       their table trials run under the margin, with a second CRC check
     - ``rt1`` (recovered after the reopen, and a variant where the reopen
       fails and the sector is flagged), the model self-test
   * - RT2
     - Suspects in the first trial push a real error out of the erasure set
       of an interleave that the channel corrects, so the retry decoder fails
       a sector the channel delivers
     - high
     - Trial 0 is a plain trial fixed in hardware and runs only in the first
       iteration
     - ``rt2``, ``sys_corrected_b2b`` (every sector the channel corrects
       leaves the retry decoder equal), the model self-test against the
       channel decode on read sectors
   * - RT3
     - Twenty clean suspects placed first crowd out the rank entries that
       hold an interleave's errors, so every suspect trial fails
     - medium
     - A bit per table entry selects a suspect trial, other entries use the
       rank list alone
     - ``rt3`` (recovered by the plain entry of a mixed table)
   * - RT4
     - The channel erased only 20 of 40 candidates (cap 20), trial 0 erases
       all 40 and miscorrects
     - medium
     - The tap carries the cap taken at the mark, trial 0 uses
       k = min(candidates, cap)
     - ``rt4``, ``sys_cap_below_40``
   * - RT5
     - A channel reset or a tap disable in mid-sector makes capture count the
       next sector from the fragment's count, so it is lost too
     - medium
     - First flag on symbol 0, capture waits for it after reset and after
       every sector end or drop, and a first flag in mid-sector drops the
       fragment and starts the new sector
     - ``rt5``, ``protocol``, ``sys_channel_reset``, ``sys_tap_toggle``
   * - RT6
     - A writable first table entry other than CAND breaks the reproduction
       of the channel's decode
     - low
     - Trial 0 is fixed in hardware, the table holds only the further trials
     - ``rt2`` with a table that starts with a plain k = 0 entry

Servo demodulator
-----------------

The servo demodulator's plan was reviewed once before its RTL by a reviewer
who had only the requirements and the plan. The five findings below are fixed
in the servo specification (doc/servo.rst). The last column names the test of
the servo bench (``+TEST=`` name in dv/servo_tests.list) that covers each.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SV1
     - TRACK at +1,000 ppm with the table uncorrected: one destroyed SAM
       coasts on the programmed period, the next wedges are predicted further
       off each time and the block goes lost after MISS_LIMIT wedges; the
       wedge after a miss and the first after SEARCH flag a false wedge-number
       mismatch
     - high
     - A period estimate loaded from the zone entry on entry to TRACK and
       replaced by the measured interval after two found wedges places every
       prediction and coast. An expected wedge number advances on every wedge
       and loads unchecked from the first wedge with good parity after SEARCH
     - ``sv1`` (±1,000 ppm, one SAM destroyed in ten, MISS_LIMIT 3: no lost
       event, coasted bursts equal to the twin's, no wedge-number flag)
   * - SV2
     - Lost during a seek, SEARCH takes zone 3 at its only rise and the head
       moves to zone 9: no block qualifies again, SEARCH_LIMIT only raises
       events, and register writes made in SEARCH are never applied
     - high
     - SEARCH restarts and retakes the zone entry and registers on a
       ``zone_sel`` change, on each SEARCH_LIMIT timeout and on a
       ``CTRL.search`` write, with the gate low for RESTART_LOW clocks
     - ``sv2`` (zone changed in SEARCH, the wedge found with the new zone's
       entry, a threshold written in SEARCH applied at the next timeout)
   * - SV3
     - A GATE_LEAD write just before the rise with an equality compare against
       the live value never raises the gate, so TRACK hangs until the
       timebase wraps
     - medium
     - The next rise is computed at the anchor or the miss from the values
       taken at this wedge's rise, compared at or after, and a rise whose
       time has passed rises at the earliest allowed clock with a late-gate
       event
     - ``sv3`` (GATE_LEAD and zone entry writes one clock before a rise and
       between wedges, a lead longer than the period)
   * - SV4
     - The MISS_LIMIT-th miss is known 200 cells before burst D; entering
       SEARCH then holds the gate high, drops the owed result and re-sets the
       grid on the bursts
     - medium
     - A TRACK wedge is never cut short. Lost, a zone change and
       ``CTRL.search`` with the gate high let the wedge finish with its
       result flagged, and SEARCH starts from the fall
     - ``sv4`` (each of the three with the gate high, result and both gate
       edges checked to the clock)
   * - SV5
     - Firmware reads the last result across an update and takes track and
       wedge from one wedge and the PES from the next
     - medium
     - A read of RESULT0 copies the whole set into a holding set, from which
       the other words are read, and its order against an update in the same
       clock is specified
     - ``sv5`` (RESULT0 to RESULT8 read at every clock offset around an
       update, each set equal to one wedge's result)

The servo specification (doc/servo.rst) was reviewed in the same way before
its RTL was integrated, by a reviewer who had only the requirements, the plan
and the specification. The SS rows below are its findings. Each fix is part
of the specification, and the twin and the RTL follow it.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SS1
     - In TRACK a block ending while the grid is pending sets it again, so
       at fewer than 12 samples per cell the grid is active only after the
       SAM has started and every wedge is missed
     - high
     - The grid is pending from the qualifying block's end clock in every
       mode, and blocks ending while it is pending or active are not counted
     - ``track_train`` (every TRACK wedge's preamble holds more qualified
       blocks than QUAL_COUNT)
   * - SS2
     - Whether the SEARCH wedge belongs to the TRACK run decides the first
       measured interval, so two implementations differ in every acquisition
     - high
     - The SEARCH wedge whose SAM is found is the first wedge of the TRACK
       run
     - ``track_train``, ``lost_reacquire`` (``srv_interval`` of the first
       TRACK wedge)
   * - SS3
     - At +1,000 ppm with SAM_TOL 64 a SAM destroyed right after SEARCH
       coasts on the programmed period, the next wedges drift out of the
       window and the block goes lost
     - high
     - Field limit SAM_TOL ≥ MISS_LIMIT × ceil(10^−3 × period) + 2, default
       SAM_TOL 128, and the coasting before a measured period stated
     - ``sv1``, ``coast_ppm`` at ±1,000 ppm with SAM_TOL inside the limit;
       no test destroys the first TRACK wedge's SAM
   * - SS4
     - At 4 samples per cell F >> 6 is 65,536, which a 16-bit f16 reads as 0,
       so no block qualifies
     - high
     - f16 = min(F >> 6, 65535)
     - Twin self-test at 4 samples per cell (built by hand, not in
       ``make test``); no top-level test runs at 4 samples per cell
   * - SS5
     - MISS_LIMIT lowered below the current miss count never reaches
       equality, so TRACK coasts for ever
     - high
     - Lost when a miss leaves the count at or above MISS_LIMIT
     - Twin self-test (MISS_LIMIT lowered between misses); no top-level test
   * - SS6
     - ZONE_FREQ 0 stops the phase, so burst D never ends and the gate never
       falls
     - medium
     - F is clamped to 2^20 to 2^22 where it is taken
     - Twin self-test (F 0 and 0xFFFFFF), the registers' unit bench (clamped
       entry)
   * - SS7
     - A restart between a SEARCH SAM's window end and its
       ``evt_sam_found`` can drop the wedge or let it finish
     - medium
     - A request before D + SAM_LATENCY drops the SAM, a request in that
       clock or later meets a TRACK wedge
     - ``meetings``
   * - SS8
     - Counters, sticky bits and STATUS read in the clock of an event can
       return either value
     - medium
     - Counters and sticky bits take an event at the end of its clock, and
       STATUS and PERIOD_EST update clocks are stated as open
     - ``counters``, ``sv5``
   * - SS9
     - A SEARCH timeout can fire during the low clocks of a restart
     - medium
     - Every restart request clears the timer, which counts from the next
       SEARCH rise
     - ``zone_search``, ``sv2``
   * - SS10
     - A bit window that starts before the grid becomes active can be read
       as a short window or skipped, so the bit count and the SAM differ
     - medium
     - r(t) from the new grid offset for every sample, a window's first
       sample defined from r alone
     - Every test with a SEARCH (``search_data``, ``track_train``)
   * - SS11
     - A decoded wedge number at or above WEDGE_COUNT makes the expected
       number modulo or wrap differ
     - medium
     - E wraps to 0 when E + 1 ≥ WEDGE_COUNT, decoded numbers are loaded
       and compared as they are
     - Twin self-test (WEDGE_COUNT 50), ``parity_wedge``
   * - SS12
     - BURST with its low bits set leaves open whether S_i uses the written
       or the effective value, which moves the result clock
     - medium
     - The effective BURST is used everywhere
     - Twin self-test; no top-level test writes such a BURST
   * - SS13
     - Two requests while the gate is high in TRACK, and a request in the
       enable clock, have no stated outcome
     - medium
     - Every flag that applies is set, later requests add only their flag
       and event, and the enable clock is IDLE
     - ``meetings``, ``sv4``
   * - SS14
     - A long preamble meets every stated limit, and yet the SAM lies
       beyond the first SAM search and is missed in every wedge
     - medium
     - Field limit SAM_SEARCH ≥ PRE / 2 + 16
     - ``search_data`` (PRE 116, SAM_SEARCH 80)
   * - SS15
     - A coasted wedge after a late rise, or with the SAM decision after
       burst A, has windows in the past
     - low
     - Burst windows take samples from the decision clock X, and W is X if
       burst D's window ended before it
     - Twin self-test (SAM_TOL 4095). The RTL does not give W = X in that
       case (listed in the README)
