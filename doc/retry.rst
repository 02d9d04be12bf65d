Tucuman-RDC retry decoder specification
=======================================

The retry decoder (``tcr_retry_top``) is the iterative soft decoder of the
retry path. When the read channel fails a sector, the controller reads the
sector again with the channel's soft symbol tap enabled and the retry decoder
listening. The decoder stores the sector's data, ranks each interleave's
symbols by reliability, and decodes each interleave with a sequence of
erasure trials. Error positions found in decoded interleaves become suspect
erasures for the interleaves that still fail. The corrected sector leaves on
its own AXI4-Stream with a status sideband.

The block is usable alone. It has its own flat ports, its own APB4 register
port and its own file list (``rtl/tcr_retry.f``), and it depends on no read
channel unit other than the Reed-Solomon submodules that it shares with
``tcr_rsdec``. The sector format, the user data bit order, the RS code and the
RS decode steps 1 to 5 are those of the read channel's interface
specification (sections Sector format and Reed-Solomon decoder and output)
and are not repeated here. Names in capitals are constants of
``tcr_retry_pkg`` and take the values given here.

This is version 1.0 of the retry decoder specification.

Clock and reset
---------------

The block has one clock, ``clk`` (the channel clock, constrained at 2,590 ps),
and one synchronous active-low reset, ``rst_n``. Cycles are numbered as in the
read channel's specification.

- While ``rst_n`` is low, ``pready`` and ``m_axis_tvalid`` are low and the
  event pulses are low in every cycle, and no input is taken. Symbols offered
  in reset are ignored.
- Reset ends all activity. A partial sector is lost, both slots are freed, a
  decode in progress is dropped, every register and counter returns to its
  reset value, and capture waits for a first symbol.
- There is no initialization after reset. An APB access and a first symbol in
  the first cycle after reset are served as in any other cycle.
- An APB access whose setup phase or first access cycle falls in reset is
  held by the low ``pready`` and completes in the first cycle after reset.
- The AXI4-Stream receiver must share the block's reset, as in the read
  channel. A reset in mid-packet leaves that packet without ``tlast``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 7 8 61

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Channel clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_sym_valid``
     - in
     - 1
     - A symbol is offered. There is no ready, every symbol is taken
   * - ``s_sym_value``
     - in
     - 10
     - Symbol value as received
   * - ``s_sym_score``
     - in
     - 4
     - Symbol score, lower is less reliable
   * - ``s_sym_cand``
     - in
     - 1
     - The symbol is an erasure candidate
   * - ``s_sym_first``
     - in
     - 1
     - With symbol 0 of a sector
   * - ``s_sym_last``
     - in
     - 1
     - With symbol 3,439 of a sector
   * - ``s_sym_abort``
     - in
     - 1
     - The sector in progress ended early. Taken in any cycle, with or
       without ``s_sym_valid``
   * - ``s_sym_seq``
     - in
     - 16
     - Sector sequence number, sampled with the first symbol
   * - ``s_sym_cap``
     - in
     - 6
     - Erasure cap of the sector, sampled with the first symbol, above 40 acts
       as 40
   * - ``m_axis_tdata``
     - out
     - 64
     - Corrected user data, user byte 8b + i of beat b in bits [8i+7:8i]
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tlast``
     - out
     - 1
     - Last of the 512 beats of a sector
   * - ``sts_fail``
     - out
     - 1
     - The sector could not be corrected
   * - ``sts_corrected``
     - out
     - 8
     - Symbols whose value the decoder changed
   * - ``sts_k_total``
     - out
     - 8
     - Sum of k over the accepted trials
   * - ``sts_iterations``
     - out
     - 4
     - Iterations run, both passes
   * - ``sts_trials``
     - out
     - 8
     - Trials run, both passes
   * - ``sts_seq``
     - out
     - 16
     - The sector's ``s_sym_seq``
   * - ``sts_overrun_before``
     - out
     - 1
     - A sector was dropped for lack of a slot since the previous delivered
       sector
   * - ``evt_overrun``
     - out
     - 1
     - One-cycle pulse, a sector was dropped because both slots were busy
   * - ``evt_protocol``
     - out
     - 1
     - One-cycle pulse, a protocol error dropped a sector
   * - ``paddr``
     - in
     - 8
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 response

The ``sts_*`` outputs hold the status of the sector being output from its
first beat through its ``tlast`` beat. Reset clears them, and while
``m_axis_tvalid`` is low they keep the last sector's status.

