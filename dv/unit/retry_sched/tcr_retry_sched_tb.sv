// Unit testbench of the retry scheduler and trial engine.
module tcr_retry_sched_tb;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  localparam int unsigned FIELD = 1023;
  localparam int unsigned POLY = 'h409;
  localparam int unsigned DATA_INDICES = RS_K;  // indices that reach the CRC
  localparam longint TIMEOUT_CYCLES = 2_000_000;

  // DUT
  logic clk = 1'b0;
  logic rst_n;

  tcr_retry_rank_if rank_bus ();
  tcr_retry_slot_if slot_bus ();
  tcr_retry_wb_if wb_bus ();
  tcr_retry_evt_if evt_bus ();

  tcr_retry_sched dut (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.sched),
      .slot (slot_bus.sched),
      .wb   (wb_bus.sched),
      .evt  (evt_bus.sched)
  );

  always #5 clk = ~clk;

  // GF(2^10)
  int gf_exp[2*FIELD];
  int gf_log[FIELD+1];

  function automatic void gf_init();
    int x = 1;
    for (int i = 0; i < FIELD; i++) begin
      gf_exp[i] = x;
      gf_exp[i+FIELD] = x;
      gf_log[x] = i;
      x = x << 1;
      if ((x & (1 << SYM_W)) != 0) x = x ^ POLY;
    end
  endfunction

  function automatic int gf_mul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  // SCENARIOS
  // Each sector names its injected errors, rank lists, candidate limits,
  // configuration, forced CRC mismatches and the status the rules give.
  typedef struct {
    string name;
    int errors[INTERLEAVES][RS_N];
    int rank[INTERLEAVES][RANK_LEN];
    int cand[INTERLEAVES];
    int margin;
    int window;
    int count;
    int k[TABLE_ENTRIES];
    bit suspect[TABLE_ENTRIES];
    bit crc_force_mismatch[2];
    bit kept[INTERLEAVES];  // accepted or provisional at the end
    bit fail;
    bit recovered;
    int corrected;
    int k_total;
    int iterations;
    int trials;
    bit crc_expected;
  } scenario_t;

  scenario_t sc[SLOTS];
  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int map[SLOTS][INTERLEAVES][RS_N];  // corrections applied to each slot
  int crc_seen[SLOTS];
  int decodes_done = 0;
  int worst_trial = 0;
  int worst_suspect = 0;
  int last_decode = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // BASE TABLE
  // The cases below were worked out by hand against this table, so it is
  // fixed here rather than taken from the register reset values.
  localparam int BASE_K[TABLE_ENTRIES] = '{36, 36, 30, 30, 24, 20, 0, 0};
  localparam bit BASE_SUSPECT[TABLE_ENTRIES] = '{0, 1, 0, 1, 0, 1, 0, 0};

  function automatic void default_config(ref scenario_t s);
    s.margin = 4;
    s.window = 1;
    s.count  = 6;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      s.k[i] = BASE_K[i];
      s.suspect[i] = BASE_SUSPECT[i];
    end
  endfunction

  function automatic void clear(ref scenario_t s, input string name);
    s.name = name;
    foreach (s.errors[u, j]) s.errors[u][j] = 0;
    foreach (s.cand[u]) s.cand[u] = 0;
    foreach (s.kept[u]) s.kept[u] = 1;
    s.crc_force_mismatch = '{0, 0};
    s.fail = 0;
    s.recovered = 0;
    s.crc_expected = 1;
    default_config(s);
  endfunction

  function automatic void inject(ref scenario_t s, input int u, input int first, input int count);
    for (int j = first; j < first + count; j++) s.errors[u][j] = $urandom_range(1, FIELD);
  endfunction

  // The rank list starts with prefix and continues with indices from
  // fill_base up, skipping errors and prefix entries.
  function automatic void set_rank(ref scenario_t s, input int u, input int prefix[$],
                                   input int fill_base);
    int n = 0;
    int j = fill_base;
    bit used[RS_N];
    foreach (prefix[i]) begin
      s.rank[u][n++]  = prefix[i];
      used[prefix[i]] = 1;
    end
    while (n < RANK_LEN) begin
      if (!used[j] && s.errors[u][j] == 0) begin
        s.rank[u][n++] = j;
        used[j] = 1;
      end
      j = (j + 1) % RS_N;
    end
  endfunction

  function automatic int count_errors(const ref scenario_t s, input int u);
    int n = 0;
    for (int j = 0; j < RS_N; j++) n += s.errors[u][j] != 0;
    return n;
  endfunction

  function automatic int range_list(int first, int count, ref int q[$]);
    for (int j = first; j < first + count; j++) q.push_back(j);
    return count;
  endfunction

  // DRIVE A SLOT
  task automatic load_slot(int s);
    for (int u = 0; u < INTERLEAVES; u++) begin
      for (int m = 1; m <= RS_PARITY; m++) begin
        int acc = 0;
        for (int j = 0; j < RS_N; j++) begin
          if (sc[s].errors[u][j] != 0) begin
            acc ^= gf_mul(sc[s].errors[u][j], gf_exp[(m*(RS_N-1-j))%FIELD]);
          end
        end
        slot_bus.syn[s][u][m-1] = SYM_W'(acc);
      end
      for (int i = 0; i < RANK_LEN; i++) rank_bus.list[s][u][i] = RS_POS_W'(sc[s].rank[u][i]);
      slot_bus.cand_limit[s][u] = CAND_CNT_W'(sc[s].cand[u]);
      for (int j = 0; j < RS_N; j++) map[s][u][j] = 0;
    end
    slot_bus.cfg[s].enable = 1'b1;
    slot_bus.cfg[s].margin = MARGIN_W'(sc[s].margin);
    slot_bus.cfg[s].window = WINDOW_W'(sc[s].window);
    slot_bus.cfg[s].count  = TABLE_COUNT_W'(sc[s].count);
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      slot_bus.cfg[s].k[i] = TRIAL_K_W'(sc[s].k[i]);
      slot_bus.cfg[s].suspect[i] = sc[s].suspect[i];
    end
    crc_seen[s] = 0;
  endtask

  task automatic complete(int s);
    @(negedge clk);
    slot_bus.complete = 1'b1;
    slot_bus.complete_slot = SLOT_IDX_W'(s);
    @(negedge clk);
    slot_bus.complete = 1'b0;
  endtask

  // WRITE JOBS AND CRC
  // Ready stalls at random. A job must list ascending interleave and index
  // pairs with nonzero values, or be one empty entry.
  bit job_open = 0;
  int job_last_key = -1;
  int job_entries = 0;

  always @(negedge clk) begin
    wb_bus.corr_ready <= ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && wb_bus.corr_valid && wb_bus.corr_ready) begin
      automatic int s = wb_bus.decode_slot;
      automatic int u = wb_bus.corr_interleave;
      automatic int j = wb_bus.corr_index;
      automatic int v = wb_bus.corr_value;
      automatic int key = u * RS_N + j;
      if (v == 0) begin
        if (!wb_bus.corr_end || job_entries != 0) fail("zero value inside a job");
      end else begin
        if (key <= job_last_key) fail($sformatf("job entry %0d.%0d out of order", u, j));
        map[s][u][j] ^= v;
      end
      job_last_key = key;
      job_entries++;
      if (wb_bus.corr_end) begin
        job_last_key = -1;
        job_entries  = 0;
        fork
          begin
            repeat ($urandom_range(2, 12)) @(posedge clk);
            wb_bus.write_done <= 1'b1;
            @(posedge clk);
            wb_bus.write_done <= 1'b0;
          end
        join_none
      end
    end
  end

  function automatic bit data_matches(int s);
    for (int u = 0; u < INTERLEAVES; u++) begin
      for (int j = 0; j < DATA_INDICES; j++) begin
        if (map[s][u][j] != sc[s].errors[u][j]) return 0;
      end
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && wb_bus.crc_start) begin
      automatic int s = wb_bus.decode_slot;
      automatic int n = crc_seen[s];
      automatic bit match = data_matches(s) && !(n < 2 && sc[s].crc_force_mismatch[n]);
      crc_seen[s]++;
      fork
        begin
          repeat ($urandom_range(5, 40)) @(posedge clk);
          wb_bus.crc_done  <= 1'b1;
          wb_bus.crc_match <= match;
          @(posedge clk);
          wb_bus.crc_done  <= 1'b0;
          wb_bus.crc_match <= 1'b0;
        end
      join_none
    end
  end

  // STATUS
  int expected_slots[$];
  longint decode_start_cycle;

  always @(posedge clk) begin
    if (rst_n && wb_bus.decode_start) begin
      decode_start_cycle = cycle;
      if (expected_slots.size() == 0) fail("decode start without a complete sector");
      else if (wb_bus.decode_slot != expected_slots[0]) fail("decode out of order");
    end
    if (rst_n && wb_bus.decode_end) begin
      automatic int s = wb_bus.decode_slot;
      automatic retry_status_t st = wb_bus.status;
      automatic int errors_before = errors;
      void'(expected_slots.pop_front());
      last_decode = int'(cycle - decode_start_cycle);
      if (st.fail !== sc[s].fail) fail($sformatf("%s: fail %0d", sc[s].name, st.fail));
      if (st.recovered !== sc[s].recovered) begin
        fail($sformatf("%s: recovered %0d", sc[s].name, st.recovered));
      end
      if (st.corrected != sc[s].corrected) begin
        fail($sformatf("%s: corrected %0d, expected %0d", sc[s].name, st.corrected, sc[s].corrected
             ));
      end
      if (st.k_total != sc[s].k_total) begin
        fail($sformatf("%s: k_total %0d, expected %0d", sc[s].name, st.k_total, sc[s].k_total));
      end
      if (st.iterations != sc[s].iterations) begin
        fail($sformatf(
             "%s: iterations %0d, expected %0d", sc[s].name, st.iterations, sc[s].iterations));
      end
      if (st.trials != sc[s].trials) begin
        fail($sformatf("%s: trials %0d, expected %0d", sc[s].name, st.trials, sc[s].trials));
      end
      for (int u = 0; u < INTERLEAVES; u++) begin
        for (int j = 0; j < RS_N; j++) begin
          automatic int want = sc[s].kept[u] ? sc[s].errors[u][j] : 0;
          if (map[s][u][j] != want) begin
            fail($sformatf(
                 "%s: interleave %0d index %0d corrected by %0h, expected %0h",
                 sc[s].name,
                 u,
                 j,
                 map[s][u][j],
                 want
                 ));
            break;
          end
        end
      end
      if (sc[s].crc_expected ? crc_seen[s] == 0 : crc_seen[s] != 0) begin
        fail($sformatf("%s: %0d CRC passes", sc[s].name, crc_seen[s]));
      end
      if (errors == errors_before) passed++;
      else failed++;
      $display("%s: %s in %0d cycles (fail %0d corrected %0d k %0d iterations %0d trials %0d)",
               sc[s].name, errors == errors_before ? "pass" : "FAIL", last_decode, st.fail,
               st.corrected, st.k_total, st.iterations, st.trials);
      decodes_done++;
    end
  end

  // CYCLE COUNTS
  longint trial_from;
  longint suspect_from;

  always @(posedge clk) begin
    if (rst_n && dut.trial_start) trial_from = cycle;
    if (rst_n && dut.engine_done && int'(cycle - trial_from) > worst_trial) begin
      worst_trial = int'(cycle - trial_from);
    end
    if (rst_n && dut.suspect_start) suspect_from = cycle;
    if (rst_n && dut.suspect_done && int'(cycle - suspect_from) > worst_suspect) begin
      worst_suspect = int'(cycle - suspect_from);
    end
    cycle++;
    if (cycle > TIMEOUT_CYCLES) begin
      $error("testbench timeout");
      $finish;
    end
  end

  task automatic run(int s);
    load_slot(s);
    expected_slots.push_back(s);
    complete(s);
  endtask

  task automatic wait_decodes(int n);
    while (decodes_done < n) @(posedge clk);
    @(negedge clk);
  endtask

  // SCENARIOS
  // Trial 0 accepts every interleave, check symbols and erasures included.
  function automatic void sc_trial0(ref scenario_t s, input bit crc_bad);
    int q[$];
    clear(s, crc_bad ? "crc_mismatch" : "trial0");
    s.errors[0][10]  = 'h155;
    s.errors[0][100] = 'h001;
    s.errors[0][200] = 'h3ff;
    s.errors[0][300] = 'h2a2;
    s.errors[0][859] = 'h010;
    set_rank(s, 0, '{10, 100, 700, 701}, 500);
    s.cand[0] = 4;
    s.errors[1][0] = 'h021;
    s.errors[1][5] = 'h300;
    set_rank(s, 1, q, 600);
    set_rank(s, 2, '{3, 4}, 100);
    s.cand[2] = 2;
    s.errors[3][819] = 'h0f0;
    s.errors[3][820] = 'h00f;
    s.errors[3][830] = 'h111;
    set_rank(s, 3, '{819, 820, 830}, 0);
    s.cand[3] = 3;
    s.corrected = 10;
    s.k_total = 9;
    s.iterations = 1;
    s.trials = 4;
    if (crc_bad) begin
      s.crc_force_mismatch[0] = 1;
      s.fail = 1;
    end
  endfunction

  // Interleave 0 needs the plain table entry with k = 30.
  function automatic void sc_table(ref scenario_t s);
    int q[$];
    clear(s, "table");
    inject(s, 0, 20, 24);
    void'(range_list(20, 22, q));
    for (int i = 0; i < 14; i++) q.push_back(500 + i);
    q.push_back(42);
    q.push_back(43);
    set_rank(s, 0, q, 600);
    q = {};
    for (int u = 1; u < INTERLEAVES; u++) set_rank(s, u, q, 0);
    s.corrected = 24;
    s.k_total = 30;
    s.iterations = 1;
    s.trials = 7;
    s.recovered = 1;
  endfunction

  // Interleave 0 is decoded in the second iteration with the suspects left
  // by interleave 1 at the same indices.
  function automatic void sc_suspect(ref scenario_t s);
    int q[$];
    clear(s, "suspect");
    inject(s, 1, 100, 10);
    inject(s, 0, 100, 10);
    inject(s, 0, 300, 15);
    void'(range_list(300, 15, q));
    set_rank(s, 0, q, 500);
    q = {};
    for (int u = 1; u < INTERLEAVES; u++) set_rank(s, u, q, 600);
    s.corrected = 35;
    s.k_total = 36;
    s.iterations = 2;
    s.trials = 11;
    s.recovered = 1;
  endfunction

  // Trial 0 of interleave 2 is provisional, the first CRC is forced to
  // mismatch, and the second pass accepts it with the plain k = 36 entry.
  function automatic void sc_reopen(ref scenario_t s);
    int q[$];
    clear(s, "reopen");
    inject(s, 2, 400, 19);
    void'(range_list(400, 19, q));
    set_rank(s, 2, q, 100);
    q = {};
    set_rank(s, 0, q, 0);
    set_rank(s, 1, q, 0);
    set_rank(s, 3, q, 0);
    s.crc_force_mismatch[0] = 1;
    s.corrected = 19;
    s.k_total = 36;
    s.iterations = 2;
    s.trials = 5;
    s.recovered = 1;
  endfunction

  // Interleave 3 cannot be decoded, so the sector fails without a CRC pass
  // after a second iteration of suspect entries.
  function automatic void sc_fail(ref scenario_t s);
    int q[$];
    clear(s, "fail");
    inject(s, 3, 600, 30);
    s.errors[0][0]   = 'h0aa;
    s.errors[0][599] = 'h155;
    s.errors[0][640] = 'h201;
    for (int u = 0; u < INTERLEAVES; u++) set_rank(s, u, q, 100);
    s.kept[3] = 0;
    s.fail = 1;
    s.crc_expected = 0;
    s.corrected = 3;
    s.k_total = 0;
    s.iterations = 2;
    s.trials = 13;
  endfunction

  // Margin 0 acts as 2, window 3, a count above 8, a CAND suspect entry and
  // skipped entries. Interleave 1 corrects index 859, whose neighbour 860 is
  // out of range.
  function automatic void sc_config(ref scenario_t s);
    int q[$];
    clear(s, "config");
    s.margin = 0;
    s.window = 3;
    s.count = 10;
    s.k = '{63, 41, 45, 50, 62, 41, 41, 41};
    s.suspect = '{1, 1, 0, 1, 0, 0, 1, 0};
    inject(s, 1, 200, 5);
    s.errors[1][859] = 'h3c3;
    inject(s, 0, 200, 6);
    inject(s, 0, 700, 18);
    void'(range_list(700, 18, q));
    set_rank(s, 0, q, 300);
    s.cand[0] = 30;
    q = {};
    for (int u = 1; u < INTERLEAVES; u++) set_rank(s, u, q, 0);
    s.corrected = 30;
    s.k_total = 30;
    s.iterations = 2;
    s.trials = 6;
    s.recovered = 1;
  endfunction

  // Three interleaves accepted provisionally with 40 corrections each, the
  // last one's roots in the last Chien groups, give the longest trial and a
  // full suspect list from six streams. Interleave 0 stays open.
  function automatic void sc_stress(ref scenario_t s);
    int q[$];
    clear(s, "stress");
    s.window = 3;
    inject(s, 0, 100, 30);
    set_rank(s, 0, q, 300);
    inject(s, 1, 820, 40);
    inject(s, 2, 780, 40);
    inject(s, 3, 800, 40);
    for (int u = 1; u < INTERLEAVES; u++) begin
      q = {};
      for (int j = 0; j < RS_N; j++) if (s.errors[u][j] != 0) q.push_back(j);
      set_rank(s, u, q, 0);
      s.cand[u] = 40;
    end
    s.kept[0] = 0;
    s.fail = 1;
    s.crc_expected = 0;
    s.corrected = 120;
    s.k_total = 120;
    s.iterations = 2;
    s.trials = 13;
  endfunction

  // Interleave 1 leaves 39 suspects that head the rank list of interleave 0,
  // so the compaction scans the whole rank list for its one entry.
  function automatic void sc_compact(ref scenario_t s);
    int q[$];
    clear(s, "compact");
    inject(s, 0, 100, 30);
    void'(range_list(781, 39, q));
    set_rank(s, 0, q, 300);
    inject(s, 1, 781, 39);
    set_rank(s, 1, q, 0);
    s.cand[1] = 39;
    q = {};
    set_rank(s, 2, q, 0);
    set_rank(s, 3, q, 0);
    s.kept[0] = 0;
    s.fail = 1;
    s.crc_expected = 0;
    s.corrected = 39;
    s.k_total = 39;
    s.iterations = 2;
    s.trials = 13;
  endfunction

  // SUSPECT ORDER ALONE
  // A second suspect unit is driven with random stores and compared with a
  // direct search over all disk positions.
  localparam int unsigned DEG_W = $clog2(RS_PARITY + 1);
  localparam int unsigned SUSPECT_CASES = 300;

  logic                                                sus_start;
  logic [INTERLEAVE_W-1:0]                             sus_interleave;
  logic [    WINDOW_W-1:0]                             sus_window;
  logic [ INTERLEAVES-1:0]                             sus_source;
  logic [ INTERLEAVES-1:0][   DEG_W-1:0]               sus_count;
  logic [ INTERLEAVES-1:0][CORR_MAX-1:0][RS_POS_W-1:0] sus_store;
  logic [    RANK_LEN-1:0][RS_POS_W-1:0]               sus_rank;
  logic                                                sus_done;
  logic [    RANK_LEN-1:0][RS_POS_W-1:0]               sus_order;

  tcr_retry_suspect #(
      .DEG_W(DEG_W)
  ) u_suspect_alone (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (sus_start),
      .interleave (sus_interleave),
      .window     (sus_window),
      .source     (sus_source),
      .store_count(sus_count),
      .store_index(sus_store),
      .rank       (sus_rank),
      .done       (sus_done),
      .order      (sus_order)
  );

  task automatic test_suspect_alone();
    int mismatches = 0;
    for (int c = 0; c < SUSPECT_CASES; c++) begin
      bit flag[RS_N];
      bit in_list[RS_N];
      int expected[$];
      int u = $urandom_range(0, INTERLEAVES - 1);
      int w = $urandom_range(0, 3);
      int listed;

      // Sorted distinct corrections, often touching index 0 or 859.
      for (int v = 0; v < INTERLEAVES; v++) begin
        int n = $urandom_range(0, 3) == 0 ? CORR_MAX : $urandom_range(0, CORR_MAX);
        int first = $urandom_range(0, 1) ? 0 : $urandom_range(0, 200);
        int j = first;
        int kept = 0;
        bit dense = $urandom_range(0, 1);
        for (int i = 0; i < n && j < RS_N; i++) begin
          sus_store[v][i] = RS_POS_W'(j);
          kept++;
          j += dense ? $urandom_range(1, 3) : $urandom_range(1, 40);
          if ($urandom_range(0, 7) == 0 && i == n - 2) j = RS_N - 1;
        end
        for (int i = kept; i < CORR_MAX; i++) sus_store[v][i] = RS_POS_W'($urandom_range(0, 1023));
        sus_count[v]  = DEG_W'(kept);
        sus_source[v] = $urandom_range(0, 3) != 0;
      end
      sus_interleave = INTERLEAVE_W'(u);
      sus_window = WINDOW_W'(w);

      // Reference
      for (int v = 0; v < INTERLEAVES; v++) begin
        if (v == u || !sus_source[v]) continue;
        for (int i = 0; i < sus_count[v]; i++) begin
          int p = INTERLEAVES * int'(sus_store[v][i]) + v;
          for (int q = p - w; q <= p + w; q++) begin
            if (q >= 0 && q < SECTOR_SYMS && q % INTERLEAVES == u) flag[q/INTERLEAVES] = 1;
          end
        end
      end
      for (int j = 0; j < RS_N && expected.size() < SUSPECT_MAX; j++) begin
        if (flag[j]) begin
          expected.push_back(j);
          in_list[j] = 1;
        end
      end
      listed = expected.size();

      // Rank list with some suspects in it
      begin
        bit used[RS_N];
        for (int i = 0; i < RANK_LEN; i++) begin
          int j;
          do begin
            j = ($urandom_range(0, 2) == 0 && listed > 0) ? expected[$urandom_range(0, listed-1)] :
                $urandom_range(0, RS_N - 1);
          end while (used[j]);
          used[j] = 1;
          sus_rank[i] = RS_POS_W'(j);
        end
      end
      for (int i = 0; i < RANK_LEN; i++) begin
        if (!in_list[sus_rank[i]]) expected.push_back(int'(sus_rank[i]));
      end

      @(negedge clk);
      sus_start = 1'b1;
      @(negedge clk);
      sus_start = 1'b0;
      while (!sus_done) @(negedge clk);
      for (int i = 0; i < RANK_LEN; i++) begin
        if (int'(sus_order[i]) != expected[i]) begin
          if (mismatches == 0) begin
            fail($sformatf(
                 "suspect order case %0d (interleave %0d window %0d): entry %0d is %0d, expected %0d",
                 c,
                 u,
                 w,
                 i,
                 sus_order[i],
                 expected[i]
                 ));
          end
          mismatches++;
          break;
        end
      end
    end
    if (mismatches == 0) passed++;
    else failed++;
    $display("suspect order alone: %0d cases, %0d mismatches", SUSPECT_CASES, mismatches);
  endtask

  // MAIN
  initial begin
    gf_init();
    rst_n = 1'b0;
    slot_bus.complete = 1'b0;
    slot_bus.complete_slot = '0;
    wb_bus.write_done = 1'b0;
    wb_bus.crc_done = 1'b0;
    wb_bus.crc_match = 1'b0;
    sus_start = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_suspect_alone();

    sc_trial0(sc[0], 0);
    run(0);
    wait_decodes(1);
    $display("trial-0-only decode: %0d cycles", last_decode);

    sc_table(sc[1]);
    run(1);
    wait_decodes(2);

    sc_suspect(sc[0]);
    sc_reopen(sc[1]);
    run(0);
    run(1);
    wait_decodes(4);

    sc_fail(sc[0]);
    sc_config(sc[1]);
    run(0);
    run(1);
    wait_decodes(6);

    sc_trial0(sc[1], 1);
    run(1);
    wait_decodes(7);

    sc_stress(sc[0]);
    sc_compact(sc[1]);
    run(0);
    run(1);
    wait_decodes(9);

    repeat (10) @(negedge clk);
    $display("trial: longest %0d cycles, suspect order: longest %0d cycles", worst_trial,
             worst_suspect);
    $display("retry_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) $error("retry_sched unit test failed");
    $finish;
  end

endmodule
