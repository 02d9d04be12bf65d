    function automatic longint test_budget(string name);
      case (name)
        "single_sector": return 20_000;
        "mark_errors": return 30_000;
        "back_to_back": return 40_000;
        "zone_switch_b2b": return 45_000;
        "mark_window_end": return 30_000;
        "timeout_gate_held": return 30_000;
        "overrun": return 45_000;
        "gate_fall_sweep": return 60_000;
        "reset_mid_output": return 45_000;
        "apb_commit_b2b": return 50_000;
        "invalid_zone": return 45_000;
        "latency": return 70_000;
        "corrupt_symbol": return 40_000;
        "registers": return 60_000;
        "random": return 90_000;
        "rate_offset": return 50_000;
        "half_bit_phase": return 50_000;
        "front_end": return 35_000;
        "eq_misset": return 60_000;
        "b2b_phase_step": return 35_000;
        "loop_freeze": return 70_000;
        "open_loop": return 40_000;
        "eq_freeze": return 30_000;
        "eq_freeze_mid_read": return 30_000;
        "loop_after_timeout": return 30_000;
        "sync_preambles": return 40_000;
        "reset_phases": return 90_000;
        "corner_mark_window": return 25_000;
        "corner_erasures_40": return 25_000;
        "corner_pad_erasures": return 25_000;
        "corner_zone_switch": return 30_000;
        "corner_overrun": return 40_000;
        "full_rate_b2b": return 60_000;
        "counter_races": return 80_000;
        default: return 20_000;
      endcase
    endfunction

    // TEST HELPERS
    int events_at_start[EVENTS];
    int delivered_at_start;

    function automatic void mark_start();
      events_at_start = all_events;
      delivered_at_start = delivered.size();
    endfunction

    function automatic void expect_events(int kind, int count);
      if (all_events[kind] - events_at_start[kind] != count)
        fail($sformatf("%0d %s events in this test, expected %0d", all_events[kind] - events_at_start[kind],
                       event_name(kind), count));
    endfunction

    function automatic void expect_delivered(int count);
      if (delivered.size() - delivered_at_start != count)
        fail($sformatf("%0d sectors delivered in this test, expected %0d", delivered.size() - delivered_at_start,
                       count));
    endfunction

    // The zone error pulses in the cycle after the snapshot request.
    function automatic void expect_zone_error_at(longint request);
      if (last_event_at[EV_ZONE_ERROR] != request + 1)
        fail($sformatf("zone error in cycle %0d, request in cycle %0d", last_event_at[EV_ZONE_ERROR], request));
    endfunction

    function automatic int delivered_seq(int index);
      return delivered[delivered_at_start+index].seq;
    endfunction

    // One sector at a fresh phase, with clean data expected.
    task automatic clean_read(int zone = 0);
      int seq;
      step = "clean read";
      lay_sectors(1);
      begin_read(laid[0], zone, draw_phase());
      seq = seq_now();
      expect_sector(laid[0], seq, zone == 0);
      end_read_after(laid[0]);
    endtask

    // Reads the given sectors under one gate with the zone's start phase.
    task automatic read_all(int zone, longint phase, int fall_delay = 16);
      int seq;
      begin_read(laid[0], zone, phase);
      seq = seq_now();
      foreach (laid[i]) expect_sector(laid[i], seq + i, zone == 0);
      end_read_after(laid[laid.size()-1], fall_delay);
    endtask

    // SINGLE SECTOR
    task automatic test_single_sector();
      bring_up();
      mark_start();
      step = "single sector";
      lay_sectors(1);
      read_all(0, phase_q);
      drain();
      expect_delivered(1);
      expect_events(EV_SYNC_FOUND, 1);
      expect_events(EV_SECTOR_END, 1);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_events(EV_ABORT, 0);
    endtask

    // MARK ERRORS
    // Two written NRZI errors in the mark invert the levels between them, so
    // only the NRZI distance finds it; one error is found by either form.
    task automatic test_mark_errors();
      bring_up();
      mark_start();
      step = "marks with two and one written errors";
      lay_sectors(2);
      tcr_chan_corrupt_mark(laid[0], 2);
      tcr_chan_corrupt_mark(laid[1], 1);
      read_all(0, phase_q);
      drain();
      expect_delivered(2);
      expect_events(EV_SYNC_FOUND, 2);
      expect_events(EV_SYNC_TIMEOUT, 0);
    endtask

    // BACK TO BACK
    task automatic test_back_to_back();
      bring_up();
      mark_start();
      step = "back-to-back sectors";
      ready_mode = READY_RANDOM;
      ready_percent = 70;
      lay_sectors(4);
      read_all(0, phase_q);
      drain();
      expect_delivered(4);
      expect_events(EV_SECTOR_END, 4);
      for (int i = 1; i < 4; i++)
        if (delivered_seq(i) != ((delivered_seq(0) + i) & SEQ_MASK))
          fail($sformatf("sequence %0d follows %0d", delivered_seq(i), delivered_seq(i - 1)));
    endtask

    // ZONE SWITCH BETWEEN BACK-TO-BACK SECTORS
    // The second read is noisy, so that each zone leaves its own raw errors
    // and the twin tells which zone a sector was decoded with.
    task automatic test_zone_switch_b2b();
      real snr[2] = '{100.0, 26.0};
      bring_up();
      mark_start();
      foreach (snr[r]) begin
        int seq;
        bit clean = snr[r] >= 100.0;
        step = $sformatf("zone switch at %0.0f dB", snr[r]);
        tcr_chan_set_channel(snr[r], 2.0, 1.0, 0.0);
        lay_sectors(3);
        begin_read(laid[0], 0, draw_phase());
        seq = seq_now();
        expect_sector(laid[0], seq, clean);
        expect_sector(laid[1], seq + 1, 1'b0, 1);
        expect_sector(laid[2], seq + 2, clean);
        zone_select_at(data_end_cycle(current_read, laid[0]) + 2, 1);
        zone_select_at(data_end_cycle(current_read, laid[1], 1) + 2, 0);
        end_read_after(laid[2]);
      end
      drain();
      expect_delivered(6);
      expect_events(EV_ZONE_ERROR, 0);
    endtask

    // SYNC MARK AT THE END OF THE SEARCH WINDOW
    // The window that just reaches the mark is found by bisection; every
    // trial is also checked against the twin. The trial gate falls as soon as
    // the outcome is known, so found trials end in an abort.
    task automatic window_trial(int sector, int window, output bit found);
      int found_before = all_events[EV_SYNC_FOUND];
      int timeout_before = all_events[EV_SYNC_TIMEOUT];
      longint give_up;
      reg_write(REG_SYNC_WINDOW, 32'(window));
      begin_read(sector, 0, phase_q, 8);
      give_up = gate_rise_at + 400;
      while (all_events[EV_SYNC_FOUND] == found_before && all_events[EV_SYNC_TIMEOUT] == timeout_before) begin
        if (cycle > give_up) $fatal(1, "watchdog: window %0d gave neither a mark nor a timeout", window);
        @(posedge clk);
      end
      found = all_events[EV_SYNC_FOUND] != found_before;
      schedule_fall(cycle + 1);
      wait_idle();
    endtask

    // The timing loop is frozen from each rise, so the bits lie where the open
    // loop puts them and the qualification bit follows from the geometry.
    task automatic test_mark_window_end();
      int sector;
      int low = 0;
      int high = int'(SYNC_WINDOW_RESET);
      int seq;
      bit found;
      longint mark_end;
      bring_up();
      set_loop_cfg(FREEZE_TIMING);
      mark_start();
      step = "window bisection";
      lay_sectors(1);
      sector = laid[0];
      window_trial(sector, high, found);
      if (!found) begin
        fail("mark not found with the reset window");
        return;
      end
      window_trial(sector, low, found);
      if (found) fail("mark found with an empty window");
      while (high - low > 1) begin
        int middle = (low + high) / 2;
        window_trial(sector, middle, found);
        if (found) high = middle;
        else low = middle;
      end
      $display("mark ends %0d bits after qualification", high);

      // On a clean preamble the run starts with the first ready word (bit
      // 128) and reaches SYNC_QUAL.len = 48 on bit 175.
      mark_end = read_bit(current_read, tcr_chan_sector_bit(sector, 2), 0) - 1;
      if (mark_end - high != 175)
        fail($sformatf("mark ends on read bit %0d and needs a window of %0d, so qualification is on bit %0d, not 175",
                       mark_end, high, mark_end - high));

      step = "mark on the last window bit";
      reg_write(REG_SYNC_WINDOW, 32'(high));
      begin_read(sector, 0, phase_q, 8);
      seq = seq_now();
      expect_sector(sector, seq);
      end_read_after(sector);

      step = "mark one bit past the window";
      reg_write(REG_SYNC_WINDOW, 32'(high - 1));
      begin_read(sector, 0, phase_q, 8);
      wait_event_count(EV_SYNC_TIMEOUT, all_events[EV_SYNC_TIMEOUT] + 1, 400, "window one bit short");
      schedule_fall(cycle + 40);
      wait_idle();
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      set_loop_cfg('0);
      drain();
      expect_delivered(1);
    endtask

    // TIMEOUT WITH THE GATE HELD
    task automatic test_timeout_gate_held();
      bring_up();
      mark_start();
      step = "timeout, gate held";
      lay_sectors(2);
      tcr_chan_corrupt_mark(laid[0], 3);
      begin_read(laid[0], 0, phase_q);
      end_read_after(laid[1]);
      drain();
      expect_events(EV_SYNC_TIMEOUT, 1);
      expect_events(EV_SYNC_FOUND, 0);
      expect_events(EV_ABORT, 0);
      expect_delivered(0);
      clean_read();
      drain();
      expect_delivered(1);
    endtask

    // OUTPUT BACKPRESSURE BEYOND THE BUFFER
    // Ready is held low until the fourth mark: the first two sectors fill the
    // slots, the next two are dropped and the fifth carries overrun_before.
    task automatic test_overrun();
      int found_before;
      bring_up();
      mark_start();
      step = "overrun";
      lay_sectors(5);
      stall_from = cycle + 1;
      stall_until = NEVER;
      found_before = all_events[EV_SYNC_FOUND];
      read_all_start();
      wait_event_count(EV_SYNC_FOUND, found_before + 4, 30_000, "fourth mark under backpressure");
      stall_until = cycle + 1;
      end_read_after(laid[4]);
      drain();
      expect_events(EV_OVERRUN, 2);
      expect_delivered(3);
      if (delivered.size() - delivered_at_start == 3) begin
        int first = delivered_seq(0);
        if (delivered_seq(1) != ((first + 1) & SEQ_MASK) || delivered_seq(2) != ((first + 4) & SEQ_MASK))
          fail($sformatf("delivered sequence %0d %0d %0d, expected a gap of two", first, delivered_seq(1),
                         delivered_seq(2)));
        for (int i = 0; i < 3; i++)
          if (delivered[delivered_at_start+i].overrun_before != (i == 2))
            fail($sformatf("overrun_before %0d on delivered sector %0d", delivered[delivered_at_start+i].overrun_before, i));
      end
    endtask

    // Rise for laid sectors whose end the caller schedules.
    task automatic read_all_start(int zone = 0);
      int seq;
      begin_read(laid[0], zone, phase_q);
      seq = seq_now();
      foreach (laid[i]) expect_sector(laid[i], seq + i, zone == 0);
    endtask

    // GATE FALL SWEEP
    task automatic test_gate_fall_sweep();
      int offsets[6] = '{-1500, -1, 0, 1, 2, 30};
      bring_up();
      mark_start();
      foreach (offsets[i]) begin
        int seq;
        step = $sformatf("gate fall %0d cycles from the last-tap cycle", offsets[i]);
        lay_sectors(1);
        begin_read(laid[0], 0, draw_phase());
        seq = seq_now();
        expect_sector(laid[0], seq);
        if (offsets[i] < -64) begin
          schedule_fall(data_end_cycle(current_read, laid[0]) + longint'(offsets[i]));
        end else begin
          longint data_end;
          data_end_exact(laid[0], seq, data_end);
          schedule_fall(data_end + longint'(offsets[i]));
        end
        wait_idle();
      end
      drain();
      expect_events(EV_ABORT, 3);
      expect_delivered(3);
      clean_read();
      drain();
      expect_delivered(4);
    endtask

    // RESET WHILE A SECTOR IS OUTPUT
    task automatic test_reset_mid_output();
      int beats[3] = '{0, 300, 511};
      bring_up();
      mark_start();
      foreach (beats[i]) begin
        longint reset_at;
        longint give_up;
        logic [31:0] id;
        int zone_errors;
        step = $sformatf("reset at beat %0d", beats[i]);
        lay_sectors(1);
        read_all(0, draw_phase());
        give_up = cycle + 2 * LATENCY;
        while (tcr_twin_pending() == 0) begin
          if (cycle > give_up) $fatal(1, "watchdog: no sector predicted before the reset");
          @(posedge clk);
        end
        reset_at = expected_first_cycle() + longint'(beats[i]);
        wait_until_cycle(reset_at - 2);
        zone_errors = all_events[EV_ZONE_ERROR];
        reset_from = reset_at;
        reset_until = reset_at + 3;
        gate_rise_at = reset_until;
        gate_fall_at = reset_until + 40;
        zone_select_at(reset_at - 1, 0);
        wait_until_cycle(reset_until);
        forget_zones();
        if (beats_at_reset != beats[i])
          fail($sformatf("%0d beats accepted before the reset, expected %0d", beats_at_reset, beats[i]));
        reg_read(REG_ID, id);
        if (id !== ID_VALUE) fail($sformatf("ID reads 0x%08x after reset", id));
        if (apb_done_cycle < reset_until + longint'(ZONE_CLEAR) - 1)
          fail($sformatf("APB access of the first cycle after reset completed in cycle %0d, the clear lasts until %0d",
                         apb_done_cycle, reset_until + longint'(ZONE_CLEAR) - 1));
        wait_idle();
        tick(8);
        if (all_events[EV_ZONE_ERROR] - zone_errors != 1)
          fail($sformatf("%0d zone errors for the rise after reset, expected 1", all_events[EV_ZONE_ERROR] - zone_errors));
        else expect_zone_error_at(reset_until + 1);
        setup_zones();
      end
      expect_delivered(0);
      clean_read();
      drain();
      expect_delivered(1);
    endtask

    // APB WRITES AND COMMITS AROUND A BACK-TO-BACK BOUNDARY
    // The zones differ in eq_dc only, so every version finds the mark, and
    // noise makes the versions give different data. The twin decides which
    // version each sector must use.
    zone_image_t dc_version[4];
    int apb_errors_seen;

    task automatic zone_write_raw(int zone, int index, logic [31:0] data);
      logic [31:0] ignored;
      bit error;
      apb_access(1'b1, zone_addr(REG_ZONE_SHADOW, zone, index / 8, index % 8), data, 4'hF, ignored, error);
      apb_errors_seen += int'(error);
    endtask

    task automatic write_stream(longint stop_at, int version);
      int zone = 0;
      while (cycle < stop_at) begin
        zone_write_raw(zone, 5, dc_version[version][32*5+:32]);
        zone = 1 - zone;
        version = (version + 1) % 4;
      end
    endtask

    task automatic test_apb_commit_b2b();
      int seq;
      int base_offset;
      bring_up();
      tcr_chan_set_channel(26.0, 2.0, 1.0, 0.0);
      for (int v = 0; v < 4; v++) begin
        int dc = int'($signed(case_d20[FLD_EQ_DC+:FLD_EQ_DC_W])) + (v == 0 ? 0 : v == 1 ? 3 : v == 2 ? -3 : 6);
        dc_version[v] = with_phase(case_d20, phase_q);
        dc_version[v][FLD_EQ_DC+:FLD_EQ_DC_W] = 8'(dc);
      end
      set_zone(0, dc_version[0]);
      set_zone(1, dc_version[1]);
      zone_delay[1] = delay_d20;
      mark_start();
      step = "commits around back-to-back boundaries";
      lay_sectors(6);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      foreach (laid[i]) expect_sector(laid[i], seq + i, 1'b0);
      for (int i = 0; i < 5; i++) zone_select_at(data_end_cycle(current_read, laid[i]) + 2, (i + 1) % 2);
      base_offset = rng.range(-4, 0);
      for (int i = 0; i < 5; i++) begin
        longint request = data_end_cycle(current_read, laid[i]) + 8;
        int offset = base_offset + i;
        longint land = request + longint'(offset);
        longint data_end;
        wait_until_cycle(request - 60);
        write_stream(land - 30, i % 4);
        data_end_exact(laid[i], seq + i, data_end, i % 2);
        request = data_end + 8;
        land = request + longint'(offset);
        wait_until_cycle(land - 1);
        reg_write(REG_ZONE_COMMIT, 32'h3);
        $display("commit for boundary %0d started %0d, landed %0d cycles from the request", i, land - 1 - request, apb_done_cycle - request);
        write_stream(request + 40, (i + 2) % 4);
      end
      end_read_after(laid[5]);
      drain();
      $display("%0d shadow writes refused while a commit was pending", apb_errors_seen);
      expect_delivered(6);
    endtask

    // INVALID ZONE
    task automatic test_invalid_zone();
      int seq;
      bring_up();
      mark_start();

      step = "invalid zone at a read start";
      lay_sectors(1);
      begin_read(laid[0], 5, phase_q);
      wait_event_count(EV_ZONE_ERROR, events_at_start[EV_ZONE_ERROR] + 1, 100, "zone error at the rise");
      expect_zone_error_at(gate_rise_at + 1);
      schedule_fall(cycle + 30);
      wait_idle();

      step = "zone_sel to an invalid zone between back-to-back sectors";
      lay_sectors(3);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      zone_select_at(data_end_cycle(current_read, laid[0]) + 2, 7);
      end_read_after(laid[2]);
      expect_zone_error_at(tcr_twin_sector_last_tap(seq) + 8);

      step = "zone made invalid during a sector";
      lay_sectors(2);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      wait_until_cycle(data_end_cycle(current_read, laid[0]) - 400);
      set_zone_valid(16'h0002);
      end_read_after(laid[1]);
      expect_zone_error_at(tcr_twin_sector_last_tap(seq) + 8);
      set_zone_valid(16'h0003);
      drain();
      expect_events(EV_ZONE_ERROR, 3);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_delivered(2);
      clean_read();
      drain();
      expect_delivered(3);
    endtask

    // LATENCY
    // The scoreboard checks each first beat against the twin's c(k_last) + L
    // and that c(k_last) against the read geometry; here reads vary the
    // phase, the rise cycle and the gaps.
    task automatic test_latency();
      int reads = 3;
      bring_up();
      mark_start();
      for (int i = 0; i < reads; i++) begin
        step = $sformatf("latency read %0d", i);
        tick(rng.range(0, 7));
        lay_sectors(3, 64, 200);
        read_all(0, draw_phase(), rng.range(1, 24));
      end
      drain();
      expect_delivered(3 * reads);
      for (int i = delivered_at_start; i < delivered.size(); i++) begin
        int seq = delivered[i].seq;
        if (expect_by_seq.exists(seq) && delivered[i].first_cycle - delivered[i].last_tap != LATENCY)
          fail($sformatf("seq %0d: first beat %0d cycles after the last-tap cycle", seq,
                         delivered[i].first_cycle - delivered[i].last_tap));
      end
    endtask

    // CORRUPTED SYMBOLS
    task automatic test_corrupt_symbol();
      int symbol[3];
      int value[3];
      int seq;
      bring_up();
      mark_start();
      step = "corrupted symbols";
      lay_sectors(4);
      symbol[0] = rng.range(0, 3275);
      symbol[1] = rng.range(3280, 3439);
      symbol[2] = rng.range(3277, 3279);
      for (int i = 0; i < 3; i++) begin
        value[i] = rng.range(1, 1023);
        tcr_chan_corrupt_symbol(laid[i], symbol[i], value[i]);
      end
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      expect_sector(laid[1], seq + 1);
      expect_sector(laid[2], seq + 2);
      expect_sector(laid[3], seq + 3);
      end_read_after(laid[3]);
      drain();
      expect_delivered(4);
      if (delivered.size() - delivered_at_start == 4)
        for (int i = 0; i < 4; i++) begin
          delivered_t entry = delivered[delivered_at_start+i];
          bit corrected = entry.fail == 1'b0 && (i < 3 ? entry.corrected >= 1 : entry.corrected == 0);
          bit flagged = entry.fail == 1'b1 && i < 3;
          if (!corrected && !flagged)
            fail($sformatf("sector %0d (symbol %0d): sts_fail %0d, sts_corrected %0d", i, i < 3 ? symbol[i] : -1,
                           entry.fail, entry.corrected));
        end
    endtask

    // REGISTERS
    task automatic check_rw(logic [13:0] address, logic [31:0] mask, string what);
      logic [31:0] previous;
      logic [31:0] data;
      logic [3:0] strobe;
      logic [31:0] byte_mask;
      logic [31:0] expected;
      reg_read(address, previous);
      repeat (4) begin
        data = 32'(rng.next());
        strobe = 4'(rng.next());
        for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strobe[b]}};
        expected = ((previous & ~byte_mask) | (data & byte_mask)) & mask;
        reg_write(address, data, strobe);
        reg_check(address, expected, what);
        previous = expected;
      end
    endtask

    task automatic test_registers();
      logic [13:0] undefined[13] = '{14'h00C, 14'h018, 14'h01C, 14'h034, 14'h03C, 14'h078, 14'h07C, 14'h09C,
                                      14'h100, 14'h800, 14'hFFC, 14'h2000, 14'h3FFC};
      logic [13:0] unaligned[5] = '{14'h001, 14'h012, 14'h023, 14'h08E, 14'h1001};
      logic [31:0] data;
      int seq;
      longint tlast_at;
      longint clear_done;
      step = "reset values";
      wait_init_done();
      reg_check(REG_ID, ID_VALUE, "ID");
      reg_check(REG_STATUS, 32'h1, "STATUS");
      reg_check(REG_EVT_STICKY, 32'h0, "EVT_STICKY");
      reg_check(REG_ZONE_VALID, 32'h0, "ZONE_VALID");
      reg_check(REG_ZONE_COMMIT, 32'h0, "ZONE_COMMIT");
      reg_check(REG_SYNC_QUAL, SYNC_QUAL_RESET, "SYNC_QUAL");
      reg_check(REG_SYNC_ACQ_LIMIT, SYNC_ACQ_LIMIT_RESET, "SYNC_ACQ_LIMIT");
      reg_check(REG_SYNC_WINDOW, SYNC_WINDOW_RESET, "SYNC_WINDOW");
      reg_check(REG_ERASE_CFG, ERASE_CFG_RESET, "ERASE_CFG");
      reg_check(REG_LOOP_CFG, 32'h0, "LOOP_CFG");
      reg_check(REG_SYNC_POS, 32'h0, "SYNC_POS");
      reg_check(REG_LOOP_FREQ, 32'h0100_0000, "LOOP_FREQ");
      reg_check(REG_EQ_GAIN, 32'h0, "EQ_GAIN");
      reg_check(REG_EQ_DC, 32'h0, "EQ_DC");
      for (int t = 0; t < 10; t++) reg_check(REG_EQ_TAP + 14'(4 * t), 32'h0, "EQ_TAP");
      check_counters();
      for (int zone = 0; zone < 16; zone++)
        for (int index = 0; index < 32; index++) begin
          reg_check(zone_addr(REG_ZONE_SHADOW, zone, index / 8, index % 8), 32'h0, "ZONE_SHADOW");
          reg_check(zone_addr(REG_ZONE_ACTIVE, zone, index / 8, index % 8), 32'h0, "ZONE_ACTIVE");
        end

      step = "read-write registers";
      check_rw(REG_ZONE_VALID, 32'h0000_FFFF, "ZONE_VALID");
      check_rw(REG_SYNC_QUAL, 32'h0000_00FF, "SYNC_QUAL");
      check_rw(REG_SYNC_ACQ_LIMIT, 32'h0000_FFFF, "SYNC_ACQ_LIMIT");
      check_rw(REG_SYNC_WINDOW, 32'h0000_FFFF, "SYNC_WINDOW");
      check_rw(REG_ERASE_CFG, 32'h0000_3FFF, "ERASE_CFG");
      check_rw(REG_LOOP_CFG, 32'h0000_000F, "LOOP_CFG");
      reg_write(REG_ZONE_VALID, 32'h0);
      reg_write(REG_SYNC_QUAL, SYNC_QUAL_RESET);
      reg_write(REG_SYNC_ACQ_LIMIT, SYNC_ACQ_LIMIT_RESET);
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      reg_write(REG_LOOP_CFG, 32'h0);

      step = "read-only registers";
      reg_write(REG_ID, 32'hFFFF_FFFF);
      reg_write(REG_STATUS, 32'hFFFF_FFFF);
      reg_write(REG_SYNC_POS, 32'hFFFF_FFFF);
      reg_write(REG_LOOP_FREQ, 32'hFFFF_FFFF);
      reg_write(REG_EQ_GAIN, 32'hFFFF_FFFF);
      reg_check(REG_ID, ID_VALUE, "ID after a write");
      reg_check(REG_LOOP_FREQ, 32'h0100_0000, "LOOP_FREQ after a write");
      reg_check(REG_EQ_GAIN, 32'h0, "EQ_GAIN after a write");
      reg_check(REG_STATUS, 32'h1, "STATUS after a write");
      reg_check(REG_SYNC_POS, 32'h0, "SYNC_POS after a write");

      step = "undefined addresses";
      foreach (undefined[i]) begin
        reg_read(undefined[i], data, 1'b1);
        reg_write(undefined[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      end
      foreach (unaligned[i]) begin
        reg_read(unaligned[i], data, 1'b1);
        reg_write(unaligned[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      end
      reg_check(zone_addr(REG_ZONE_SHADOW, 0, 0, 0), 32'h0, "ZONE_SHADOW after an unaligned write");
      reg_write(zone_addr(REG_ZONE_ACTIVE, 3, 1, 2), 32'hA5A5_5A5A, 4'hF, 1'b1);
      reg_check(zone_addr(REG_ZONE_ACTIVE, 3, 1, 2), 32'h0, "ZONE_ACTIVE after a refused write");
      reg_check(REG_ZONE_VALID, 32'h0, "ZONE_VALID after refused writes");
      reg_check(REG_SYNC_QUAL, SYNC_QUAL_RESET, "SYNC_QUAL after refused writes");

      step = "zone shadow strobes and commit";
      reg_write(zone_addr(REG_ZONE_SHADOW, 9, 2, 3), 32'h1234_5678, 4'b0101);
      reg_check(zone_addr(REG_ZONE_SHADOW, 9, 2, 3), 32'h0034_0078, "ZONE_SHADOW after a strobed write");
      reg_check(zone_addr(REG_ZONE_ACTIVE, 9, 2, 3), 32'h0, "ZONE_ACTIVE before the commit");
      reg_write(REG_ZONE_COMMIT, 32'h0200);
      wait_commit_clear(9);
      reg_check(zone_addr(REG_ZONE_ACTIVE, 9, 2, 3), 32'h0034_0078, "ZONE_ACTIVE after the commit");
      shadow_image[9][32*(8*2+3)+:32] = 32'h0034_0078;

      step = "commit to the zone in use";
      setup_zones();
      set_zone(2, with_phase(case_d20, phase_q));
      set_zone_valid(16'h0007);
      lay_sectors(1);
      begin_read(laid[0], 2, phase_q);
      wait_until_cycle(gate_rise_at + 40);
      reg_write(REG_ZONE_COMMIT, 32'h0004);
      reg_check(REG_ZONE_COMMIT, 32'h0004, "ZONE_COMMIT with the zone in use");
      reg_write(zone_addr(REG_ZONE_SHADOW, 2, 0, 6), 32'hDEAD_BEEF, 4'hF, 1'b1);
      reg_check(zone_addr(REG_ZONE_SHADOW, 2, 0, 6), shadow_image[2][32*6+:32], "shadow of a pending zone");
      reg_write(REG_ZONE_COMMIT, 32'h0004);
      reg_check(REG_ZONE_COMMIT, 32'h0004, "ZONE_COMMIT after a second commit");
      schedule_fall(cycle + 2);
      wait_idle();
      wait_commit_clear(2);
      write_zone_dword(2, 6, shadow_image[2]);

      // The counter is updated at the end of the tlast cycle, so a clear
      // completing in that cycle must leave 1.
      step = "counter cleared as it counts";
      clear_counters();
      lay_sectors(1);
      read_all(0, phase_q);
      while (tcr_twin_pending() == 0) @(posedge clk);
      tlast_at = expected_first_cycle() + longint'(SECTOR_BEATS) - 1;
      wait_until_cycle(tlast_at - 1);
      reg_write(REG_CNT_DELIVERED, 32'h0);
      clear_done = apb_done_cycle;
      drain();
      reg_check(REG_CNT_DELIVERED, clear_done <= tlast_at ? 32'h1 : 32'h0,
                $sformatf("CNT_DELIVERED cleared in cycle %0d, tlast accepted in cycle %0d", clear_done, tlast_at));
      reg_write(REG_CNT_DELIVERED, 32'h0);
      cnt_delivered = 0;

      step = "timeout and abort counters";
      lay_sectors(2);
      tcr_chan_corrupt_mark(laid[0], 3);
      begin_read(laid[0], 0, phase_q);
      end_read_after(laid[0]);
      begin_read(laid[1], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[1], seq);
      schedule_fall(data_end_cycle(current_read, laid[1]) - 100);
      wait_idle();
      drain();
      check_counters();

      // The zone error pulses in r + 2, and a W1C write completing in that
      // cycle meets the event and must leave the bit set.
      step = "sticky bit cleared as it is set";
      for (int delay = 2; delay <= 4; delay++) begin
        logic [31:0] sticky;
        lay_sectors(1);
        begin_read(laid[0], 9, phase_q);
        wait_until_cycle(gate_rise_at + longint'(delay) - 1);
        reg_write(REG_EVT_STICKY, 32'h20);
        clear_done = apb_done_cycle;
        reg_read(REG_EVT_STICKY, sticky);
        if (sticky[EV_ZONE_ERROR] != (clear_done - gate_rise_at <= 2))
          fail($sformatf("EVT_STICKY zone error bit %0d after a W1C in cycle r + %0d", sticky[EV_ZONE_ERROR],
                         clear_done - gate_rise_at));
        reg_write(REG_EVT_STICKY, 32'h20);
        sticky_expected[EV_ZONE_ERROR] = 1'b0;
        schedule_fall(cycle + 4);
        wait_idle();
      end
    endtask

    // RANDOM MIX
    task automatic test_random();
      int reads;
      bring_up();
      mark_start();
      ready_mode = rng.range(READY_ALWAYS, READY_BURST);
      ready_percent = rng.range(40, 100);
      reads = rng.range(2, 3);
      for (int r = 0; r < reads; r++) begin
        int count = rng.range(1, 3);
        int zone = rng.range(0, 1);
        int seq;
        int symbol = -1;
        int value = 0;
        int hit = -1;
        step = $sformatf("random read %0d", r);
        tick(rng.range(0, 20));
        channel_ppm = real'(rng.range(-2000, 2000));
        lay_sectors(count, 64, 300);
        if (rng.chance(30)) begin
          hit = rng.range(0, count - 1);
          symbol = rng.range(0, 3439);
          value = rng.range(1, 1023);
          tcr_chan_corrupt_symbol(laid[hit], symbol, value);
        end
        if (rng.chance(10)) tcr_chan_corrupt_mark(laid[rng.range(0, count - 1)], 3);
        begin_read(laid[0], zone, draw_phase());
        seq = seq_now();
        foreach (laid[i]) begin
          if (i > 0 && rng.chance(10)) begin
            zone_select_at(data_end_cycle(current_read, laid[i-1], zone) + longint'(rng.range(1, 7)), 6);
            break;
          end
          if (i > 0 && rng.chance(40)) begin
            zone_select_at(data_end_cycle(current_read, laid[i-1], zone) + longint'(rng.range(1, 7)), 1 - zone);
            zone = 1 - zone;
          end
          expect_sector(laid[i], seq + i, zone == 0, zone);
        end
        if (rng.chance(25))
          schedule_fall(data_end_cycle(current_read, laid[rng.range(0, count - 1)]) - longint'(rng.range(0, 3000)));
        else schedule_fall(data_end_cycle(current_read, laid[count-1], zone) + longint'(rng.range(1, 40)));
        wait_idle();
      end
      channel_ppm = 0.0;
    endtask

    // TIMING AND EQUALIZER LOOPS
    // LOOP_FREQ against the written bit rate, in ADC samples per bit.
    task automatic check_rate(string what, real tolerance_ppm = 300.0);
      logic [31:0] freq;
      real error;
      reg_read(REG_LOOP_FREQ, freq);
      error = (real'(freq) / real'(FRAC_ONE) / current_read.step - 1.0) * 1.0e6;
      $display("%s: LOOP_FREQ 0x%07x, %0.1f ppm from the written rate", what, freq, error);
      if (error > tolerance_ppm || error < -tolerance_ppm)
        fail($sformatf("%s: LOOP_FREQ %0.1f ppm from the written rate", what, error));
    endtask

    function automatic int zone_tap(zone_image_t image, int t);
      return int'($signed(image[FLD_EQ_TAP+FLD_EQ_TAP_W*t+:FLD_EQ_TAP_W]));
    endfunction

    function automatic int zone_gain(zone_image_t image);
      return int'(image[FLD_EQ_GAIN+:FLD_EQ_GAIN_W]);
    endfunction

    task automatic read_eq(output int taps[10], output int gain, output int dc);
      logic [31:0] data;
      for (int t = 0; t < 10; t++) begin
        reg_read(REG_EQ_TAP + 14'(4 * t), data);
        taps[t] = int'($signed(data[9:0]));
      end
      reg_read(REG_EQ_GAIN, data);
      gain = int'(data[9:0]);
      reg_read(REG_EQ_DC, data);
      dc = int'($signed(data[7:0]));
    endtask

    // Two sectors a read at each end of the offset range, so the gearbox
    // checkers see seven and eight bits a cycle at both extremes.
    task automatic test_rate_offset();
      real ppm[2] = '{2000.0, -2000.0};
      bring_up();
      mark_start();
      foreach (ppm[i]) begin
        step = $sformatf("rate %0.0f ppm", ppm[i]);
        channel_ppm = ppm[i];
        lay_sectors(2);
        read_all(0, draw_phase());
        check_loop_status(step);
        check_rate(step);
      end
      channel_ppm = 0.0;
      drain();
      expect_delivered(4);
      expect_events(EV_SYNC_TIMEOUT, 0);
    endtask

    // Bit 0 half a bit off the written bit centres, the worst start for the
    // zero-phase jump, at zero offset and at the top of the range.
    task automatic test_half_bit_phase();
      real ppm[2] = '{0.0, 2000.0};
      bring_up();
      mark_start();
      foreach (ppm[i]) begin
        int seq;
        step = $sformatf("half-bit phase at %0.0f ppm", ppm[i]);
        channel_ppm = ppm[i];
        lay_sectors(2);
        begin_read(laid[0], 0, draw_phase(), -1, 0.5);
        seq = seq_now();
        foreach (laid[s]) expect_sector(laid[s], seq + s);
        end_read_after(laid[1]);
        check_rate(step);
      end
      channel_ppm = 0.0;
      drain();
      expect_delivered(4);
    endtask

    // Front-end gain 0.85 and DC +1 ADC LSB. The gain loop must raise EQ_GAIN
    // by about 1/0.85, and the DC loop must cancel the equalized offset,
    // which is 4 LSB per ADC LSB through the interpolator times the tap sum
    // and gain in use.
    task automatic test_front_end();
      int taps[10];
      int gain;
      int dc;
      int tap_sum = 0;
      real gain_ratio;
      real dc_expected;
      bring_up();
      mark_start();
      step = "front-end gain 0.85, DC +1 LSB";
      tcr_chan_set_channel(100.0, 2.0, 0.85, 1.0);
      lay_sectors(2);
      read_all(0, draw_phase());
      check_loop_status(step);
      read_eq(taps, gain, dc);
      foreach (taps[t]) tap_sum += taps[t];
      gain_ratio = real'(gain) / real'(zone_gain(case_d20)) * 0.85;
      dc_expected = -4.0 * real'(tap_sum) * real'(gain) / 65536.0;
      $display("EQ_GAIN %0d (zone %0d, %0.3f of 1/0.85), EQ_DC %0d (expected %0.2f)", gain, zone_gain(case_d20),
               gain_ratio, dc, dc_expected);
      if (gain_ratio < 0.95 || gain_ratio > 1.05)
        fail($sformatf("EQ_GAIN %0d is %0.3f of the zone gain over 0.85", gain, gain_ratio));
      if (real'(dc) < dc_expected - 1.5 || real'(dc) > dc_expected + 1.5)
        fail($sformatf("EQ_DC %0d, the offset calls for %0.2f", dc, dc_expected));
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      drain();
      expect_delivered(2);
    endtask

    // Equalizer started away from the design: every tap at 0.8 and the gain
    // 20% high, then taps 2 and 7 at 60% of the design as well. The gain loop
    // restores the product of taps and gain, and LMS moves the two taps back
    // towards the design within a sector.
    task automatic test_eq_misset();
      zone_image_t image = with_phase(case_d20, phase_q);
      zone_image_t shaped;
      int taps[10];
      int gain;
      int dc;
      real response;
      bring_up();
      mark_start();
      for (int t = 0; t < 10; t++)
        image[FLD_EQ_TAP+FLD_EQ_TAP_W*t+:FLD_EQ_TAP_W] = FLD_EQ_TAP_W'($rtoi(0.8 * real'(zone_tap(case_d20, t))));
      image[FLD_EQ_GAIN+:FLD_EQ_GAIN_W] = FLD_EQ_GAIN_W'($rtoi(1.2 * real'(zone_gain(case_d20))));
      shaped = image;
      foreach (taps[t])
        if (t == 2 || t == 7)
          shaped[FLD_EQ_TAP+FLD_EQ_TAP_W*t+:FLD_EQ_TAP_W] = FLD_EQ_TAP_W'($rtoi(0.6 * real'(zone_tap(image, t))));

      step = "taps at 0.8, gain at 1.2";
      set_zone(0, image);
      lay_sectors(2);
      read_all(0, phase_q);
      check_loop_status(step);
      read_eq(taps, gain, dc);
      response = real'(taps[4] * gain) / real'(zone_tap(case_d20, 4) * zone_gain(case_d20));
      $display("%s: EQ_GAIN %0d from %0d, main tap times gain %0.3f of the design", step, gain, zone_gain(image),
               response);
      if (response < 0.95 || response > 1.05) fail($sformatf("%s: main tap times gain %0.3f of the design", step, response));

      step = "taps 2 and 7 at 60% as well";
      set_zone(0, shaped);
      lay_sectors(2);
      read_all(0, phase_q);
      check_loop_status(step);
      read_eq(taps, gain, dc);
      foreach (taps[t])
        if (t == 2 || t == 7) begin
          int start = zone_tap(shaped, t);
          int goal = zone_tap(image, t);
          $display("%s: tap %0d %0d, started at %0d, scaled design %0d", step, t, taps[t], start, goal);
          if ((goal - taps[t]) * (goal - start) <= 0 || (goal > start ? taps[t] - start : start - taps[t]) < 5)
            fail($sformatf("tap %0d went from %0d to %0d, not towards %0d", t, start, taps[t], goal));
        end
      set_zone(0, with_phase(case_d20, phase_q));
      drain();
      expect_delivered(4);
    endtask

    // From splice_at on, the track is rendered again with the given shift, so
    // the sector and everything after it is written shift bits later. The
    // splice lies in the middle of the gap before the sector.
    task automatic splice_before(int sector, real shift_bits, longint stop_cycle);
      real first = tcr_chan_bit_sample(0);
      longint bit_index = tcr_chan_sector_bit(sector, 0) - 32;
      longint at = longint'($floor(tcr_chan_bit_sample(bit_index))) >>> 3;
      tcr_chan_render(first + shift_bits * current_read.step);
      splice_words = new[stop_cycle - at];
      foreach (splice_words[i]) splice_words[i] = tcr_chan_adc_word(at + longint'(i));
      tcr_chan_render(first);
      splice_at = at;
      splice_bit = bit_index;
      splice_shift = shift_bits * current_read.step;
    endtask

    // Back-to-back sectors at one rate, the second written half a bit later.
    // The frequency carries across the gap and the second zero-phase start
    // takes up the phase step.
    task automatic test_b2b_phase_step();
      int seq;
      bring_up();
      mark_start();
      step = "second sector half a bit later, +1,000 ppm";
      channel_ppm = 1000.0;
      lay_sectors(2);
      begin_read(laid[0], 0, draw_phase());
      splice_before(laid[1], 0.5, data_end_cycle(current_read, laid[1]) + 400);
      seq = seq_now();
      foreach (laid[s]) expect_sector(laid[s], seq + s);
      end_read_after(laid[1]);
      check_loop_status(step);
      check_rate(step);
      channel_ppm = 0.0;
      drain();
      expect_delivered(2);
    endtask

    // LOOP_CFG freeze bits: the timing loop frozen in the data field holds
    // LOOP_FREQ, frozen from the rise it keeps the open loop's positions and
    // omega, and the equalizer loops frozen from the rise keep the zone's
    // values.
    task automatic test_loop_freeze();
      int taps[10];
      int gain;
      int dc;
      logic [31:0] freq;
      logic [31:0] held_freq;
      int seq;
      bring_up();
      mark_start();

      step = "timing loop frozen in the data field";
      channel_ppm = 500.0;
      lay_sectors(1);
      begin_read(laid[0], 0, draw_phase());
      seq = seq_now();
      expect_sector(laid[0], seq);
      wait_event_count(EV_SYNC_FOUND, all_events[EV_SYNC_FOUND] + 1, 2000, "mark before the freeze");
      tick(1000);
      set_loop_cfg(FREEZE_TIMING);
      tick(40);
      reg_check(REG_LOOP_FREQ, 32'(tcr_twin_loop_freq()), "LOOP_FREQ frozen");
      reg_read(REG_LOOP_FREQ, held_freq);
      tick(1500);
      reg_read(REG_LOOP_FREQ, freq);
      if (freq != held_freq) fail($sformatf("LOOP_FREQ moved from 0x%07x to 0x%07x while frozen", held_freq, freq));
      set_loop_cfg('0);
      end_read_after(laid[0]);
      check_loop_status("after the freeze");
      check_rate(step);
      channel_ppm = 0.0;

      step = "timing loop frozen from the rise";
      set_loop_cfg(FREEZE_TIMING);
      lay_sectors(2);
      read_all(0, draw_phase());
      reg_check(REG_LOOP_FREQ, 32'(omega_q), "LOOP_FREQ with the timing loop frozen");
      check_loop_status(step);

      step = "equalizer loops frozen from the rise";
      set_loop_cfg(FREEZE_EQ);
      lay_sectors(2);
      read_all(0, draw_phase());
      check_loop_status(step);
      read_eq(taps, gain, dc);
      foreach (taps[t])
        if (taps[t] != zone_tap(case_d20, t)) fail($sformatf("EQ_TAP %0d is %0d, zone %0d", t, taps[t], zone_tap(case_d20, t)));
      if (gain != zone_gain(case_d20) || dc != 0)
        fail($sformatf("EQ_GAIN %0d and EQ_DC %0d, zone %0d and 0", gain, dc, zone_gain(case_d20)));
      set_loop_cfg('0);
      drain();
      expect_delivered(5);
    endtask

    // Equalizer loops frozen in the data field: the registers hold and equal
    // the twin's, which takes the freeze bits in the cycle of the ADC word
    // that completes a word. The gain step is raised to shift 6 so that
    // the values in use move within a few words.
    task automatic test_eq_freeze();
      zone_image_t image = with_phase(case_d20, phase_q);
      int taps[10];
      int gain;
      int dc;
      int held_taps[10];
      int held_gain;
      int held_dc;
      int seq;
      bring_up();
      image[FLD_GAIN_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd6;
      image[FLD_DC_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd9;
      set_zone(0, image);
      mark_start();
      // Frozen before the read starts, so no word of the read adapts.
      step = "equalizer loops frozen through a read";
      set_loop_cfg(FREEZE_EQ);
      lay_sectors(1);
      begin_read(laid[0], 0, draw_phase());
      seq = seq_now();
      expect_sector(laid[0], seq);
      wait_event_count(EV_SYNC_FOUND, all_events[EV_SYNC_FOUND] + 1, 2000, "mark with the loops frozen");
      tick(1000);
      check_loop_status("frozen", 1'b0);
      read_eq(held_taps, held_gain, held_dc);
      tick(1500);
      read_eq(taps, gain, dc);
      if (gain != held_gain || dc != held_dc || taps != held_taps) fail("equalizer registers moved while frozen");
      end_read_after(laid[0]);
      drain();
      expect_delivered(1);
      set_loop_cfg('0);
      set_zone(0, with_phase(case_d20, phase_q));
    endtask

    // The three equalizer loops are frozen by a write in the middle of the data
    // field. The registers must hold from then on and equal the twin's, which
    // takes the freeze from the last-tap cycle of each word's last bit.
    task automatic test_eq_freeze_mid_read();
      zone_image_t image = with_phase(case_d20, phase_q);
      int found_taps[10];
      int found_gain;
      int found_dc;
      int held_taps[10];
      int held_gain;
      int held_dc;
      int taps[10];
      int gain;
      int dc;
      int seq;
      bring_up();
      // Steps large enough that a single word's update shows in the registers
      image[FLD_GAIN_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd5;
      image[FLD_DC_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd9;
      set_zone(0, image);
      mark_start();
      step = "equalizer loops frozen in the data field";
      lay_sectors(1);
      begin_read(laid[0], 0, draw_phase());
      seq = seq_now();
      expect_sector(laid[0], seq, 1'b0);
      wait_event_count(EV_SYNC_FOUND, all_events[EV_SYNC_FOUND] + 1, 2000, "mark with the loops running");
      read_eq(found_taps, found_gain, found_dc);
      tick(2000 + int'(bus_rng.next() % 64));
      set_loop_cfg(FREEZE_EQ);
      tick(100);
      check_loop_status("frozen in the data field", 1'b0);
      read_eq(held_taps, held_gain, held_dc);
      if (held_gain == found_gain && held_dc == found_dc && held_taps == found_taps)
        fail("equalizer registers did not move between the mark and the freeze; the test misses its case");
      tick(1500);
      read_eq(taps, gain, dc);
      if (gain != held_gain || dc != held_dc || taps != held_taps) fail("equalizer registers moved while frozen");
      end_read_after(laid[0]);
      drain();
      expect_delivered(1);
      check_loop_status("after the read", 1'b0);
      set_loop_cfg('0);
      set_zone(0, with_phase(case_d20, phase_q));
    endtask

    // A mark with three errors times out after qualification, so tracking
    // runs on to the gate fall. The loop acts only in the read's ADC words,
    // so the timing errors still due at the end are never applied.
    task automatic test_loop_after_timeout();
      bring_up();
      mark_start();
      step = "timeout with tracking to the gate fall";
      lay_sectors(2);
      tcr_chan_corrupt_mark(laid[0], 3);
      begin_read(laid[0], 0, phase_q);
      end_read_after(laid[0]);
      if (tcr_twin_loop_settled()) fail("no timing error due after the read; the test misses its case");
      tick(40);
      check_loop_status("after the timeout");
      expect_events(EV_SYNC_TIMEOUT, 1);
    endtask

    // SYNC TARGET, REDUCED
    // Preambles at a random phase and offset at the SNR of BER 1e-3, each a
    // read that falls about 300 bits into the data field. The mark must be found at
    // the exact bit as the twin predicts, SYNC_POS must hold the twin's D,
    // and misses are listed. The full count runs in the model alone.
    task automatic test_sync_preambles();
      int count = 24;
      int hits = 0;
      bring_up();
      mark_start();
      void'($value$plusargs("PREAMBLES=%d", count));
      tcr_chan_set_channel(24.06, 2.0, 1.0, 0.0);
      for (int i = 0; i < count; i++) begin
        int found = all_events[EV_SYNC_FOUND];
        int timeouts = all_events[EV_SYNC_TIMEOUT];
        int mark = seq_now();
        real phase = real'(rng.range(0, 999)) / 1000.0;
        longint give_up;
        step = $sformatf("preamble %0d", i);
        channel_ppm = real'(rng.range(-2000, 2000));
        tcr_chan_reset(seed * 1000 + i);
        lay_sectors(1);
        begin_read(laid[0], 0, phase_q, -1, phase);
        give_up = gate_rise_at + 800;
        while (all_events[EV_SYNC_FOUND] == found && all_events[EV_SYNC_TIMEOUT] == timeouts) begin
          if (cycle > give_up) $fatal(1, "watchdog: preamble %0d gave neither a mark nor a timeout", i);
          @(posedge clk);
        end
        if (all_events[EV_SYNC_FOUND] != found) begin
          real slip = (tcr_twin_sector_first_sample(mark) -
                       track_sample(tcr_chan_sector_bit(laid[0], 2) + longint'(delay_d20))) / current_read.step;
          tick(40);
          schedule_fall(cycle + 1);
          wait_idle();
          reg_check(REG_SYNC_POS, 32'(tcr_twin_sync_pos()), "SYNC_POS");
          if (slip > -0.5 && slip < 0.5) hits++;
          else $display("miss %0d: phase %0.3f, %0.0f ppm, mark at %0.2f bits", i, phase, channel_ppm, slip);
        end else begin
          $display("miss %0d: phase %0.3f, %0.0f ppm, timeout", i, phase, channel_ppm);
          schedule_fall(cycle + 1);
          wait_idle();
        end
      end
      $display("sync at the exact bit in %0d of %0d preambles", hits, count);
      channel_ppm = 0.0;
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      drain();
    endtask

    // Loop off through kp_acq = 0 and the adaptation shifts at zero: the
    // open-loop positions, exact D and c(k_last) from the read geometry.
    task automatic test_open_loop();
      zone_image_t image = with_phase(case_d20, phase_q);
      bring_up();
      image[FLD_KP_ACQ+:FLD_LOOP_SHIFT_W] = '0;
      image[FLD_LMS_SHIFT+:FLD_ADAPT_SHIFT_W] = '0;
      image[FLD_GAIN_SHIFT+:FLD_ADAPT_SHIFT_W] = '0;
      image[FLD_DC_SHIFT+:FLD_ADAPT_SHIFT_W] = '0;
      set_zone(0, image);
      mark_start();
      step = "loop off";
      ready_mode = READY_RANDOM;
      ready_percent = 80;
      lay_sectors(3);
      read_all(0, phase_q);
      reg_check(REG_LOOP_FREQ, 32'(omega_q), "LOOP_FREQ with the loop off");
      check_loop_status(step);
      drain();
      expect_delivered(3);
      set_zone(0, with_phase(case_d20, phase_q));
    endtask

    // RESET AT EVERY PHASE OF A SECTOR
    // rst_n alone goes low for three cycles with the gate held, except in
    // the last reset cycle, where it drops so that it can rise again in the
    // first cycle after reset. Ready is low through the reset and returns in
    // that same cycle.
    localparam int RESET_CYCLES = 3;

    task automatic reset_in_traffic(longint at, logic [31:0] status_before);
      logic [31:0] status;
      logic [31:0] id;
      longint after;
      int zone_errors = all_events[EV_ZONE_ERROR];
      if (status_before != 0) begin
        wait_until_cycle(at - 4);
        reg_read(REG_STATUS, status);
        if (status !== status_before)
          fail($sformatf("STATUS 0x%0x just before the reset, expected 0x%0x", status, status_before));
      end
      after = at + RESET_CYCLES;
      reset_from = at;
      reset_until = after;
      stall_from = at;
      stall_until = after;
      gate_fall_at = after - 1;
      zone_select_at(at, 0);

      // Quiet outputs
      wait_until_cycle(at);
      repeat (RESET_CYCLES) begin
        @(negedge clk);
        if (rst_n !== 1'b0) fail("rst_n high in a reset cycle");
        if (pready !== 1'b0 || m_axis_tvalid !== 1'b0 ||
            {evt_sync_found, evt_sync_timeout, evt_sector_end, evt_abort, evt_overrun, evt_zone_error} !== '0)
          fail("pready, tvalid or an event not low in a reset cycle");
        @(posedge clk);
        if (cycle == after - 1) begin
          gate_rise_at = after;
          gate_fall_at = after + 40;
        end
      end
      forget_zones();

      // First cycle after reset: APB setup, gate rise and ready change
      if (cycle != after) fail($sformatf("APB access starts in cycle %0d, not %0d", cycle, after));
      reg_read(REG_ID, id);
      if (id !== ID_VALUE) fail($sformatf("ID reads 0x%08x after reset", id));
      if (apb_done_cycle < after + longint'(ZONE_CLEAR) - 1)
        fail($sformatf("APB access of the first cycle after reset completed in cycle %0d, the clear lasts until %0d",
                       apb_done_cycle, after + longint'(ZONE_CLEAR) - 1));
      if (all_events[EV_ZONE_ERROR] - zone_errors != 1)
        fail($sformatf("%0d zone errors for the rise after reset, expected 1", all_events[EV_ZONE_ERROR] - zone_errors));
      else expect_zone_error_at(after + 1);

      // Nothing left of the old read
      check_counters();
      reg_check(REG_ZONE_VALID, 32'h0, "ZONE_VALID after reset");
      reg_check(REG_SYNC_POS, 32'h0, "SYNC_POS after reset");
      for (int zone = 0; zone < 2; zone++)
        for (int index = 0; index < 32; index += 5) begin
          reg_check(zone_addr(REG_ZONE_SHADOW, zone, index / 8, index % 8), 32'h0, "ZONE_SHADOW after reset");
          reg_check(zone_addr(REG_ZONE_ACTIVE, zone, index / 8, index % 8), 32'h0, "ZONE_ACTIVE after reset");
        end
      wait_idle();
      tick(8);
      reg_check(REG_STATUS, 32'h1, "STATUS after the read that followed reset");
      check_loop_status("after reset");
      if (tcr_twin_pending() != 0 || in_packet) fail("a sector survived the reset");
    endtask

    // The state changes after a pipeline delay that is not specified, so the
    // first two phases are found by polling STATUS.sync_state.
    task automatic wait_sync_state(int state, output longint at);
      logic [31:0] status;
      longint give_up = cycle + 2000;
      do begin
        reg_read(REG_STATUS, status);
        if (cycle > give_up) $fatal(1, "watchdog: sync_state %0d never seen (step '%s')", state, step);
      end while (int'(status[3:1]) != state);
      at = cycle + 3;
    endtask

    task automatic test_reset_phases();
      string phases[5] = '{"preamble", "mark search", "data field", "decode", "output"};
      logic [31:0] states[5] = '{32'h0, 32'h0, 32'h7, 32'h7, 32'h7};
      bring_up();
      mark_start();
      clean_read();
      drain();
      foreach (phases[p]) begin
        longint at;
        int seq;
        int delivered_before = delivered.size();
        step = $sformatf("reset in the %s", phases[p]);
        lay_sectors(2);
        begin_read(laid[0], 0, draw_phase());
        seq = seq_now();
        expect_sector(laid[0], seq);
        expect_sector(laid[1], seq + 1);
        case (p)
          0: wait_sync_state(1, at);
          1: wait_sync_state(2, at);
          2: at = data_end_cycle(current_read, laid[0]) - 2000;
          3: at = data_end_cycle(current_read, laid[0]) + 600;
          default: begin
            longint give_up = cycle + 8000;
            while (tcr_twin_pending() == 0) begin
              if (cycle > give_up) $fatal(1, "watchdog: no sector predicted before the reset");
              @(posedge clk);
            end
            at = expected_first_cycle() + 100;
          end
        endcase
        $display("reset in the %s: cycles %0d to %0d", phases[p], at, at + RESET_CYCLES - 1);
        reset_in_traffic(at, states[p]);
        if (p == 4 && beats_at_reset != 100)
          fail($sformatf("%0d beats accepted before the reset, expected 100", beats_at_reset));
        if (delivered.size() != delivered_before)
          fail($sformatf("%0d sectors delivered around the reset", delivered.size() - delivered_before));
        setup_zones();
        clean_read();
        drain();
        if (delivered.size() != delivered_before + 1) fail("the clean read after the reset was not delivered");
      end
    endtask

    // CORNER CASES
    // Mark ending on the last bit of the search window. With the timing loop
    // frozen from the rise, qualification falls on read bit 175.
    task automatic test_corner_mark_window();
      int sector;
      int seq;
      longint window;
      bring_up();
      set_loop_cfg(FREEZE_TIMING);
      mark_start();
      lay_sectors(1);
      sector = laid[0];
      window = tcr_chan_sector_bit(sector, 2) - (tcr_chan_sector_bit(sector, 0) + 8) + longint'(zone_delay[0]) - 1 - 175;
      $display("mark ends %0d bits after qualification", window);

      step = "mark on the last window bit";
      reg_write(REG_SYNC_WINDOW, 32'(window));
      begin_read(sector, 0, phase_q, 8);
      seq = seq_now();
      expect_sector(sector, seq);
      end_read_after(sector);

      step = "window one bit short";
      reg_write(REG_SYNC_WINDOW, 32'(window - 1));
      begin_read(sector, 0, phase_q, 8);
      wait_event_count(EV_SYNC_TIMEOUT, all_events[EV_SYNC_TIMEOUT] + 1, 400, "window one bit short");
      schedule_fall(cycle + 40);
      wait_idle();
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      set_loop_cfg('0);
      drain();
      expect_delivered(1);
      expect_events(EV_SYNC_TIMEOUT, 1);
    endtask

    // Waits for the twin's prediction of the given sequence number to reach
    // the head of the queue.
    task automatic wait_prediction(int seq);
      longint give_up = cycle + 12_000;
      while (tcr_twin_pending() == 0 || tcr_twin_seq() != (seq & SEQ_MASK)) begin
        if (cycle > give_up) $fatal(1, "watchdog: no prediction for seq %0d (step '%s')", seq, step);
        @(posedge clk);
      end
    endtask

    function automatic bit erasure_listed(int interleave, int index);
      for (int entry = 0; entry < tcr_twin_erasure_count(interleave); entry++)
        if (tcr_twin_erasure_index(interleave, entry) == index) return 1'b1;
      return 1'b0;
    endfunction

    // Exactly 40 erasures and no error in every interleave. thr_low at 15
    // makes every symbol a candidate, so the lists fill from the first
    // symbols. A cap above 40 must act as 40.
    task automatic test_corner_erasures_40();
      logic [31:0] settings[2] = '{32'h28FF, 32'h3FFF};
      bring_up();
      mark_start();
      foreach (settings[i]) begin
        int seq;
        step = $sformatf("ERASE_CFG 0x%04x", settings[i]);
        reg_write(REG_ERASE_CFG, settings[i]);
        lay_sectors(1);
        begin_read(laid[0], 0, phase_q);
        seq = seq_now();
        expect_sector(laid[0], seq);
        schedule_fall(data_end_cycle(current_read, laid[0]) + 16);
        wait_prediction(seq);
        for (int interleave = 0; interleave < 4; interleave++)
          if (tcr_twin_erasure_count(interleave) != 40 || tcr_twin_interleave_fail(interleave) != 0)
            fail($sformatf("%s: twin lists %0d erasures in interleave %0d, fail %0d", step,
                           tcr_twin_erasure_count(interleave), interleave, tcr_twin_interleave_fail(interleave)));
        drain();
        if (delivered[$].erasures != 160 || delivered[$].fail || delivered[$].corrected != 0)
          fail($sformatf("%s: sts_erasures %0d, sts_fail %0d, sts_corrected %0d", step, delivered[$].erasures,
                         delivered[$].fail, delivered[$].corrected));
        reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      end
      expect_delivered(2);
    endtask

    // Field word of nibble v: every block holds 40 codewords and a parity word.
    function automatic int field_word(int nibble);
      return 41 * (nibble / 40) + nibble % 40;
    endfunction

    // Erasures on the pad bits. Invalid words in the codewords that carry
    // the pad field make symbols 3,276 to 3,279 candidates (index 819 in
    // every interleave). The first sector has two invalid words, the second
    // has every pad nibble replaced.
    task automatic test_corner_pad_erasures();
      int seq;
      bring_up();
      mark_start();
      step = "invalid codewords on the pad field";
      lay_sectors(2);
      tcr_chan_set_codeword(laid[0], field_word(8192), 0);
      tcr_chan_set_codeword(laid[0], field_word(8197), 0);
      for (int nibble = 8190; nibble < 8200; nibble++) tcr_chan_set_codeword(laid[1], field_word(nibble), 0);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      expect_sector(laid[1], seq + 1);
      schedule_fall(data_end_cycle(current_read, laid[1]) + 16);
      for (int i = 0; i < 2; i++) begin
        wait_prediction(seq + i);
        for (int interleave = 0; interleave < 4; interleave++)
          if (!erasure_listed(interleave, 819))
            fail($sformatf("sector %0d: pad symbol %0d not on the twin's erasure list", i, 3276 + interleave));
        if (tcr_twin_fail() != 0) fail($sformatf("sector %0d: twin predicts a failure", i));
        while (tcr_twin_pending() != 0 && tcr_twin_seq() == ((seq + i) & SEQ_MASK)) @(posedge clk);
      end
      drain();
      expect_delivered(2);
      for (int i = 0; i < 2; i++)
        if (delivered_seq(i) >= 0 && (delivered[delivered_at_start+i].erasures < 4 || delivered[delivered_at_start+i].fail))
          fail($sformatf("sector %0d: sts_erasures %0d, sts_fail %0d", i, delivered[delivered_at_start+i].erasures,
                         delivered[delivered_at_start+i].fail));
    endtask

    // Zone switch between back-to-back sectors, with zone_sel changing in the
    // request cycle itself (taken) and one cycle after it (not taken). At
    // 26 dB each zone leaves its own raw errors.
    task automatic test_corner_zone_switch();
      int seq;
      longint data_end;
      bring_up();
      mark_start();
      step = "zone switch in the request cycle";
      tcr_chan_set_channel(26.0, 2.0, 1.0, 0.0);
      lay_sectors(3);
      begin_read(laid[0], 0, draw_phase());
      seq = seq_now();
      expect_sector(laid[0], seq, 1'b0);
      expect_sector(laid[1], seq + 1, 1'b0, 1);
      expect_sector(laid[2], seq + 2, 1'b0, 1);
      data_end_exact(laid[0], seq, data_end);
      zone_select_at(data_end + 8, 1);
      data_end_exact(laid[1], seq + 1, data_end, 1);
      zone_select_at(data_end + 9, 0);
      end_read_after(laid[2]);
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      drain();
      expect_delivered(3);
      expect_events(EV_ZONE_ERROR, 0);
      for (int i = 0; i < 3; i++)
        if (delivered[delivered_at_start+i].first_cycle - delivered[delivered_at_start+i].last_tap != LATENCY)
          fail($sformatf("sector %0d: first beat %0d cycles after its last-tap cycle", i,
                         delivered[delivered_at_start+i].first_cycle - delivered[delivered_at_start+i].last_tap));
    endtask

    // Ready held low until the third mark, so the third sector is dropped,
    // then random at 50%. The fourth sector finds a free slot.
    task automatic test_corner_overrun();
      int found_before;
      bring_up();
      mark_start();
      step = "backpressure beyond the buffer";
      lay_sectors(4);
      stall_from = cycle + 1;
      stall_until = NEVER;
      found_before = all_events[EV_SYNC_FOUND];
      read_all_start();
      wait_event_count(EV_SYNC_FOUND, found_before + 3, 25_000, "third mark under backpressure");
      stall_until = cycle + 1;
      ready_mode = READY_RANDOM;
      ready_percent = 50;
      end_read_after(laid[3]);
      drain();
      expect_events(EV_OVERRUN, 1);
      expect_delivered(3);
      if (delivered.size() - delivered_at_start == 3) begin
        int first = delivered_seq(0);
        if (delivered_seq(1) != ((first + 1) & SEQ_MASK) || delivered_seq(2) != ((first + 3) & SEQ_MASK))
          fail($sformatf("delivered sequence %0d %0d %0d, expected a gap of one", first, delivered_seq(1),
                         delivered_seq(2)));
        for (int i = 0; i < 3; i++)
          if (delivered[delivered_at_start+i].overrun_before != (i == 2))
            fail($sformatf("overrun_before %0d on delivered sector %0d", delivered[delivered_at_start+i].overrun_before, i));
      end
    endtask

    // FULL RATE
    // Eight sectors under one gate with 64-bit gaps and ready high. Sectors
    // 1, 3, 5 and 6 carry symbol errors, sectors 2, 5 and 7 invalid
    // codewords that give erasures.
    task automatic test_full_rate_b2b();
      int count = 8;
      int seq;
      longint rise;
      longint span;
      bring_up();
      mark_start();
      step = "eight sectors at full rate";
      lay_sectors(count);
      foreach (laid[i]) begin
        if (i == 1 || i == 3 || i == 5 || i == 6)
          for (int e = 0; e < 6; e++) tcr_chan_corrupt_symbol(laid[i], 4 * rng.range(0, 859) + e % 4, rng.range(1, 1023));
        if (i == 2 || i == 5 || i == 7)
          for (int e = 0; e < 5; e++) tcr_chan_set_codeword(laid[i], field_word(rng.range(0, 8599)), 0);
      end
      begin_read(laid[0], 0, phase_q);
      rise = gate_rise_at;
      seq = seq_now();
      foreach (laid[i]) expect_sector(laid[i], seq + i);
      end_read_after(laid[count-1]);
      drain();
      expect_delivered(count);
      expect_events(EV_SECTOR_END, count);
      expect_events(EV_OVERRUN, 0);
      expect_events(EV_SYNC_TIMEOUT, 0);
      for (int i = 0; i < delivered.size() - delivered_at_start; i++) begin
        delivered_t entry = delivered[delivered_at_start+i];
        if (entry.seq != ((seq + i) & SEQ_MASK)) fail($sformatf("delivered sector %0d has seq %0d", i, entry.seq));
        if (entry.fail) fail($sformatf("sector %0d failed", i));
        if (entry.first_cycle - entry.last_tap != LATENCY)
          fail($sformatf("sector %0d: first beat %0d cycles after its last-tap cycle", i, entry.first_cycle - entry.last_tap));
      end
      span = delivered[$].tlast_cycle - rise;
      $display("full rate: %0d of %0d sectors delivered, %0d cycles from the rise (cycle %0d) to the last tlast, %0.1f cycles a sector",
               delivered.size() - delivered_at_start, count, span, rise, real'(span) / real'(count));
    endtask

    // APB AND HARDWARE ON ONE REGISTER IN ONE CYCLE
    // A counter clear completing in the cycle of a tlast acceptance must
    // leave exactly that sector's amount.
    task automatic race_counter_clear(int seq, logic [13:0] address, int kind);
      longint tlast_at;
      longint amount;
      wait_prediction(seq);
      while (in_packet) @(posedge clk);
      tlast_at = expected_first_cycle() + longint'(SECTOR_BEATS) - 1;
      wait_until_cycle(tlast_at - 1);
      reg_write(address, 32'(bus_rng.next()));
      if (apb_done_cycle != tlast_at)
        fail($sformatf("clear of 0x%03x completed in cycle %0d, tlast in cycle %0d", address, apb_done_cycle, tlast_at));
      case (kind)
        0: begin amount = delivered[$].corrected; cnt_corrected = amount; end
        1: begin amount = delivered[$].erasures; cnt_erasures = amount; end
        default: begin amount = 1; cnt_delivered = amount; end
      endcase
      if (amount == 0) fail($sformatf("seq %0d adds nothing to 0x%03x, the race shows nothing", seq, address));
      reg_check(address, 32'(amount), $sformatf("counter cleared in the tlast cycle of seq %0d", seq));
    endtask

    task automatic test_counter_races();
      int seq;
      longint data_end;
      logic [31:0] sticky;
      zone_image_t versions[3];
      logic [13:0] counters[3] = '{REG_CNT_CORRECTED, REG_CNT_ERASURES, REG_CNT_DELIVERED};
      bring_up();
      mark_start();

      step = "counter clears in tlast cycles";
      lay_sectors(4);
      foreach (laid[i]) begin
        for (int e = 0; e < 3; e++) tcr_chan_corrupt_symbol(laid[i], rng.range(0, 3275), rng.range(1, 1023));
        tcr_chan_set_codeword(laid[i], field_word(rng.range(0, 8000)), 0);
      end
      read_all_start();
      schedule_fall(data_end_cycle(current_read, laid[3]) + 16);
      seq = seq_now();
      for (int i = 1; i < 4; i++) race_counter_clear(seq + i, counters[i-1], i - 1);
      drain();
      check_counters();

      // The zone error pulses in the cycle after the request, and a W1C
      // completing in that cycle clears the older bits but not the new one.
      step = "W1C in the zone error cycle at a read start";
      lay_sectors(1);
      begin_read(laid[0], 9, phase_q);
      wait_until_cycle(gate_rise_at + 1);
      reg_write(REG_EVT_STICKY, 32'h3F);
      if (apb_done_cycle != gate_rise_at + 2)
        fail($sformatf("W1C completed in cycle %0d, zone error due in %0d", apb_done_cycle, gate_rise_at + 2));
      sticky_expected = 6'h20;
      reg_check(REG_EVT_STICKY, 32'h20, "EVT_STICKY after a W1C in the zone error cycle");
      schedule_fall(cycle + 4);
      wait_idle();

      step = "W1C in the zone error cycle at a back-to-back start";
      lay_sectors(2);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      data_end_exact(laid[0], seq, data_end);
      zone_select_at(data_end + 2, 9);
      wait_until_cycle(data_end + 8);
      reg_write(REG_EVT_STICKY, 32'h3F);
      if (apb_done_cycle != data_end + 9)
        fail($sformatf("W1C completed in cycle %0d, zone error due in %0d", apb_done_cycle, data_end + 9));
      sticky_expected = 6'h20;
      reg_check(REG_EVT_STICKY, 32'h20, "EVT_STICKY after a W1C in the back-to-back zone error cycle");
      expect_zone_error_at(data_end + 8);
      schedule_fall(cycle + 4);
      wait_idle();
      zone_select_at(cycle + 1, 0);
      drain();

      // Zone 0 in versions that differ in eq_dc, at 26 dB. A commit in the
      // read start's request cycle is not taken by that snapshot, so the
      // first sector uses version 0 and the second version 1. A commit in
      // the second back-to-back request cycle leaves the third sector on
      // version 1, and version 2 is copied once the read ends.
      step = "commits in snapshot request cycles";
      tcr_chan_set_channel(26.0, 2.0, 1.0, 0.0);
      for (int v = 0; v < 3; v++) begin
        int dc = int'($signed(case_d20[FLD_EQ_DC+:FLD_EQ_DC_W])) + (v == 0 ? 0 : v == 1 ? 3 : -3);
        versions[v] = with_phase(case_d20, phase_q);
        versions[v][FLD_EQ_DC+:FLD_EQ_DC_W] = 8'(dc);
      end
      set_zone(0, versions[0]);
      write_zone_dword(0, 5, versions[1]);
      lay_sectors(3);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      foreach (laid[i]) expect_sector(laid[i], seq + i, 1'b0);
      wait_until_cycle(gate_rise_at);
      reg_write(REG_ZONE_COMMIT, 32'h1);
      if (apb_done_cycle != gate_rise_at + 1)
        fail($sformatf("commit completed in cycle %0d, request in %0d", apb_done_cycle, gate_rise_at + 1));
      data_end_exact(laid[0], seq, data_end);
      wait_until_cycle(data_end + 40);
      wait_commit_clear(0);
      write_zone_dword(0, 5, versions[2]);
      data_end_exact(laid[1], seq + 1, data_end);
      wait_until_cycle(data_end + 7);
      reg_write(REG_ZONE_COMMIT, 32'h1);
      if (apb_done_cycle != data_end + 8)
        fail($sformatf("commit completed in cycle %0d, request in %0d", apb_done_cycle, data_end + 8));
      end_read_after(laid[2]);
      wait_commit_clear(0);
      reg_check(zone_addr(REG_ZONE_ACTIVE, 0, 0, 5), versions[2][32*5+:32], "ZONE_ACTIVE word 0 dword 5 after the read");
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      drain();
      set_zone(0, with_phase(case_d20, phase_q));
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_delivered(8);
    endtask

    task automatic run_test();
      case (test_name)
        "single_sector": test_single_sector();
        "mark_errors": test_mark_errors();
        "back_to_back": test_back_to_back();
        "zone_switch_b2b": test_zone_switch_b2b();
        "mark_window_end": test_mark_window_end();
        "timeout_gate_held": test_timeout_gate_held();
        "overrun": test_overrun();
        "gate_fall_sweep": test_gate_fall_sweep();
        "reset_mid_output": test_reset_mid_output();
        "apb_commit_b2b": test_apb_commit_b2b();
        "invalid_zone": test_invalid_zone();
        "latency": test_latency();
        "corrupt_symbol": test_corrupt_symbol();
        "registers": test_registers();
        "random": test_random();
        "rate_offset": test_rate_offset();
        "half_bit_phase": test_half_bit_phase();
        "front_end": test_front_end();
        "eq_misset": test_eq_misset();
        "b2b_phase_step": test_b2b_phase_step();
        "loop_freeze": test_loop_freeze();
        "open_loop": test_open_loop();
        "eq_freeze": test_eq_freeze();
        "eq_freeze_mid_read": test_eq_freeze_mid_read();
        "loop_after_timeout": test_loop_after_timeout();
        "sync_preambles": test_sync_preambles();
        "reset_phases": test_reset_phases();
        "corner_mark_window": test_corner_mark_window();
        "corner_erasures_40": test_corner_erasures_40();
        "corner_pad_erasures": test_corner_pad_erasures();
        "corner_zone_switch": test_corner_zone_switch();
        "corner_overrun": test_corner_overrun();
        "full_rate_b2b": test_full_rate_b2b();
        "counter_races": test_counter_races();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
    endtask