Input and capture
-----------------

The input carries the read channel's soft symbol tap (read channel
specification, section Soft symbol tap), at most one symbol per cycle, in disk
order. A sector is the run of symbols from a symbol with ``s_sym_first`` to
symbol 3,439, which must carry ``s_sym_last``. Symbols are counted from the
first symbol, which is symbol 0.

Capture is either idle or in a sector. It is idle after reset and after every
sector ends or is dropped. The rules below are applied in this order in every
cycle.

1. ``s_sym_abort`` high: the sector in progress, if any, is dropped and
   capture becomes idle. There is no event.
2. No symbol offered: nothing more.
3. Idle: a symbol without ``s_sym_first`` is ignored. A first symbol starts a
   sector if ``CTRL.enable`` is 1 in that cycle and is ignored otherwise.
4. In a sector, a symbol with ``s_sym_first`` is a protocol error: the
   fragment is dropped, and the first symbol then acts as in rule 3.
5. In a sector, symbol 3,439 with ``s_sym_last`` completes the sector. A
   symbol before 3,439 with ``s_sym_last`` (last early) and symbol 3,439
   without it (last missing) are protocol errors that drop the sector and make
   capture idle.

A first symbol that also carries ``s_sym_last`` is a protocol error by rule 5
if it starts a sector, and is ignored without an event if ``CTRL.enable`` is
clear. With both slots busy it gives ``evt_overrun`` and ``evt_protocol`` in
the same cycle. An abort in the cycle of a first symbol drops the old sector,
and the first symbol starts the new one.
A protocol error pulses ``evt_protocol`` in the cycle of the offending symbol
and sets ``EVT_STICKY.protocol``. The rules hold for every sector, also for one
that holds no slot.

Slots
~~~~~

The decoder has two slots of 4,096 user bytes, with the pad field held in
flops. Check symbols are not stored.

- A sector takes a free slot in the cycle of its first symbol, the lower
  numbered one if both are free. A slot is busy from that cycle through the
  cycle in which the ``tlast`` beat of its sector is accepted, or through the
  cycle of the sector's drop. A slot freed in the cycle of a first symbol is
  still busy in that cycle. This holds for the slot of a fragment that a
  first symbol drops too, so the new sector takes the other slot, or is
  dropped with an overrun if that one is busy.
- If both slots are busy at a first symbol, the sector is dropped whole.
  ``evt_overrun`` pulses in the cycle of its first symbol and ``CNT_DROPPED``
  counts it. The next sector that takes a slot carries the overrun flag, and
  is delivered with ``sts_overrun_before`` set. If that sector is dropped by a
  protocol error or an abort, the flag passes on to the next sector that takes
  a slot.
- Sectors are decoded one at a time and leave in the order in which they
  took their slots.

The configuration of a sector (``CTRL``, ``RETRY_CFG``, ``TRIAL_COUNT`` and
``TRIAL``) is the register contents in the cycle of its first symbol, so a
write that completes in that cycle or later applies to later sectors only.
The sector's cap is ``s_sym_cap`` of its first symbol, and values above 40 act
as 40.

Ranking
~~~~~~~

Symbol p (0 to 3,439) belongs to interleave u = p mod 4 at index
j = p div 4 (0 to 859), check symbols included. Its rank key is the 5-bit
value ``{~cand, score}``, so candidates come before other symbols and lower
scores before higher ones.

For each interleave, capture keeps the rank list: the 40 symbols with the
lowest keys, in ascending order of key and, among equal keys, of index. Each
interleave has 860 symbols, so the list of a completed sector always holds 40
entries. Capture also counts the candidates of each interleave, up to 40.

The sector's candidate limit of interleave u is c_u = min(candidate count,
cap). With this order, the first c_u entries of the rank list are exactly the
erasure list that the read channel builds for the same symbols, so trial 0
below repeats the channel's decode.

Decoding
--------

Trials
~~~~~~

A trial decodes one interleave with an erasure set of k distinct indices by
steps 1 to 5 of the read channel's RS decoder. Its result is a locator of
degree d, a root count and error values. A trial succeeds if step 5 passes,
and it then has e = d - k errors outside the erasures. The quantity 2e + k
is 2d - k.

