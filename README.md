# Tucuman-RDC

Tucuman-RDC is the read data path of one disk channel in synthesizable
SystemVerilog. It takes eight 6-bit ADC samples per clock and delivers
corrected 4,096-byte sectors on a 64-bit AXI4-Stream, with a status sideband,
event pulses and an APB4 register port. The target is ASAP7 at 384 MHz,
constrained at 2,590 ps (the outermost zone's ADC clock divided by eight).
Beside the read channel (`tcr_top`) the repository holds the retry decoder
(`tcr_retry_top`), the iterative soft decoder of the retry path, a block of
its own that listens to the channel's soft symbol tap, and the servo
demodulator (`tcr_servo_top`), which reads the servo wedges from the same
ADC samples and drives the servo gate. Each block has its own top, file list
and register port.

The last release is 1.2, and the read channel's RTL has changed since. The
read channel implements version 1.3 of the interface specification, the
retry decoder version 1.0 of its own specification and the servo demodulator
version 1.1 of its own.

```
 adc_data ─► tcr_itr ─► tcr_eq ─► tcr_det ─► tcr_sync ─► tcr_moddec ─► tcr_rsdec ─► m_axis_*
 read_gate   interp.    FIR,      WSSD,      preamble,   4b/5b, EDC,   syndromes,    sts_*
             NCO, loop  gain/DC,  16-hyp.    sync mark,  erasure       BM, Chien,    evt_*
             gearbox    LMS       mux chain  framing     lists         Forney, CRC
                ▲  ▲               │            │ sync position
                │  └── tracking ───┘            │
                └───────────────────────────────┘
             tcr_regs: APB4, zone table (shadow/active SRAMs), snapshot, counters
```

```
 s_sym_* ─► tcr_retry_capture ─► slot RAMs (2) ──────────────────► tcr_retry_out ─► m_axis_*, sts_*
 (tap)      protocol, slots,     syndromes, pad per slot            corrections (RMW),
            fill, syndromes ─►   tcr_retry_rank ─► tcr_retry_sched  CRC pass, beats
                                 40 per interleave  trials, passes, suspects,
                                                    KES, Chien, Forney (from tcr_rsdec)
            tcr_retry_regs: APB4, trial table, margin, window, counters, events
```

```
 adc_data ─► tcr_servo_phase ─► tcr_servo_corr ─► tcr_servo_cordic ─► tcr_servo_pes ─► srv_*
 zone_sel    timebase, cell     I/Q per lane,      magnitude, phase   bursts, N, Q,
             phase per lane,    block and burst    (one iteration     restoring
             windows            sums, level        a stage)           dividers
                 │     ▲
                 ▼     │ grid, windows
             tcr_servo_bits ─► tcr_servo_seq ─► servo_gate, evt_*
             decisions, SAM,    modes, gate, prediction,
             Gray field         result timing
             tcr_servo_regs: APB4, zone table, format, windows, last result, counters
```

## Features

- 64-phase, 8-tap polyphase interpolator on eight lanes, NCO and gearbox from
  seven or eight bits per clock to full words. Second-order timing loop with a
  zero-phase start on the 2T preamble, Mueller-Muller acquisition and tracking,
  and clamps that keep every clock at seven or eight bits. Tracking words
  whose decisions do not fit their samples leave the integrator alone, so a
  noise burst or defect in one sector does not cost the next.
- 10-tap, eight-lane equalizer to the 110 target with gain, DC and sign-sign
  LMS loops, each with a freeze bit, and a ternary slicer.
- Whitening signal space detector (3D-110 target, three boundary filters, five
  boundaries, two constellation cases), eight decisions per clock through a
  16-hypothesis mux chain, with a 4-bit Max-Log reliability per bit.
- 2T preamble qualification and a 24-bit sync mark without adjacent
  transitions, found at the exact bit with up to two decision errors, search
  window, timeouts, back-to-back sectors and aborts.
- Rate-4/5 modulation decoder with the MTR constraint, a degree-3 EDC check
  per 205-bit block, and reliability-driven erasure lists of up to 40 symbols
  per interleave. The first symbol after a failed block is a candidate too,
  because a wrong last decision of a block turns the next block's first
  codeword.
- Four-way interleaved RS(860, 820) decoder over GF(2^10) correcting every
  pattern with 2e + s ≤ 40 per interleave: syndromes on the fly, erasure
  locator, Berlekamp-Massey, eight-way Chien search and Forney, read-modify-write
  correction, and a CRC-32 check of the corrected sector. Two sector buffers,
  first beat at a fixed L = 1,344 cycles after the last bit's ADC word.
- APB4 registers with a shadowed 16-zone coefficient table, per-sector
  snapshots, counters, sticky events and loop status. The software view is in
  `sw/tcr_regs.h`.

- Soft symbol tap: a registered copy of the symbols, scores and candidate
  flags handed to the RS decoder, with first, last, abort, sequence number and
  erasure cap, held at zero unless `TAP_CTRL.enable` is set.

Retry decoder:

- Input from the tap on flat ports, with protocol checks (first, last, abort)
  that drop a fragment and start the next sector at once, and two slots of
  4,096 bytes with drop and overrun flag when both are busy.
- Per slot and interleave, the 40 least reliable symbols by sorted insertion
  at the input rate, candidates first, so that trial 0 repeats the channel's
  own erasure list.
- Trial 0 fixed in hardware and up to eight table trials, plain or with
  suspect erasures next to the corrections of decoded interleaves, a margin
  on every later acceptance, iterations over the interleaves, and a reopen of
  provisional interleaves after a CRC mismatch.
- The read channel's erasure locator, Berlekamp-Massey, eight-way Chien search
  and Forney units, corrections written in place, CRC-32 pass, 512-beat
  AXI4-Stream with fail, corrected count, total k, iterations, trials,
  sequence number and overrun flag.
- APB4 registers with the trial table, margin, window, counters and sticky
  events (`sw/tcr_retry_regs.h`). The default table was chosen with the
  reference model (`make retry-gain-model`).

Servo demodulator:

- The cell phase of every sample from the zone's cell frequency, 16-cell
  block sums of the 2T fundamental with a zone-independent level, preamble
  qualification and the bit grid from a pipelined vectoring CORDIC.
- Biphase decisions with reliability on the grid, a 16-bit SAM found at the
  exact bit with up to two bit errors, the anchor defined to the sample, and
  the Gray track number, wedge number and parity.
- IDLE, SEARCH and TRACK modes: a period estimate measured from consecutive
  wedges, predicted anchors, a SAM window of ±SAM_TOL samples, coasting of
  missed wedges from the prediction, MISS_LIMIT and lost, SEARCH restarts by
  zone change, timeout or `CTRL.search` with the gate low for four clocks,
  and no TRACK wedge cut short.
- The servo gate exact to the clock: the rise computed at the anchor,
  compared at or after, with a late-gate event, and the fall in the clock
  after burst D's window. One result per wedge 48 clocks after that window.
- Burst amplitudes A to D, N, Q and both normalized PES values from
  hand-written restoring dividers, with a zero-denominator flag.
- APB4 registers with a 16-zone table, a holding set for a consistent read
  of the last result, counters, sticky events and a timebase pair
  (`sw/tcr_servo_regs.h`).

The interface specification is `doc/interface.rst`, the retry decoder's
specification `doc/retry.rst` and the servo demodulator's `doc/servo.rst`.
The architecture notes are `doc/architecture.rst`, the design review findings
`doc/design_review.rst`, the verification environment `doc/verification.rst`
and the test plan `doc/test_plan.rst`.

## Building and testing

```
make lint elab test mutants coverage formal
```

This is the command that CI runs (`.ci/run`, which also installs the
packages it needs and checks that the machine's tools are present).

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the three tops, each waiver in `rtl/tcr_lint.vlt` with its reason |
| `elab` | Synthesis reads each block whole and refuses latches, combinational loops and undriven or multiply driven nets |
| `test` | C model self-tests (channel, retry decoder, servo channel and servo twin), the galois cross-check, the unit testbenches (`tcr_itr`, its loop filter, `tcr_rsdec`, the retry scheduler, rank lists and capture, the servo sample path at 8 and 3 samples per cell, sequencer, CORDIC and PES, and registers), and every line of `dv/tests.list`, `dv/retry_tests.list`, `dv/sys_tests.list` and `dv/servo_tests.list` in the simulator |
| `mutants` | The rows of `dv/mutants.tsv`, deliberate one-line test bugs, each applied to a copy and run against its test |
| `coverage` | The tests and unit testbenches of the three blocks again in Verilator, with line, branch and cover point figures per block. Exclusions and their reasons are in `dv/coverage_exclusions.txt` |
| `formal` | SymbiYosys proofs of `formal/*.sby` and the equivalence proofs of mutants M18 and M49 |

The retry decoder's testbench runs with `scripts/run_test.sh -b retry TEST
SEED`, and the system bench, which puts the retry decoder on the channel's
tap, with `-b sys`. The servo demodulator's testbench, which compares every
clock with the twin, runs with `-b servo`.

The targets below run outside CI. The tools behind each step are listed in
`tools/README.rst`.

| Target | What it does |
|---|---|
| `make ber` | BER against SNR of the bit-exact detector chain and the floating-point receiver in the C model, with the error-event table |
| `make ber-rtl` | The same measurement on the design, at four SNR points of 10^6 data bits each, with every decision compared with the twin |
| `make sync-target` | 2,000 preambles through the twin at the SNR of BER 1e-3 computed in the same run |
| `make servo-target` | 2,000 servo wedges through the servo twin at the SNR of biphase BER 1e-3 computed in the same run |
| `make servo-pes` | PES against off-track position from the design (`servo_pes`), beside the floating-point model's |
| `make retry-gain-model` | Sector failure rate of the channel and of candidate trial tables in the retry model, 2,000 sectors per SNR point |
| `make retry-gain` | Sector failure rate of the channel and of the retry decoder on the same sectors, and the worst decode, on the design at three SNRs |
| `make synth` | Synthesis of the three blocks at the ASAP7 slow corner, with slack and depth per unit (`make synth-servo` for the servo demodulator alone) |
| `make pnr` | Synthesis and layout of each block whole with the stock OpenROAD flow, from `syn/config.mk` with `syn/tcr_top.sdc`, `syn/retry/config.mk` with `syn/tcr_retry_top.sdc` and `syn/servo/config.mk` with `syn/tcr_servo_top.sdc`, at the slow (WC) and fast (BC) corners. `scripts/pnr_report.py` fails on negative slack, a router DRC violation, an unrouted net or a missing report |
| `make lec` | Equivalence of the routed netlists of the last `make pnr` with the RTL, the SRAM macros compared at their pins |
| `make gate-level` | `single_sector`, the retry decoder's `rt1` and the servo demodulator's `track_train` on the synthesized netlists from X, with every control output required to be known once reset ends |

## Measured results

Read channel:

| Figure | Target | Result | Make target |
|---|---|---|---|
| First beat after the last bit's last-tap ADC cycle | fixed, at most 1,500 | 1,344 in every test | `make test` |
| Sync at the exact bit, 2,000 preambles, random phase, ±2,000 ppm, at the floating-point model's SNR of BER 1e-3 (24.21 dB, measured in the run) | at least 99.5% | 99.85% (1,997) | `make sync-target` |
| The same at the bit-exact chain's SNR of BER 1e-3 (24.11 dB) | none set | 99.80% (1,996) | `make sync-target` |
| False mark matches per window end bit, before the mark and after it | none set | 0 of 534,311 and 4.0e-4 | `make sync-target` |
| Decision errors in the first 256 data bits after the mark and in field bits 20,480 to 24,575 (reads that did not slip), 24.21 dB | none set | 1.63e-3 and 1.02e-3 | `make sync-target` |
| Tracking words whose residual holds the integrator, 24.21 dB | none set | 2.3% | `make sync-target` |
| SNR at BER 1e-3 of the design against the floating-point model, 1,057,800 data bits a point, twin equal in every decision | within 0.2 dB | 24.14 dB against 24.21 dB | `make ber-rtl` |
| SNR at BER 1e-3 of the bit-exact model chain against the floating-point model | within 0.2 dB | 24.11 dB against 24.21 dB | `make ber` |
| Eight back-to-back sectors with 64-bit gaps, errors and erasures | full rate | 8 of 8 delivered, each first beat at L, no overrun | `make test` (`full_rate_b2b`) |
| Setup slack at 2,590 ps, netlist with an ideal clock, before layout repair | at least 0 | -152.1 ps in `u_itr` (loop integrator, 53 levels), missed; every other unit +5.9 ps (`u_rsdec`, the Chien search) or more | `make synth` |
| Setup slack by the synthesis tool's layout estimate | at least 0 | +23 ps | `make synth` |
| Cells, registers and area of the full design, macros as black boxes | none set | 280,392 cells, 37,774 registers, 44,065 µm² | `make synth` |
| Setup slack after routing at 2,590 ps, WC / BC | at least 0 | +292.1 ps / +947.7 ps | `make pnr` |
| Hold slack after routing, WC / BC | at least 0 | +43.2 ps / +20.8 ps | `make pnr` |
| Setup and hold slack of the reset `rst_n` after routing, WC / BC | at least 0 | setup +390.9 / +1,001.0 ps, hold +196.8 / +91.7 ps | `make pnr` |
| Router DRC violations and unrouted nets | 0 | 0 and 0 | `make pnr` |
| Area, core utilization and cells without fill, whole block | none set | 46,494 µm², 53%, 303,308 cells | `make pnr` |
| Layout run time, whole block, 8 threads on a shared machine | none set | 7.2 min of layout steps after synthesis | `make pnr` |
| Routed netlist against the RTL, SRAM macros compared at their pins | equivalent | equivalent (exit 0), 5.3 min | `make lec` |
| `single_sector` on the synthesized netlist, started from X | passes | passes | `make gate-level` |
| Control outputs known once reset ends, netlist started from X | all known | all known | `make gate-level` |

Retry decoder:

| Figure | Target | Result | Make target |
|---|---|---|---|
| Failed sectors of the channel and of the retry decoder on the same 100 sectors read through the channel model, at 23.30, 23.40 and 23.50 dB, default table, design equal to the model in every field | none set | 68 → 10, 37 → 3, 17 → 1 | `make retry-gain` |
| The same in the retry model, 2,000 sectors a point at 23.2 to 23.6 dB (specification, Default table) | none set | 86.8% → 24.4% at 23.2 dB, 5.2% → 0.15% at 23.6 dB | `make retry-gain-model` |
| Worst decode seen, last symbol to first beat, in those runs | within the specification's bound (16 + 42,380 + 1 cycles for the default table) | 8,579 cycles | `make retry-gain` |
| Eight back-to-back sectors at full rate that trial 0 corrects | no overrun | 8 of 8 delivered, no overrun, worst decode 1,299 cycles | `make test` (`full_rate`) |
| Setup slack at 2,590 ps, netlist with an ideal clock, per unit | at least 0 | +206.3 ps (`u_sched`, in the reused Chien unit, 24 levels) or more | `make synth` |
| Setup slack by the synthesis tool's layout estimate | at least 0 | +99 ps | `make synth` |
| Cells, registers and area, macros as black boxes | none set | 136,945 cells, 23,666 registers, 22,032 µm² | `make synth` |
| Setup slack after routing at 2,590 ps, WC / BC | at least 0 | +628.9 ps / +1,080.1 ps | `make pnr` |
| Hold slack after routing, WC / BC | at least 0 | +55.1 ps / +18.5 ps | `make pnr` |
| Setup and hold slack of the reset `rst_n` after routing, WC / BC | at least 0 | setup +628.9 / +1,080.1 ps, hold +108.3 / +63.4 ps | `make pnr` |
| Router DRC violations and unrouted nets | 0 | 0 and 0 | `make pnr` |
| Area, core utilization and cells without fill | none set | 23,050 µm², 52%, 145,849 cells | `make pnr` |
| Layout run time, 8 threads on a shared machine | none set | 15.5 min of layout steps after synthesis | `make pnr` |
| Routed netlist against the RTL, SRAM macros compared at their pins | equivalent | equivalent (exit 0), 1.5 to 3.5 min | `make lec` |
| `rt1` on the synthesized netlist from X, control outputs known once reset ends | passes, all known | passes, all known | `make gate-level` |

Servo demodulator:

| Figure | Target | Result | Make target |
|---|---|---|---|
| SAM at the exact bit, 2,000 wedges in SEARCH, random phase, ±1,000 ppm, random off-track within ±0.5 track, 8 samples per cell, at the SNR of biphase BER 1e-3 computed in the run (17.23 dB) | at least 99.9% | 100.00% (2,000); track, wedge and parity right in 1,920 | `make servo-target` |
| Gate edges, events, result clock and every result field against the twin, every clock | equal | equal in all 49 lines | `make test` |
| Result after burst D's window | fixed | 48 clocks (RESULT_LATENCY) in every test | `make test` |
| Normalized PES of the design against the floating-point model, 21 off-track points from -0.5 to +0.5 track | none set | within 0.011 of the model (largest: PES_N at +0.40 track, 0.8110 against 0.8000) | `make servo-pes` |
| Setup slack at 2,590 ps, netlist with an ideal clock, per unit | at least 0 | +59.2 ps (`u_phase`, the rise lane offsets) or more | `make synth-servo` |
| Setup slack by the synthesis tool's layout estimate | at least 0 | +96 ps | `make synth-servo` |
| Cells, registers and area | none set | 32,265 cells, 7,364 registers, 4,694 µm² | `make synth-servo` |
| Setup slack after routing at 2,590 ps, WC / BC | at least 0 | +422.2 ps / +1,062.8 ps | `make pnr` (`pnr-servo`) |
| Hold slack after routing, WC / BC | at least 0 | +44.9 ps / +19.7 ps | `make pnr` (`pnr-servo`) |
| Setup and hold slack of the reset `rst_n` after routing, WC / BC | at least 0 | setup +599.4 / +1,099.1 ps, hold +91.8 / +46.7 ps | `make pnr` (`pnr-servo`) |
| Router DRC violations and unrouted nets | 0 | 0 and 0 | `make pnr` (`pnr-servo`) |
| Area, core utilization and cells without fill | none set | 4,958 µm², 53%, 34,420 cells | `make pnr` (`pnr-servo`) |
| Layout run time, 8 threads on a shared machine | none set | 1.4 min of layout steps after synthesis | `make pnr` (`pnr-servo`) |
| Routed netlist against the RTL | equivalent | equivalent (exit 0), 31 s | `make lec` (`lec-servo`) |
| `track_train` on the synthesized netlist from X, control outputs known once reset ends | passes, all known | passes, all known | `make gate-level` (`gate-level-servo`) |

All blocks:

| Figure | Target | Result | Make target |
|---|---|---|---|
| One-line RTL mutants, deliberate test bugs | 30 a block, at most two waived in all | channel: 28 killed, M18 proved equivalent, M19 waived; retry decoder: 29 killed, M49 proved equivalent; servo demodulator: 29 killed, M81 waived | `make mutants`, `make formal` |
| Line coverage of the RTL, exclusions applied | at least 90% a block | channel 99.2% (761 of 767), retry decoder 100% (170 of 170), servo demodulator 99.6% (224 of 225) | `make coverage` |
| Branch coverage of the RTL, exclusions applied | at least 90% a block | channel 97.9% (826 of 844), retry decoder 100% (314 of 314), servo demodulator 99.4% (356 of 358) | `make coverage` |
| Cover points of the test plan | every point hit | channel 50 of 50, retry decoder 18 of 18, servo demodulator 31 of 32 and one listed as unreachable (known issues) | `make coverage` |
| Run time of `.ci/run` from a clean clone, 8 cores, three blocks | at most 30 min | 23 min 41 s (coverage 628 s) | `.ci/run` |
| Formal proofs | every proof passes | 16 of 16 and the two mutant equivalences: channel 7 (six unbounded, one bounded at depth 24), retry decoder 5 (four unbounded, the rank lists bounded at depth 10), servo demodulator 4 (all unbounded: gate edges and restart low clocks, one result at RESULT_LATENCY, mode rules and lost, the last result's holding set) | `make formal` |

## Known issues

- Netlist timing before layout misses 2,590 ps in `u_itr` by 152.1 ps, on
  the timing loop's integrator and its clamp, which must update in one clock.
  The routed block meets the clock at both corners, but synthesis builds the integrator's
  36-bit clamp sums as ripple carries and merged the split versions back. The
  same path measured -139.3 ps to -251.4 ps in runs whose only changes lay in
  other units. No synthesis margin is set.
- A noise burst of more than about 30 EDC blocks can still slip the timing
  loop by a bit or two before it ends, because the held words still move the
  phase at a quarter of the gain. In runs of the bit-exact twin outside the
  make targets, bursts of 10 LSB over 60 blocks slipped in 10 of 20 reads
  and over 100 blocks in 16 of 20. The sector fails either way, but a slip
  moves its failure flag by a clock in about one case in eight. The next
  sector is not affected.
- One of the 2,000 sync-target reads at 24.21 dB (seed 101150, +1,708 ppm)
  is framed at the exact bit but decides 18 of its first 256 data bits wrong,
  and `make sync-target` counts such a read as a miss. Its preamble qualifies
  late, so acquisition runs on to the mark, and the last acquisition group
  holds the mark's first bits. Its error moves the phase by about 0.05 bit,
  and the loop coasts to 0.24 bit before tracking's first correction. Later
  in the field the same read's loop slips a bit in some runs, with or
  without the integrator hold, so `make sync-target` gives the
  middle-of-field rate without such reads as well.
- After a missed mark, about 9% of reads frame the sector late on a match in
  the data field (4.0e-4 per end bit). The last sector of a read is then
  aborted rather than timed out (`false_frame_after_miss`, which passes).
- The first 256 data bits after the mark are decided about 60% worse than
  the middle of the field (1.63e-3 against 1.02e-3 at 24.21 dB, `make
  sync-target`). Acquisition leaves a frequency error of about 120 ppm rms,
  and tracking at its gains needs longer than 256 bits to remove it. Letting
  tracking take over at once within the specified loop delays did not
  lower the rate in trial runs (architecture notes), so it was not built.
- A random gap that breaks the MTR rule right after a field can turn the
  decisions of the field's last bits, which carry block 214's parity word.
  The block then fails its check with its data intact.
- A wrong last decision of the sync mark is marked as an erasure only through
  `thr_low`, because no EDC check covers it. Boundary candidates after a
  failed block always fall in interleave 0.
- The EDC check misses about 4% of the detector's error events at BER 1e-3,
  for example four errors spaced three bits apart.
- Coverage misses the saturation of the equalizer's gain and DC
  accumulators, the saturation of the qualification run length, and branches
  of `tcr_itr_loop` whose statement is a `return`, on which Verilator 5.052
  counts no hit (`doc/verification.rst`).
- Mutant M19 is waived as equivalent (an extra loop iteration that writes past
  an array's end). Yosys equivalence checking left 79 of 3,052 points
  unproven and eqy did not finish in 20 minutes.
- The APB access bound is proved only with snapshot requests at least 128
  cycles apart, while read starts can come 10 cycles apart. The erasure list
  proof is bounded at 24 cycles with lists of up to five entries.
- The slot and decode-schedule proofs connect `tcr_rsdec_ctrl`, `_fill`,
  `_out` and `_crc` in their own harnesses, with the RAMs and the correction
  data path cut, so a change to the wiring inside `tcr_rsdec` is not seen by
  them. The concurrent copies in the bound checker run on the real wiring.
- Erasure lists of sectors dropped by an overrun are not compared with the
  model, and candidate scores are seen only through the lists they produce.
- `sync_replay` and `sync_preambles` read at typed SNRs (24.06 and 24.21 dB),
  because the testbench cannot measure the SNR of BER 1e-3 itself.
  `ber_point` reports missed marks but does not fail on them.
- The interface specification contradicts itself where the gate falls just
  after a back-to-back sector's k_last and an acquisition limit of a few
  bits then runs out at an emitted bit. Timeout gives `evt_sync_timeout`,
  while Sector start and zone snapshot and Sector end and abort give no
  event (design review BQ3, not tested).
- The specification gives no outcome, order or count for a zone error at a
  back-to-back start together with a timeout of the same sector (design
  review BQ4, not tested).
- No shortest preamble is specified for back-to-back sectors. With a 64-bit
  gap and the default `SYNC_QUAL.len` of 48, a preamble under about 375
  bits cannot qualify in ready words and always times out (design review
  BQ6).
- A sector detected only at w_s − 1, because its field's last words are
  2T-like, makes its zero-phase jump after the next sector has started, as
  the interface specification gives. If the next sector is detected within
  about 11 words of w_s, its own jump was measured on bits that the first
  jump moves afterwards, so the phase is corrected twice. In the four reads
  of this kind in the twin's self-test (2T through a 64-bit gap, `make
  model-test`), the second sector was not framed in three and was framed a
  bit off in the fourth. The specification does not say whether a jump
  still to come is dropped at the next sector's detection.
- A zero-phase jump that still kicks when the next sector is detected (a
  jump cut at the step clamp near ω = 8/7, or the timing freeze set over its
  kick) makes the design ignore the new sector's jump, so that sector runs
  neither jump nor acquisition. The specification does not say how two jumps
  combine, and the twin stops with an internal error there. This was found
  by reading the RTL and is not tested.
- When the gate falls about 20 cycles after a back-to-back sector's k_last
  and the next read rises at f + 9 with an invalid zone, the sync unit takes
  that read's zone error as the back-to-back sector's, because it arrives
  within the 32 cycles in which the unit looks for one after a field end.
  The sector then gives no `evt_sync_timeout` where the specification gives
  one, and `STATUS` reads the wait state for about 16 cycles. The twin puts
  the error on the new read. This was found by reading the RTL and is not
  tested.
- `make ber` runs the twin's detector with fixed timing and equalizer taps,
  while `make ber-rtl` runs the design with its loops closed, so the two
  design figures measure different chains.
- With ω just below 8/7 and a read half a bit off the bit centres, the
  zero-phase jump is cut at the upper step clamp and outlasts the preamble,
  so the sector times out. Zones run near ω = 1.005.
- Netlist slack of one unit moves by up to about 250 ps between synthesis
  runs with no change to that unit, so a single run's margin is no
  guarantee. `u_rsdec`, unchanged, gave -12.9 ps in the run before this one
  and +5.9 ps in this one, and earlier runs -43.2 ps and +156.7 ps.
- The gate-level run uses cell models without their timing. The fake SRAM
  macros have one Liberty view, which both corners use, so their arcs at BC
  are no fast-corner figures. Hold at BC has +20.8 ps of margin in the read
  channel, +18.5 ps in the retry decoder and +19.7 ps in the servo
  demodulator.
- The equivalence check pairs registers freely, not one to one, and checks
  the routed netlist of the last `make pnr`.
- The retry decoder does not reuse the slot of a fragment for the first
  symbol that drops it, because a slot freed in a cycle is still busy in it.
  With the other slot busy, the new sector is dropped with an overrun
  (`sys_fragment_slot`).
- The retry decoder's read sectors in the model and in `make retry-gain` come
  from the bit-exact detector chain at fixed timing, so the failure rates
  leave out the timing loop. The system bench reads sectors at 23.3 dB
  through the whole channel (`sys_low_snr`). Its seed 1 is not listed,
  because none of its four failed sectors is recovered (design and model
  agree) and the test requires a recovery.
- At 23.30 dB the retry decoder still fails 10 of 100 sectors that the channel
  fails (`make retry-gain`).
- A retry write job of 160 corrections that all straddle two slot words takes
  643 cycles against the specified 700, the smallest margin of the retry
  decoder's timing bounds. The edges of the decode busy bit in `STATUS` are
  not specified.
- The retry decoder's suspect lists are not proved free of repeats: the
  proof's induction step did not finish within 10 minutes, and a bounded run
  does not reach a finished list, so the property rests on the scheduler
  checker's assertions in every test and the unit testbench's comparison of
  300 random suspect orders with a direct search. The rank list proof is
  bounded at 10 cycles, about 8 symbols a list, so the drop of a full list is
  covered only by the rank unit testbench and the checker. The cycle bounds of
  a trial, a suspect order, a write job, a CRC pass and the whole decode are
  asserted in simulation only. The slot and progress proofs cut the engine,
  the suspect unit, the CRC pass and the data path to free units.
- Not tested in the retry decoder: the system bench on a netlist.
- Within the servo demodulator's clamped cell frequency two bit windows never
  end in one clock, so the cover point of two strobes in one clock is listed
  as unreachable in `make coverage`. The bit unit's second decision slot,
  which the plan asks for, is run only by the sample path's unit bench at 3
  samples per cell (`servo_path_fast`).
- The servo CORDIC does one iteration a stage (17 clocks), not the plan's
  two, because two 22-bit adds in one stage missed 2,590 ps by 120.7 ps in
  `make synth-servo`. The block pair is sent in its `block_done` clock so
  that GRID_LATENCY stays 24.
- When `CTRL.enable` is cleared from the clock of a Gray field's last bit to
  five clocks after it, the servo design drops the wedge's load of the
  expected wedge number and `STATUS` reads 0, while the twin has made the
  load (`STATUS` 0x00090100 in `enable_gray`). The specification does not
  give the clock of that load, and `enable_gray` does not read `STATUS`.
- Servo mutant M81 is waived as equivalent (a reset value that only a signal
  low after every reset reads), not proved, so the project holds two waivers
  (M19 and M81).
- Before the servo period estimate has been measured, a coasted wedge is
  placed from the programmed period, so at ±1,000 ppm its burst windows can
  fall partly into the gaps. No test destroys the first TRACK wedge's SAM.
- Not tested at the servo top level: 4 samples per cell (the level's f16
  saturation), MISS_LIMIT lowered between two misses, and BURST written with
  its low bits set. The twin's self-test covers each, and the design is
  compared with the twin only where a top-level test runs.
- The servo proofs take the predicted anchor from the sequencer's own
  register, so its arithmetic is checked by simulation only, and they assume
  burst D's end at least five clocks after the wedge reference and one
  result in flight, which the field limits give.
- Three servo coverage points are unreachable with legal inputs and are kept
  as missed: the burst and block vector saturation in `tcr_servo_corr`, the
  bit reliability cap of 255, and the miss count holding at 15.
- `make servo-target` reads each wedge in SEARCH at 8 samples per cell, so
  the target is not measured in TRACK or at other cell rates.
- The servo demodulator's netlist margins are small (+59.2 ps in `u_phase`)
  against the run-to-run movement of up to about 250 ps seen in the read
  channel's units.
- `.ci/run` has about 2.5 minutes of margin on its 30-minute aim. A run that
  shared the machine with an equivalence check for its first minutes took
  30 min 39 s.
- Not built: the two-reader combiner, the last companion block the
  requirements name.
