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
- 2T preamble qualification and a 24-bit sync mark found at the exact bit with
  up to two decision errors, search window, timeouts, back-to-back sectors and
  aborts.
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
make lint elab test mutants coverage formal
```

This is the command that CI runs (`.ci/run`, which first installs the packages
it needs and stops if a tool of the machine image is missing). `lint` runs
Verilator `-Wall` and slang on the design, `elab` refuses latches,
combinational loops and undriven or multiply driven nets, `test` runs the C
model self-tests, the unit testbenches of `tcr_itr` and `tcr_rsdec` and the
top-level tests of `dv/tests.list`, `mutants` runs the mutant table
`dv/mutants.tsv`, and `coverage` measures line and branch coverage. `formal`
runs the SymbiYosys proofs in `formal/` (gearbox order, buffer slots,
AXI4-Stream hold, decode schedule, erasure lists and APB) and the equivalence
proof of mutant M18, in about three and a half minutes with three jobs
(`FORMAL_JOBS`). Each proof's kind and depth are listed in
`doc/verification.rst`.
`make ber`, `make sync-target` and `make synth` measure the targets below.
The tools behind each step are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Result | Make target |
|---|---|---|---|
| First beat after the last bit's last-tap ADC cycle | fixed, at most 1,500 | 1,344 in every test | `make test` |
| Sync at the exact bit, 2,000 preambles, random phase, ±2,000 ppm, BER 1e-3 | at least 99.5% | 99.10% | `make sync-target` |
| SNR at BER 1e-3, bit-exact detector against the floating-point model | within 0.2 dB | 24.12 dB against 24.21 dB | `make ber` |
| Eight back-to-back sectors with 64-bit gaps, errors and erasures | full rate | 8 of 8 delivered, each first beat at L, no overrun | `make test` (`full_rate_b2b`) |
| Setup slack at 2,590 ps, ASAP7 slow corner, by the synthesis tool's layout estimate | at least 0 | +6 ps | `make synth` |
| Setup slack at 2,590 ps, netlist timing with an ideal clock | at least 0 | -249 ps (`u_itr`), missed | `make synth` |
| Cells and registers of the full design, macros as black boxes | none set | 258,689 cells, 33,079 registers | `make synth` |
| One-line RTL mutants killed | 30, at most two waived | 28 killed, 2 waived | `make mutants` |

## Known issues

- Timing missed by netlist timing before placement: worst slack -249 ps in
  `u_itr` (2T detection), -157 ps in `u_det`, -116 ps in `u_regs` and -106 ps
  in `u_eq`. Two rounds of RTL restructuring fixed the paths named at the time
  (sync field end, CRC update, acquisition, equalizer gain), but synthesis
  spends the freed time on area and other paths fall below zero. A synthesis
  margin is not set up yet. Placement and routing are not run.
- `counter_races` seed 3 fails: with a commit completing in the read start's
  snapshot request cycle, the first sector reports 8 erasures where the model
  predicts 10, so either the commit reached that snapshot or the loops differ.
- Mutant M19 is waived as equivalent (an extra loop iteration that writes past
  an array's end) without a proof: Yosys equivalence checking left 79 of 3,052
  points unproven and eqy did not finish in 20 minutes. M18 is proved
  equivalent by `make formal`.
- The erasure list proof is bounded (24 cycles, lists of up to five entries):
  k-induction over the 40-entry list did not finish in 10 minutes.
- The APB access bound (112 wait states) is proved only for snapshot requests
  128 or more cycles apart. Read starts can come 10 cycles apart, and how long
  an access can then wait is not bounded by any proof.

- Sync target missed: 99.10% of 2,000 preambles at the exact bit, against
  99.5%. Every miss is a mark with more than two decision errors, from the
  detector's long error events at BER 1e-3.
- `loop_after_timeout` fails: after a timeout with tracking running,
  `LOOP_FREQ` reads 0x01014736 where the model expects 0x01014728, so the
  timing errors still due at the read's end are handled differently.
- The ADC word at which a freeze of the equalizer loops written during a read
  takes hold is not specified; only freezes set between reads are checked.
- A decision error on the last bit of an EDC block fails that block while the
  next block passes with a wrong first nibble (design review S8).
- The EDC check misses about 4% of the detector's error events at BER 1e-3,
  for example four errors spaced three bits apart.
- Erasure list contents are compared with the model only through the status
  and the corrected data, not entry by entry at the decoder.
- Coverage and layout are not run yet.