- A plain trial erases the first k entries of the rank list.
- A suspect trial erases the first k entries of the interleave's suspect
  order: its suspect list (below), followed by the entries of its rank list
  that are not in the suspect list, in rank order. The suspect order of a
  completed sector always holds at least 40 entries.

The margin M is ``RETRY_CFG.margin``, where values below 2 act as 2.

Trial 0 is fixed in hardware: a plain trial with k = c_u. It is accepted if
it succeeds, and its acceptance is provisional if 2d - k > 40 - M.

The trial table holds up to eight further entries, ``TRIAL_COUNT`` of them
(above 8 acts as 8). Entry i has a field ``k`` and a bit ``suspect``. Its k is
c_u if the field is 63 (CAND) and the field value otherwise. An entry whose k
is above 40 - M is skipped: it runs no trial and is not counted. Field values
41 to 62 are therefore always skipped. A table trial is accepted if it
succeeds and 2d - k ≤ 40 - M. Table acceptance is never provisional.

Suspects
~~~~~~~~

A corrected symbol is one whose value the accepted trial of its interleave
changes (a root with a nonzero error value), check symbols included. Its disk
position is p = 4j + u.

The suspects of interleave u are the symbols of interleave u at disk
positions p' with 0 ≤ p' ≤ 3,439 and |p' - p| ≤ W for some corrected symbol p
of another interleave that is accepted or provisional at that time, where W is
``RETRY_CFG.window`` (0 to 3). The suspect list holds their indices in
ascending order, each once, and at most 40 of them, the lowest. With W = 0 the
list is empty and a suspect trial equals a plain trial of the same k.

Iterations and passes
~~~~~~~~~~~~~~~~~~~~~

Every interleave is open, accepted or provisional. A decode runs one or two
passes, and each pass runs iterations as follows.

1. An iteration takes the open interleaves in order 0 to 3. Each one runs its
   trials in order and stops at its first accepted trial. The suspects of an
   interleave are formed at its turn, from the interleaves accepted or
   provisional at that time, including those accepted earlier in the same
   iteration.
2. In the first iteration of the first pass, an interleave runs trial 0 and,
   if trial 0 is not accepted, the table entries in order.
3. In the first iteration of the second pass, an interleave runs the table
   entries in order. Trial 0 runs in no other iteration.
4. In every later iteration, an interleave runs only the suspect entries of
   the table, in order. A plain entry gives the same result in every
   iteration, so it runs in the first iteration of a pass only.
5. After an iteration, the pass ends if no interleave is open or if the
   iteration accepted no interleave, provisional acceptances included.
   Otherwise the next iteration starts.

An iteration that runs no trial still counts as an iteration. A pass has at
most four iterations, because every iteration but the last accepts an
interleave.

The first pass starts with every interleave open. When it ends:

- If an interleave is still open, the sector fails.
- Otherwise the CRC-32 of the corrected user bytes is compared with the
  corrected pad field. A match ends the decode without failure.
- On a mismatch with no provisional interleave, the sector fails.
- On a mismatch with provisional interleaves, those are reopened: their
  corrections are dropped and they become open. The second pass runs. If an
  interleave is still open after it, the sector fails. Otherwise the CRC is
  compared once more, and a mismatch fails the sector.

Output data and status
~~~~~~~~~~~~~~~~~~~~~~

The delivered user bytes are the received ones with the corrections of every
interleave that is accepted or provisional when the decode ends. Other
interleaves keep their received symbols, as in the read channel.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``sts_fail``
     - 1 if the sector fails by the rules above
   * - ``sts_corrected``
     - Corrected symbols of the interleaves accepted or provisional when the
       decode ends, check symbols included
   * - ``sts_k_total``
     - Sum of k of the accepted trials of those interleaves
   * - ``sts_iterations``
     - Iterations of both passes (1 to 8)
   * - ``sts_trials``
     - Trials run in both passes, trial 0 included, skipped entries not
       included
   * - ``sts_seq``
     - ``s_sym_seq`` of the sector's first symbol
   * - ``sts_overrun_before``
     - The sector carries the overrun flag (section Slots)

Timing
------

A decode starts when the sector is complete and no other decode runs, and it
ends when its status is known. The sector's first beat is presented in the
cycle after its decode ends, or in the cycle after the previous sector's
``tlast`` beat is accepted if that is later. The 512 beats go out at one per
cycle while ``m_axis_tready`` is high, and the AXI4-Stream hold rules apply:
once ``m_axis_tvalid`` is high, it, ``m_axis_tdata``, ``m_axis_tlast`` and the
``sts_*`` outputs stay unchanged until the beat is accepted.

