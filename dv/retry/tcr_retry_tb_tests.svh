// SNRs of the random tests in centi-dB, below the channel's BER 1e-3 point.
// At these points the channel fails about 16%, 38% and 65% of the sectors and
// the default table recovers most of them (retry specification, Default
// table). SNR_FAIL lies where nearly every sector fails in both.
localparam int SNR_HIGH = 2350;
localparam int SNR_MID = 2340;
localparam int SNR_LOW = 2330;
localparam int SNR_RECOVER = 2340;
localparam int SNR_FAIL = 2200;

localparam longint DRAIN_LIMIT = 150_000;

int outcome[int];  // seq to 0 when the sector must be recovered, 1 when it must fail
int outcome_seen[int];
string status_by_hand[int];  // seq to the status worked out from the rules

// HELPERS
task automatic cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_cycle(longint cycle);
  while (bus.cycle < cycle) @(posedge clk);
endtask

function automatic int new_clean(int sector_seed);
  int h = tcr_rm_sector_clean(sector_seed);
  if (h < 0) $fatal(1, "no free model handle");
  return h;
endfunction

function automatic int new_read(int sector_seed, int snr);
  int h = tcr_rm_sector_read(sector_seed, real'(snr) / 100.0);
  if (h < 0) $fatal(1, "no free model handle");
  return h;
endfunction

function automatic int pos(int u, int j);
  return 4 * j + u;
endfunction

// Adds a nonzero error to the received value of symbol p.
function automatic void corrupt(int h, int p, int mask = 0);
  int sym = tcr_rm_get_sym(h, p);
  if (mask == 0) mask = 1 + rng.below(1023);
  tcr_rm_set_sym(h, p, sym ^ (mask & 'h3FF));
endfunction

function automatic void mark(int h, int p, int score, bit cand);
  int sym = tcr_rm_get_sym(h, p);
  tcr_rm_set_sym(h, p, pack_sym(sym & 'h3FF, score, cand));
endfunction

function automatic tcr_retry_play play_of(int h, int cap = 40, pace_e pace = PACE_DENSE);
  tcr_retry_play p = new(h, next_seq, cap);
  next_seq = (next_seq + 1) & 'hFFFF;
  p.pace = pace;
  return p;
endfunction

task automatic send(tcr_retry_play p);
  driver.queue.put(p);
endtask

task automatic expect_outcome(tcr_retry_play p, bit must_fail);
  outcome[p.seq] = must_fail;
endtask

// Status of a directed sector under the default margin of 2, worked out
// trial by trial.
task automatic expect_status(tcr_retry_play p, bit must_fail, int corrected, int k_total,
                             int iterations, int trials);
  outcome[p.seq] = must_fail;
  status_by_hand[p.seq] = tcr_retry_scoreboard::status_text(
      must_fail, corrected, k_total, iterations, trials, p.seq, 1'b0);
endtask

task automatic wait_played();
  while (!driver.done()) @(posedge clk);
endtask

task automatic wait_drained(longint limit = DRAIN_LIMIT);
  longint deadline;
  wait_played();
  deadline = bus.cycle + limit;
  while (scoreboard.pending.size() != 0 && bus.cycle < deadline) @(posedge clk);
  foreach (scoreboard.pending[i])
    fail($sformatf("sector seq %0d (last symbol in cycle %0d, first beat %s, %0d beats out) not delivered within %0d cycles",
                   scoreboard.pending[i].seq, scoreboard.pending[i].last_cycle,
                   scoreboard.pending[i].presented ? "presented" : "not presented",
                   scoreboard.pending[i].beat, limit));
  cycles(4);
endtask

task automatic reg_write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
  apb.write(addr, data, strb);
endtask

task automatic reg_read(bit [7:0] addr, output bit [31:0] data);
  apb.read(addr, data);
endtask

// Setup phase in the cycle before, access phase in the given cycle.
task automatic reg_write_at(longint cycle, bit [7:0] addr, bit [31:0] data);
  wait_cycle(cycle - 1);
  apb.write(addr, data);
endtask

task automatic reg_read_at(longint cycle, bit [7:0] addr, output bit [31:0] data);
  wait_cycle(cycle - 1);
  apb.read(addr, data);
endtask

task automatic set_table(int count, int k[], bit suspect[]);
  reg_write(RA_TRIAL_COUNT, count);
  foreach (k[i]) reg_write(RA_TRIAL + 8'(4 * i), k[i] | (int'(suspect[i]) << TRIAL_SUSPECT_BIT));
endtask

task automatic default_table();
  for (int i = 0; i < TABLE_ENTRIES; i++)
    reg_write(RA_TRIAL + 8'(4 * i), K_DEFAULT[i] | (int'(SUSPECT_DEFAULT[i]) << TRIAL_SUSPECT_BIT));
  reg_write(RA_TRIAL_COUNT, COUNT_DEFAULT);
  reg_write(RA_RETRY_CFG, int'(MARGIN_DEFAULT) | (int'(WINDOW_DEFAULT) << CFG_WINDOW_LSB));
endtask

task automatic set_cfg(int margin, int window);
  reg_write(RA_RETRY_CFG, margin | (window << CFG_WINDOW_LSB));
endtask

task automatic read_all_registers();
  bit [31:0] value;
  for (int addr = 0; addr <= RA_CNT_TRIALS; addr += 4)
    if (!tcr_retry_regs::is_error(8'(addr))) reg_read(8'(addr), value);
endtask

task automatic reset_for(int count);
  bus.rst_n <= 1'b0;
  cycles(count);
  bus.rst_n <= 1'b1;
endtask

// Outcomes that follow from the specification alone
always @(negedge clk)
  if (bus.rst_n === 1'b1 && bus.m_axis_tvalid === 1'b1 && bus.m_axis_tready === 1'b1 &&
      bus.m_axis_tlast === 1'b1 && outcome.exists(int'(bus.sts_seq))) begin
    outcome_seen[int'(bus.sts_seq)] = 1;
    if (bus.sts_fail !== outcome[int'(bus.sts_seq)][0])
      fail($sformatf("sector seq %0d: sts_fail %0b, the specification requires %0b", bus.sts_seq,
                     bus.sts_fail, outcome[int'(bus.sts_seq)]));
    if (status_by_hand.exists(int'(bus.sts_seq)) &&
        tcr_retry_scoreboard::status_text(
        bus.sts_fail, bus.sts_corrected, bus.sts_k_total, bus.sts_iterations, bus.sts_trials,
        bus.sts_seq, bus.sts_overrun_before) != status_by_hand[int'(bus.sts_seq)])
      fail($sformatf("sector seq %0d: status %s, worked out by hand %s", bus.sts_seq,
                     tcr_retry_scoreboard::status_text(
                     bus.sts_fail, bus.sts_corrected, bus.sts_k_total, bus.sts_iterations,
                     bus.sts_trials, bus.sts_seq, bus.sts_overrun_before),
                     status_by_hand[int'(bus.sts_seq)]));
  end

task automatic finish_test();
  wait_drained();
  read_all_registers();
  cycles(4);
  foreach (outcome[seq])
    if (!outcome_seen.exists(seq)) fail($sformatf("sector seq %0d was not delivered", seq));
  if (scoreboard.pending.size() != 0) fail("sectors left undelivered");
  $display("TEST %s SEED %0d: %s", test_name, seed, scoreboard.summary());
  if (errors == 0) $display("TEST %s SEED %0d PASSED", test_name, seed);
  else $display("TEST %s SEED %0d FAILED with %0d errors", test_name, seed, errors);
  $finish;
endtask

// GF(2^10) ARITHMETIC
function automatic int gf_times_alpha(int a);
  a = a << 1;
  return (a & 'h400) != 0 ? a ^ 'h409 : a;
endfunction

function automatic int gf_mul(int a, int b);
  int product = 0;
  for (int i = 0; i < SYM_W; i++) begin
    if (b[i]) product ^= a;
    a = gf_times_alpha(a);
  end
  return product;
endfunction

// Generator of the RS code, coefficient of x^i at index i, for sectors that
// hold a codeword of the lowest weight.
function automatic void rs_generator(output int g[RS_PARITY + 1]);
  int root = 1;
  foreach (g[i]) g[i] = 0;
  g[0] = 1;
  for (int r = 1; r <= RS_PARITY; r++) begin
    root = gf_times_alpha(root);
    for (int i = r; i > 0; i--) g[i] = g[i-1] ^ gf_mul(g[i], root);
    g[0] = gf_mul(g[0], root);
  end
endfunction

// SECTOR BUILDERS
// Trial 0 miscorrects interleave 0 (40 candidates, an error outside them).
// The reopened interleave is recovered by a plain k = 30 trial, or, with
// every candidate in error, by no trial at all.
function automatic int build_rt1(int sector_seed, bit hopeless);
  int h = new_clean(sector_seed);
  for (int i = 0; i < 40; i++) begin
    mark(h, pos(0, 10 * i + 3), 0, 1'b1);
    if (hopeless || i < 5) corrupt(h, pos(0, 10 * i + 3));
  end
  corrupt(h, pos(0, 500));
  return h;
endfunction

// Interleave 0 corrects disk symbol 400, and interleave 1 holds 40
// candidates that carry every one of its errors, symbol 401 not among them.
function automatic int build_rt2(int sector_seed);
  int h = new_clean(sector_seed);
  corrupt(h, 400);
  for (int i = 0; i < 40; i++) begin
    mark(h, pos(1, 20 * i + 7), i % 16, 1'b1);
    corrupt(h, pos(1, 20 * i + 7));
  end
  return h;
endfunction

// Interleave 0 has 20 errors without candidates, so interleave 1 gets 20
// clean suspects. Interleave 1 has 31 errors among its 36 lowest scores.
function automatic int build_rt3(int sector_seed);
  int h = new_clean(sector_seed);
  for (int i = 0; i < 20; i++) corrupt(h, pos(0, 30 * i + 5));
  for (int i = 0; i < 36; i++) begin
    mark(h, pos(1, 20 * i + 11), 1, 1'b0);
    if (i < 31) corrupt(h, pos(1, 20 * i + 11));
  end
  return h;
endfunction

// 45 candidates in interleave 0, the 20 lowest scores hold 10 errors and
// candidate 44 (outside the rank list) holds one more.
function automatic int build_rt4(int sector_seed);
  int h = new_clean(sector_seed);
  for (int i = 0; i < 45; i++) begin
    mark(h, pos(0, 15 * i + 2), i < 20 ? 0 : 5, 1'b1);
    if (i < 10 || i == 44) corrupt(h, pos(0, 15 * i + 2));
  end
  return h;
endfunction

// Interleave 0 corrects 18 errors. Interleave 1 has errors at the same 18
// indices, next to those corrections, and 4 more at its lowest scores.
function automatic int build_window(int sector_seed);
  int h = new_clean(sector_seed);
  for (int i = 0; i < 18; i++) begin
    corrupt(h, pos(0, 40 * i + 9));
    corrupt(h, pos(1, 40 * i + 9));
  end
  for (int i = 0; i < 4; i++) begin
    mark(h, pos(1, 800 + i), 1, 1'b0);
    corrupt(h, pos(1, 800 + i));
  end
  for (int i = 0; i < 32; i++) mark(h, pos(1, 700 + i), 2, 1'b0);
  return h;
endfunction

// A few errors per interleave without candidates, which trial 0 corrects.
function automatic int build_easy(int sector_seed, int per_interleave = 4);
  int h = new_clean(sector_seed);
  for (int u = 0; u < INTERLEAVES; u++)
    for (int e = 0; e < per_interleave; e++) corrupt(h, pos(u, rng.below(860)));
  return h;
endfunction

// Interleave 0 as in rt1, provisional after a miscorrection and recovered by
// plain k = 32 in the second pass. Interleave 1 holds x^400 g(x) on three of
// its 41 positions and has the other 38 as candidates, so trial 0 lands on
// the wrong codeword with 2d - k = 38 and is accepted outright. The CRC then
// fails again after the second pass.
function automatic int build_reopen_crc(int sector_seed);
  int h = new_clean(sector_seed);
  int g[RS_PARITY + 1];
  for (int i = 0; i < 40; i++) begin
    mark(h, pos(0, 10 * i + 3), 0, 1'b1);
    if (i < 5) corrupt(h, pos(0, 10 * i + 3));
  end
  corrupt(h, pos(0, 500));
  rs_generator(g);
  foreach (g[i]) begin
    int j = RS_N - 1 - (400 + i);
    if (i < 3) corrupt(h, pos(1, j), g[i]);
    else mark(h, pos(1, j), 0, 1'b1);
  end
  return h;
endfunction

// Interleaves 0 to 2 correct 15 errors each at their own indices, which gives
// interleave 3 90 suspects at window 3. Its 25 errors lie on the 26 lowest
// suspects, so only the suspect entry k = 36 accepts it.
function automatic int build_suspect_cap(int sector_seed);
  int h = new_clean(sector_seed);
  int errors = 0;
  for (int u = 0; u < 3; u++)
    for (int i = 0; i < 15; i++) corrupt(h, pos(u, 20 * i + 100 + 5 * u));
  for (int i = 0; i < 5 && errors < 25; i++)
    for (int u = 0; u < 3 && errors < 25; u++)
      for (int j = 20 * i + 99 + 5 * u; j <= 20 * i + 100 + 5 * u && errors < 25; j++) begin
        corrupt(h, pos(3, j));
        errors++;
      end
  return h;
endfunction

// TESTS
task automatic test_random(int snr, int sectors, bit reconfigure);
  void'($value$plusargs("SNR=%d", snr));
  void'($value$plusargs("SECTORS=%d", sectors));
  max_cycles = longint'(sectors) * 100_000;
  sink.mode = READY_RANDOM;
  sink.percent = 70;
  for (int i = 0; i < sectors; i++) begin
    tcr_retry_play p;
    int cap = rng.chance(70) ? 40 : rng.range(16, 63);
    pace_e pace = rng.chance(60) ? PACE_CHANNEL : PACE_MIXED;
    p = play_of(new_read(seed * 1000 + i, snr), cap, pace);
    p.gap_before = rng.chance(50) ? 0 : rng.below(30_000);
    send(p);
    // configuration writes that land in mid-capture or mid-decode
    if (reconfigure && rng.chance(30)) begin
      cycles(rng.below(4000));
      case (rng.below(3))
        0: set_cfg(rng.range(0, 6), rng.below(4));
        1: reg_write(RA_TRIAL + 8'(4 * rng.below(8)), rng.below(64) | (rng.below(2) << 8));
        default: default_table();
      endcase
    end
    if (i == sectors / 2) sink.mode = READY_BURSTS;
  end
endtask

// Sectors of every kind back to back, with protocol errors, aborts, resets,
// enable changes and configuration writes in between.
task automatic test_mix(int sectors);
  pace_e paces[] = '{PACE_CHANNEL, PACE_DENSE, PACE_SPARSE, PACE_MIXED};
  void'($value$plusargs("SECTORS=%d", sectors));
  max_cycles = longint'(sectors) * 40_000;
  sink.mode = READY_RANDOM;
  sink.percent = 50;
  for (int i = 0; i < sectors; i++) begin
    tcr_retry_play p;
    int kind = rng.below(100);
    int h;
    case (rng.below(5))
      0: h = build_rt1(seed * 1000 + i, rng.chance(30));
      1: h = build_rt3(seed * 1000 + i);
      2: h = build_window(seed * 1000 + i);
      default: h = build_easy(seed * 1000 + i, rng.below(12));
    endcase
    p = play_of(h, rng.chance(80) ? 40 : rng.below(64), paces[rng.below(4)]);
    p.gap_before = rng.chance(60) ? 0 : rng.below(6000);
    if (kind < 10) p.last_at = rng.below(LAST_SYM);
    else if (kind < 15) p.last_at = -1;
    else if (kind < 25) begin
      p.length = 1 + rng.below(LAST_SYM);
      p.last_at = -1;
    end else if (kind < 32) begin
      p.abort_at = rng.below(SECTOR_SYMS);
      p.abort_with_symbol = rng.chance(50);
    end else if (kind < 35) begin
      p.length = 1;
      p.last_at = 0;
    end
    send(p);
    cycles(rng.below(5000));
    case (rng.below(20))
      0: reset_for(1 + rng.below(3));
      1: reg_write(RA_CTRL, 0);
      2, 3: reg_write(RA_CTRL, 1);
      4: set_cfg(rng.range(0, 6), rng.below(4));
      5: reg_write(RA_TRIAL + 8'(4 * rng.below(8)), rng.below(64) | (rng.below(2) << 8));
      6: reg_write(RA_TRIAL_COUNT, rng.below(16));
      7: default_table();
      8: sink.mode = ready_e'(rng.below(3));
      default: ;
    endcase
    if (rng.chance(5)) wait_drained();
  end
  reg_write(RA_CTRL, 1);
  sink.mode = READY_ALWAYS;
endtask

task automatic test_rt1();
  tcr_retry_play p;
  // trial 0 provisional, reopened, plain 32 accepted in the second pass
  p = play_of(build_rt1(seed * 10 + 1, 1'b0));
  expect_status(p, 1'b0, 6, 32, 2, 5);
  send(p);
  // every table entry fails after the reopen
  p = play_of(build_rt1(seed * 10 + 2, 1'b1));
  expect_status(p, 1'b1, 0, 0, 2, 12);
  send(p);
endtask

task automatic test_rt2();
  tcr_retry_play p;
  p = play_of(build_rt2(seed * 10 + 1));
  expect_status(p, 1'b0, 41, 40, 1, 4);
  send(p);
  wait_played();
  // A table that starts with a plain k = 0 entry
  reg_write(RA_TRIAL, 0);
  p = play_of(build_rt2(seed * 10 + 2));
  expect_status(p, 1'b0, 41, 40, 1, 4);
  send(p);
endtask

task automatic test_rt3();
  tcr_retry_play p;
  int k[] = '{36, 36};
  bit suspect[] = '{1'b1, 1'b0};
  set_table(2, k, suspect);
  p = play_of(build_rt3(seed * 10 + 1));
  expect_status(p, 1'b0, 51, 36, 1, 6);
  send(p);
  wait_played();
  default_table();
  p = play_of(build_rt3(seed * 10 + 2));
  expect_status(p, 1'b0, 51, 32, 1, 5);
  send(p);
endtask

task automatic test_rt4();
  tcr_retry_play p;
  int h = build_rt4(seed * 10 + 1);
  if (tcr_rm_channel_fail(h, 20) != 0) fail("model: the channel fails the cap 20 sector");
  p = play_of(h, 20);
  expect_status(p, 1'b0, 11, 20, 1, 4);
  send(p);
  p = play_of(build_rt4(seed * 10 + 2), 40);
  expect_status(p, 1'b0, 11, 32, 2, 5);
  send(p);
  p = play_of(build_rt4(seed * 10 + 3), 55);
  expect_status(p, 1'b0, 11, 32, 2, 5);
  send(p);
  p = play_of(build_rt4(seed * 10 + 4), 0);
  expect_status(p, 1'b0, 11, 0, 1, 4);
  send(p);
endtask

task automatic test_rt5();
  tcr_retry_play p;
  // channel reset: a new first symbol right after the fragment
  p = play_of(build_easy(seed * 10 + 1));
  p.length = 1000;
  p.last_at = -1;
  send(p);
  p = play_of(build_rt1(seed * 10 + 2, 1'b0));
  expect_outcome(p, 1'b0);
  send(p);
  // tap disabled: the fragment stops, the next sector comes later
  p = play_of(build_easy(seed * 10 + 3), 40, PACE_CHANNEL);
  p.length = 1500;
  p.last_at = -1;
  send(p);
  p = play_of(build_rt2(seed * 10 + 4), 40, PACE_CHANNEL);
  p.gap_before = 300;
  expect_outcome(p, 1'b0);
  send(p);
endtask

task automatic test_table_range();
  tcr_retry_play p;
  int k[] = '{63, 45, 62, 41, 36, 63, 30, 20};
  bit suspect[] = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0};
  int margins[] = '{0, 2, 4, 7, 15};
  set_table(8, k, suspect);
  foreach (margins[m]) begin
    wait_played();
    set_cfg(margins[m], 1);
    send(play_of(build_rt1(seed * 100 + 10 * m + 1, 1'b0)));
    send(play_of(build_rt3(seed * 100 + 10 * m + 2)));
    send(play_of(build_rt4(seed * 100 + 10 * m + 3), 30));
    send(play_of(new_read(seed * 100 + 10 * m + 4, SNR_FAIL)));
  end
  // count above 8 and count 0
  wait_played();
  set_cfg(4, 1);
  reg_write(RA_TRIAL_COUNT, 15);
  send(play_of(build_rt1(seed * 100 + 91, 1'b0)));
  wait_played();
  reg_write(RA_TRIAL_COUNT, 0);
  send(play_of(build_rt1(seed * 100 + 92, 1'b0)));
endtask

task automatic test_window();
  for (int w = 0; w < 4; w++) begin
    tcr_retry_play p;
    wait_drained();
    set_cfg(int'(MARGIN_DEFAULT), w);
    p = play_of(build_window(seed * 10 + w));
    if (w == 0 || w == 3) expect_status(p, 1'b1, 18, 0, 2, 15);
    else expect_status(p, 1'b0, 40, 36, 1, 10);
    send(p);
    send(play_of(build_rt3(seed * 10 + 5 + w)));
  end
endtask

task automatic test_erasures_40();
  tcr_retry_play p;
  int h = new_clean(seed * 10 + 1);
  for (int u = 0; u < INTERLEAVES; u++)
    for (int i = 0; i < 40; i++) mark(h, pos(u, 21 * i + u), rng.below(16), 1'b1);
  p = play_of(h);
  expect_status(p, 1'b0, 0, 160, 1, 4);
  send(p);
  h = new_clean(seed * 10 + 2);
  for (int u = 0; u < INTERLEAVES; u++)
    for (int i = 0; i < 40; i++) begin
      mark(h, pos(u, 21 * i + u), rng.below(16), 1'b1);
      corrupt(h, pos(u, 21 * i + u));
    end
  p = play_of(h);
  expect_status(p, 1'b0, 160, 160, 1, 4);
  send(p);
endtask

task automatic test_pad_check();
  tcr_retry_play p;
  int h = new_clean(seed * 10 + 1);
  corrupt(h, 3276, 'h3);  // pad bits of symbol 3,276
  for (int q = 3277; q < 3280; q++) corrupt(h, q);
  for (int q = 3280; q < SECTOR_SYMS; q += 9) corrupt(h, q);
  corrupt(h, LAST_SYM);
  p = play_of(h);
  expect_outcome(p, 1'b0);
  send(p);
  // the same as candidates, and check symbols only
  h = new_clean(seed * 10 + 2);
  for (int q = 3276; q < 3280; q++) begin
    mark(h, q, 0, 1'b1);
    corrupt(h, q);
  end
  for (int q = 3280; q < 3300; q++) begin
    mark(h, q, 3, 1'b1);
    corrupt(h, q);
  end
  p = play_of(h);
  expect_outcome(p, 1'b0);
  send(p);
  h = new_clean(seed * 10 + 3);
  for (int q = 3280; q < SECTOR_SYMS; q += 5) corrupt(h, q);
  p = play_of(h, 40, PACE_CHANNEL);
  expect_outcome(p, 1'b0);
  send(p);
endtask

task automatic test_protocol();
  tcr_retry_play p;
  // last early
  p = play_of(build_easy(seed * 10 + 1));
  p.last_at = 2000;
  send(p);
  send(play_of(build_easy(seed * 10 + 2), 40, PACE_CHANNEL));
  // last missing
  p = play_of(build_easy(seed * 10 + 3));
  p.last_at = -1;
  send(p);
  send(play_of(build_easy(seed * 10 + 4)));
  // first in mid-sector
  p = play_of(build_easy(seed * 10 + 5), 40, PACE_SPARSE);
  p.length = 2500;
  p.last_at = -1;
  send(p);
  p = play_of(build_easy(seed * 10 + 6));
  expect_outcome(p, 1'b0);
  send(p);
  // first with last
  p = play_of(build_easy(seed * 10 + 7));
  p.length = 1;
  p.last_at = 0;
  send(p);
  p = play_of(build_easy(seed * 10 + 8));
  p.gap_before = 5;
  expect_outcome(p, 1'b0);
  send(p);
  // first with last right after a first symbol
  p = play_of(build_easy(seed * 10 + 9));
  p.length = 1;
  p.last_at = -1;
  send(p);
  p = play_of(build_easy(seed * 10 + 10));
  p.length = 1;
  p.last_at = 0;
  send(p);
  p = play_of(build_easy(seed * 10 + 11), 40, PACE_MIXED);
  expect_outcome(p, 1'b0);
  send(p);
endtask

task automatic test_abort();
  tcr_retry_play p;
  // without a symbol
  p = play_of(build_easy(seed * 10 + 1));
  p.abort_at = 1000;
  send(p);
  send(play_of(build_easy(seed * 10 + 2)));
  // with a symbol
  p = play_of(build_easy(seed * 10 + 3), 40, PACE_CHANNEL);
  p.abort_at = 2000;
  p.abort_with_symbol = 1'b1;
  send(p);
  send(play_of(build_easy(seed * 10 + 4)));
  // with the first symbol, which still starts a sector
  p = play_of(build_easy(seed * 10 + 5));
  p.abort_at = 0;
  p.abort_with_symbol = 1'b1;
  send(p);
  // The fragment's slot is still busy at the next first symbol, so that
  // sector waits until the other slot is free.
  p = play_of(build_easy(seed * 10 + 6));
  p.gap_before = 3000;
  expect_outcome(p, 1'b0);
  send(p);
  // with the last symbol
  p = play_of(build_easy(seed * 10 + 7));
  p.abort_at = LAST_SYM;
  p.abort_with_symbol = 1'b1;
  send(p);
  // with the first symbol of the next sector, which takes the other slot
  p = play_of(build_easy(seed * 10 + 10));
  p.length = 1200;
  p.last_at = -1;
  send(p);
  p = play_of(build_easy(seed * 10 + 11));
  p.abort_on_first = 1'b1;
  expect_outcome(p, 1'b0);
  send(p);
  wait_drained();
  // in idle
  p = play_of(build_easy(seed * 10 + 8));
  p.abort_at = 0;
  p.gap_before = 10;
  send(p);
  p = play_of(build_easy(seed * 10 + 9), 40, PACE_SPARSE);
  expect_outcome(p, 1'b0);
  send(p);
endtask

task automatic test_overrun();
  tcr_retry_play p;
  sink.mode = READY_NEVER;
  send(play_of(build_easy(seed * 10 + 1)));
  send(play_of(build_rt1(seed * 10 + 2, 1'b0)));
  send(play_of(build_easy(seed * 10 + 3)));  // dropped
  p = play_of(build_easy(seed * 10 + 4));  // dropped, and last early
  p.last_at = 100;
  send(p);
  wait_played();
  cycles(70_000);
  sink.mode = READY_ALWAYS;
  wait_drained();
  send(play_of(build_easy(seed * 10 + 5)));  // overrun_before
  send(play_of(build_easy(seed * 10 + 6)));
  wait_drained();

  // The flag passes over a sector that is aborted.
  sink.mode = READY_NEVER;
  send(play_of(build_easy(seed * 10 + 7)));
  send(play_of(build_easy(seed * 10 + 8)));
  send(play_of(build_easy(seed * 10 + 9)));  // dropped
  wait_played();
  cycles(5000);
  sink.mode = READY_ALWAYS;
  wait_drained();
  p = play_of(build_easy(seed * 10 + 10));
  p.abort_at = 300;
  send(p);
  send(play_of(build_easy(seed * 10 + 11)));  // overrun_before
  wait_drained();

  // A first symbol with last drops the fragment in the other slot, and with
  // both slots busy in that cycle it gives both events. The next sector takes
  // the fragment's slot and the overrun flag.
  sink.mode = READY_NEVER;
  send(play_of(build_easy(seed * 10 + 12)));
  p = play_of(build_easy(seed * 10 + 13));
  p.length = 2000;
  p.last_at = -1;
  send(p);
  p = play_of(build_easy(seed * 10 + 14));
  p.length = 1;
  p.last_at = 0;
  send(p);
  wait_played();
  p = play_of(build_easy(seed * 10 + 15));
  p.start_cycle = bus.cycle + 5;
  send(p);
  wait_played();
  cycles(2000);
  sink.mode = READY_ALWAYS;
  wait_drained();
  p = play_of(build_easy(seed * 10 + 16));
  expect_outcome(p, 1'b0);
  send(p);
endtask

task automatic test_backpressure();
  sink.mode = READY_BURSTS;
  sink.burst_cycles = 12_000;
  for (int i = 0; i < 12; i++) begin
    tcr_retry_play p = play_of(i % 3 == 2 ? build_rt1(seed * 100 + i, 1'b0) :
                                   build_easy(seed * 100 + i, 6), 40, PACE_CHANNEL);
    p.gap_before = rng.chance(70) ? 0 : rng.below(8000);
    send(p);
  end
  wait_played();
  sink.mode = READY_RANDOM;
  sink.percent = 20;
  for (int i = 0; i < 4; i++) send(play_of(build_easy(seed * 100 + 50 + i), 40, PACE_DENSE));
endtask

task automatic test_reset_capture();
  tcr_retry_play p;
  send(play_of(build_easy(seed * 10 + 1)));
  p = play_of(build_easy(seed * 10 + 2));
  send(p);
  while (driver.played < 1) @(posedge clk);
  cycles(1500);
  reset_for(3);
  wait_played();
  p = play_of(build_easy(seed * 10 + 3));
  expect_outcome(p, 1'b0);
  send(p);
endtask

task automatic test_reset_decode();
  tcr_retry_play p;
  longint last;
  p = play_of(build_rt1(seed * 10 + 1, 1'b0));
  send(p);
  wait_played();
  cycles(200);
  reset_for(2);
  p = play_of(build_easy(seed * 10 + 2));
  expect_outcome(p, 1'b0);
  send(p);
  wait_drained();
  // in mid-output
  sink.mode = READY_RANDOM;
  sink.percent = 10;
  send(play_of(build_easy(seed * 10 + 3)));
  send(play_of(build_easy(seed * 10 + 4)));
  wait_played();
  while (!(bus.m_axis_tvalid === 1'b1)) @(posedge clk);
  cycles(300);
  reset_for(1);
  sink.mode = READY_ALWAYS;
  p = play_of(build_easy(seed * 10 + 5));
  expect_outcome(p, 1'b0);
  send(p);
endtask

task automatic test_first_cycle();
  tcr_retry_play p;
  bit [31:0] value;
  // a write and a first symbol in the first cycle after reset
  cycles(10);
  p = play_of(build_easy(seed * 10 + 1));
  p.start_cycle = bus.cycle + 3;
  expect_outcome(p, 1'b0);
  send(p);
  reset_for(3);
  reg_write(RA_TRIAL_COUNT, 2);
  wait_drained();
  // a read and a first symbol in the first cycle after reset
  p = play_of(build_rt1(seed * 10 + 2, 1'b0));
  p.start_cycle = bus.cycle + 2;
  expect_outcome(p, 1'b0);
  send(p);
  reset_for(2);
  reg_read(RA_TRIAL_COUNT, value);
  if (value != 32'(COUNT_DEFAULT)) fail("TRIAL_COUNT not at its reset value after reset");
endtask

task automatic test_full_rate();
  longint start;
  cycles(5);
  start = bus.cycle + 1;
  for (int i = 0; i < 8; i++) begin
    tcr_retry_play p = play_of(build_easy(seed * 100 + i, 8), 40, PACE_CHANNEL);
    p.start_cycle = start + longint'(i) * CHANNEL_PERIOD;
    expect_outcome(p, 1'b0);
    send(p);
  end
  wait_drained();
  if (scoreboard.dropped != 0) fail("sectors dropped at full rate");
  if (scoreboard.latency_checked != 8)
    fail($sformatf("%0d of 8 sectors timed alone", scoreboard.latency_checked));
endtask

task automatic test_enable();
  tcr_retry_play p;
  reg_write(RA_CTRL, 0);
  send(play_of(build_easy(seed * 10 + 1)));
  p = play_of(build_easy(seed * 10 + 2));  // first with last, no error when disabled
  p.length = 1;
  p.last_at = 0;
  send(p);
  // enabled in mid-sector: the rest of that sector is ignored
  p = play_of(build_easy(seed * 10 + 3));
  send(p);
  while (driver.played < 2) @(posedge clk);
  cycles(1000);
  reg_write(RA_CTRL, 1);
  wait_played();
  // disabled in mid-sector: the sector in progress completes
  p = play_of(build_easy(seed * 10 + 4));
  expect_outcome(p, 1'b0);
  send(p);
  cycles(1500);
  reg_write(RA_CTRL, 0);
  wait_played();
  send(play_of(build_easy(seed * 10 + 5)));
  wait_played();
  reg_write(RA_CTRL, 1);
  p = play_of(build_easy(seed * 10 + 6));
  expect_outcome(p, 1'b0);
  send(p);
endtask

// The sink holds a tlast beat until the access cycle of a clearing write.
task automatic clear_at_tlast(bit [7:0] addr);
  bit [31:0] value;
  while (!(bus.m_axis_tvalid === 1'b1 && bus.m_axis_tlast === 1'b1)) @(posedge clk);
  fork
    apb.write(addr, 0);
    begin
      @(posedge clk);
      hold_last <= 1'b0;
      @(posedge clk);
      hold_last <= 1'b1;
    end
  join
  reg_read(addr, value);
  if (value == 0) fail($sformatf("counter at 0x%02h lost the update of its clearing cycle", addr));
endtask

task automatic test_registers();
  bit [31:0] value;
  bit [31:0] data;
  bit error;
  longint start;
  tcr_retry_play p;
  int bad[] = '{'h18, 'h1C, 'h58, 'h5C, 'h80, 'hFC, 'h01, 'h05, 'h12, 'h23, 'h43, 'h57};


  read_all_registers();

  // RW with every strobe pattern
  for (int strb = 0; strb < 16; strb++) begin
    reg_write(RA_RETRY_CFG, rng.next(), 4'(strb));
    reg_read(RA_RETRY_CFG, value);
    reg_write(RA_TRIAL + 8'(4 * (strb % 8)), rng.next(), 4'(strb));
    reg_read(RA_TRIAL + 8'(4 * (strb % 8)), value);
    reg_write(RA_TRIAL_COUNT, rng.next(), 4'(strb));
    reg_write(RA_CTRL, rng.next(), 4'(strb));
    reg_read(RA_CTRL, value);
  end
  read_all_registers();
  reg_write(RA_CTRL, 1);

  // read-only, errors and misaligned accesses
  reg_write(RA_ID, 0);
  reg_write(RA_STATUS, 32'hFFFF_FFFF);
  foreach (bad[i]) begin
    apb.access(1'b1, 8'(bad[i]), 0, 4'hF, value, error);
    apb.access(1'b0, 8'(bad[i]), 0, 4'h0, value, error);
  end
  read_all_registers();
  default_table();

  // counters and sticky bits from traffic
  send(play_of(build_easy(seed * 10 + 1)));
  p = play_of(build_rt1(seed * 10 + 2, 1'b0));
  send(p);
  wait_drained();
  read_all_registers();
  for (int addr = RA_CNT_CAPTURED; addr <= RA_CNT_TRIALS; addr += 4) reg_write(8'(addr), 0);
  reg_write(RA_EVT_STICKY, 3);
  read_all_registers();

  // STATUS in the cycle of a first symbol, and CNT_CAPTURED cleared in the
  // cycle of the last symbol
  start = bus.cycle + 10;
  p = play_of(build_easy(seed * 10 + 3));
  p.start_cycle = start;
  send(p);
  reg_read_at(start, RA_STATUS, value);
  reg_write_at(start + LAST_SYM, RA_CNT_CAPTURED, 0);
  reg_read(RA_CNT_CAPTURED, value);
  if (value != 1) fail($sformatf("CNT_CAPTURED %0d after a clear in its update cycle", value));
  wait_drained();

  // EVT_STICKY.protocol written in the cycle of the event
  start = bus.cycle + 10;
  p = play_of(build_easy(seed * 10 + 4));
  p.start_cycle = start;
  p.last_at = 100;
  send(p);
  reg_write_at(start + 100, RA_EVT_STICKY, 2);
  reg_read(RA_EVT_STICKY, value);
  if (value[1] != 1'b1) fail("EVT_STICKY.protocol cleared in the cycle of the event");
  wait_played();

  // CNT_DROPPED and EVT_STICKY.overrun in the cycle of an overrun
  sink.mode = READY_NEVER;
  send(play_of(build_easy(seed * 10 + 5)));
  send(play_of(build_easy(seed * 10 + 6)));
  wait_played();
  start = bus.cycle + 10;
  p = play_of(build_easy(seed * 10 + 7));
  p.start_cycle = start;
  send(p);
  reg_write_at(start, RA_CNT_DROPPED, 0);
  reg_read(RA_CNT_DROPPED, value);
  if (value != 1) fail($sformatf("CNT_DROPPED %0d after a clear in its update cycle", value));
  wait_played();
  p = play_of(build_easy(seed * 10 + 8));
  p.start_cycle = bus.cycle + 10;
  send(p);
  reg_write_at(p.start_cycle, RA_EVT_STICKY, 1);
  reg_read(RA_EVT_STICKY, value);
  if (value[0] != 1'b1) fail("EVT_STICKY.overrun cleared in the cycle of the event");
  read_all_registers();

  // delivery counters cleared in the cycle of a tlast acceptance
  hold_last <= 1'b1;
  sink.mode = READY_ALWAYS;
  clear_at_tlast(RA_CNT_DELIVERED);
  clear_at_tlast(RA_CNT_TRIALS);
  send(play_of(build_rt1(seed * 10 + 10, 1'b0)));
  clear_at_tlast(RA_CNT_RECOVERED);
  send(play_of(build_rt1(seed * 10 + 11, 1'b1)));
  clear_at_tlast(RA_CNT_FAILED);
  hold_last <= 1'b0;
  wait_drained();
  read_all_registers();

  // STATUS.decode busy, known to be high from DECODE_START_MAX after the
  // last symbol until the cycle before the decode ends
  start = bus.cycle + 10;
  p = play_of(build_rt1(seed * 10 + 12, 1'b1));
  p.start_cycle = start;
  send(p);
  reg_read_at(start + LAST_SYM + 100, RA_STATUS, value);
  @(negedge clk);
  while (bus.m_axis_tvalid !== 1'b1) @(negedge clk);
  if (bus.cycle - 1 > start + LAST_SYM + 100 && value[2] !== 1'b1)
    fail($sformatf("STATUS 0x%0h in mid-decode", value));
  @(posedge clk);
  wait_drained();

  // STATUS while sectors are held
  sink.mode = READY_NEVER;
  send(play_of(build_easy(seed * 10 + 9)));
  wait_played();
  cycles(3000);
  reg_read(RA_STATUS, value);
  if (value[1:0] != 2'b01) fail($sformatf("STATUS 0x%0h with one sector held", value));
  sink.mode = READY_ALWAYS;
endtask

task automatic test_retry_gain();
  int sectors = 20;
  int snr = SNR_MID;
  void'($value$plusargs("SECTORS=%d", sectors));
  void'($value$plusargs("SNR=%d", snr));
  max_cycles = longint'(sectors) * 80_000 + 100_000;
  scoreboard.with_channel = 1'b1;
  for (int i = 0; i < sectors; i++) begin
    send(play_of(new_read(seed * 100_000 + i, snr), 40, PACE_CHANNEL));
    wait_drained();
  end
  $display("RETRY GAIN snr %0d sectors %0d channel failures %0d retry failures %0d worst decode %0d cycles",
           snr, sectors, scoreboard.channel_failures, scoreboard.failed, scoreboard.worst_latency);
endtask

task automatic test_reopen_crc();
  send(play_of(build_reopen_crc(seed * 10 + 1)));
  wait_played();
  // the same with the reopened interleave left open
  reg_write(RA_TRIAL_COUNT, 0);
  send(play_of(build_reopen_crc(seed * 10 + 2)));
  wait_played();
  default_table();
endtask

task automatic test_suspect_cap();
  set_cfg(int'(MARGIN_DEFAULT), 3);
  send(play_of(build_suspect_cap(seed * 10 + 1)));
  send(play_of(build_suspect_cap(seed * 10 + 2), 40, PACE_CHANNEL));
  wait_played();
  // at window 1 the same sector has 30 suspects
  set_cfg(int'(MARGIN_DEFAULT), 1);
  send(play_of(build_suspect_cap(seed * 10 + 3)));
endtask

// COUNTER PRESET
// A write clears a counter and no traffic reaches 2^32 events, so the
// testbench loads the counters itself. The counter vector of u_regs is forced
// and released at once in the first cycle after a reset, which leaves the
// preset in the flops. Its bound checker compares nothing across the last
// reset edge, so it sees no change without an update. Read back at once, so
// a preset that did not reach the flops fails here.
logic [COUNTERS-1:0][APB_DATA_W-1:0] counter_preset;  // static, as force takes no automatic

task automatic preset_counters(bit [31:0] values[COUNTERS]);
  foreach (values[i]) counter_preset[i] = values[i];
  reset_for(2);
  @(negedge clk);
  force u_dut.u_regs.counter = counter_preset;
  release u_dut.u_regs.counter;
  foreach (values[i]) scoreboard.regs.counter[i] = values[i];
  @(posedge clk);
  foreach (values[i]) expect_counter(counter_e'(i), values[i], "preset");
endtask

function automatic bit [7:0] counter_address(counter_e which);
  return RA_CNT_CAPTURED + 8'(4 * int'(which));
endfunction

task automatic expect_counter(counter_e which, bit [31:0] want, string what);
  bit [31:0] value;
  reg_read(counter_address(which), value);
  if (value != want)
    fail($sformatf("%s: %s reads 0x%08h, expected 0x%08h", what, which.name(), value, want));
endtask

task automatic expect_counters(bit [31:0] want[COUNTERS], string what);
  foreach (want[i]) expect_counter(counter_e'(i), want[i], what);
endtask

localparam bit [31:0] COUNTER_TOP = 32'hFFFF_FFFF;

// Counts per specification: an easy sector is 4 trials of trial 0, rt1 is
// recovered in 5 trials and its hopeless variant fails after 12.
task automatic test_counter_saturation();
  tcr_retry_play p;
  longint start;

  // one step below the top, CNT_FAILED at it, CNT_TRIALS 2 below
  preset_counters('{COUNTER_TOP - 1, COUNTER_TOP - 1, COUNTER_TOP, COUNTER_TOP - 1,
                    COUNTER_TOP - 1, COUNTER_TOP - 2});

  // CNT_TRIALS crosses the top with a step of 4
  p = play_of(build_easy(seed * 10 + 1));
  expect_outcome(p, 1'b0);
  send(p);
  wait_drained();
  expect_counters('{COUNTER_TOP, COUNTER_TOP, COUNTER_TOP, COUNTER_TOP - 1, COUNTER_TOP - 1,
                    COUNTER_TOP}, "first sector");

  // increments at the top
  p = play_of(build_rt1(seed * 10 + 2, 1'b0));
  expect_status(p, 1'b0, 6, 32, 2, 5);
  send(p);
  p = play_of(build_rt1(seed * 10 + 3, 1'b1));
  expect_status(p, 1'b1, 0, 0, 2, 12);
  send(p);
  p = play_of(build_rt1(seed * 10 + 4, 1'b0));
  expect_status(p, 1'b0, 6, 32, 2, 5);
  send(p);
  wait_drained();
  expect_counters('{COUNTER_TOP, COUNTER_TOP, COUNTER_TOP, COUNTER_TOP, COUNTER_TOP - 1,
                    COUNTER_TOP}, "recovered and failed sectors at the top");

  // CNT_DROPPED reaches the top, holds there, and a clear in the cycle of
  // the next overrun leaves that overrun
  sink.mode = READY_NEVER;
  send(play_of(build_easy(seed * 10 + 5)));
  send(play_of(build_easy(seed * 10 + 6)));
  send(play_of(build_easy(seed * 10 + 7)));
  wait_played();
  expect_counter(CNT_DROPPED, COUNTER_TOP, "first overrun");
  send(play_of(build_easy(seed * 10 + 8)));
  wait_played();
  expect_counter(CNT_DROPPED, COUNTER_TOP, "overrun at the top");
  start = bus.cycle + 10;
  p = play_of(build_easy(seed * 10 + 9));
  p.start_cycle = start;
  send(p);
  reg_write_at(start, RA_CNT_DROPPED, 0);
  expect_counter(CNT_DROPPED, 1, "clear in the cycle of an overrun at the top");
  wait_played();
  sink.mode = READY_ALWAYS;
  wait_drained();
  expect_counters('{COUNTER_TOP, COUNTER_TOP, COUNTER_TOP, COUNTER_TOP, 1, COUNTER_TOP},
                  "held sectors delivered at the top");

  // clears in the update cycles of CNT_CAPTURED and CNT_TRIALS at the top
  hold_last <= 1'b1;
  start = bus.cycle + 10;
  p = play_of(build_easy(seed * 10 + 10));
  p.start_cycle = start;
  expect_outcome(p, 1'b0);
  send(p);
  reg_write_at(start + LAST_SYM, RA_CNT_CAPTURED, 0);
  expect_counter(CNT_CAPTURED, 1, "clear in the cycle of the last symbol at the top");
  while (!(bus.m_axis_tvalid === 1'b1 && bus.m_axis_tlast === 1'b1)) @(posedge clk);
  fork
    apb.write(RA_CNT_TRIALS, 0);
    begin
      @(posedge clk);
      hold_last <= 1'b0;
    end
  join
  expect_counter(CNT_TRIALS, 4, "clear in the cycle of a tlast acceptance at the top");
  wait_drained();

  // Any write clears, with any data and strobes.
  apb.write(RA_CNT_DELIVERED, COUNTER_TOP);
  apb.write(RA_CNT_FAILED, 32'h1234_5678, 4'h0);
  apb.write(RA_CNT_RECOVERED, 0, 4'h1);
  apb.write(RA_CNT_CAPTURED, COUNTER_TOP, 4'h8);
  apb.write(RA_CNT_DROPPED, 32'h8000_0000);
  apb.write(RA_CNT_TRIALS, 0);
  expect_counters('{0, 0, 0, 0, 0, 0}, "cleared from the top");

  // counting restarts from zero
  p = play_of(build_rt1(seed * 10 + 11, 1'b0));
  expect_status(p, 1'b0, 6, 32, 2, 5);
  send(p);
  wait_drained();
  expect_counters('{1, 1, 0, 1, 0, 5}, "after the clear");
endtask

// APB ACROSS THE END OF RESET
// The setup phase is the last cycle of a three-cycle reset and the access
// phase the first cycle after it. The reset cycle must show pready low and
// prdata 0, and the access must complete without a wait state.
task automatic access_across_reset(bit write, bit [7:0] addr, bit [31:0] data,
                                   output bit [31:0] rdata);
  bit error;
  fork
    reset_for(3);
    begin
      cycles(2);
      fork
        apb.access(write, addr, data, 4'hF, rdata, error);
        begin
          @(negedge clk);
          if (bus.rst_n !== 1'b0 || bus.psel !== 1'b1 || bus.penable !== 1'b0)
            $fatal(1, "setup phase not placed in the last reset cycle");
          if (bus.pready !== 1'b0 || bus.prdata !== '0)
            fail($sformatf("pready %b prdata 0x%08h in the setup phase in reset, APB %s of 0x%02h",
                           bus.pready, bus.prdata, write ? "write" : "read", addr));
          @(negedge clk);
          if (bus.rst_n !== 1'b1 || bus.psel !== 1'b1 || bus.penable !== 1'b1)
            $fatal(1, "access phase not placed in the first cycle after reset");
          if (bus.pready !== 1'b1 || bus.pslverr !== 1'b0)
            fail($sformatf("pready %b pslverr %b in the first cycle after reset, APB %s of 0x%02h",
                           bus.pready, bus.pslverr, write ? "write" : "read", addr));
        end
      join
    end
  join
  if (error) fail($sformatf("pslverr on the access at 0x%02h across reset", addr));
endtask

task automatic test_reset_apb_setup();
  bit [31:0] value;
  bit [31:0] cfg_reset = 32'(MARGIN_DEFAULT) | (32'(WINDOW_DEFAULT) << CFG_WINDOW_LSB);
  tcr_retry_play p;

  // reads return reset values
  set_cfg(5, 3);
  reg_write(RA_TRIAL_COUNT, 3);
  access_across_reset(1'b0, RA_RETRY_CFG, 0, value);
  if (value != cfg_reset)
    fail($sformatf("RETRY_CFG 0x%08h across reset, reset value 0x%08h", value, cfg_reset));
  access_across_reset(1'b0, RA_TRIAL_COUNT, 0, value);
  if (value != 32'(COUNT_DEFAULT))
    fail($sformatf("TRIAL_COUNT %0d across reset, reset value %0d", value, COUNT_DEFAULT));
  access_across_reset(1'b0, RA_ID, 0, value);
  if (value != RETRY_ID) fail($sformatf("ID 0x%08h across reset", value));

  // a write takes effect
  access_across_reset(1'b1, RA_TRIAL_COUNT, 5, value);
  reg_read(RA_TRIAL_COUNT, value);
  if (value != 5) fail($sformatf("TRIAL_COUNT %0d after a write across reset, expected 5", value));

  // A CTRL write whose access phase meets a first symbol applies to the next
  // sector only, so the first one is captured and the second ignored.
  p = play_of(build_easy(seed * 10 + 1));
  p.start_cycle = bus.cycle + 3;
  expect_outcome(p, 1'b0);
  send(p);
  access_across_reset(1'b1, RA_CTRL, 0, value);
  send(play_of(build_easy(seed * 10 + 2)));
  wait_played();
  reg_write(RA_CTRL, 1);
  p = play_of(build_easy(seed * 10 + 3));
  expect_outcome(p, 1'b0);
  send(p);
  wait_drained();
  expect_counter(CNT_CAPTURED, 2, "sectors after a CTRL write across reset");
  expect_counter(CNT_DELIVERED, 2, "sectors after a CTRL write across reset");
endtask

task automatic run_test();
  case (test_name)
    "random_snr_high": test_random(SNR_HIGH, 10, 1'b0);
    "random_snr_mid": test_random(SNR_MID, 10, 1'b0);
    "random_snr_low": test_random(SNR_LOW, 10, 1'b0);
    "random_recover": test_random(SNR_RECOVER, 12, 1'b1);
    "rt1": test_rt1();
    "rt2": test_rt2();
    "rt3": test_rt3();
    "rt4": test_rt4();
    "rt5": test_rt5();
    "table_range": test_table_range();
    "mix": test_mix(40);
    "window": test_window();
    "erasures_40": test_erasures_40();
    "pad_check": test_pad_check();
    "protocol": test_protocol();
    "abort": test_abort();
    "overrun": test_overrun();
    "backpressure": test_backpressure();
    "reset_capture": test_reset_capture();
    "reset_decode": test_reset_decode();
    "first_cycle": test_first_cycle();
    "full_rate": test_full_rate();
    "enable": test_enable();
    "registers": test_registers();
    "retry_gain": test_retry_gain();
    "reopen_crc": test_reopen_crc();
    "suspect_cap": test_suspect_cap();
    "counter_saturation": test_counter_saturation();
    "reset_apb_setup": test_reset_apb_setup();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
endtask
