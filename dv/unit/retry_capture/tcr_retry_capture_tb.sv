// Unit testbench of the retry capture and rank lists against values computed here.
module tcr_retry_capture_tb;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  localparam int unsigned LAST = SECTOR_SYMS - 1;
  localparam int unsigned COMPLETE_WAIT = 8;  // last symbol to the complete pulse, at most

  // DUT
  logic             clk = 1'b0;
  logic             rst_n;
  logic             s_sym_valid;
  logic [SYM_W-1:0] s_sym_value;
  logic [REL_W-1:0] s_sym_score;
  logic             s_sym_cand;
  logic             s_sym_first;
  logic             s_sym_last;
  logic             s_sym_abort;
  logic [SEQ_W-1:0] s_sym_seq;
  logic [CAP_W-1:0] s_sym_cap;

  tcr_retry_cfg_if cfg_bus ();
  tcr_retry_rank_if rank_bus ();
  tcr_retry_slot_if slot_bus ();
  tcr_retry_mem_if mem_bus ();
  tcr_retry_evt_if evt_bus ();

  tcr_retry_capture dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_sym_valid(s_sym_valid),
      .s_sym_value(s_sym_value),
      .s_sym_score(s_sym_score),
      .s_sym_cand (s_sym_cand),
      .s_sym_first(s_sym_first),
      .s_sym_last (s_sym_last),
      .s_sym_abort(s_sym_abort),
      .s_sym_seq  (s_sym_seq),
      .s_sym_cap  (s_sym_cap),
      .cfg        (cfg_bus.capture),
      .rank       (rank_bus.capture),
      .slot       (slot_bus.capture),
      .mem        (mem_bus.capture),
      .evt        (evt_bus.capture)
  );

  tcr_retry_rank u_rank (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.rank)
  );

  always #5 clk = ~clk;

  // GF(2^10)
  function automatic int unsigned mul(int unsigned a, int unsigned b);
    int unsigned product = 0;
    for (int k = 0; k < SYM_W; k++) begin
      if (b[k]) product ^= a;
      a <<= 1;
      if (a[SYM_W]) a ^= GF_POLY;
    end
    return product;
  endfunction

  int unsigned alpha_pow[1023];  // alpha^n

  function automatic void fill_powers();
    alpha_pow[0] = 1;
    for (int n = 1; n < 1023; n++) alpha_pow[n] = mul(alpha_pow[n-1], 2);
  endfunction

  // SECTOR
  class sector_c;
    int unsigned value[SECTOR_SYMS];
    int unsigned score[SECTOR_SYMS];
    bit          cand [SECTOR_SYMS];
    int unsigned seq;
    int unsigned cap;
    retry_cfg_t  cfg;

    function new(int cand_pct, int unsigned cap_in);
      for (int p = 0; p < SECTOR_SYMS; p++) begin
        value[p] = $urandom_range(0, 1023);
        score[p] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 15) : 15;
        cand[p]  = $urandom_range(0, 99) < cand_pct;
      end
      seq = $urandom_range(0, 65535);
      cap = cap_in;
      cfg = retry_cfg_t'({$urandom(), $urandom(), $urandom()});
      cfg.enable = 1'b1;
    endfunction

    function automatic int unsigned key(int unsigned p);
      return (cand[p] ? 0 : 16) + score[p];
    endfunction

    // Stream bit n of the data symbols, each symbol MSB first.
    function automatic bit stream_bit(int unsigned n);
      int unsigned v = value[n/SYM_W];
      return v[SYM_W-1-(n%SYM_W)];
    endfunction
  endclass

  // SCOREBOARD
  int           errors = 0;
  int           passed = 0;
  int           failed = 0;
  logic [127:0] ram                [SLOTS][SLOT_WORDS];
  int           n_overrun = 0;
  int           n_protocol = 0;
  int           n_captured = 0;
  int           n_complete = 0;
  int           last_complete_slot;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_bus.wr_en) ram[mem_bus.wr_slot][mem_bus.wr_addr] <= mem_bus.wr_data;
      n_overrun += evt_bus.overrun;
      n_protocol += evt_bus.protocol;
      n_captured += evt_bus.captured;
      if (slot_bus.complete) begin
        n_complete++;
        last_complete_slot = slot_bus.complete_slot;
      end
    end
  end

  function automatic void expect_eq(string what, longint got, longint want);
    if (got != want) begin
      if (errors < 12) $display("%0t %s: %0d, expected %0d", $time, what, got, want);
      errors++;
    end
  endfunction

  task automatic check(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // DRIVER
  task automatic idle(int cycles);
    repeat (cycles) begin
      s_sym_valid = 1'b0;
      s_sym_first = 1'b0;
      s_sym_last  = 1'b0;
      s_sym_abort = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic drive(sector_c s, int p, bit first, bit last, bit abort = 1'b0);
    s_sym_valid = 1'b1;
    s_sym_value = SYM_W'(s.value[p]);
    s_sym_score = REL_W'(s.score[p]);
    s_sym_cand  = s.cand[p];
    s_sym_first = first;
    s_sym_last  = last;
    s_sym_abort = abort;
    s_sym_seq   = SEQ_W'(first ? s.seq : $urandom());
    s_sym_cap   = CAP_W'(first ? s.cap : $urandom());
    if (first) cfg_bus.cfg = s.cfg;
  endtask

  // Symbols from..to of a sector, with random gaps; the last symbol carries last.
  task automatic play(sector_c s, int from, int to, int gap_pct = 10);
    for (int p = from; p <= to; p++) begin
      while ($urandom_range(0, 99) < gap_pct) idle(1);
      drive(s, p, p == 0, p == LAST);
      @(negedge clk);
      if (p == 0) cfg_bus.cfg = retry_cfg_t'({$urandom(), $urandom(), $urandom()});
    end
    idle(1);
  endtask

  task automatic release_slot(int s);
    slot_bus.release_valid = 1'b1;
    slot_bus.release_slot  = SLOT_IDX_W'(s);
    @(negedge clk);
    slot_bus.release_valid = 1'b0;
  endtask

  // SECTOR CHECK
  function automatic void check_sector(sector_c s, int slot, bit overrun_flag);
    int unsigned cap = s.cap > CAP_MAX ? CAP_MAX : s.cap;

    expect_eq("busy", slot_bus.busy[slot], 1);
    expect_eq("seq", slot_bus.seq[slot], s.seq);
    expect_eq("overrun flag", slot_bus.overrun[slot], overrun_flag);
    if (slot_bus.cfg[slot] != s.cfg) expect_eq("cfg snapshot", 0, 1);

    // slot words, first stream bit of each byte at its MSB
    for (int w = 0; w < SLOT_WORDS; w++) begin
      logic [127:0] want;
      for (int b = 0; b < 128; b++) want[b^7] = s.stream_bit(128 * w + b);
      if (ram[slot][w] !== want) expect_eq($sformatf("slot word %0d", w), 0, 1);
    end

    // pad, CRC bit 31 first
    for (int b = 0; b < PAD_BITS; b++)
    expect_eq($sformatf("pad bit %0d", b), slot_bus.pad[slot][PAD_BITS-1-b], s.stream_bit(
              USER_BITS + b));

    for (int u = 0; u < INTERLEAVES; u++) begin
      int unsigned cands = 0;
      int unsigned order[$];

      // syndromes by direct evaluation, S_j = sum of r_i alpha^(j (n - 1 - i))
      for (int j = 0; j < RS_PARITY; j++) begin
        int unsigned syn = 0;
        for (int i = 0; i < RS_N; i++) begin
          int unsigned exponent = ((j + RS_FIRST_ROOT) * (RS_N - 1 - i)) % 1023;
          syn ^= mul(s.value[INTERLEAVES*i+u], alpha_pow[exponent]);
        end
        expect_eq($sformatf("interleave %0d S_%0d", u, j + 1), slot_bus.syn[slot][u][j], syn);
      end

      for (int i = 0; i < RS_N; i++) cands += s.cand[INTERLEAVES*i+u];
      expect_eq($sformatf("interleave %0d candidate limit", u), slot_bus.cand_limit[slot][u],
                cands < cap ? cands : cap);

      // rank list, a plain sort of the indices by (key, index)
      for (int i = 0; i < RS_N; i++) order.push_back(i);
      order.sort() with (s.key(INTERLEAVES * item + u) * 1024 + item);
      for (int r = 0; r < RANK_LEN; r++)
      expect_eq($sformatf("interleave %0d rank %0d", u, r), rank_bus.list[slot][u][r], order[r]);
    end
  endfunction

  task automatic abort_only();
    s_sym_valid = 1'b0;
    s_sym_first = 1'b0;
    s_sym_last  = 1'b0;
    s_sym_abort = 1'b1;
    @(negedge clk);
    s_sym_abort = 1'b0;
  endtask

  // The complete pulse of the expected slot within COMPLETE_WAIT cycles
  task automatic wait_complete(output bit seen, input int slot = -1);
    int count_then = n_complete;
    seen = 1'b0;
    repeat (COMPLETE_WAIT) begin
      @(negedge clk);
      if (n_complete != count_then) begin
        seen = 1'b1;
        if (slot >= 0) expect_eq("complete slot", last_complete_slot, slot);
        return;
      end
    end
  endtask

  // TESTS
  task automatic test_two_slots();
    sector_c a = new(5, 20);
    sector_c b = new(40, 63);
    bit seen;
    int captured = n_captured;
    play(a, 0, LAST - 1);
    drive(a, LAST, 1'b0, 1'b1);
    @(negedge clk);
    expect_eq("captured pulses", n_captured - captured, 1);
    idle(0);
    wait_complete(seen, 0);
    expect_eq("complete seen", seen, 1);
    check_sector(a, 0, 1'b0);
    play(b, 0, LAST, 0);
    wait_complete(seen, 1);
    expect_eq("complete seen", seen, 1);
    check_sector(b, 1, 1'b0);
    check_sector(a, 0, 1'b0);
    check("two_slots");
  endtask

  // Both slots busy: dropped with an overrun, the flag on the next sector.
  task automatic test_overrun();
    sector_c c = new(10, 40);
    sector_c d = new(10, 12);
    bit seen;
    int overruns = n_overrun;
    play(c, 0, 200);
    expect_eq("overrun pulses", n_overrun - overruns, 1);
    play(c, 201, LAST);
    wait_complete(seen);
    expect_eq("dropped sector completed", seen, 0);
    expect_eq("busy", slot_bus.busy, 2'b11);
    release_slot(0);
    expect_eq("busy after release", slot_bus.busy, 2'b10);
    play(d, 0, LAST);
    wait_complete(seen, 0);
    check_sector(d, 0, 1'b1);
    release_slot(1);
    check("overrun");
  endtask

  // Protocol errors free the slot and pass the overrun flag on.
  task automatic test_protocol();
    sector_c e = new(10, 30);
    sector_c f = new(10, 30);
    sector_c g = new(10, 30);
    sector_c x = new(10, 30);
    bit seen;
    int protocols = n_protocol;
    int overruns = n_overrun;

    // slot 0 holds d: a sector in slot 1 that ends early, then one without last
    play(e, 0, 500);
    drive(e, 501, 1'b0, 1'b1);
    @(negedge clk);
    expect_eq("last early", n_protocol - protocols, 1);
    idle(1);
    expect_eq("slot 1 freed", slot_bus.busy, 2'b01);
    play(e, 0, LAST - 1);
    drive(e, LAST, 1'b0, 1'b0);
    @(negedge clk);
    expect_eq("last missing", n_protocol - protocols, 2);
    idle(1);
    expect_eq("slot 1 freed", slot_bus.busy, 2'b01);

    // an overrun, then a sector that takes the flag and is cut by a first symbol
    play(x, 0, LAST);
    wait_complete(seen, 1);
    check_sector(x, 1, 1'b0);
    play(e, 0, 10);
    expect_eq("overrun", n_overrun - overruns, 1);
    abort_only();
    release_slot(0);
    release_slot(1);
    play(f, 0, 1000);
    expect_eq("f in slot 0", slot_bus.busy, 2'b01);
    play(g, 0, 0);
    expect_eq("first in mid-sector", n_protocol - protocols, 3);
    expect_eq("fragment slot freed, the new sector in the other", slot_bus.busy, 2'b10);
    play(g, 1, LAST);
    wait_complete(seen, 1);
    check_sector(g, 1, 1'b1);
    release_slot(1);

    // first with last, and symbols outside a sector
    drive(g, 0, 1'b1, 1'b1);
    @(negedge clk);
    expect_eq("first with last", n_protocol - protocols, 4);
    idle(1);
    expect_eq("first with last frees its slot", slot_bus.busy, 2'b00);
    play(g, 5, 100);
    expect_eq("symbols outside a sector", slot_bus.busy, 2'b00);
    check("protocol");
  endtask

  task automatic test_abort_and_enable();
    sector_c h = new(10, 30);
    sector_c k = new(10, 30);
    bit seen;
    int protocols = n_protocol;

    // abort with the first symbol of the next sector
    play(h, 0, 300);
    expect_eq("h in slot 0", slot_bus.busy, 2'b01);
    drive(k, 0, 1'b1, 1'b0, 1'b1);
    @(negedge clk);
    expect_eq("abort, no event", n_protocol - protocols, 0);
    expect_eq("new sector in the other slot", slot_bus.busy, 2'b10);
    play(k, 1, LAST);
    wait_complete(seen, 1);
    check_sector(k, 1, 1'b0);
    release_slot(1);

    // disabled: first symbols are ignored
    k.cfg.enable = 1'b0;
    play(k, 0, LAST);
    wait_complete(seen);
    expect_eq("disabled sector completed", seen, 0);
    expect_eq("disabled sector busy", slot_bus.busy, 2'b00);
    check("abort_and_enable");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    fill_powers();
    rst_n = 1'b0;
    s_sym_valid = 1'b0;
    s_sym_value = '0;
    s_sym_score = '0;
    s_sym_cand = 1'b0;
    s_sym_first = 1'b0;
    s_sym_last = 1'b0;
    s_sym_abort = 1'b0;
    s_sym_seq = '0;
    s_sym_cap = '0;
    cfg_bus.cfg = '0;
    slot_bus.release_valid = 1'b0;
    slot_bus.release_slot = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_two_slots();
    test_overrun();
    test_protocol();
    test_abort_and_enable();

    $display("retry_capture: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "retry_capture unit test failed");
    $finish;
  end

endmodule