A decode has no fixed length. Its worst case is bounded by the constants below.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Constant
     - Cycles
     - Bounds
   * - ``DECODE_START_MAX``
     - 16
     - Last symbol of a complete sector to its decode start, when no other
       decode runs
   * - ``TRIAL_CYCLES_MAX``
     - 320
     - One trial, from its start to its verdict
   * - ``SUSPECT_CYCLES_MAX``
     - 320
     - Forming one interleave's suspect order
   * - ``WRITE_CYCLES_MAX``
     - 700
     - Writing the corrections of up to four interleaves into the slot, or
       removing them
   * - ``CRC_CYCLES_MAX``
     - 300
     - One CRC pass and its verdict

For a table of T entries, T_s of them suspect entries, a pass runs at most
4 + 4T + 6T_s trials if it is the first and 4T + 6T_s if it is the second,
and forms at most 10 suspect orders. A decode therefore runs at most
N_trial = 4 + 8T + 12T_s ≤ 20T + 4 trials and forms at most 20 suspect
orders, and its length is at most

   N_trial · ``TRIAL_CYCLES_MAX`` + 20 · ``SUSPECT_CYCLES_MAX``
   + 3 · ``WRITE_CYCLES_MAX`` + 2 · ``CRC_CYCLES_MAX`` cycles,

which is 61,580 cycles for T = T_s = 8. A sector whose four interleaves are
accepted by trial 0 with a matching CRC runs four trials, one write and one
CRC pass, at most 2,280 cycles. The first beat
of a sector then comes at most ``DECODE_START_MAX`` plus that bound plus one
cycle after its last symbol, when no other sector is decoding or waiting for
the output.

A channel at full rate delivers a sector at most every 5,585 cycles (44,675
bits at eight bits per clock, with a 64-bit gap and a 512-bit preamble).
Sectors that trial 0 decodes with a matching CRC therefore run back to back at
full rate without an overrun while ``m_axis_tready`` stays high. A harder
sector can take several sector times, and sectors that arrive meanwhile take
the free slot or are dropped with an overrun.

Registers
---------

All registers are 32 bits at word addresses. Reserved bits read as 0 and
ignore writes. ``pstrb`` selects the bytes written in RW registers. The
counters and the W1C register act on the full write. Every access completes
in its first access cycle (``pready`` high, no wait state). ``pslverr`` is set
with ``pready`` for an undefined address and for an access whose
``paddr[1:0]`` is not 0, and such an access changes nothing. A write to a
read-only register is ignored without error.

.. list-table::
   :header-rows: 1
   :widths: 10 16 7 12 55

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``ID``
     - RO
     - 0x54435252
     - Block identifier
   * - 0x04
     - ``CTRL``
     - RW
     - 0x1
     - [0] ``enable``, first symbols start sectors
   * - 0x08
     - ``STATUS``
     - RO
     - 0x0
     - [1:0] slot busy, one bit per slot, [2] decode busy
   * - 0x0C
     - ``EVT_STICKY``
     - W1C
     - 0x0
     - [0] ``overrun``, [1] ``protocol``
   * - 0x10
     - ``RETRY_CFG``
     - RW
     - see below
     - [3:0] ``margin`` (below 2 acts as 2), [9:8] ``window``
   * - 0x14
     - ``TRIAL_COUNT``
     - RW
     - see below
     - [3:0] table entries in use, above 8 acts as 8
   * - 0x20 to 0x3C
     - ``TRIAL``
     - RW
     - see below
     - Entry i at 0x20 + 4i: [5:0] ``k`` (63 is CAND), [8] ``suspect``
   * - 0x40
     - ``CNT_CAPTURED``
     - WC
     - 0x0
     - Sectors completed in a slot
   * - 0x44
     - ``CNT_DELIVERED``
     - WC
     - 0x0
     - Delivered sectors
   * - 0x48
     - ``CNT_FAILED``
     - WC
     - 0x0
     - Delivered sectors with ``sts_fail``
   * - 0x4C
     - ``CNT_RECOVERED``
     - WC
     - 0x0
     - Delivered sectors without ``sts_fail`` in which a table trial was
       accepted
   * - 0x50
     - ``CNT_DROPPED``
     - WC
     - 0x0
     - Sectors dropped for lack of a slot
   * - 0x54
     - ``CNT_TRIALS``
     - WC
     - 0x0
     - Trials run, summed over delivered sectors

