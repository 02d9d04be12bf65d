// Unit testbench of the RS decoder and output.
module tcr_rsdec_tb;
  import tcr_pkg::*;
  import tcr_rsdec_tb_pkg::*;

  localparam longint FIRST_BEAT_DELAY = longint'(LATENCY_L - LAST_REF_DELAY);
  localparam int unsigned DONE_WINDOW = 60;  // last_ref to sector_done at most
  localparam longint TIMEOUT_CYCLES = 400_000;  // with the default 12 random sectors
  localparam longint SECTOR_CYCLES = 6_000;  // per extra random sector

  // DUT
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [     AXIS_W-1:0] m_axis_tdata;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic                   m_axis_tlast;
  logic                   sts_fail;
  logic [STS_COUNT_W-1:0] sts_corrected;
  logic [STS_COUNT_W-1:0] sts_erasures;
  logic [      SEQ_W-1:0] sts_seq;
  logic                   sts_overrun_before;

  tcr_syncpos_if syncpos_bus ();
  tcr_lastref_if lastref_bus ();
  tcr_sym_if sym_bus ();
  tcr_evt_if evt_bus ();

  tcr_rsdec dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .syncpos           (syncpos_bus.sink),
      .lastref           (lastref_bus.sink),
      .in                (sym_bus.sink),
      .evt               (evt_bus.rsdec),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .sts_fail          (sts_fail),
      .sts_corrected     (sts_corrected),
      .sts_erasures      (sts_erasures),
      .sts_seq           (sts_seq),
      .sts_overrun_before(sts_overrun_before)
  );

  always #5 clk = ~clk;

  // TESTBENCH STATE
  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_LOW
  } ready_mode_e;

  longint cycle = 0;
  longint timeout_cycles = TIMEOUT_CYCLES;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  ready_mode_e ready_mode = READY_HIGH;
  rs_sector expect_q[$];  // sectors holding a slot, in output order
  rs_sector decoding;  // sector whose done was sent last
  int slots_busy = 0;
  int slots_freed = 0;
  int unsigned mark_count = 0;
  bit lost = 0;
  bit exp_overrun = 0;
  bit stop_stream = 0;
  bit streaming = 0;
  bit have_tlast = 0;
  longint tlast_cycle = 0;
  int out_beat = 0;
  int delivered = 0;
  int first_beats = 0;
  int blocked_beats = 0;
  int accepted_beats = 0;
  int flagged_bad = 0;  // delivered sectors the reference could not restore
  bit stalled = 0;
  logic [AXIS_W-1:0] stalled_data;
  logic [SEQ_W+STS_COUNT_W*2+1:0] stalled_sts;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // STIMULUS
  task automatic step();
    @(negedge clk);
    syncpos_bus.found    = 1'b0;
    lastref_bus.last_ref = 1'b0;
    sym_bus.sym_valid    = 1'b0;
    sym_bus.sector_done  = 1'b0;
    sym_bus.sector_abort = 1'b0;
    exp_overrun          = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Pulses found in this cycle and applies the slot rule: a slot freed in
  // this cycle is still busy.
  task automatic mark_now(rs_sector s);
    syncpos_bus.found = 1'b1;
    if (slots_busy >= SLOTS) begin
      s.dropped   = 1'b1;
      exp_overrun = 1'b1;
      lost        = 1'b1;
    end else begin
      s.dropped        = 1'b0;
      s.seq            = mark_count;
      s.overrun_before = lost;
      lost             = 1'b0;
      slots_busy++;
      expect_q.push_back(s);
    end
    mark_count = (mark_count + 1) % (1 << SEQ_W);
  endtask

  task automatic mark(rs_sector s);
    step();
    mark_now(s);
  endtask

  // The lists are valid with sector_done only, so they carry garbage after it.
  task automatic send_done(rs_sector s);
    sym_bus.sector_done = 1'b1;
    for (int il = 0; il < INTERLEAVES; il++) begin
      sym_bus.erase_count[il] = ERASE_CNT_W'(s.erase[il].size());
      for (int k = 0; k < ERASE_MAX; k++) begin
        sym_bus.erase_pos[il][k] = k < s.erase[il].size() ? RS_POS_W'(s.erase[il][k])
            : RS_POS_W'($urandom_range(0, RS_N - 1));
      end
    end
    if (!s.dropped) decoding = s;
    step();
    for (int il = 0; il < INTERLEAVES; il++) begin
      sym_bus.erase_count[il]  = ERASE_CNT_W'($urandom_range(0, ERASE_MAX));
      sym_bus.erase_pos[il][0] = RS_POS_W'($urandom());
    end
  endtask

  // Symbols with random gaps, last_ref before the last few symbols, done
  // within DONE_WINDOW of last_ref, and optionally the next mark before done.
  task automatic send_sector(rs_sector s, bit marked = 0, rs_sector next = null, int abort_at = -1,
                             int gap_pct = 8);
    int unsigned p = 0;
    int unsigned lr_at = SECTOR_SYMS - $urandom_range(0, 24);
    bit lr_sent = 0;
    longint done_at;
    longint next_at;
    streaming = 1'b1;
    if (!marked) begin
      mark(s);
      idle($urandom_range(3, 20));
    end
    while (p < SECTOR_SYMS) begin
      step();
      if (stop_stream) begin
        streaming = 1'b0;
        return;
      end
      if (abort_at >= 0 && p == abort_at) begin
        sym_bus.sector_abort = 1'b1;
        if (!s.dropped) begin
          void'(expect_q.pop_back());
          slots_freed++;
          if (s.overrun_before) lost = 1'b1;
        end
        step();
        streaming = 1'b0;
        return;
      end
      if (!lr_sent && p == lr_at) begin
        lastref_bus.last_ref = 1'b1;
        s.lr_cycle = cycle;
        lr_sent = 1'b1;
      end
      if ($urandom_range(0, 99) < gap_pct) continue;
      sym_bus.sym_valid = 1'b1;
      sym_bus.sym_value = SYM_W'(s.sym[p]);
      sym_bus.sym_index = SYM_IDX_W'(p);
      p++;
    end
    if (!lr_sent) begin
      step();
      lastref_bus.last_ref = 1'b1;
      s.lr_cycle = cycle;
    end
    done_at = s.lr_cycle + longint'($urandom_range(0, DONE_WINDOW));
    if (done_at <= cycle) done_at = cycle + 1;
    next_at = cycle + 1 + longint'($urandom_range(0, int'(done_at - cycle - 1)));
    while (cycle < done_at) begin
      step();
      if (next != null && cycle == next_at) mark_now(next);
      if (cycle == done_at) send_done(s);
    end
    streaming = 1'b0;
  endtask

  // AXI4-STREAM READY
  // hold_after_first holds tready low for READY_HOLD_CYCLES from the next first beat.
  localparam int unsigned READY_HOLD_CYCLES = 5_000;
  int hold_after_first = -1;
  int hold_left = 0;

  always @(negedge clk) begin
    if (hold_after_first >= 0 && first_beats > hold_after_first) begin
      hold_after_first = -1;
      hold_left = READY_HOLD_CYCLES;
    end
    if (hold_left > 0) begin
      hold_left--;
      m_axis_tready = 1'b0;
    end else begin
      case (ready_mode)
        READY_HIGH: m_axis_tready = 1'b1;
        READY_LOW: m_axis_tready = 1'b0;
        default: m_axis_tready = $urandom_range(0, 99) < 70;
      endcase
    end
  end

  // RESET IN MID-OUTPUT
  int reset_at_beat = -1;

  always @(negedge clk) begin
    if (reset_at_beat >= 0 && out_beat == reset_at_beat) begin
      reset_at_beat = -1;
      stop_stream = 1'b1;
      rst_n = 1'b0;
    end
  end

  // MONITOR
  always @(posedge clk) begin
    logic     [SEQ_W+STS_COUNT_W*2+1:0] sts;
    rs_sector                           s;
    longint                             due;
    sts = {sts_fail, sts_overrun_before, sts_seq, sts_corrected, sts_erasures};
    slots_busy -= slots_freed;
    slots_freed = 0;
    if (!rst_n) begin
      if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid not low in reset");
      if (evt_bus.overrun || evt_bus.delivered) fail("event pulse in reset");
      stalled  = 1'b0;
      out_beat = 0;
    end else begin
      if (evt_bus.overrun !== exp_overrun) begin
        fail($sformatf("evt overrun %b, expected %b", evt_bus.overrun, exp_overrun));
      end
      if (m_axis_tvalid === 1'b1) begin
        if (expect_q.size() == 0) begin
          fail("beat with no sector expected");
        end else begin
          s = expect_q[0];
          if (stalled && (m_axis_tdata !== stalled_data || sts !== stalled_sts)) begin
            fail("payload changed while stalled");
          end
          if (out_beat == 0 && !stalled) begin
            due = s.lr_cycle + FIRST_BEAT_DELAY;
            if (have_tlast && tlast_cycle + 1 > due) begin
              due = tlast_cycle + 1;
              blocked_beats++;
            end
            if (cycle != due) begin
              fail($sformatf("%s first beat in cycle %0d, expected %0d", s.name, cycle, due));
            end
            first_beats++;
          end
          if (sts_fail !== s.exp_fail || sts_seq !== SEQ_W'(s.seq)
              || sts_overrun_before !== s.overrun_before
              || sts_corrected !== STS_COUNT_W'(s.exp_corrected)
              || sts_erasures !== STS_COUNT_W'(s.exp_erasures)) begin
            fail($sformatf(
                 "%s status fail %b seq %0d overrun %b corrected %0d erasures %0d, expected %b %0d %b %0d %0d",
                 s.name,
                 sts_fail,
                 sts_seq,
                 sts_overrun_before,
                 sts_corrected,
                 sts_erasures,
                 s.exp_fail,
                 s.seq,
                 s.overrun_before,
                 s.exp_corrected,
                 s.exp_erasures
                 ));
          end
          if (m_axis_tlast !== (out_beat == SECTOR_BEATS - 1)) begin
            fail($sformatf("%s tlast %b on beat %0d", s.name, m_axis_tlast, out_beat));
          end
          if (m_axis_tready) begin
            // A sector that goes out without sts_fail must be the one written.
            if (sts_fail === 1'b0) begin
              for (int i = 0; i < AXIS_W / 8; i++) begin
                if (m_axis_tdata[8*i+:8] !== s.user[8*out_beat+i]) begin
                  fail(
                      $sformatf(
                      "%s passed without sts_fail but differs at byte %0d", s.name, 8 * out_beat + i
                      ));
                  break;
                end
              end
            end
            for (int i = 0; i < AXIS_W / 8; i++) begin
              if (m_axis_tdata[8*i+:8] !== s.exp_data[8*out_beat+i]) begin
                fail($sformatf(
                     "%s byte %0d is %h, expected %h",
                     s.name,
                     8 * out_beat + i,
                     m_axis_tdata[8*i+:8],
                     s.exp_data[8*out_beat+i]
                     ));
                break;
              end
            end
            accepted_beats++;
            out_beat++;
          end
        end
      end
      if (evt_bus.delivered !== (m_axis_tvalid && m_axis_tready && m_axis_tlast)) begin
        fail("delivered pulse not with the tlast acceptance");
      end
      if (evt_bus.delivered === 1'b1) begin
        if (evt_bus.failed !== s.exp_fail || evt_bus.corrected !== STS_COUNT_W'(s.exp_corrected)
            || evt_bus.erasures !== STS_COUNT_W'(s.exp_erasures)) begin
          fail($sformatf("%s delivery events wrong", s.name));
        end
        void'(expect_q.pop_front());
        slots_busy--;
        delivered++;
        if (!s.restored()) flagged_bad++;
        have_tlast = 1'b1;
        tlast_cycle = cycle;
        out_beat = 0;
      end else if (evt_bus.failed !== 1'b0) begin
        fail("failed pulse without delivery");
      end
      stalled = m_axis_tvalid && !m_axis_tready;
      stalled_data = m_axis_tdata;
      stalled_sts = sts;
    end
    cycle++;
    if (cycle > timeout_cycles) begin
      $error("testbench timeout");
      $finish;
    end
  end

  // Syndromes at the handoff against the reference
  always @(posedge clk) begin
    if (rst_n && dut.syn_valid) begin
      if (decoding == null) begin
        fail("syndrome handoff with no sector done");
      end else begin
        for (int il = 0; il < INTERLEAVES; il++) begin
          for (int j = 0; j < RS_PARITY; j++) begin
            if (dut.syn[il][j] !== SYM_W'(decoding.syn[il][j])) begin
              fail($sformatf(
                   "%s S%0d of interleave %0d is %h, expected %h",
                   decoding.name,
                   j + RS_FIRST_ROOT,
                   il,
                   dut.syn[il][j],
                   decoding.syn[il][j]
                   ));
            end
          end
        end
      end
    end
  end

  // DECODE TIME
  // Cycles from the syndrome handoff to the last cycle with engine activity,
  // and the slack between the end of the CRC pass and the first beat.
  longint engine_start = 0;
  longint engine_last = 0;
  longint worst_decode = 0;
  longint least_margin = LATENCY_L;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_corr.start) engine_start = cycle;
      if (dut.u_corr.u_kes.busy || dut.u_corr.chien_busy || dut.u_corr.u_fix.used != '0
          || dut.u_corr.ram_en) begin
        engine_last = cycle;
      end
      if (dut.u_corr.done && engine_last - engine_start + 1 > worst_decode) begin
        worst_decode = engine_last - engine_start + 1;
      end
      if (dut.dec_post && decoding != null
          && decoding.lr_cycle + FIRST_BEAT_DELAY - cycle < least_margin) begin
        least_margin = decoding.lr_cycle + FIRST_BEAT_DELAY - cycle;
      end
    end
  end

  // HELPERS
  function automatic rs_sector new_sector(string name, bit bad_crc = 0);
    rs_sector s = new(name);
    s.fill_random(bad_crc);
    s.predict();
    return s;
  endfunction

  task automatic wait_drained(longint limit = 20_000);
    longint start = cycle;
    while ((expect_q.size() != 0 || m_axis_tvalid === 1'b1) && cycle - start < limit) step();
    if (expect_q.size() != 0) fail($sformatf("%0d sectors not delivered", expect_q.size()));
  endtask

  task automatic release_reset(int unsigned cycles);
    idle(cycles);
    expect_q.delete();
    slots_busy  = 0;
    slots_freed = 0;
    mark_count  = 0;
    lost        = 1'b0;
    have_tlast  = 1'b0;
    decoding    = null;
    stop_stream = 1'b0;
    step();
    rst_n = 1'b1;
  endtask

  task automatic check(string name, bit ok);
    if (ok && errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
      if (!ok) errors++;
    end
    errors = 0;
  endtask

  // TESTS
  // The reference decoder against the galois vectors and known patterns
  task automatic test_reference();
    byte unsigned digits[] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    rs_sector s = new_sector("reference");
    rs_sector r = new_sector("reference_capacity");
    rs_sector m = new_sector("reference_miscorrect");
    bit ok = crc32(digits) == 32'hCBF4_3926;
    ok &= rs_gen[RS_PARITY] == 1;
    ok &= s.syndromes_zero() && !s.exp_fail && s.exp_corrected == 0;
    s.corrupt(DATA_SYMS + 5);
    s.predict();
    ok &= !s.syndromes_zero() && !s.exp_fail && s.restored() && s.exp_corrected == 1;
    for (int il = 0; il < INTERLEAVES; il++) r.pattern(il, 10 + 2 * il, 20 - 4 * il);
    r.predict();
    ok &= r.within_capacity() && r.restored() && !r.exp_fail && r.exp_corrected == r.changed();
    m.pattern(1, 0, RS_PARITY, PICK_DATA, 100);
    m.pattern(1, 1, 0, PICK_DATA);
    m.predict();
    ok &= !m.rs_fail[1] && !m.restored() && !m.crc_ok && m.exp_fail;
    ok &= galois_vectors();
    check("reference", ok);
  endtask

  // Each vector's received word goes into interleave 0 of a zero sector. A
  // galois success whose word has nonzero syndromes is a failure that galois
  // did not notice, so the reference must fail there.
  function automatic bit galois_vectors();
    int fd = $fopen("dv/tests/cases/rs_vectors.txt", "r");
    string tag;
    int count;
    int corrected;
    int position;
    int unsigned value;
    int unsigned codeword[RS_N];
    int unsigned word[RS_N];
    int unsigned decoded[RS_N];
    int matched = 0;
    int unnoticed = 0;
    bit galois_codeword;
    bit ok = 1;
    rs_sector v = new("galois");
    rs_sector g = new("galois_word");
    if (fd == 0) begin
      $display("ERROR: no galois vectors");
      return 0;
    end
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag == "codeword") begin
        foreach (codeword[j]) void'($fscanf(fd, "%h", codeword[j]));
      end else if (tag == "received") begin
        word = codeword;
        void'($fscanf(fd, "%d", count));
        for (int k = 0; k < count; k++) begin
          void'($fscanf(fd, "%d %h", position, value));
          word[position] = value;
        end
        v.user = '{default: 0};
        v.pad  = '0;
        v.encode();
        foreach (word[j]) v.sym[INTERLEAVES*j] = word[j];
        void'($fscanf(fd, "%s %d", tag, count));
        for (int k = 0; k < count; k++) begin
          void'($fscanf(fd, "%d", position));
          v.erase[0].push_back(position);
        end
        void'($fscanf(fd, "%s", tag));
        v.predict();
        for (int m = 0; m < RS_PARITY; m++) begin
          void'($fscanf(fd, "%h", value));
          if (value != v.syn[0][m]) ok = 0;
        end

        // galois's word
        void'($fscanf(fd, "%s %d %d", tag, corrected, count));
        decoded = word;
        for (int k = 0; k < count; k++) begin
          void'($fscanf(fd, "%d %h", position, value));
          decoded[position] = value;
        end
        g.user = '{default: 0};
        g.pad  = '0;
        g.encode();
        foreach (decoded[j]) g.sym[INTERLEAVES*j] = decoded[j];
        g.predict();
        galois_codeword = 1'b1;
        for (int m = 0; m < RS_PARITY; m++) if (g.syn[0][m] != 0) galois_codeword = 1'b0;

        if (corrected < 0 || !galois_codeword) begin
          if (!v.rs_fail[0]) ok = 0;
          if (corrected >= 0) unnoticed++;
        end else begin
          foreach (decoded[j]) if (v.dec[INTERLEAVES*j] != decoded[j]) ok = 0;
          if (v.rs_fail[0]) ok = 0;
          matched++;
        end
      end else begin
        void'($fgets(tag, fd));
      end
    end
    $fclose(fd);
    $display("galois vectors: %0d decoded alike, %0d galois words with nonzero syndromes", matched,
             unnoticed);
    if (!ok || matched < 10) $display("ERROR: reference decoder differs from galois");
    return ok && matched >= 10;
  endfunction

  task automatic test_clean();
    rs_sector s = new_sector("clean");
    send_sector(s);
    wait_drained();
    check("clean", delivered == 1 && !s.exp_fail);
  endtask

  task automatic test_corrupt();
    rs_sector data_err = new_sector("data_error");
    rs_sector check_err = new_sector("check_error");
    rs_sector pad_err = new_sector("pad_error");
    data_err.corrupt($urandom_range(0, DATA_SYMS - 5));
    data_err.predict();
    check_err.corrupt($urandom_range(DATA_SYMS, SECTOR_SYMS - 1));
    check_err.predict();
    pad_err.corrupt(3276);
    pad_err.predict();
    send_sector(data_err);
    send_sector(check_err);
    send_sector(pad_err);
    wait_drained();
    check("corrupted_symbol",
          data_err.restored() && check_err.restored() && pad_err.restored() && !pad_err.exp_fail);
  endtask

  task automatic test_crc_mismatch();
    rs_sector s = new_sector("crc_mismatch", 1'b1);
    send_sector(s);
    wait_drained();
    check("crc_mismatch", s.syndromes_zero() && s.exp_fail);
  endtask

  task automatic test_back_to_back();
    rs_sector s[5];
    int first = delivered;
    foreach (s[i]) s[i] = new_sector($sformatf("b2b_%0d", i));
    s[2].corrupt($urandom_range(0, SECTOR_SYMS - 1));
    s[2].predict();
    ready_mode = READY_RANDOM;
    send_sector(s[0], 0, s[1]);
    send_sector(s[1], 1, s[2]);
    send_sector(s[2], 1);
    send_sector(s[3], 0, s[4]);
    send_sector(s[4], 1);
    wait_drained();
    ready_mode = READY_HIGH;
    check("back_to_back", delivered - first == 5);
  endtask

  // The first sector stalls past the second's due cycle.
  task automatic test_blocked_first_beat();
    rs_sector a = new_sector("blocked_a");
    rs_sector b = new_sector("blocked_b");
    int blocked = blocked_beats;
    hold_after_first = first_beats;
    send_sector(a);
    idle(30);
    send_sector(b);
    wait_drained();
    check("blocked_first_beat", blocked_beats == blocked + 1);
  endtask

  task automatic test_overrun();
    rs_sector s[5];
    foreach (s[i]) s[i] = new_sector($sformatf("overrun_%0d", i));
    ready_mode = READY_LOW;
    for (int i = 0; i < 4; i++) send_sector(s[i]);
    ready_mode = READY_HIGH;
    wait (delivered > 0 && expect_q.size() < 2);
    send_sector(s[4]);
    wait_drained();
    check("overrun",
          !s[0].dropped && !s[1].dropped && s[2].dropped && s[3].dropped
          && !s[4].dropped && s[4].overrun_before && !s[1].overrun_before
          && s[4].seq == s[0].seq + 4);
  endtask

  task automatic test_abort();
    rs_sector a = new_sector("aborted");
    rs_sector b = new_sector("after_abort");
    int first = delivered;
    // Symbol 12 + 64k ends a slot word, so the abort meets a pending write.
    send_sector(a, 0, null, 13 + 64 * $urandom_range(1, 50), 0);
    idle(50);
    send_sector(b);
    wait_drained();
    check("abort", delivered - first == 1 && b.seq == a.seq + 1);
  endtask

  // A dropped sector's flag moves on when the sector that took it is aborted.
  task automatic test_overrun_then_abort();
    rs_sector s[5];
    foreach (s[i]) s[i] = new_sector($sformatf("ovr_abort_%0d", i));
    ready_mode = READY_LOW;
    for (int i = 0; i < 3; i++) send_sector(s[i]);
    ready_mode = READY_HIGH;
    wait (expect_q.size() < 2);
    send_sector(s[3], 0, null, 1_000);
    send_sector(s[4]);
    wait_drained();
    check("overrun_then_abort", s[2].dropped && s[3].overrun_before && s[4].overrun_before);
  endtask

  // The reset hits beat 300 of one sector while the next one streams in.
  task automatic test_reset();
    rs_sector a = new_sector("reset_out");
    rs_sector b = new_sector("reset_in");
    rs_sector c = new_sector("after_reset");
    bit hit;
    send_sector(a);
    reset_at_beat = 300;
    send_sector(b);
    hit = !rst_n;
    release_reset(4);
    idle(20);
    send_sector(c);
    wait_drained();
    check("reset_mid_output", hit && c.seq == 0 && !c.overrun_before);
  endtask

  // CORRECTION CASES
  // Sends the sectors with random gaps, so each one streams in while the one
  // before it is decoded and output.
  task automatic run_sectors(rs_sector list[$]);
    foreach (list[i]) begin
      send_sector(list[i]);
      idle($urandom_range(0, 40));
    end
    wait_drained();
  endtask

  function automatic bit all_restored(rs_sector list[$]);
    foreach (list[i])
    if (!list[i].within_capacity() || !list[i].restored() || list[i].exp_fail) return 0;
    return 1;
  endfunction

  function automatic bit all_failed(rs_sector list[$]);
    foreach (list[i]) if (list[i].restored() || !list[i].exp_fail) return 0;
    return 1;
  endfunction

  function automatic rs_sector pattern_sector(string name, int e[INTERLEAVES], int er[INTERLEAVES],
                                              pick_e pick = PICK_ANY, int unsigned wrong_pct = 50);
    rs_sector s = new(name);
    s.fill_random();
    for (int il = 0; il < INTERLEAVES; il++) s.pattern(il, e[il], er[il], pick, wrong_pct);
    s.predict();
    return s;
  endfunction

  task automatic test_random_correctable(int unsigned sectors);
    rs_sector list[$];
    for (int n = 0; n < sectors; n++) begin
      int e[INTERLEAVES];
      int er[INTERLEAVES];
      pick_e pick = pick_e'($urandom_range(PICK_ANY, PICK_HIGH));
      foreach (e[il]) begin
        er[il] = $urandom_range(0, RS_PARITY);
        e[il]  = $urandom_range(0, (RS_PARITY - er[il]) / 2);
      end
      list.push_back(pattern_sector($sformatf("random_%0d", n), e, er, pick));
    end
    run_sectors(list);
    check("random_correctable", all_restored(list));
  endtask

  task automatic test_erasures_40();
    rs_sector list[$];
    list.push_back(pattern_sector(
                   "erasures_40_wrong", '{0, 0, 0, 0}, '{40, 40, 40, 40}, PICK_ANY, 100));
    list.push_back(pattern_sector(
                   "erasures_40_mixed", '{0, 0, 0, 0}, '{40, 40, 40, 40}, PICK_DATA, 50));
    list.push_back(pattern_sector("erasures_40_right", '{0, 0, 0, 0}, '{40, 40, 40, 40}, PICK_ANY, 0
                   ));
    run_sectors(list);
    check("erasures_40", all_restored(list
          ) && list[0].exp_corrected == 160 && list[0].exp_erasures == 160 &&
              list[2].exp_corrected == 0);
  endtask

  task automatic test_errors_20();
    rs_sector list[$];
    list.push_back(pattern_sector("errors_20", '{20, 20, 20, 20}, '{0, 0, 0, 0}));
    list.push_back(pattern_sector("errors_20_data", '{20, 20, 20, 20}, '{0, 0, 0, 0}, PICK_DATA));
    run_sectors(list);
    check("errors_20", all_restored(list) && list[0].exp_corrected == 80);
  endtask

  task automatic test_errors_19_erasures_2();
    rs_sector list[$];
    list.push_back(pattern_sector(
                   "errors_19_erasures_2", '{19, 19, 19, 19}, '{2, 2, 2, 2}, PICK_ANY, 100));
    list.push_back(pattern_sector(
                   "errors_19_erasures_2_right", '{19, 0, 19, 5}, '{2, 40, 2, 30}, PICK_ANY, 0));
    run_sectors(list);
    check("errors_19_erasures_2", all_restored(list));
  endtask

  // Pad symbols are index 819 of every interleave; symbol 3,276 also ends
  // slot word 255.
  task automatic test_pad_symbols();
    rs_sector list[$];
    rs_sector a = new("pad_errors");
    rs_sector b = new("pad_erasures");
    rs_sector c = new("pad_and_check");
    a.fill_random();
    b.fill_random();
    c.fill_random();
    for (int il = 0; il < INTERLEAVES; il++) begin
      a.corrupt(INTERLEAVES * PAD_INDEX + il);
      a.pattern(il, 5, 10);
      b.add_erasure(il, PAD_INDEX, 1);
      b.pattern(il, 10, 19, PICK_CHECK, 100);
      c.add_erasure(il, PAD_INDEX, il[0]);
      if (!il[0]) c.corrupt(INTERLEAVES * PAD_INDEX + il);
      c.pattern(il, 12, 10, PICK_HIGH);
    end
    a.predict();
    b.predict();
    c.predict();
    list = '{a, b, c};
    run_sectors(list);
    check("pad_symbols", all_restored(list));
  endtask

  task automatic test_straddle();
    rs_sector list[$];
    list.push_back(pattern_sector("straddle_errors", '{20, 20, 20, 20}, '{0, 0, 0, 0}, PICK_STRADDLE
                   ));
    list.push_back(pattern_sector(
                   "straddle_mixed", '{10, 5, 15, 0}, '{20, 30, 10, 40}, PICK_STRADDLE, 100));
    run_sectors(list);
    check("straddle", all_restored(list));
  endtask

  // Every interleave at capacity: the longest write-back (40 straddling
  // corrections each), the longest Forney drain (roots at the end of the
  // search) and 20 errors each.
  task automatic test_capacity_all();
    rs_sector list[$];
    list.push_back(pattern_sector(
                   "capacity_writeback", '{0, 0, 0, 0}, '{40, 40, 40, 40}, PICK_STRADDLE, 100));
    list.push_back(pattern_sector(
                   "capacity_late_roots", '{0, 0, 0, 0}, '{40, 40, 40, 40}, PICK_CHECK, 100));
    list.push_back(pattern_sector("capacity_errors", '{20, 20, 20, 20}, '{0, 0, 0, 0}, PICK_STRADDLE
                   ));
    list.push_back(pattern_sector(
                   "capacity_mixed", '{20, 15, 10, 1}, '{0, 10, 20, 38}, PICK_HIGH, 100));
    run_sectors(list);
    check("capacity_all", all_restored(list));
  endtask

  // 40 erasures and one error outside them decode to another codeword, which
  // only the CRC catches.
  task automatic test_beyond_capacity(int unsigned random_sectors);
    rs_sector list[$];
    rs_sector miscorrect = new("erasures_40_plus_error");
    bit ok;
    list.push_back(pattern_sector("errors_21", '{21, 3, 0, 21}, '{0, 4, 0, 0}));
    miscorrect.fill_random();
    miscorrect.pattern(2, 0, RS_PARITY, PICK_DATA, 100);
    miscorrect.pattern(2, 1, 0, PICK_DATA);
    miscorrect.predict();
    list.push_back(miscorrect);
    // At least one interleave beyond capacity, the others anywhere
    for (int n = 0; n < random_sectors; n++) begin
      int e[INTERLEAVES];
      int er[INTERLEAVES];
      int beyond = $urandom_range(0, INTERLEAVES - 1);
      foreach (e[il]) begin
        er[il] = $urandom_range(0, RS_PARITY);
        if (il == beyond || $urandom_range(0, 2) == 0) begin
          e[il] = $urandom_range((RS_PARITY - er[il]) / 2 + 1, RS_PARITY);
        end else begin
          e[il] = $urandom_range(0, (RS_PARITY - er[il]) / 2);
        end
      end
      list.push_back(pattern_sector($sformatf("beyond_%0d", n), e, er, PICK_ANY, 100));
    end
    ok = !miscorrect.rs_fail[2] && !miscorrect.crc_ok;
    run_sectors(list);
    check("beyond_capacity", ok && all_failed(list));
  endtask

  // The reset lands while the engine writes corrections back.
  task automatic test_reset_mid_decode();
    rs_sector a = pattern_sector(
        "reset_decode", '{0, 0, 0, 0}, '{40, 40, 40, 40}, PICK_STRADDLE, 100
    );
    rs_sector b = pattern_sector("after_reset_decode", '{20, 0, 5, 1}, '{0, 0, 30, 2});
    bit hit = 0;
    send_sector(a);
    while (!(dut.u_corr.ram_en === 1'b1 && dut.u_corr.ram_we === 1'b1)) step();
    idle($urandom_range(0, 200));
    rst_n = 1'b0;
    hit   = 1'b1;
    release_reset(3);
    idle(20);
    send_sector(b);
    wait_drained();
    check("reset_mid_decode", hit && b.seq == 0);
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    int unsigned random_sectors = 12;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("random_sectors=%d", random_sectors) && random_sectors > 12) begin
      timeout_cycles += SECTOR_CYCLES * 2 * longint'(random_sectors - 12);
    end
    gf_init();
    rst_n = 1'b0;
    m_axis_tready = 1'b1;
    syncpos_bus.qualified = 1'b0;
    syncpos_bus.first_bit = '0;
    sym_bus.sym_value = '0;
    sym_bus.sym_index = '0;
    sym_bus.sym_score = '0;
    sym_bus.sym_cand = 1'b0;
    sym_bus.erase_count = '0;
    sym_bus.erase_pos = '0;
    step();
    idle(5);
    rst_n = 1'b1;
    idle(5);

    test_reference();
    test_clean();
    test_corrupt();
    test_crc_mismatch();
    test_back_to_back();
    test_blocked_first_beat();
    test_overrun();
    test_abort();
    test_overrun_then_abort();
    test_reset();
    test_random_correctable(random_sectors);
    test_erasures_40();
    test_errors_20();
    test_errors_19_erasures_2();
    test_pad_symbols();
    test_straddle();
    test_capacity_all();
    test_beyond_capacity(random_sectors / 2 + 2);
    test_reset_mid_decode();
    idle(10);

    $display("decode: longest %0d cycles of %0d, least margin to the first beat %0d cycles",
             worst_decode, dut.CORR_CYCLES, least_margin);
    $display("uncorrectable sectors delivered, all flagged: %0d", flagged_bad);
    $display("rsdec: %0d passed, %0d failed (%0d beats, %0d cycles)", passed, failed,
             accepted_beats, cycle);
    if (failed != 0) $error("rsdec unit test failed");
    $finish;
  end

endmodule
