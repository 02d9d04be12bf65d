    // RETRY DECODER CONFIGURATION
    typedef struct {
      bit enable;
      int margin;
      int window;
      int count;
      longint table_k;  // entry i in bits [6i+5:6i]
      int table_suspect;
    } sys_config_t;

    sys_config_t sys_config;

    // TAP AND CAPTURE STATE
    typedef struct {
      int seq;
      int cap;
      int sector;  // track sector, -1 if not registered
      longint first_cycle;
      longint last_cycle;
      sys_config_t settings;
      bit has_slot;
      bit overrun_before;
      int symbols[SYS_SYMBOLS];  // {cand, score, value} as the model takes them
    } capture_sector_t;

    typedef struct {
      int seq;
      int sector;
      longint last_cycle;
      bit fail;
      int corrected;
      int k_total;
      int iterations;
      int trials;
      bit recovered;
      bit overrun_before;
      bit written;  // the model's bytes equal the written data
      logic [7:0] data[SECTOR_BYTES];
    } retry_expect_t;

    typedef struct {
      int seq;
      int sector;
      bit fail;
      bit model_fail;
      bit written;
      bit overrun_before;
      longint first_cycle;
      longint tlast_cycle;
    } retry_delivered_t;

    longint tap_cut_from = NEVER;
    bit tap_resume;
    longint last_symbol_handed = -1;  // cycle of the latest symbol 3,439 at the RS decoder input
    bit capture_busy;
    int capture_count;
    capture_sector_t capture;
    capture_sector_t captured[$];  // completed on the tap, in order
    int protocol_expected;
    int protocol_seen;
    longint fragments_dropped;
    int slots_held;
    int slots_freed;  // in the cycle being sampled
    bit overrun_pending;
    int sectors_dropped;
    int overruns_seen;

    retry_expect_t retry_expected[$];
    retry_delivered_t retry_delivered[$];
    sector_data_t retry_data[$];
    bit retry_in_packet;
    int retry_beat;
    int retry_mismatches;
    bit retry_status_bad;
    retry_expect_t retry_head;
    longint retry_first_cycle;
    longint retry_last_tlast = -NEVER;
    sector_data_t retry_packet;
    bit retry_hold;
    logic [63:0] held_tdata;
    logic [46:0] held_status;
    longint protocol_last_cycle = -1;

    // Register expectations since the retry decoder's last reset
    typedef struct {
      longint captured;
      longint delivered;
      longint failed;
      longint recovered;
      longint dropped;
      longint trials;
      bit sticky_overrun;
      bit sticky_protocol;
    } retry_counts_t;

    retry_counts_t retry_counts;

    // CHANNEL TAP CONTROL
    // The channel bench's tap monitor expects whole sectors. Where a test
    // turns the tap off in mid-sector, the monitor's open sector is closed
    // after the last symbol shown, and where the tap comes back in the same
    // sector, the monitor resumes at the index of the first symbol shown.
    task automatic tap_enable(bit on, bit cut = 1'b0);
      reg_write(REG_TAP_CTRL, 32'(on));
      if (cut && !on) tap_cut_from = cycle;
      if (cut && on) tap_resume = 1'b1;
    endtask

    function automatic void tap_monitor_follow(longint at);
      if (at >= tap_cut_from) begin
        tap_open = 1'b0;
        tap_cut_from = NEVER;
      end
      if (u_dut.sym_bus.sym_valid === 1'b1 && u_dut.sym_bus.sym_index === 12'(SYS_SYMBOLS - 1))
        last_symbol_handed = at;
      if (tap_resume && u_dut.sym_bus.sym_valid === 1'b1) begin
        tap_open = 1'b1;
        tap_count = int'(u_dut.sym_bus.sym_index);
        tap_resume = 1'b0;
      end
    endfunction

    // RETRY DECODER APB
    task automatic retry_access(input bit write, input logic [7:0] address, input logic [31:0] data,
                                output logic [31:0] read_data, output bit error);
      longint started = cycle;
      retry_psel <= 1'b1;
      retry_penable <= 1'b0;
      retry_pwrite <= write;
      retry_paddr <= address;
      retry_pwdata <= write ? data : 32'(bus_rng.next());
      retry_pstrb <= write ? 4'hF : 4'h0;
      retry_pprot <= 3'(bus_rng.next());
      @(posedge clk);
      retry_penable <= 1'b1;
      do begin
        @(cycle_done);
        if (cycle - started > longint'(APB_WAIT_LIMIT))
          $fatal(1, "watchdog: retry APB access of 0x%02x not complete (step '%s')", address, step);
      end while (retry_pready !== 1'b1);
      if (cycle != started + 2)
        fail($sformatf("retry APB access of 0x%02x took %0d access cycles", address, cycle - started - 1));
      read_data = retry_prdata;
      error = retry_pslverr === 1'b1;
      @(posedge clk);
      retry_psel <= 1'b0;
      retry_penable <= 1'b0;
    endtask

    task automatic retry_write(logic [7:0] address, logic [31:0] data);
      logic [31:0] ignored;
      bit error;
      retry_access(1'b1, address, data, ignored, error);
      if (error) fail($sformatf("retry write of 0x%08x to 0x%02x: pslverr", data, address));
    endtask

    task automatic retry_check(logic [7:0] address, logic [31:0] expected, string what);
      logic [31:0] data;
      bit error;
      retry_access(1'b0, address, 32'h0, data, error);
      if (error || data !== expected)
        fail($sformatf("retry %s (0x%02x) reads 0x%08x%s, expected 0x%08x", what, address, data,
                       error ? " with pslverr" : "", expected));
    endtask

    // Writes the whole configuration; the copy is taken at each first symbol.
    task automatic retry_configure(int margin, int window, int count, int table_k[8], int table_suspect);
      retry_write(tcr_retry_pkg::RA_RETRY_CFG, 32'(margin) | (32'(window) << 8));
      retry_write(tcr_retry_pkg::RA_TRIAL_COUNT, 32'(count));
      for (int i = 0; i < 8; i++)
        retry_write(tcr_retry_pkg::RA_TRIAL + 8'(4 * i), 32'(table_k[i]) | (32'(table_suspect >> i & 1) << 8));
      sys_config.margin = margin;
      sys_config.window = window;
      sys_config.count = count;
      sys_config.table_k = 0;
      for (int i = 0; i < 8; i++) sys_config.table_k |= longint'(table_k[i]) << (6 * i);
      sys_config.table_suspect = table_suspect;
    endtask

    // CAPTURE RULES
    // The expected capture follows the symbols seen on the tap, so that a
    // fault of the tap and a fault of the capture are told apart. A slot
    // freed in a cycle is still busy in that cycle, so frees are applied
    // after the cycle's first symbol.
    function automatic void capture_drop();
      if (capture.has_slot) begin
        slots_freed++;
        if (capture.overrun_before) overrun_pending = 1'b1;
      end
      capture_busy = 1'b0;
      fragments_dropped++;
    endfunction

    function automatic void capture_symbol(longint at, ref bit protocol, ref bit overrun);
      int packed_symbol = int'({tap_cand, tap_score, tap_value});
      if (capture_busy && tap_first === 1'b1) begin
        protocol = 1'b1;
        capture_drop();
      end
      if (!capture_busy) begin
        if (tap_first !== 1'b1 || !sys_config.enable) return;
        capture_busy = 1'b1;
        capture_count = 0;
        capture.seq = int'(tap_seq);
        capture.cap = int'(tap_cap);
        capture.first_cycle = at;
        capture.settings = sys_config;
        capture.sector = expect_by_seq.exists(int'(tap_seq)) ? expect_by_seq[int'(tap_seq)].sector : -1;
        capture.has_slot = slots_held < tcr_pkg::SLOTS;
        capture.overrun_before = 1'b0;
        if (capture.has_slot) begin
          slots_held++;
          capture.overrun_before = overrun_pending;
          overrun_pending = 1'b0;
        end else begin
          overrun = 1'b1;
          overrun_pending = 1'b1;
          sectors_dropped++;
          retry_counts.dropped++;
          retry_counts.sticky_overrun = 1'b1;
        end
      end
      capture.symbols[capture_count] = packed_symbol;
      if (capture_count == SYS_SYMBOLS - 1 && tap_last === 1'b1) begin
        capture.last_cycle = at;
        capture_busy = 1'b0;
        if (capture.has_slot) begin
          retry_counts.captured++;
          captured.push_back(capture);
          predict_retry(capture);
        end else $display("cycle %0d: tap seq %0d complete, dropped for lack of a slot", at, capture.seq);
      end else if (capture_count == SYS_SYMBOLS - 1 || tap_last === 1'b1) begin
        protocol = 1'b1;
        capture_drop();
      end else capture_count++;
    endfunction

    function automatic void predict_retry(capture_sector_t sector);
      retry_expect_t entry;
      int handle = tcr_rm_sector_clean(1);
      int cap = sector.cap > SYS_CAP_MAX ? SYS_CAP_MAX : sector.cap;
      if (handle < 0) $fatal(1, "retry model has no free sector handle");
      for (int p = 0; p < SYS_SYMBOLS; p++) tcr_rm_set_sym(handle, p, sector.symbols[p]);
      tcr_rm_decode(handle, cap, sector.settings.margin, sector.settings.window, sector.settings.count,
                    sector.settings.table_k, sector.settings.table_suspect);
      entry.seq = sector.seq;
      entry.sector = sector.sector;
      entry.last_cycle = sector.last_cycle;
      entry.fail = tcr_rm_fail(handle) != 0;
      entry.corrected = tcr_rm_corrected(handle);
      entry.k_total = tcr_rm_k_total(handle);
      entry.iterations = tcr_rm_iterations(handle);
      entry.trials = tcr_rm_trials(handle);
      entry.recovered = tcr_rm_recovered(handle) != 0;
      entry.overrun_before = sector.overrun_before;
      entry.written = sector.sector >= 0;
      for (int i = 0; i < SECTOR_BYTES; i++) begin
        entry.data[i] = 8'(tcr_rm_out_byte(handle, i));
        if (entry.written && int'(entry.data[i]) != tcr_chan_user_byte(sector.sector, i)) entry.written = 1'b0;
      end
      tcr_rm_sector_free(handle);
      $display("cycle %0d: tap seq %0d complete (cap %0d), model fail %0d, corrected %0d, k %0d, iterations %0d, trials %0d%s",
               sector.last_cycle, sector.seq, cap, entry.fail, entry.corrected, entry.k_total, entry.iterations,
               entry.trials, entry.written ? ", written data" : "");
      retry_expected.push_back(entry);
    endfunction

    // RETRY OUTPUT
    function automatic logic [46:0] retry_status();
      return {retry_tlast, retry_sts_fail, retry_sts_corrected, retry_sts_k_total, retry_sts_iterations,
              retry_sts_trials, retry_sts_seq, retry_sts_overrun_before};
    endfunction

    function automatic void retry_start_packet(longint at);
      retry_in_packet = 1'b1;
      retry_beat = 0;
      retry_mismatches = 0;
      retry_status_bad = 1'b0;
      retry_first_cycle = at;
      if (retry_expected.size() == 0) begin
        fail($sformatf("retry decoder outputs seq %0d with no sector completed on the tap", retry_sts_seq));
        retry_head.seq = -1;
        return;
      end
      retry_head = retry_expected.pop_front();
      if (at <= retry_head.last_cycle)
        fail($sformatf("retry seq %0d: first beat in cycle %0d, its last symbol in %0d", retry_head.seq, at,
                       retry_head.last_cycle));
      if (!retry_head.fail && retry_head.trials == 4 && retry_last_tlast < retry_head.last_cycle &&
          at - retry_head.last_cycle > SYS_QUICK_DECODE_MAX)
        fail($sformatf("retry seq %0d: trial 0 decode, first beat %0d cycles after its last symbol, at most %0d",
                       retry_head.seq, at - retry_head.last_cycle, SYS_QUICK_DECODE_MAX));
    endfunction

    function automatic void retry_accept_beat(longint at);
      if (retry_head.seq >= 0 && !retry_status_bad &&
          (retry_sts_seq !== 16'(retry_head.seq) || retry_sts_fail !== retry_head.fail ||
           retry_sts_corrected !== 8'(retry_head.corrected) || retry_sts_k_total !== 8'(retry_head.k_total) ||
           retry_sts_iterations !== 4'(retry_head.iterations) || retry_sts_trials !== 8'(retry_head.trials) ||
           retry_sts_overrun_before !== retry_head.overrun_before)) begin
        retry_status_bad = 1'b1;
        fail($sformatf("retry beat %0d status seq %0d fail %0d corrected %0d k %0d iterations %0d trials %0d overrun_before %0d, model %0d %0d %0d %0d %0d %0d %0d",
                       retry_beat, retry_sts_seq, retry_sts_fail, retry_sts_corrected, retry_sts_k_total,
                       retry_sts_iterations, retry_sts_trials, retry_sts_overrun_before, retry_head.seq,
                       retry_head.fail, retry_head.corrected, retry_head.k_total, retry_head.iterations,
                       retry_head.trials, retry_head.overrun_before));
      end
      retry_packet[64*retry_beat+:64] = retry_tdata;
      if (retry_head.seq >= 0)
        for (int i = 0; i < 8; i++) begin
          int index = 8 * retry_beat + i;
          if (retry_tdata[8*i+:8] !== retry_head.data[index]) begin
            retry_mismatches++;
            if (retry_mismatches <= 4)
              fail($sformatf("retry seq %0d byte %0d is %02x, model %02x", retry_head.seq, index, retry_tdata[8*i+:8],
                             retry_head.data[index]));
          end
        end
      if (retry_tlast !== (retry_beat == SECTOR_BEATS - 1))
        fail($sformatf("retry tlast %0d on beat %0d", retry_tlast, retry_beat));
      if (retry_tlast === 1'b1 || retry_beat == SECTOR_BEATS - 1) retry_end_packet(at);
      else retry_beat++;
    endfunction

    function automatic void retry_end_packet(longint at);
      retry_delivered_t entry;
      entry.seq = int'(retry_sts_seq);
      entry.sector = retry_head.seq >= 0 ? retry_head.sector : -1;
      entry.fail = retry_sts_fail;
      entry.model_fail = retry_head.seq >= 0 ? retry_head.fail : 1'b1;
      entry.written = retry_head.seq >= 0 && retry_head.written;
      entry.overrun_before = retry_sts_overrun_before;
      entry.first_cycle = retry_first_cycle;
      entry.tlast_cycle = at;
      retry_delivered.push_back(entry);
      retry_data.push_back(retry_packet);
      if (retry_mismatches > 4) fail($sformatf("retry seq %0d: %0d bytes differ from the model", entry.seq, retry_mismatches));
      if (retry_head.seq >= 0) begin
        retry_counts.delivered++;
        retry_counts.trials += longint'(retry_head.trials);
        retry_counts.failed += longint'(retry_head.fail);
        retry_counts.recovered += longint'(retry_head.recovered);
      end
      $display("cycle %0d: retry seq %0d delivered, first beat %0d, fail %0d, trials %0d, %s", at, entry.seq,
               entry.first_cycle, entry.fail, retry_sts_trials,
               entry.written ? "model and written data" : "model data");
      retry_last_tlast = at;
      retry_in_packet = 1'b0;
      slots_freed++;
    endfunction

    // CYCLE MONITOR
    // Runs after the bench's own sampling of the cycle, with the cycle's
    // values still on the ports.
    function automatic void sys_sample(longint at);
      bit retry_active = retry_rst_n === 1'b1;
      bit protocol = 1'b0;
      bit overrun = 1'b0;

      tap_monitor_follow(at);

      if (!retry_active) begin
        capture_busy = 1'b0;
        slots_held = 0;
        overrun_pending = 1'b0;
        retry_counts = '{default: 0};
        retry_expected.delete();
        retry_in_packet = 1'b0;
        retry_hold = 1'b0;
        sys_config.enable = 1'b1;
        if (retry_tvalid !== 1'b0 || retry_pready !== 1'b0 || retry_evt_protocol !== 1'b0 || retry_evt_overrun !== 1'b0)
          fail("retry tvalid, pready or an event not low in reset");
        return;
      end

      // Capture
      slots_freed = 0;
      if (tap_abort === 1'b1 && capture_busy) capture_drop();
      if (tap_valid === 1'b1) capture_symbol(at, protocol, overrun);
      if (protocol) begin
        protocol_expected++;
        retry_counts.sticky_protocol = 1'b1;
        protocol_last_cycle = at;
      end
      if (retry_evt_protocol === 1'b1) protocol_seen++;
      if (retry_evt_protocol !== protocol)
        fail($sformatf("retry evt_protocol %0d, the capture rules give %0d", retry_evt_protocol, protocol));
      if (retry_evt_overrun === 1'b1) overruns_seen++;
      if (retry_evt_overrun !== overrun)
        fail($sformatf("retry evt_overrun %0d, the slot rules give %0d", retry_evt_overrun, overrun));

      // Output hold rule
      if (retry_hold && (retry_tvalid !== 1'b1 || retry_tdata !== held_tdata || retry_status() !== held_status))
        fail("retry output changed while tvalid was high and tready low");
      retry_hold = retry_tvalid === 1'b1 && retry_tready !== 1'b1;
      held_tdata = retry_tdata;
      held_status = retry_status();

      if (!retry_in_packet && retry_tvalid === 1'b1) retry_start_packet(at);
      if (retry_in_packet && retry_tvalid === 1'b1 && retry_tready === 1'b1) retry_accept_beat(at);
      slots_held -= slots_freed;

      // CTRL.enable from the end of its write's access cycle
      if (retry_psel === 1'b1 && retry_penable === 1'b1 && retry_pready === 1'b1 && retry_pslverr !== 1'b1 &&
          retry_pwrite === 1'b1 && retry_paddr === tcr_retry_pkg::RA_CTRL && retry_pstrb[0] === 1'b1)
        sys_config.enable = retry_pwdata[0];
    endfunction

    task automatic sys_monitor();
      forever begin
        @(cycle_done);
        sys_sample(cycle - 1);
      end
    endtask

    // BENCH START AND END
    task automatic sys_start(longint budget);
      if (!$test$plusargs("MAX_CYCLES")) max_cycles = budget;
      sys_config.enable = 1'b1;
      fork
        sys_monitor();
      join_none
      bring_up();
      retry_configure(SYS_MARGIN, SYS_WINDOW, SYS_COUNT, SYS_TABLE_K, SYS_TABLE_SUSPECT);
      mark_start();
    endtask

    // Waits until every sector completed on the tap has left the retry decoder.
    task automatic retry_drain();
      longint give_up = cycle + SYS_DECODE_MAX + 2 * SECTOR_BEATS;
      while (retry_expected.size() != 0 || retry_in_packet) begin
        if (cycle > give_up) begin
          fail($sformatf("%0d sectors completed on the tap never left the retry decoder",
                         retry_expected.size() + int'(retry_in_packet)));
          return;
        end
        @(posedge clk);
      end
      tick(16);
    endtask

    task automatic sys_final_checks();
      step = "retry decoder final checks";
      retry_drain();
      if (capture_busy) $display("tap sector seq %0d left open in capture after %0d symbols", capture.seq, capture_count);
      retry_check(tcr_retry_pkg::RA_CNT_CAPTURED, 32'(retry_counts.captured), "CNT_CAPTURED");
      retry_check(tcr_retry_pkg::RA_CNT_DELIVERED, 32'(retry_counts.delivered), "CNT_DELIVERED");
      retry_check(tcr_retry_pkg::RA_CNT_FAILED, 32'(retry_counts.failed), "CNT_FAILED");
      retry_check(tcr_retry_pkg::RA_CNT_RECOVERED, 32'(retry_counts.recovered), "CNT_RECOVERED");
      retry_check(tcr_retry_pkg::RA_CNT_DROPPED, 32'(retry_counts.dropped), "CNT_DROPPED");
      retry_check(tcr_retry_pkg::RA_CNT_TRIALS, 32'(retry_counts.trials), "CNT_TRIALS");
      retry_check(tcr_retry_pkg::RA_EVT_STICKY, {30'h0, retry_counts.sticky_protocol, retry_counts.sticky_overrun},
                  "EVT_STICKY");
      retry_check(tcr_retry_pkg::RA_STATUS, 32'h0, "STATUS");
      $display("retry decoder: %0d sectors completed in a slot, %0d delivered, %0d protocol errors, %0d fragments and %0d overruns dropped",
               captured.size(), retry_delivered.size(), protocol_seen, fragments_dropped, overruns_seen);
    endtask

    // SECTOR CHECKS
    function automatic int retry_index(int seq);
      foreach (retry_delivered[i]) if (retry_delivered[i].seq == seq) return i;
      return -1;
    endfunction

    function automatic int channel_index(int seq);
      for (int i = delivered.size() - 1; i >= 0; i--) if (delivered[i].seq == seq) return i;
      return -1;
    endfunction

    // The retry decoder must deliver the sector with sts_fail low and the
    // written bytes.
    function automatic void expect_recovered(int seq, string what);
      int index = retry_index(seq);
      if (index < 0) begin
        fail($sformatf("%s: seq %0d not delivered by the retry decoder", what, seq));
        return;
      end
      if (retry_delivered[index].fail || retry_delivered[index].model_fail)
        fail($sformatf("%s: seq %0d sts_fail %0d, model fail %0d, expected recovery", what, seq,
                       retry_delivered[index].fail, retry_delivered[index].model_fail));
      for (int i = 0; i < SECTOR_BYTES && retry_delivered[index].sector >= 0; i++)
        if (int'(retry_data[index][8*i+:8]) != tcr_chan_user_byte(retry_delivered[index].sector, i)) begin
          fail($sformatf("%s: seq %0d byte %0d is %02x, written %02x", what, seq, i, retry_data[index][8*i+:8],
                         tcr_chan_user_byte(retry_delivered[index].sector, i)));
          break;
        end
      if (retry_delivered[index].sector < 0) fail($sformatf("%s: seq %0d has no written sector", what, seq));
    endfunction

    // The retry decoder's bytes, fail flag and corrected count must equal the
    // channel's for the same sector.
    function automatic void expect_same_as_channel(int seq, string what);
      int mine = retry_index(seq);
      int theirs = channel_index(seq);
      if (mine < 0 || theirs < 0) begin
        fail($sformatf("%s: seq %0d delivered by the retry decoder %0d, by the channel %0d", what, seq, mine >= 0,
                       theirs >= 0));
        return;
      end
      if (retry_data[mine] != delivered_data[theirs]) begin
        for (int i = 0; i < SECTOR_BYTES; i++)
          if (retry_data[mine][8*i+:8] != delivered_data[theirs][8*i+:8]) begin
            fail($sformatf("%s: seq %0d byte %0d is %02x, channel %02x", what, seq, i, retry_data[mine][8*i+:8],
                           delivered_data[theirs][8*i+:8]));
            break;
          end
      end
      if (retry_delivered[mine].fail != delivered[theirs].fail)
        fail($sformatf("%s: seq %0d retry sts_fail %0d, channel %0d", what, seq, retry_delivered[mine].fail,
                       delivered[theirs].fail));
    endfunction

    // Rank list of one interleave from the symbols seen on the tap: keys
    // {~cand, score}, ties by index. Returns the first min(candidates, cap)
    // indices in ascending order.
    function automatic void rank_prefix(capture_sector_t sector, int interleave, ref int indices[$]);
      int keys[$];
      int order[$];
      int candidates = 0;
      int limit;
      indices.delete();
      for (int j = 0; j < RS_LENGTH; j++) begin
        int packed_symbol = sector.symbols[INTERLEAVES*j+interleave];
        bit cand = packed_symbol[14];
        keys.push_back((int'(!cand) << 4 | (packed_symbol >> 10 & 15)) * 1024 + j);
        candidates += int'(cand);
      end
      keys.sort();
      limit = candidates < sector.cap ? candidates : sector.cap;
      if (limit > SYS_CAP_MAX) limit = SYS_CAP_MAX;
      for (int e = 0; e < limit; e++) indices.push_back(keys[e] % 1024);
      indices.sort();
    endfunction

    function automatic int captured_index(int seq);
      for (int i = captured.size() - 1; i >= 0; i--) if (captured[i].seq == seq) return i;
      return -1;
    endfunction

    // The first c_u rank entries of each interleave must be the channel's
    // erasure list of the same sector, verdict v of the last read_outcomes.
    function automatic void expect_lists_match(int seq, int v, string what);
      int index = captured_index(seq);
      if (index < 0) begin
        fail($sformatf("%s: seq %0d never completed on the tap", what, seq));
        return;
      end
      for (int u = 0; u < INTERLEAVES; u++) begin
        int ranked[$];
        int listed[$];
        bit same;
        rank_prefix(captured[index], u, ranked);
        for (int e = 0; e < verdicts[v].count[u]; e++) listed.push_back(verdicts[v].list[u][e]);
        listed.sort();
        same = ranked.size() == listed.size();
        foreach (ranked[e]) if (same && ranked[e] != listed[e]) same = 1'b0;
        if (!same)
          fail($sformatf("%s: seq %0d interleave %0d, first %0d rank entries of the tap symbols: %s, channel list (%0d): %s",
                         what, seq, u, ranked.size(), list_text(ranked), listed.size(), list_text(listed)));
      end
    endfunction

    // STIMULUS
    // A burst defect written over pairs of neighbouring symbols: interleave 1
    // takes 24 errors, each next to an error of interleave 0 or 2, which
    // take 12 each. The channel fails interleave 1. The retry decoder
    // corrects 0 and 2 by trial 0, and their corrections make the 24 symbols
    // suspects of interleave 1 in the second iteration.
    task automatic write_pair_defect(int sector);
      bit used[int];
      int pairs = 0;
      while (pairs < 24) begin
        int j = rng.range(8, 800);
        if (used.exists(j) || used.exists(j - 1) || used.exists(j + 1)) continue;
        used[j] = 1'b1;
        tcr_chan_corrupt_symbol(sector, INTERLEAVES * j + 1, rng.range(1, 1023));
        tcr_chan_corrupt_symbol(sector, INTERLEAVES * j + (pairs < 12 ? 0 : 2), rng.range(1, 1023));
        pairs++;
      end
    endtask

    // TEST 1: A SECTOR THE CHANNEL FAILS, RECOVERED ON A RETRY READ
    task automatic test_sys_retry_read();
      int seq;
      sys_start(60_000);
      lay_sectors(1);
      write_pair_defect(laid[0]);

      step = "first read, tap off";
      read_outcomes('{OUTCOME_FAIL});
      tick(200);
      if (captured.size() != 0) fail("tap carried a sector with TAP_CTRL.enable clear");

      step = "retry read, tap on";
      tap_enable(1'b1);
      seq = seq_now();
      read_outcomes('{OUTCOME_FAIL});
      retry_drain();
      expect_recovered(seq, step);
      expect_lists_match(seq, 0, step);
      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // Holds tready low once the given sector of the read has been presented
    // for 100 cycles.
    task automatic stall_retry_output(int sector, int cycles);
      int wanted = retry_delivered.size() + sector;
      longint give_up = cycle + 20_000 * (sector + 1);
      while (retry_delivered.size() < wanted || !retry_in_packet) begin
        if (cycle > give_up) $fatal(1, "watchdog: retry sector %0d of the read never presented (step '%s')", sector, step);
        @(posedge clk);
      end
      retry_stall_from = cycle + 100;
      retry_stall_until = cycle + 100 + longint'(cycles);
    endtask

    // TEST 2: SECTORS THE CHANNEL CORRECTS, BACK TO BACK
    // Four sectors at full rate with up to 18 symbol errors per interleave,
    // one with 20 in interleave 3, then four noisy sectors.
    task automatic test_sys_corrected_b2b();
      int seq;
      sys_start(90_000);
      tap_enable(1'b1);

      step = "written errors";
      lay_sectors(4);
      foreach (laid[i])
        for (int u = 0; u < INTERLEAVES; u++) corrupt_interleave(laid[i], u, i == 2 && u == 3 ? 20 : rng.range(0, 18));
      seq = seq_now();
      fork
        read_outcomes('{OUTCOME_PASS, OUTCOME_PASS, OUTCOME_PASS, OUTCOME_PASS});
        stall_retry_output(1, 400);
      join
      retry_drain();
      for (int i = 0; i < 4; i++) begin
        expect_recovered(seq + i, step);
        expect_same_as_channel(seq + i, step);
        expect_lists_match(seq + i, i, step);
      end

      step = "noisy sectors";
      tcr_chan_set_channel(25.5, 2.0, 1.0, 0.0);
      lay_sectors(4);
      seq = seq_now();
      read_outcomes('{OUTCOME_EITHER, OUTCOME_EITHER, OUTCOME_EITHER, OUTCOME_EITHER});
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      retry_drain();
      for (int i = 0; i < 4; i++) begin
        expect_lists_match(seq + i, i, step);
        if (!verdicts[i].fail) begin
          expect_recovered(seq + i, step);
          expect_same_as_channel(seq + i, step);
        end else $display("noisy sector %0d failed in the channel, compared with the model only", i);
      end
      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // TEST 3: ERASURE CAP BELOW 40
    // Every symbol is a candidate with thr_low 15, so each list holds the cap.
    // Only trial 0 runs. In the first sector interleave 1 fails (12 errors
    // beside 20 erasures) and interleave 2 is corrected at the limit. The
    // second sector has 10 errors in interleave 3, which only a cap of 20
    // corrects.
    task automatic test_sys_cap_below_40();
      int seq;
      int counts[2][INTERLEAVES] = '{'{8, 12, 10, 0}, '{0, 3, 0, 10}};
      sys_start(60_000);
      retry_configure(SYS_MARGIN, SYS_WINDOW, 0, SYS_TABLE_K, SYS_TABLE_SUSPECT);
      reg_write(REG_ERASE_CFG, 32'h14F6);
      tap_enable(1'b1);

      step = "ERASE_CFG.cap 20";
      lay_sectors(2);
      foreach (laid[i])
        for (int u = 0; u < INTERLEAVES; u++) corrupt_interleave(laid[i], u, counts[i][u]);
      seq = seq_now();
      read_outcomes('{OUTCOME_EITHER, OUTCOME_EITHER});
      retry_drain();
      for (int i = 0; i < 2; i++) begin
        int index = captured_index(seq + i);
        $display("sector %0d: channel fail %0d, failed interleaves %b, lists %0d %0d %0d %0d", i, verdicts[i].fail,
                 verdicts[i].interleave_fail, verdicts[i].count[0], verdicts[i].count[1], verdicts[i].count[2],
                 verdicts[i].count[3]);
        for (int u = 0; u < INTERLEAVES; u++)
          if (verdicts[i].count[u] != 20)
            fail($sformatf("%s: channel lists %0d erasures in interleave %0d, not the cap", step, verdicts[i].count[u], u));
        if (index >= 0 && captured[index].cap != 20)
          fail($sformatf("%s: tap_cap %0d, ERASE_CFG.cap 20", step, captured[index].cap));
        expect_lists_match(seq + i, i, step);
        expect_same_as_channel(seq + i, step);
      end
      if (verdicts.size() == 2 && (verdicts[0].interleave_fail != 4'b0010 || verdicts[1].interleave_fail != 4'b0000))
        fail($sformatf("%s: channel fails interleaves %b and %b, the stimulus is meant to give 0010 and 0000", step,
                       verdicts[0].interleave_fail, verdicts[1].interleave_fail));

      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // TEST 4: TAP DISABLED IN MID-SECTOR, AND AN ABORT
    // Each read holds a clean sector and a defect sector that only the retry
    // decoder corrects.
    // - tap off from symbol 1,000 of the first, on again between the sectors:
    //   the second's first symbol meets the fragment, a protocol error
    // - tap off at symbol 1,000 and on at 2,000 of the first: its last symbol
    //   comes early in the count, a protocol error
    // - gate falls in the first sector's data field: tap_abort drops the
    //   fragment without an event, and the defect sector is read alone
    task automatic wait_tap_symbols(int count);
      longint give_up = cycle + 12_000;
      while (!capture_busy || capture_count < count) begin
        if (cycle > give_up) $fatal(1, "watchdog: tap sector never reached symbol %0d (step '%s')", count, step);
        @(posedge clk);
      end
    endtask

    task automatic toggle_read(int phase);
      int seq;
      int protocol_before = protocol_expected;
      int seen_before = protocol_seen;
      lay_sectors(2, 1000, 1000);
      write_pair_defect(laid[1]);
      seq = seq_now();
      fork
        read_outcomes('{OUTCOME_PASS, OUTCOME_FAIL});
        begin
          longint cut_at;
          wait_tap_symbols(1000);
          tap_enable(1'b0, 1'b1);
          cut_at = cycle;
          if (phase == 0) begin
            longint give_up = cycle + 6000;
            while (last_symbol_handed < cut_at) begin
              if (cycle > give_up) $fatal(1, "watchdog: last symbol of the first sector never handed (step '%s')", step);
              @(posedge clk);
            end
            tap_enable(1'b1);
          end else begin
            wait_until_cycle(cycle + longint'(1000 * 5510 / SYS_SYMBOLS));
            tap_enable(1'b1, 1'b1);
          end
        end
      join
      retry_drain();
      expect_recovered(seq + 1, step);
      if (retry_index(seq) >= 0) fail($sformatf("%s: the cut sector seq %0d was delivered", step, seq));
      if (protocol_seen - seen_before != 1 || protocol_expected - protocol_before != 1)
        fail($sformatf("%s: %0d protocol errors, capture rules give %0d, expected 1", step, protocol_seen - seen_before,
                       protocol_expected - protocol_before));
      else if (captured_index(seq + 1) >= 0) begin
        longint next_first = captured[captured_index(seq + 1)].first_cycle;
        if (phase == 0 ? protocol_last_cycle != next_first : protocol_last_cycle >= next_first)
          fail($sformatf("%s: protocol error in cycle %0d, next first symbol in %0d", step, protocol_last_cycle,
                         next_first));
      end
    endtask

    task automatic test_sys_tap_toggle();
      int seq;
      int protocol_before;
      sys_start(80_000);
      tap_enable(1'b1);

      step = "tap off in mid-sector, on for the next sector";
      toggle_read(0);
      step = "tap off and on within one sector";
      toggle_read(1);

      step = "abort in mid-sector";
      protocol_before = protocol_seen;
      lay_sectors(1);
      begin_read(laid[0], 0, phase_q);
      wait_tap_symbols(1500);
      schedule_fall(cycle + 2);
      wait_idle();
      wait_event_count(EV_ABORT, events_at_start[EV_ABORT] + 1, 500, step);
      tick(4);
      if (capture_busy) fail("the aborted sector is still open in capture after evt_abort");
      lay_sectors(1);
      write_pair_defect(laid[0]);
      seq = seq_now();
      read_outcomes('{OUTCOME_FAIL});
      retry_drain();
      expect_recovered(seq, step);
      if (protocol_seen != protocol_before) fail($sformatf("%s: protocol error after an abort", step));

      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // TEST 5: CHANNEL RESET IN MID-SECTOR
    // The retry decoder keeps its reset high. The fragment stays open in
    // capture until the next first symbol, which is a protocol error and
    // starts the defect sector.
    task automatic test_sys_channel_reset();
      int seq;
      longint at;
      sys_start(60_000);
      tap_enable(1'b1);

      step = "channel reset in mid-sector";
      lay_sectors(1);
      begin_read(laid[0], 0, phase_q);
      wait_tap_symbols(1700);
      at = cycle + 2;
      reset_from = at;
      reset_until = at + RESET_CYCLES;
      gate_fall_at = at;
      wait_until_cycle(reset_until);
      forget_zones();
      bring_up();
      if (!capture_busy) fail("capture closed the fragment before the next first symbol");
      tap_enable(1'b1);

      step = "retry read after the reset";
      lay_sectors(1);
      write_pair_defect(laid[0]);
      seq = seq_now();
      read_outcomes('{OUTCOME_FAIL});
      retry_drain();
      expect_recovered(seq, step);
      if (protocol_seen != 1 || protocol_expected != 1)
        fail($sformatf("%s: %0d protocol errors, capture rules give %0d, expected 1", step, protocol_seen,
                       protocol_expected));

      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // TEST 6: A FRAGMENT WHILE THE OTHER SLOT IS HELD
    // The retry output is stalled, so the first sector keeps its slot. The
    // second is cut by the tap, and its slot is freed in the cycle of the
    // third sector's first symbol, where it still counts as busy. The third
    // is dropped with an overrun, and the next sector that takes a slot
    // carries the flag.
    task automatic test_sys_fragment_slot();
      int seq;
      sys_start(70_000);
      tap_enable(1'b1);
      retry_stall_from = cycle;

      step = "fragment with the other slot held";
      lay_sectors(3, 1000, 1000);
      write_pair_defect(laid[2]);
      seq = seq_now();
      fork
        read_outcomes('{OUTCOME_PASS, OUTCOME_PASS, OUTCOME_FAIL});
        begin
          longint give_up = cycle + 20_000;
          longint cut_at;
          while (captured.size() == 0) @(posedge clk);
          wait_tap_symbols(1000);
          tap_enable(1'b0, 1'b1);
          cut_at = cycle;
          while (last_symbol_handed < cut_at) @(posedge clk);
          tap_enable(1'b1);
          while (overruns_seen == 0 && protocol_seen == 0) begin
            if (cycle > give_up) $fatal(1, "watchdog: no first symbol after the fragment (step '%s')", step);
            @(posedge clk);
          end
          tick(100);
          retry_stall_until = cycle;
        end
      join
      retry_drain();
      if (retry_index(seq + 2) >= 0) fail($sformatf("%s: seq %0d delivered, a drop was expected", step, seq + 2));
      if (overruns_seen != 1 || protocol_seen != 1)
        fail($sformatf("%s: %0d overruns and %0d protocol errors, expected 1 and 1", step, overruns_seen, protocol_seen));

      step = "retry read after the drop";
      lay_sectors(1);
      write_pair_defect(laid[0]);
      seq = seq_now();
      read_outcomes('{OUTCOME_FAIL});
      retry_drain();
      expect_recovered(seq, step);
      if (retry_index(seq) >= 0 && !retry_delivered[retry_index(seq)].overrun_before)
        fail($sformatf("%s: seq %0d delivered without sts_overrun_before", step, seq));

      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // TEST 7: NOISY SECTORS
    // At 23.3 dB the channel fails about half of the sectors, and the model
    // recovers about half of those from the tap symbols. Each sector is read
    // alone, so that a long retry decode never meets the next sector.
    task automatic test_sys_low_snr();
      int failed = 0;
      int recovered = 0;
      sys_start(250_000);
      tap_enable(1'b1);
      tcr_chan_set_channel(23.3, 2.0, 1.0, 0.0);
      for (int i = 0; i < 8; i++) begin
        int seq;
        step = $sformatf("noisy sector %0d", i);
        lay_sectors(1);
        seq = seq_now();
        read_outcomes('{OUTCOME_EITHER});
        retry_drain();
        if (verdicts.size() != 1) continue;
        if (!verdicts[0].fail) begin
          expect_recovered(seq, step);
          expect_same_as_channel(seq, step);
        end else begin
          int index = retry_index(seq);
          failed++;
          if (index >= 0 && !retry_delivered[index].fail) begin
            recovered++;
            expect_recovered(seq, step);
          end
        end
      end
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      $display("noisy sectors: %0d failed in the channel, %0d of them recovered by the retry decoder", failed, recovered);
      if (recovered == 0) fail("no sector that the channel failed was recovered, so the test misses its case");
      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // TEST 8: RETRY DECODER RESET IN MID-SECTOR
    // The channel keeps running. The rest of the sector carries no first
    // symbol, so capture ignores it without a protocol error. An APB read
    // starts in the first cycle after the reset and must complete without a
    // wait state. The next sector is recovered with the table written again.
    task automatic test_sys_retry_reset();
      int seq;
      logic [31:0] id;
      bit error;
      sys_start(60_000);
      tap_enable(1'b1);

      step = "retry reset in mid-sector";
      lay_sectors(1);
      write_pair_defect(laid[0]);
      seq = seq_now();
      fork
        read_outcomes('{OUTCOME_FAIL});
        begin
          wait_tap_symbols(1500);
          retry_reset_from = cycle + 2;
          retry_reset_until = cycle + 2 + RESET_CYCLES;
          wait_until_cycle(retry_reset_until);
          retry_access(1'b0, tcr_retry_pkg::RA_ID, 32'h0, id, error);
          if (error || id !== tcr_retry_pkg::RETRY_ID)
            fail($sformatf("retry ID reads 0x%08x%s in the first cycle after reset", id, error ? " with pslverr" : ""));
        end
      join
      retry_drain();
      if (retry_index(seq) >= 0) fail($sformatf("%s: seq %0d delivered after the reset", step, seq));
      if (protocol_seen != 0) fail($sformatf("%s: %0d protocol errors", step, protocol_seen));
      retry_configure(SYS_MARGIN, SYS_WINDOW, SYS_COUNT, SYS_TABLE_K, SYS_TABLE_SUSPECT);

      step = "retry read after the reset";
      lay_sectors(1);
      write_pair_defect(laid[0]);
      seq = seq_now();
      read_outcomes('{OUTCOME_FAIL});
      retry_drain();
      expect_recovered(seq, step);

      tap_enable(1'b0);
      sys_final_checks();
    endtask

    // TEST 9: CTRL.ENABLE IN MID-TRAFFIC
    // Four defect sectors back to back, each failed by the channel. Enable
    // is cleared in the middle of the first, which still completes, and set
    // in the middle of the third, whose rest carries no first symbol. The
    // second and third are ignored without an event, and the fourth is
    // recovered. A second read with enable set throughout follows.
    task automatic wait_tap_sector(int seq, int count);
      longint give_up = cycle + 40_000;
      while (!(tap_open && tap_current.seq == (seq & SEQ_MASK) && tap_count >= count)) begin
        if (cycle > give_up) $fatal(1, "watchdog: tap seq %0d never reached symbol %0d (step '%s')", seq, count, step);
        @(posedge clk);
      end
    endtask

    task automatic test_sys_retry_enable();
      int seq;
      sys_start(90_000);
      tap_enable(1'b1);

      step = "enable cleared and set in mid-sector";
      lay_sectors(4);
      foreach (laid[i]) write_pair_defect(laid[i]);
      seq = seq_now();
      fork
        read_outcomes('{OUTCOME_FAIL, OUTCOME_FAIL, OUTCOME_FAIL, OUTCOME_FAIL});
        begin
          wait_tap_sector(seq, 1500);
          retry_write(tcr_retry_pkg::RA_CTRL, 32'h0);
          $display("cycle %0d: CTRL.enable cleared at tap symbol %0d of seq %0d", cycle, tap_count, seq);
          wait_tap_sector(seq + 2, 1500);
          retry_write(tcr_retry_pkg::RA_CTRL, 32'h1);
          $display("cycle %0d: CTRL.enable set at tap symbol %0d of seq %0d", cycle, tap_count, seq + 2);
        end
      join
      retry_drain();
      expect_recovered(seq, step);
      expect_recovered(seq + 3, step);
      for (int i = 1; i <= 2; i++) begin
        if (retry_index(seq + i) >= 0)
          fail($sformatf("%s: seq %0d delivered, offered with enable clear", step, seq + i));
        if (captured_index(seq + i) >= 0)
          fail($sformatf("%s: seq %0d captured, offered with enable clear", step, seq + i));
      end
      if (protocol_seen != 0 || overruns_seen != 0)
        fail($sformatf("%s: %0d protocol errors and %0d overruns", step, protocol_seen, overruns_seen));
      retry_check(tcr_retry_pkg::RA_CNT_CAPTURED, 32'd2, "CNT_CAPTURED");
      retry_check(tcr_retry_pkg::RA_CTRL, 32'h1, "CTRL");

      step = "enable set throughout";
      lay_sectors(2);
      foreach (laid[i]) write_pair_defect(laid[i]);
      seq = seq_now();
      read_outcomes('{OUTCOME_FAIL, OUTCOME_FAIL});
      retry_drain();
      expect_recovered(seq, step);
      expect_recovered(seq + 1, step);
      retry_check(tcr_retry_pkg::RA_CNT_CAPTURED, 32'd4, "CNT_CAPTURED");

      tap_enable(1'b0);
      sys_final_checks();
    endtask

    task automatic run_sys_test(output bit found);
      found = 1'b1;
      case (test_name)
        "sys_retry_read": test_sys_retry_read();
        "sys_corrected_b2b": test_sys_corrected_b2b();
        "sys_cap_below_40": test_sys_cap_below_40();
        "sys_tap_toggle": test_sys_tap_toggle();
        "sys_channel_reset": test_sys_channel_reset();
        "sys_fragment_slot": test_sys_fragment_slot();
        "sys_low_snr": test_sys_low_snr();
        "sys_retry_reset": test_sys_retry_reset();
        "sys_retry_enable": test_sys_retry_enable();
        default: found = 1'b0;
      endcase
    endtask