Counters are 32 bits and saturate at 0xFFFFFFFF. Reads do not change them, and
a write of any value clears a counter. ``CNT_CAPTURED`` takes the new value at
the edge that ends the cycle of a sector's last symbol, ``CNT_DROPPED`` at the
edge that ends the ``evt_overrun`` pulse, and the other counters at the edge
that ends the cycle in which a sector's ``tlast`` beat is accepted. Where a
clearing write completes in the cycle of an update, the counter ends at the
update's amount, so no event is lost.

``EVT_STICKY`` bits are set at the edge that ends the event pulse. A W1C write
that completes in the cycle of a new event leaves the bit set. ``STATUS``
shows the state in the cycle of the read access, and a slot is busy in it
from the cycle of its first symbol. The decode busy bit is set while a decode
runs, and its first and last cycles around the decode's start and end are not
specified. ``prdata`` is 0 outside a read access.

Default table
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Register
     - Reset
     - Meaning
   * - ``RETRY_CFG``
     - 0x102
     - ``margin`` 2, ``window`` 1
   * - ``TRIAL_COUNT``
     - 0x8
     - Eight entries
   * - ``TRIAL`` 0 to 4
     - 0x020, 0x018, 0x010, 0x008, 0x000
     - Plain, k = 32, 24, 16, 8 and 0
   * - ``TRIAL`` 5 to 7
     - 0x124, 0x114, 0x108
     - Suspect, k = 36, 20 and 8

We chose the table with the reference model (``make retry-gain-model``), which
reads 2,000 random sectors per SNR point through the bit-exact detector chain
at fixed timing, with cap 40, and decodes each one with the channel's own rule
and with each candidate table. The points lie below the channel's BER 1e-3
point of 24.11 dB, where the channel fails between 5% and 87% of the sectors.

.. list-table::
   :header-rows: 1
   :widths: 14 14 18 18 18 18

   * - SNR (dB)
     - Channel
     - Plain 36, 30, 24, 18
     - Default at window 0
     - Default
     - Default trials, mean and worst
   * - 23.2
     - 86.75%
     - 50.65%
     - 27.55%
     - 24.35%
     - 12.4, 42
   * - 23.3
     - 64.95%
     - 29.65%
     - 12.35%
     - 11.15%
     - 8.5, 42
   * - 23.4
     - 38.25%
     - 11.75%
     - 4.20%
     - 3.25%
     - 5.8, 40
   * - 23.5
     - 16.30%
     - 4.50%
     - 1.10%
     - 0.85%
     - 4.6, 23
   * - 23.6
     - 5.15%
     - 1.30%
     - 0.40%
     - 0.15%
     - 4.2, 19

The figures are sector failure rates. Most of the gain comes from plain
trials with small k, which erase few symbols and leave room for errors that
the candidate rule missed. The suspect entries at window 1 then remove between
a tenth and a quarter of the remaining failures. Windows 2 and 3 do about as
well as window 0. A margin of 3 or 4 raises the failure rate by half at
23.2 dB and doubles it at 23.4 dB. No sector was delivered without
``sts_fail`` and with data unlike the written data, at any point or table.

Errors and mode changes
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - First symbol, a slot free, ``CTRL.enable`` set
     - Sector starts in the lower free slot
   * - First symbol, ``CTRL.enable`` clear
     - Ignored, capture stays idle
   * - First symbol, both slots busy
     - ``evt_overrun``, ``CNT_DROPPED``, sector followed for protocol errors
       but not stored, overrun flag on the next sector that takes a slot
   * - Symbol with ``s_sym_first`` in a sector
     - ``evt_protocol``, fragment dropped, the first symbol starts a sector
   * - ``s_sym_last`` before symbol 3,439, or symbol 3,439 without it
     - ``evt_protocol``, sector dropped, capture idle
   * - ``s_sym_abort``
     - Sector in progress dropped, capture idle, no event
   * - Symbols outside a sector
     - Ignored
   * - Register write during a decode
     - Applies to sectors whose first symbol comes after the write
   * - ``m_axis_tready`` low
     - Output stalls, the next sector is captured and decoded in the other
       slot, later sectors are dropped with an overrun
   * - Reset in mid-capture, mid-decode or mid-output
     - Everything idle, ``m_axis_tvalid`` low in every reset cycle
