# Tucuman-RDC

Tucuman-RDC is the read data path of one disk channel in synthesizable
SystemVerilog. It takes eight 6-bit ADC samples per clock and delivers
corrected 4,096-byte sectors on a 64-bit AXI4-Stream, with a status sideband,
event pulses and an APB4 register port. The target is ASAP7 at 384 MHz,
constrained at 2,590 ps (the outermost zone's ADC clock divided by eight).
This is release 1.0, which implements version 1.0 of the interface
specification.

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

The interface specification is `doc/interface.rst`. The architecture notes
are `doc/architecture.rst`, the design review findings
`doc/design_review.rst`, the verification environment
`doc/verification.rst` and the test plan `doc/test_plan.rst`.

## Building and testing

```
make lint elab test mutants coverage formal
```

This is the command that CI runs (`.ci/run`, which also installs the
packages it needs and checks that the machine's tools are present).

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the design, each waiver in `rtl/tcr_lint.vlt` with its reason |
| `elab` | Synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets |
| `test` | C model self-tests, the galois cross-check, the unit testbenches of `tcr_itr`, its loop filter and `tcr_rsdec`, and every line of `dv/tests.list` in the simulator |
| `mutants` | The 30 rows of `dv/mutants.tsv`, deliberate one-line test bugs, each applied to a copy and run against its test |
| `coverage` | The tests and unit testbenches again in Verilator, with line, branch and cover point figures. Exclusions and their reasons are in `dv/coverage_exclusions.txt` |
| `formal` | SymbiYosys proofs of `formal/*.sby` and the equivalence proof of mutant M18 |

The targets below run outside CI. The tools behind each step are listed in
`tools/README.rst`.

| Target | What it does |
|---|---|
| `make ber` | BER against SNR of the bit-exact detector chain and the floating-point receiver in the C model, with the error-event table |
| `make ber-rtl` | The same measurement on the design, at four SNR points of 10^6 data bits each, with every decision compared with the twin |
| `make sync-target` | 2,000 preambles through the twin at the SNR of BER 1e-3 computed in the same run |
| `make synth` | Synthesis at the ASAP7 slow corner, with slack and depth per unit |
| `make pnr` | Synthesis and layout of the whole block with the stock OpenROAD flow, from `syn/config.mk` and `syn/tcr_top.sdc`, at the slow (WC) and fast (BC) corners. `scripts/pnr_report.py` fails on negative slack, a router DRC violation, an unrouted net or a missing report |
| `make lec` | Equivalence of the routed netlist of the last `make pnr` with the RTL, the SRAM macros compared at their pins |
| `make gate-level` | `single_sector` on the synthesized netlist from X, with every control output required to be known once reset ends |

## Measured results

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
| Setup slack at 2,590 ps, netlist with an ideal clock, before layout repair | at least 0 | -178.2 ps in `u_itr` (loop integrator, 50 levels) and -43.2 ps in `u_rsdec` (Chien search), every other unit +139.3 ps or more, missed | `make synth` |
| Setup slack by the synthesis tool's layout estimate | at least 0 | +7 ps | `make synth` |
| Cells, registers and area of the full design, macros as black boxes | none set | 278,197 cells, 37,630 registers, 43,922 µm² | `make synth` |
| Setup slack after routing at 2,590 ps, WC / BC | at least 0 | +196.7 ps / +1,049.8 ps | `make pnr` |
| Hold slack after routing, WC / BC | at least 0 | +26.5 ps / +18.1 ps | `make pnr` |
| Setup and hold slack of the reset `rst_n` after routing, WC / BC | at least 0 | setup +428.6 / +1,049.8 ps, hold +252.1 / +137.5 ps | `make pnr` |
| Router DRC violations and unrouted nets | 0 | 0 and 0 | `make pnr` |
| Area, core utilization and cells without fill, whole block | none set | 46,156 µm², 52%, 298,340 cells | `make pnr` |
| Layout run time, whole block, 6 threads | none set | 7.4 min of layout steps after synthesis | `make pnr` |
| Routed netlist against the RTL, SRAM macros compared at their pins | equivalent | equivalent (exit 0), 4 min | `make lec` |
| `single_sector` on the synthesized netlist, started from X | passes | passes | `make gate-level` |
| Control outputs known once reset ends, netlist started from X | all known | all known | `make gate-level` |
| One-line RTL mutants | 30, at most two waived | 28 killed, M18 proved equivalent, M19 waived | `make mutants`, `make formal` |
| Line coverage of the RTL, exclusions applied | at least 90% | 99.2% (758 of 764) | `make coverage` |
| Branch coverage of the RTL, exclusions applied | at least 90% | 97.5% (811 of 832) | `make coverage` |
| Cover points of the test plan | every point hit | 50 of 50 | `make coverage` |
| Run time of `.ci/run` from a clean clone, 8 cores | at most 30 min | 10 min 57 s | `.ci/run` |
| Formal proofs | every proof passes | 7 of 7, six unbounded and one bounded at depth 24 | `make formal` |

## Known issues

- Netlist timing before layout misses 2,590 ps in `u_itr` by 178.2 ps, on
  the timing loop's integrator and its clamp, which must update in one clock.
  Two rounds of pipelining closed every other unit, and the routed block of
  release 1.0 met the clock at both corners, but synthesis builds the
  integrator's 36-bit clamp sums as ripple carries and merged the split
  versions back. The same path measured -139.3 ps to -251.4 ps in runs whose
  only changes lay in other units. No synthesis margin is set.
- With the integrator hold, `u_rsdec` misses by 43.2 ps in the netlist (a
  Chien search path of 37 levels), where release 1.0 measured +197.9 ps, and
  no line of that unit changed. `make pnr` has not been run on this RTL.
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
  accumulators, the integrator's upper clamp, a zone error reaching sync in
  ACQUIRE, a read ending in DATA, and branches of `tcr_itr_loop` whose
  statement is a `return`, on which Verilator 5.052 counts no hit
  (`doc/verification.rst`).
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
- `qual_len_zero` tests a qualification length of 0 at a read start only.
  A back-to-back sector's acquisition with that length is not tested.
- `make ber` runs the twin's detector with fixed timing and equalizer taps,
  while `make ber-rtl` runs the design with its loops closed, so the two
  design figures measure different chains.
- With ω just below 8/7 and a read half a bit off the bit centres, the
  zero-phase jump is cut at the upper step clamp and outlasts the preamble,
  so the sector times out. Zones run near ω = 1.005.
- Netlist slack of one unit moves by up to about 250 ps between synthesis
  runs with no change to that unit, so a single run's margin is no
  guarantee.
- The gate-level run uses cell models without their timing. The fake SRAM
  macros have one Liberty view, which both corners use, so their arcs at BC
  are no fast-corner figures. Hold at BC has 18.1 ps of margin.
- The equivalence check pairs registers freely, not one to one, and checks
  the routed netlist of the last `make pnr`.
- Not built: the iterative soft decoder for the retry path, the servo
  demodulator and the two-reader combiner, which the requirements name as the
  next blocks.
