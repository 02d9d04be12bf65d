# Tucuman-RDC

Tucuman-RDC is the read data path of one disk channel in synthesizable
SystemVerilog. It takes eight 6-bit ADC samples per clock and delivers
corrected 4,096-byte sectors on a 64-bit AXI4-Stream, with a status sideband,
event pulses and an APB4 register port. The target is ASAP7 at 384 MHz,
constrained at 2,590 ps (the outermost zone's ADC clock divided by eight).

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
  and clamps that keep every clock at seven or eight bits.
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
  per interleave.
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
make lint elab test mutants coverage
```

This is the command that CI runs (`.ci/run`). `lint` runs Verilator `-Wall`
and slang on the design, `elab` refuses latches, combinational loops and
undriven or multiply driven nets, `test` runs the C model self-tests, the unit
testbenches of `tcr_itr` and `tcr_rsdec` and the top-level tests of
`dv/tests.list`, `mutants` runs the mutant table `dv/mutants.tsv`, and
`coverage` runs the tests and unit testbenches in Verilator for line, branch
and cover point coverage, with the exclusions and their reasons in
`dv/coverage_exclusions.txt` (see `doc/verification.rst`).
`make ber`, `make sync-target` and `make synth` measure the targets below.
The tools behind each step are listed in `tools/README.rst`.

Sign-off runs outside CI:

```
make pnr lec gate-level
```

`pnr` synthesizes the design and lays out the whole block, not unit by unit,
with the stock OpenROAD flow from `syn/config.mk` and `syn/tcr_top.sdc`, at the
ASAP7 slow (WC) and fast (BC) corners. `scripts/pnr_report.py` then reads the
flow's reports and fails on negative slack, a router DRC violation or an
unrouted net. `lec` proves the routed netlist of the last `pnr` equal to
the RTL, with the SRAM macros compared at their pins. `gate-level` runs
`single_sector` on the synthesized netlist from X and requires every control
output to be known once reset ends.

## Measured results

| Figure | Target | Result | Make target |
|---|---|---|---|
| First beat after the last bit's last-tap ADC cycle | fixed, at most 1,500 | 1,344 in every test | `make test` |
| Sync at the exact bit, 2,000 preambles, random phase, ±2,000 ppm, SNR of BER 1e-3 measured in the run (24.21 dB floating-point model) | at least 99.5% | 99.90% (1,998) | `make sync-target` |
| The same at the bit-exact chain's SNR of BER 1e-3 (24.11 dB) | none set | 99.75% (1,995) | `make sync-target` |
| False mark matches per end bit: search windows before the mark, data field | none set | 0 of 545,757; 4.5e-4 | `make sync-target` |
| SNR at BER 1e-3, bit-exact detector against the floating-point model | within 0.2 dB | 24.11 dB against 24.21 dB | `make ber` |
| Eight back-to-back sectors with 64-bit gaps, errors and erasures | full rate | 8 of 8 delivered, each first beat at L, no overrun | `make test` (`full_rate_b2b`) |
| Setup slack at 2,590 ps, ASAP7 slow corner, by the synthesis tool's layout estimate | at least 0 | +16 ps | `make synth` |
| Setup slack at 2,590 ps, netlist timing with an ideal clock, before layout repair | at least 0 | -318 ps (`u_itr`), missed | `make synth` |
| Cells and registers of the full design, macros as black boxes | none set | 257,336 cells, 33,079 registers | `make synth` |
| Setup slack at 2,590 ps after routing, WC / BC | at least 0 | +183.5 ps / +927.9 ps | `make pnr` |
| Hold slack after routing, WC / BC | at least 0 | +44.6 ps / +20.5 ps | `make pnr` |
| Setup and hold slack of the reset `rst_n` after routing, WC / BC | at least 0 | setup +294.1 / +962.0 ps, hold +225.3 / +105.6 ps | `make pnr` |
| Router DRC violations and unrouted nets | 0 | 0 and 0 | `make pnr` |
| Area, core utilization and cells without fill and taps | none set | 44,082 µm², 53%, 285,355 cells | `make pnr` |
| Run time of `make pnr`, 5 threads on a shared machine | none set | 30 min, of which 23 min layout | `make pnr` |
| Routed netlist against the RTL, macros compared at their pins | equivalent | equivalent (exit 0), 140 outputs and 808 macro pins compared with registers free, 9 min | `make lec` |
| `single_sector` on the synthesized netlist, started from X | passes | passes | `make gate-level` |
| Control outputs known once reset ends, netlist started from X | all known | `sts_*` unknown until the first beat, missed | `make gate-level` |
| One-line RTL mutants killed | 30, at most two waived | 28 killed, 2 waived | `make mutants` |
| Line coverage of the RTL, exclusions applied | at least 90% | 96.6% (686 of 710) | `make coverage` |
| Branch coverage of the RTL, exclusions applied | at least 90% | 97.2% (778 of 800) | `make coverage` |
| Cover points of the test plan | every point hit | 50 of 50 | `make coverage` |

## Known issues

- Timing missed by netlist timing before placement: worst slack -318 ps in
  `u_itr` (acquisition to loop integrator), -174 ps in `u_det`, -48 ps in
  `u_sync` and -42 ps in `u_eq`. Two rounds of RTL restructuring fixed the paths named at the time
  (sync field end, CRC update, acquisition, equalizer gain), but synthesis
  spends the freed time on area and other paths fall below zero. A synthesis
  margin is not set up yet. The layout's timing repair closes these paths,
  and the routed block meets 2,590 ps at both corners.
- `make gate-level` fails: `sts_fail`, `sts_corrected`, `sts_erasures`,
  `sts_seq` and `sts_overrun_before` stay unknown from the end of reset until
  the first beat of the first sector, because `tcr_rsdec_out` loads them
  without a reset. The interface specification leaves them undefined while
  `m_axis_tvalid` is low, but sign-off requires every control output to be
  known after reset. The other control outputs are known from the first cycle
  after reset.
- `counter_races` seed 3 fails: with a commit completing in the read start's
  snapshot request cycle, the first sector reports 10 erasures where the model
  predicts 12, so either the commit reached that snapshot or the loops differ.
- Mutants M18 and M19 are waived as equivalent (an extra loop iteration that
  writes past an array's end); neither was proved by a tool.

- A search window that runs past a missed mark into the data field frames
  the sector late in about 9% of such reads, because coded data matches the
  mark with a probability of 4.5e-4 per end bit. The last sector of a read
  is then aborted rather than timed out, and no test covers the case yet.
- The first 256 data bits after the mark are decided about 50% worse than
  the middle of the field, because the timing loop coasts from the end of
  acquisition until tracking's first correction (architecture notes). The
  fix lies in the timing unit.
- `loop_after_timeout` fails: after a timeout with tracking running,
  `LOOP_FREQ` reads 0x01014738 where the model expects 0x0101472A, so the
  timing errors still due at the read's end are handled differently.
- The ADC word at which a freeze of the equalizer loops written during a read
  takes hold is not specified; only freezes set between reads are checked.
- The EDC check misses about 4% of the detector's error events at BER 1e-3,
  for example four errors spaced three bits apart.
- Erasure list contents are compared with the model only through the status
  and the corrected data, not entry by entry at the decoder.
- Coverage and formal proofs are not run yet.
- `tcr_moddec` reaches 77.9% of its lines in `make coverage`, because
  Verilator counts no hit on a branch or case item whose statement is a
  `return` in a function (the 17 items of `decode_word`, and some clamp
  branches elsewhere). The points stay in the figures as missed.
- Coverage misses the saturation of the equalizer's gain and DC
  accumulators, the integrator's upper clamp, a zone error reaching sync in
  ACQUIRE and a read ending in DATA. `doc/verification.rst` lists them.
- Formal proofs and layout are not run yet.
