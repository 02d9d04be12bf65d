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
        "sync_replay": return 20_000;
        "reset_phases": return 90_000;
        "corner_mark_window": return 25_000;
        "corner_erasures_40": return 25_000;
        "corner_pad_erasures": return 25_000;
        "corner_zone_switch": return 30_000;
        "corner_overrun": return 40_000;
        "full_rate_b2b": return 60_000;
        "counter_races": return 80_000;
        "fail_erasures_41": return 30_000;
        "fail_errors_21": return 30_000;
        "fail_all_interleaves": return 30_000;
        "fail_miscorrection": return 30_000;
        "fail_noise_burst": return 30_000;
        "fail_b2b_full_rate": return 45_000;
        "erase_edc_blocks": return 45_000;
        "erase_cap_ties": return 60_000;
        "erase_invalid_words": return 25_000;
        "zone_rate_change": return 60_000;
        "gate_in_flush": return 40_000;
        "rs_limit": return 30_000;
        "step_clamps": return 70_000;
        "acq_timeout": return 20_000;
        "abort_at_mark": return 20_000;
        "eq_limits": return 60_000;
        "s8_block_boundary": return 30_000;
        "false_frame_after_miss": return 60_000;
        "ber_point": return 20_000 + 6_000 * longint'(ber_sectors());
        "det_mark_gap": return 20_000 + 6_000 * longint'(DET_GAP_SECTORS);
        "b2b_track_delay": return 120_000;
        "track_delay_low": return 60_000;
        "acq_limit_edges": return 70_000;
        "sync_window_zero": return 45_000;
        "qual_len_zero": return 35_000;
        "tap_stream": return 120_000;
        "b2b_request_after_abort": return 150_000;
        "mark_in_last_word": return 180_000;
        "rise_after_detection": return 30_000;
        "apb_held_through_reset": return 40_000;
        "rise_after_qualification": return 150_000;
        "zone_error_after_pulse": return 30_000;
        "abort_before_field_end": return 70_000;
        "mark_at_field_end": return 50_000;
        "detect_at_field_end": return 60_000;
        "acq_at_field_end": return 40_000;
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
    // Two written NRZI errors invert the levels over a stretch of the mark, so
    // only the NRZI distance finds it; one error is found by either form.
    task automatic test_mark_errors();
      bring_up();
      mark_start();
      step = "marks with two and one written errors";
      lay_sectors(2);
      tcr_chan_corrupt_mark(laid[0], MARK_ERRORS_FOUND);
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
      tcr_chan_corrupt_mark(laid[0], MARK_ERRORS_FOUND + 1);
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
      logic [13:0] undefined[13] = '{14'h00C, 14'h018, 14'h01C, 14'h038, 14'h03C, 14'h078, 14'h07C, 14'h09C,
                                      14'h100, 14'h800, 14'hFFC, 14'h2000, 14'h3FFC};
      logic [13:0] unaligned[5] = '{14'h001, 14'h012, 14'h023, 14'h08E, 14'h1001};
      logic [31:0] data;
      int seq;
      longint tlast_at;
      longint clear_done;
      int timeouts;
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
      reg_check(REG_TAP_CTRL, 32'h0, "TAP_CTRL");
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
      reg_write(REG_TAP_CTRL, 32'hFFFF_FFFF);
      reg_check(REG_TAP_CTRL, 32'h1, "TAP_CTRL after writing ones");
      reg_write(REG_TAP_CTRL, 32'h0, 4'hE);
      reg_check(REG_TAP_CTRL, 32'h1, "TAP_CTRL after a write without byte 0");
      reg_write(REG_ZONE_VALID, 32'h0);
      reg_write(REG_SYNC_QUAL, SYNC_QUAL_RESET);
      reg_write(REG_SYNC_ACQ_LIMIT, SYNC_ACQ_LIMIT_RESET);
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      reg_write(REG_LOOP_CFG, 32'h0);
      reg_write(REG_TAP_CTRL, 32'h0);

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
      tcr_chan_corrupt_mark(laid[0], MARK_ERRORS_FOUND + 1);
      timeouts = all_events[EV_SYNC_TIMEOUT];
      begin_read(laid[0], 0, phase_q);
      end_read_after(laid[0]);
      if (all_events[EV_SYNC_TIMEOUT] != timeouts + 1)
        fail($sformatf("%0d timeouts from a mark with %0d errors, expected 1", all_events[EV_SYNC_TIMEOUT] - timeouts,
                       MARK_ERRORS_FOUND + 1));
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
        if (rng.chance(10)) tcr_chan_corrupt_mark(laid[rng.range(0, count - 1)], MARK_ERRORS_FOUND + 1);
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
    // splice lies ahead bits before the sector, by default in the middle of a
    // 64-bit gap.
    task automatic splice_before(int sector, real shift_bits, longint stop_cycle, int ahead = 32);
      real first = tcr_chan_bit_sample(0);
      longint bit_index = tcr_chan_sector_bit(sector, 0) - longint'(ahead);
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
      image[FLD_GAIN_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd6;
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
      tcr_chan_corrupt_mark(laid[0], MARK_ERRORS_FOUND + 1);
      begin_read(laid[0], 0, phase_q);
      end_read_after(laid[0]);
      if (tcr_twin_loop_settled()) fail("no timing error due after the read; the test misses its case");
      tick(40);
      check_loop_status("after the timeout");
      expect_events(EV_SYNC_TIMEOUT, 1);
    endtask

    // SYNC TARGET, REDUCED
    // Preambles at a random phase and offset at the SNR of BER 1e-3 (24.21 dB
    // as make sync-target measures it for the floating-point model), each a
    // read that falls about 300 bits into the data field. The mark must be found at
    // the exact bit as the twin predicts, SYNC_POS must hold the twin's D,
    // and misses are listed. The full count runs in the model alone.
    task automatic test_sync_preambles();
      int count = 24;
      int hits = 0;
      bring_up();
      mark_start();
      void'($value$plusargs("PREAMBLES=%d", count));
      tcr_chan_set_channel(24.21, 2.0, 1.0, 0.0);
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

    // DETECTOR BER ON THE DESIGN
    // Back-to-back sectors under one gate at one SNR, with the loops closed.
    // Every decision on det_bus must equal the twin's, and the decisions on
    // data field bits are counted against the written levels.
    function automatic int ber_sectors();
      int sectors = 4;
      void'($value$plusargs("SECTORS=%d", sectors));
      return sectors;
    endfunction

    task automatic test_ber_point();
      int snr_centi = 2400;
      void'($value$plusargs("SNR_CENTI=%d", snr_centi));
      ber_run(snr_centi, ber_sectors());
    endtask

    task automatic ber_run(int snr_centi, int sectors);
      int marks;
      longint bits = 0;
      longint bit_errors = 0;
      int slipped_fields = 0;
      bring_up();
      mark_start();
      step = $sformatf("%0d sectors at %0.2f dB", sectors, real'(snr_centi) / 100.0);
      tcr_chan_set_channel(real'(snr_centi) / 100.0, 2.0, 1.0, 0.0);
      lay_sectors(sectors);
      foreach (laid[i]) det_fields.push_back('{tcr_chan_sector_bit(laid[i], 2), tcr_chan_sector_bit(laid[i], 3)});
      det_probe_start(delay_d20);
      read_all(0, phase_q);
      drain();
      det_probe_on = 1'b0;

      // PAIRING LEFT OVER
      if (det_from_design.size() != 0 || det_from_twin.size() != 0)
        fail($sformatf("detector words left unpaired: %0d from the design, %0d from the twin",
                       det_from_design.size(), det_from_twin.size()));
      if (det_unplaced != 0) fail($sformatf("%0d decisions could not be placed on the track", det_unplaced));

      // RESULTS
      foreach (det_field_bits[i]) begin
        $display("sector %0d: %0d data bits decided, %0d errors", i, det_field_bits[i], det_field_errors[i]);
        bits += det_field_bits[i];
        bit_errors += det_field_errors[i];
        if (det_field_bits[i] != FIELD_BITS) slipped_fields++;
      end
      marks = all_events[EV_SYNC_FOUND] - events_at_start[EV_SYNC_FOUND];
      $display("marks found in %0d of %0d sectors, %0d fields with bits missed or decided twice", marks, sectors,
               slipped_fields);
      if (bits == 0) fail("no data field bit decided");
      $display("ber_point %0d cdB: %0d data bits, %0d decision errors, BER %0.3e, %0d words compared with the twin, %0d decisions differ",
               snr_centi, bits, bit_errors, real'(bit_errors) / real'(bits == 0 ? 1 : bits), det_words_compared,
               det_decisions_differ);
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
    endtask

    // SYNC TARGET MISSES, REPLAYED
    // The 18 preambles that missed the mark at 24.06 dB with the former mark
    // 0xB6CD58, as make sync-target drew them: seed, the ADC word of the
    // rise, and the lead, phase and offset that the program derives from the
    // seed. The test seed picks the case. The read must frame at the exact
    // bit with SYNC_POS as the twin predicts.
    typedef struct {
      int seed;
      longint rise_word;
    } replay_t;

    localparam int SYNC_REPLAY_CASES = 18;

    function automatic replay_t sync_replay_case(int index);
      case (index)
        0: return '{100280, 40322};
        1: return '{100298, 42911};
        2: return '{100304, 43775};
        3: return '{100528, 75899};
        4: return '{100604, 86796};
        5: return '{100687, 98699};
        6: return '{100755, 108473};
        7: return '{100854, 122690};
        8: return '{100966, 138749};
        9: return '{101055, 151515};
        10: return '{101103, 158412};
        11: return '{101110, 159412};
        12: return '{101191, 171027};
        13: return '{101226, 176052};
        14: return '{101245, 178785};
        15: return '{101406, 201868};
        16: return '{101722, 247197};
        17: return '{101932, 277324};
        default: return '{0, 0};
      endcase
    endfunction

    // The sync target program's uniform draw from a key.
    function automatic real target_uniform(longint unsigned key);
      longint unsigned z = key;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      z = z ^ (z >> 31);
      return real'(z >> 11) / 9007199254740992.0;
    endfunction

    task automatic test_sync_replay();
      replay_t replay;
      longint unsigned key;
      real phase;
      int lead;
      int mark;
      longint give_up;
      real slip;
      if (seed < 1 || seed > SYNC_REPLAY_CASES) $fatal(1, "sync_replay has cases 1 to %0d", SYNC_REPLAY_CASES);
      replay = sync_replay_case(seed - 1);
      key = longint'(replay.seed) << 8;
      phase = target_uniform(key + 1);
      channel_ppm = (2.0 * target_uniform(key + 2) - 1.0) * 2000.0;
      lead = 4 + int'($floor(target_uniform(key + 3) * 21.0));
      bring_up();
      mark_start();
      step = $sformatf("seed %0d, lead %0d, phase %0.3f, %0.1f ppm", replay.seed, lead, phase, channel_ppm);

      tcr_chan_reset(replay.seed);
      tcr_chan_set_channel(24.06, 2.0, 1.0, 0.0);
      laid.delete();
      void'(tcr_chan_add_gap(200));
      laid.push_back(tcr_chan_add_sector(512, replay.seed));
      void'(tcr_chan_add_gap(200));
      mark = seq_now();
      begin_read(laid[0], 0, longint'(case_d20[FLD_START_PHASE+:FLD_START_PHASE_W]), lead, phase,
                 replay.rise_word);
      give_up = gate_rise_at + 800;
      while (all_events[EV_SYNC_FOUND] == events_at_start[EV_SYNC_FOUND] &&
             all_events[EV_SYNC_TIMEOUT] == events_at_start[EV_SYNC_TIMEOUT]) begin
        if (cycle > give_up) $fatal(1, "watchdog: neither a mark nor a timeout");
        @(posedge clk);
      end
      if (all_events[EV_SYNC_FOUND] != events_at_start[EV_SYNC_FOUND]) begin
        slip = (tcr_twin_sector_first_sample(mark) -
                track_sample(tcr_chan_sector_bit(laid[0], 2) + longint'(delay_d20))) / current_read.step;
        if (slip <= -0.5 || slip >= 0.5) fail($sformatf("mark framed %0.2f bits off", slip));
      end else begin
        fail("no mark before the timeout");
      end
      tick(40);
      schedule_fall(cycle + 1);
      wait_idle();
      reg_check(REG_SYNC_POS, 32'(tcr_twin_sync_pos()), "SYNC_POS");
      channel_ppm = 0.0;
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      drain();
      expect_events(EV_SYNC_FOUND, 1);
      expect_events(EV_SYNC_TIMEOUT, 0);
    endtask

    // MARK ACROSS A GAP AT THE DETECTOR
    // With seed 1 the start word after the sixth of 16 sectors at 23.0 dB reaches
    // the detector right ahead of a gearbox cycle without a word. The test fails if
    // no such word comes, and the detector checker sees whether the mark goes out
    // with its word.
    task automatic test_det_mark_gap();
      ber_run(2300, DET_GAP_SECTORS);
`ifndef TCR_GATE_LEVEL
      $display("%0d back-to-back start words followed by a cycle without a word", det_gap_starts);
      if (det_gap_starts == 0) fail("no back-to-back start word was followed by a cycle without a word");
`endif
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

    // SECTOR CONTENT
    // Nibbles of each track sector whose codeword was replaced by an invalid
    // word, which the reader decodes to 0.
    bit zeroed_nibble[int][int];

    function automatic bit disk_bit(int sector, int q);
      return 1'(tcr_chan_disk_symbol(sector, q / 10) >> (9 - q % 10));
    endfunction

    function automatic bit written_bit(int sector, int n);
      return 1'(tcr_chan_user_byte(sector, n / 8) >> (7 - n % 8));
    endfunction

    // User bit n as read back at high SNR: the written symbol with its faults.
    function automatic bit received_bit(int sector, int n);
      if (zeroed_nibble.exists(sector) && zeroed_nibble[sector].exists(n / 4)) return 1'b0;
      return disk_bit(sector, n);
    endfunction

    function automatic int nibble_value(int sector, int nibble);
      int value = 0;
      for (int b = 0; b < 4; b++) value = 2 * value + int'(disk_bit(sector, 4 * nibble + b));
      return value;
    endfunction

    // A nibble that lies wholly inside symbol p.
    function automatic int inner_nibble(int p);
      return (10 * p + 3) / 4;
    endfunction

    task automatic invalid_nibble(int sector, int nibble);
      tcr_chan_set_codeword(sector, field_word(nibble), 0);
      zeroed_nibble[sector][nibble] = 1'b1;
    endtask

    // Symbol errors at distinct random indices of one interleave.
    task automatic corrupt_interleave(int sector, int interleave, int count);
      bit used[int];
      while (used.size() < count) begin
        int j = rng.range(0, RS_LENGTH - 1);
        if (used.exists(j)) continue;
        used[j] = 1'b1;
        tcr_chan_corrupt_symbol(sector, INTERLEAVES * j + interleave, rng.range(1, 1023));
      end
    endtask

    // SECTOR OUTCOMES
    // The twin's verdict on each sector of a read, taken while its prediction
    // is at the head of the queue.
    typedef struct {
      bit fail;
      bit symbol_wrong[INTERLEAVES * RS_LENGTH];  // received symbol differs from the written one
      logic [INTERLEAVES-1:0] interleave_fail;
      int count[INTERLEAVES];
      int list[INTERLEAVES][ERASE_LIMIT];
    } verdict_t;

    verdict_t verdicts[$];
    int read_first_delivered;

    localparam int OUTCOME_PASS = 0;
    localparam int OUTCOME_FAIL = 1;
    localparam int OUTCOME_EITHER = 2;

    // Reads the laid sectors under one gate in zone 0 with the current ready
    // mode. Every sector must start exactly at c(k_last) + L, with sts_fail as
    // the test expects, and CNT_FAILED must count the failures. A sector
    // expected to pass must carry the written data.
    task automatic read_outcomes(int outcome[$]);
      int seq;
      int failures = 0;
      logic [31:0] failed_before;
      logic [31:0] failed_after;
      reg_read(REG_CNT_FAILED, failed_before);
      verdicts.delete();
      read_first_delivered = delivered.size();
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      foreach (laid[i]) expect_sector(laid[i], seq + i, outcome[i] == OUTCOME_PASS);
      schedule_fall(data_end_cycle(current_read, laid[laid.size()-1]) + 16);
      foreach (laid[i]) begin
        verdict_t verdict;
        wait_prediction(seq + i);
        verdict.fail = tcr_twin_fail() != 0;
        for (int p = 0; p < INTERLEAVES * RS_LENGTH; p++)
          verdict.symbol_wrong[p] = tcr_twin_received_symbol(p) != tcr_chan_disk_symbol(laid[i], p);
        for (int interleave = 0; interleave < INTERLEAVES; interleave++) begin
          verdict.interleave_fail[interleave] = tcr_twin_interleave_fail(interleave) != 0;
          verdict.count[interleave] = tcr_twin_erasure_count(interleave);
          for (int e = 0; e < ERASE_LIMIT; e++) verdict.list[interleave][e] = tcr_twin_erasure_index(interleave, e);
        end
        verdicts.push_back(verdict);
        for (int interleave = 0; interleave < INTERLEAVES; interleave++) begin
          int entries[$];
          for (int e = 0; e < verdict.count[interleave]; e++) entries.push_back(verdict.list[interleave][e]);
          if (entries.size() != 0) $display("  interleave %0d list: %s", interleave, list_text(entries));
        end
        $display("sector %0d: twin fail %0d, failed interleaves %b, lists %0d %0d %0d %0d, loop %0.0f ppm from the written rate",
                 i, verdict.fail, verdict.interleave_fail, verdict.count[0], verdict.count[1], verdict.count[2],
                 verdict.count[3], (real'(tcr_twin_loop_freq()) / real'(FRAC_ONE) / current_read.step - 1.0) * 1.0e6);
        if (outcome[i] != OUTCOME_EITHER && verdict.fail != (outcome[i] == OUTCOME_FAIL))
          fail($sformatf("sector %0d: twin predicts sts_fail %0d, the stimulus is meant to give %0d", i, verdict.fail,
                         outcome[i] == OUTCOME_FAIL));
        while (tcr_twin_pending() != 0 && tcr_twin_seq() == ((seq + i) & SEQ_MASK)) @(posedge clk);
      end
      wait_idle();
      drain();
      if (delivered.size() - read_first_delivered != laid.size()) begin
        fail($sformatf("%0d of %0d sectors delivered", delivered.size() - read_first_delivered, laid.size()));
        return;
      end
      foreach (laid[i]) begin
        delivered_t entry = delivered[read_first_delivered+i];
        bit expected = outcome[i] == OUTCOME_EITHER ? verdicts[i].fail : outcome[i] == OUTCOME_FAIL;
        if (entry.seq != ((seq + i) & SEQ_MASK)) fail($sformatf("sector %0d delivered as seq %0d", i, entry.seq));
        if (entry.fail != expected) fail($sformatf("sector %0d: sts_fail %0d, expected %0d", i, entry.fail, expected));
        if (entry.first_cycle - entry.last_tap != LATENCY)
          fail($sformatf("sector %0d: first beat %0d cycles after its last-tap cycle", i, entry.first_cycle - entry.last_tap));
        failures += int'(expected);
      end
      reg_read(REG_CNT_FAILED, failed_after);
      if (failed_after - failed_before != 32'(failures))
        fail($sformatf("CNT_FAILED went from %0d to %0d over %0d failed sectors", failed_before, failed_after, failures));
    endtask

    // Interleaves in as_read must hold every user bit as read back, and those
    // in written the written bit.
    function automatic void check_interleaves(int index, int sector, logic [3:0] as_read, logic [3:0] written);
      int bad = 0;
      for (int n = 0; n < USER_BITS; n++) begin
        int interleave = (n / 10) % INTERLEAVES;
        bit got = delivered_data[index][8*(n/8)+7-n%8];
        bit expected;
        if (as_read[interleave]) expected = received_bit(sector, n);
        else if (written[interleave]) expected = written_bit(sector, n);
        else continue;
        if (got != expected) begin
          bad++;
          if (bad <= 4)
            fail($sformatf("delivered sector %0d: user bit %0d (interleave %0d) is %0d, %s %0d", index - read_first_delivered,
                           n, interleave, got, as_read[interleave] ? "read back" : "written", expected));
        end
      end
      if (bad > 4) fail($sformatf("delivered sector %0d: %0d user bits differ", index - read_first_delivered, bad));
    endfunction

    function automatic bit verdict_lists(int sector, int interleave, int index);
      for (int e = 0; e < verdicts[sector].count[interleave]; e++)
        if (verdicts[sector].list[interleave][e] == index) return 1'b1;
      return 1'b0;
    endfunction

    // Fails unless the twin's list of the interleave holds exactly the given
    // indices, or at least them if exact is clear.
    function automatic void expect_list(int sector, int interleave, int indices[$], bit exact = 1'b1);
      foreach (indices[k])
        if (!verdict_lists(sector, interleave, indices[k]))
          fail($sformatf("sector %0d: index %0d not on the twin's list of interleave %0d", sector, indices[k], interleave));
      if (exact && verdicts[sector].count[interleave] != indices.size())
        fail($sformatf("sector %0d: twin lists %0d erasures in interleave %0d, expected %0d", sector,
                       verdicts[sector].count[interleave], interleave, indices.size()));
    endfunction

    function automatic int status_of(int sector, string field);
      delivered_t entry = delivered[read_first_delivered+sector];
      return field == "corrected" ? entry.corrected : entry.erasures;
    endfunction

    // UNCORRECTABLE SECTORS
    // 41 invalid codewords, each inside its own symbol of interleave 2, with
    // the written nibble nonzero so that every one is also an error. The cap
    // leaves one unlisted, and the CRC must catch what the RS checks pass.
    task automatic test_fail_erasures_41();
      int marked = 0;
      bring_up();
      mark_start();
      step = "41 erasure candidates in interleave 2";
      lay_sectors(2);
      for (int j = 200; marked < 41; j++) begin
        int nibble = inner_nibble(INTERLEAVES * j + 2);
        if (nibble_value(laid[0], nibble) == 0) continue;
        invalid_nibble(laid[0], nibble);
        marked++;
      end
      read_outcomes('{OUTCOME_FAIL, OUTCOME_PASS});
      if (verdicts.size() != 2) return;
      if (verdicts[0].count[2] != ERASE_LIMIT)
        fail($sformatf("twin lists %0d erasures in interleave 2, expected the cap", verdicts[0].count[2]));
      check_interleaves(read_first_delivered, laid[0], 4'b0000, 4'b1011);
    endtask

    // 21 symbol errors in interleave 1 fail it. The other interleaves are
    // clean, so nothing is corrected and they keep the written data.
    task automatic test_fail_errors_21();
      bring_up();
      mark_start();
      step = "21 symbol errors in interleave 1";
      lay_sectors(2);
      corrupt_interleave(laid[0], 1, 21);
      read_outcomes('{OUTCOME_FAIL, OUTCOME_PASS});
      if (verdicts.size() != 2) return;
      if (verdicts[0].interleave_fail != 4'b0010)
        fail($sformatf("twin fails interleaves %b, expected 0010", verdicts[0].interleave_fail));
      if (status_of(0, "corrected") != 0) fail($sformatf("sts_corrected %0d, expected 0", status_of(0, "corrected")));
      check_interleaves(read_first_delivered, laid[0], 4'b0010, 4'b1101);
    endtask

    task automatic test_fail_all_interleaves();
      bring_up();
      mark_start();
      step = "21 symbol errors in every interleave";
      lay_sectors(2);
      for (int interleave = 0; interleave < INTERLEAVES; interleave++) corrupt_interleave(laid[0], interleave, 21);
      read_outcomes('{OUTCOME_FAIL, OUTCOME_PASS});
      if (verdicts.size() != 2) return;
      if (verdicts[0].interleave_fail != 4'b1111)
        fail($sformatf("twin fails interleaves %b, expected 1111", verdicts[0].interleave_fail));
      if (status_of(0, "corrected") != 0) fail($sformatf("sts_corrected %0d, expected 0", status_of(0, "corrected")));
      check_interleaves(read_first_delivered, laid[0], 4'b1111, 4'b0000);
    endtask

    // 40 erasures fill interleave 3, and one error outside them leaves every
    // RS check passing with a miscorrection. Only the CRC can flag it.
    task automatic test_fail_miscorrection();
      int listed[$];
      bring_up();
      mark_start();
      step = "40 erasures and an error outside them in interleave 3";
      lay_sectors(2);
      for (int j = 300; j < 340; j++) begin
        invalid_nibble(laid[0], inner_nibble(INTERLEAVES * j + 3));
        listed.push_back(j);
      end
      tcr_chan_corrupt_symbol(laid[0], INTERLEAVES * 600 + 3, rng.range(1, 1023));
      read_outcomes('{OUTCOME_FAIL, OUTCOME_PASS});
      if (verdicts.size() != 2) return;
      expect_list(0, 3, listed);
      if (verdicts[0].interleave_fail != 4'b0000)
        fail($sformatf("twin fails interleaves %b, expected none (RS checks pass)", verdicts[0].interleave_fail));
      check_interleaves(read_first_delivered, laid[0], 4'b0000, 4'b0111);
    endtask

    // Noise of 10 ADC LSBs over twelve EDC blocks of the field, then a clean
    // sector under the same gate. +BURST_SIGMA and +BURST_BLOCKS change the
    // burst.
    task automatic test_fail_noise_burst();
      longint first;
      int wrong = 0;
      real sigma = 10.0;
      int blocks = 12;
      bring_up();
      mark_start();
      void'($value$plusargs("BURST_SIGMA=%f", sigma));
      void'($value$plusargs("BURST_BLOCKS=%d", blocks));
      step = $sformatf("noise burst of %0.1f LSB over %0d EDC blocks", sigma, blocks);
      lay_sectors(2);
      first = tcr_chan_sector_bit(laid[0], 2) + 40 * 205;
      tcr_chan_add_burst(first, blocks * 205, sigma);
      read_outcomes('{OUTCOME_FAIL, OUTCOME_PASS});
      if (verdicts.size() != 2) return;

      // A slip of the loop in the burst would turn every later symbol. The
      // equalizer's recovery may cost a few blocks right after the burst.
      for (int p = BLOCK_SYMBOLS * (48 + blocks); p < BLOCK_SYMBOLS * EDC_BLOCKS; p++) wrong += verdicts[0].symbol_wrong[p];
      if (wrong > BLOCK_SYMBOLS)
        fail($sformatf("%0d symbols read wrong from block %0d on, the loop slipped in the burst", wrong,
                       48 + blocks));
    endtask

    // Uncorrectable and clean sectors alternate at full rate with 64-bit gaps.
    task automatic test_fail_b2b_full_rate();
      bring_up();
      mark_start();
      step = "failed and clean sectors back to back";
      lay_sectors(4);
      corrupt_interleave(laid[0], 0, 21);
      corrupt_interleave(laid[2], 3, 22);
      read_outcomes('{OUTCOME_FAIL, OUTCOME_PASS, OUTCOME_FAIL, OUTCOME_PASS});
      expect_events(EV_OVERRUN, 0);
      expect_events(EV_SYNC_TIMEOUT, 0);
      if (verdicts.size() != 4) return;
      check_interleaves(read_first_delivered, laid[0], 4'b0001, 4'b1110);
      check_interleaves(read_first_delivered + 2, laid[2], 4'b1000, 4'b0111);
    endtask

    // ERASURE MARKER
    function automatic int block_indices(int first_block, int blocks, int interleave, ref int indices[$]);
      for (int p = BLOCK_SYMBOLS * first_block; p < BLOCK_SYMBOLS * (first_block + blocks); p++)
        if (p % INTERLEAVES == interleave) indices.push_back(p / INTERLEAVES);
      return indices.size();
    endfunction

    // EDC failures with thr_edc at 15, so every symbol of a failed block is a
    // candidate: the last block, three consecutive blocks and the block that
    // holds the pad field, each with errors inside it, then a clean sector.
    // Each field ends in a quiet run, because a random gap that breaks the MTR
    // rule right after the field can turn the decisions of its last bits and
    // with them the last block's check.
    task automatic test_erase_edc_blocks();
      int failed_from[3] = '{214, 120, 204};
      int failed_blocks[3] = '{1, 3, 1};
      bring_up();
      mark_start();
      step = "EDC failures in the last, consecutive and pad blocks";
      reg_write(REG_ERASE_CFG, 32'h280F);
      lay_sectors(4, 64, 64, 512, 8);
      foreach (failed_from[s])
        for (int b = failed_from[s]; b < failed_from[s] + failed_blocks[s]; b++) tcr_chan_fail_edc(laid[s], b);
      for (int k = 0; k < 5; k++) tcr_chan_corrupt_symbol(laid[0], 3424 + rng.range(0, 15), rng.range(1, 1023));
      for (int k = 0; k < 12; k++) tcr_chan_corrupt_symbol(laid[1], 1920 + rng.range(0, 47), rng.range(1, 1023));
      tcr_chan_corrupt_symbol(laid[2], 3276, 3);
      tcr_chan_corrupt_symbol(laid[2], 3277, rng.range(1, 1023));
      tcr_chan_corrupt_symbol(laid[2], 3279, rng.range(1, 1023));
      read_outcomes('{OUTCOME_PASS, OUTCOME_PASS, OUTCOME_PASS, OUTCOME_PASS});
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      if (verdicts.size() != 4) return;
      foreach (failed_from[s])
        for (int interleave = 0; interleave < INTERLEAVES; interleave++) begin
          int indices[$];
          void'(block_indices(failed_from[s], failed_blocks[s], interleave, indices));
          expect_list(s, interleave, indices, 1'b0);
        end
    endtask

    // Ties at high SNR: four failed blocks give 16 candidates of equal score
    // per interleave and the cap of 6 keeps the first six. One error sits on
    // a listed symbol and one on a candidate that the cap left out. Then more
    // candidates than the cap at 26 dB, where scores differ and a later
    // candidate of lower score replaces an earlier one. The first of those
    // sectors has three failed blocks, so its lists must reach the cap.
    task automatic test_erase_cap_ties();
      real burst_sigma = 8.0;
      void'($value$plusargs("BURST_SIGMA=%f", burst_sigma));
      bring_up();
      mark_start();
      step = "ties under a cap of 6";
      reg_write(REG_ERASE_CFG, 32'h060F);
      lay_sectors(2);
      for (int b = 60; b < 64; b++) tcr_chan_fail_edc(laid[0], b);
      tcr_chan_corrupt_symbol(laid[0], INTERLEAVES * 241, rng.range(1, 1023));
      tcr_chan_corrupt_symbol(laid[0], INTERLEAVES * 250 + 2, rng.range(1, 1023));
      read_outcomes('{OUTCOME_PASS, OUTCOME_PASS});
      if (verdicts.size() == 2)
        for (int interleave = 0; interleave < INTERLEAVES; interleave++)
          expect_list(0, interleave, '{240, 241, 242, 243, 244, 245});

      // A short burst over symbols 1,016 to 1,019 (index 254, in the last
      // failed block) lowers scores there below 15 in most interleaves. Each
      // such candidate must replace the latest entry of score 15, so the list
      // keeps a run of ties from index 240 and the rest comes from the burst.
      step = "lower scores past the cap";
      lay_sectors(2);
      for (int b = 60; b < 64; b++) tcr_chan_fail_edc(laid[0], b);
      tcr_chan_add_burst(tcr_chan_sector_bit(laid[0], 2) + 205 * 63 + 5 * 20, 50, burst_sigma);
      read_outcomes('{OUTCOME_PASS, OUTCOME_PASS});
      if (verdicts.size() == 2) begin
        int replaced = 0;
        for (int interleave = 0; interleave < INTERLEAVES; interleave++) begin
          int ties = 0;
          bit in_order = verdicts[0].count[interleave] == 6;
          for (int e = 0; e < verdicts[0].count[interleave]; e++) begin
            int index = verdicts[0].list[interleave][e];
            if (index < 246) in_order &= index == 240 + ties++;
            else in_order &= index >= 252;
          end
          if (!in_order)
            fail($sformatf("interleave %0d keeps %0d ties, but not the earliest, or holds entries outside the burst",
                           interleave, ties));
          replaced += 6 - ties;
        end
        $display("%0d entries replaced by candidates of lower score", replaced);
        if (replaced == 0) fail("the burst lowered no score, so no replacement was tried");
      end

      step = "more candidates than a cap of 12 at 26 dB";
      reg_write(REG_ERASE_CFG, 32'h0C7F);
      tcr_chan_set_channel(26.0, 2.0, 1.0, 0.0);
      lay_sectors(2);
      for (int b = 100; b < 103; b++) tcr_chan_fail_edc(laid[0], b);
      read_outcomes('{OUTCOME_EITHER, OUTCOME_EITHER});
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      if (verdicts.size() == 2)
        for (int interleave = 0; interleave < INTERLEAVES; interleave++)
          if (verdicts[0].count[interleave] != 12)
            fail($sformatf("twin lists %0d erasures in interleave %0d, the cap of 12 is not reached",
                           verdicts[0].count[interleave], interleave));
    endtask

    // Invalid codewords with the reset thresholds: one inside a symbol, one
    // across two symbols, two in one symbol, three in a row and one on a check
    // symbol. The lists must hold exactly the symbols that they reach.
    task automatic test_erase_invalid_words();
      int nibbles[8] = '{2500, 3002, 3750, 3751, 4000, 4001, 4002, 8250};
      int lists[INTERLEAVES][$];
      bring_up();
      mark_start();
      step = "invalid codewords";
      lay_sectors(2);
      foreach (nibbles[k]) invalid_nibble(laid[0], nibbles[k]);
      foreach (nibbles[k])
        for (int q = 4 * nibbles[k]; q < 4 * nibbles[k] + 4; q++) begin
          int p = q / 10;
          int interleave = p % INTERLEAVES;
          bit found = 1'b0;
          for (int e = 0; e < lists[interleave].size(); e++) if (lists[interleave][e] == p / INTERLEAVES) found = 1'b1;
          if (!found) lists[interleave].push_back(p / INTERLEAVES);
        end
      read_outcomes('{OUTCOME_PASS, OUTCOME_PASS});
      if (verdicts.size() == 2)
        for (int interleave = 0; interleave < INTERLEAVES; interleave++) expect_list(0, interleave, lists[interleave]);
    endtask

    // ZONE CHANGE TO ANOTHER RATE
    // Zone 2 holds the d20 case at a bit rate 6% lower. A read in zone 0, one
    // in zone 2 after the gate went low, whose back-to-back sector selects
    // zone 0 and must keep the read's rate, and a read in zone 0 again.
    task automatic test_zone_rate_change();
      zone_image_t slow = with_phase(case_d20, phase_q);
      longint omega_slow = omega_q * 106 / 100;
      int seq;
      bring_up();
      slow[FLD_OMEGA+:FLD_OMEGA_W] = FLD_OMEGA_W'(omega_slow);
      set_zone(2, slow);
      set_zone_valid(16'h0007);
      mark_start();

      step = "zone 0";
      lay_sectors(1);
      read_all(0, phase_q);
      check_rate(step);

      step = "zone 2 at the lower rate, then zone 0 back to back";
      lay_sectors(2);
      begin_read(laid[0], 2, draw_phase());
      seq = seq_now();
      expect_sector(laid[0], seq, 1'b1, 2);
      expect_sector(laid[1], seq + 1, 1'b1, 0);
      zone_select_at(data_end_cycle(current_read, laid[0], 2) + 2, 0);
      end_read_after(laid[1]);
      check_rate(step);

      step = "zone 0 again";
      lay_sectors(1);
      read_all(0, draw_phase());
      check_rate(step);
      drain();
      expect_delivered(4);
      expect_events(EV_ZONE_ERROR, 0);
      expect_events(EV_SYNC_TIMEOUT, 0);
    endtask

    // GATE RISING AGAIN IN THE FLUSH
    // Ends the read at fall and raises the gate back cycles later. The block
    // takes the rise at fall + 9, when the flush is over, so the next read is
    // rendered for that cycle on the given sector.
    task automatic rise_in_flush(longint fall, int back, int sector);
      real first_bit_sample;
      schedule_fall(fall);
      wait_until_cycle(fall);
      begin_read(sector, 0, phase_q, 8);
      current_read.rise = fall + FLUSH + 1;
      first_bit_sample = 8.0 * real'(current_read.rise + START_DELAY) + real'(phase_q) / real'(FRAC_ONE) -
          real'(current_read.first_track_bit) * current_read.step;
      tcr_chan_render(first_bit_sample);
      gate_rise_at = fall + longint'(back);
      $display("cycle %0d: gate high again in cycle %0d, read starts in cycle %0d", cycle, gate_rise_at,
               current_read.rise);
    endtask

    // Every read but the last ends early: in the mark search, in the start
    // phase before the first ADC word, in the preamble, or in the data
    // field. The gate comes back in each flush cycle in turn.
    task automatic test_gate_in_flush();
      longint at;
      int seq;
      bring_up();
      mark_start();
      lay_sectors(9);

      step = "read ends in the mark search";
      begin_read(laid[0], 0, phase_q, 8);
      wait_sync_state(2, at);
      rise_in_flush(at, 1, laid[1]);

      step = "read ends before its first ADC word";
      rise_in_flush(current_read.rise + 6, 2, laid[2]);

      step = "read ends in the preamble";
      wait_sync_state(1, at);
      rise_in_flush(at, 3, laid[3]);

      for (int back = 4; back <= 8; back++) begin
        step = $sformatf("gate back %0d cycles after the fall", back);
        rise_in_flush(current_read.rise + longint'(rng.range(20, 3000)), back, laid[back]);
      end

      step = "clean read after the flush";
      seq = seq_now();
      expect_sector(laid[8], seq);
      end_read_after(laid[8]);
      drain();
      expect_delivered(1);
      expect_events(EV_SYNC_TIMEOUT, 0);
    endtask

    // RS OUTCOMES AT THE LIMIT
    // With every symbol a candidate and the cap at 30, each list holds the
    // interleave's first 30 indices. Five symbol errors further on in
    // interleave 0 then give 2e + s = 40, which must be corrected. A second
    // read carries 21 symbol errors in interleave 1, beyond the code.
    task automatic test_rs_limit();
      int seq;
      bring_up();
      mark_start();

      step = "five errors and 30 erasures in one interleave";
      reg_write(REG_ERASE_CFG, 32'h1EFF);
      lay_sectors(1);
      for (int j = 0; j < 5; j++) tcr_chan_corrupt_symbol(laid[0], 4 * (100 + 7 * j), rng.range(1, 1023));
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      schedule_fall(data_end_cycle(current_read, laid[0]) + 16);
      wait_prediction(seq);
      for (int interleave = 0; interleave < 4; interleave++)
        if (tcr_twin_erasure_count(interleave) != 30 || tcr_twin_interleave_fail(interleave) != 0)
          fail($sformatf("twin lists %0d erasures in interleave %0d, fail %0d", tcr_twin_erasure_count(interleave),
                         interleave, tcr_twin_interleave_fail(interleave)));
      wait_idle();
      drain();
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      if (delivered[$].fail || delivered[$].erasures != 120 || delivered[$].corrected != 5)
        fail($sformatf("sts_fail %0d, sts_erasures %0d, sts_corrected %0d, expected 0, 120, 5", delivered[$].fail,
                       delivered[$].erasures, delivered[$].corrected));

      step = "21 errors in one interleave";
      lay_sectors(1);
      for (int j = 0; j < 21; j++) tcr_chan_corrupt_symbol(laid[0], 4 * (30 * j + 3) + 1, rng.range(1, 1023));
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      end_read_after(laid[0]);
      drain();
      if (!delivered[$].fail) fail("sector with 21 errors in an interleave not flagged");
      expect_delivered(2);
    endtask

    // NCO STEP CLAMPS
    // A zone rate just above one sample per bit puts the step on its lower
    // clamp at negative acquisition errors, and one just below 8/7 leaves
    // little room above it. Those two reads must deliver clean sectors. A
    // third read at the upper rate, half a bit off the bit centres, makes
    // the zero-phase jump large, so its first word is cut at the upper clamp
    // and the rest goes out in kicks of that small room. The jump then
    // outlasts the preamble, so only the twin predicts that read.
    task automatic test_step_clamps();
      longint rates[3] = '{(64'd1 << 24) + 1024, 64'd19_126_233, 64'd19_126_233};
      real offsets[3] = '{0.0, 0.0, 0.5};
      longint zone_rate = omega_q;
      bring_up();
      mark_start();
      foreach (rates[i]) begin
        zone_image_t image = with_phase(case_d20, phase_q);
        int seq;
        bit clean = i < 2;
        step = $sformatf("omega 0x%07x, %0.1f bit off the bit centres", rates[i], offsets[i]);
        image[FLD_OMEGA+:FLD_OMEGA_W] = FLD_OMEGA_W'(rates[i]);
        set_zone(0, image);
        omega_q = rates[i];
        lay_sectors(2);
        begin_read(laid[0], 0, draw_phase(), -1, offsets[i]);
        seq = seq_now();
        expect_sector(laid[0], seq, clean);
        expect_sector(laid[1], seq + 1, clean);
        end_read_after(laid[1]);
        drain();
        if (clean) expect_delivered(2 * (i + 1));
      end
      omega_q = zone_rate;
      set_zone(0, with_phase(case_d20, phase_q));
    endtask

    // ACQUISITION TIMEOUT
    // SYNC_ACQ_LIMIT below the qualification bit (175 on a clean preamble)
    // times the sector out in ACQUIRE.
    task automatic test_acq_timeout();
      bring_up();
      mark_start();
      step = "acquisition limit of 100 bits";
      reg_write(REG_SYNC_ACQ_LIMIT, 32'd100);
      lay_sectors(1);
      begin_read(laid[0], 0, phase_q, 8);
      wait_event_count(EV_SYNC_TIMEOUT, all_events[EV_SYNC_TIMEOUT] + 1, 400, "acquisition timeout");
      schedule_fall(cycle + 20);
      wait_idle();
      reg_write(REG_SYNC_ACQ_LIMIT, SYNC_ACQ_LIMIT_RESET);
      expect_events(EV_SYNC_FOUND, 0);
      clean_read();
      drain();
      expect_delivered(1);
      expect_events(EV_SYNC_TIMEOUT, 1);
    endtask

    // GATE FALL ON THE FIRST DATA BIT
    // With the timing loop frozen the read geometry gives c(D) exactly. The
    // lead is picked so that D shares its word with the mark's last bit, and
    // the gate falls in c(D), so the field is aborted in the mark's word.
    task automatic test_abort_at_mark();
      int lead = 8;
      longint first_bit;
      bring_up();
      set_loop_cfg(FREEZE_TIMING);
      mark_start();
      step = "gate falls in the last-tap cycle of the first data bit";
      lay_sectors(1);
      first_bit = tcr_chan_sector_bit(laid[0], 2) - tcr_chan_sector_bit(laid[0], 0) - longint'(lead) +
          longint'(zone_delay[0]);
      if (first_bit % 8 == 0) lead++;
      begin_read(laid[0], 0, phase_q, lead);
      first_bit = read_bit(current_read, tcr_chan_sector_bit(laid[0], 2), 0);
      $display("first data bit %0d, lane %0d, last-tap cycle %0d", first_bit, first_bit % 8,
               last_tap_cycle(current_read, first_bit));
      schedule_fall(last_tap_cycle(current_read, first_bit));
      wait_idle();
      set_loop_cfg('0);
      clean_read();
      drain();
      expect_events(EV_SYNC_FOUND, 2);
      expect_events(EV_ABORT, 1);
      expect_delivered(1);
    endtask

    // EQUALIZER LIMITS
    // Zone and channel settings that drive the output, the gain, the DC
    // offset and the taps into saturation. Only the twin predicts the
    // outcome, so the data is checked against it alone, and the loop
    // registers after each read must equal the twin's.
    task automatic limit_read(string what, zone_image_t image, real fe_gain, real fe_dc);
      int seq;
      step = what;
      set_zone(0, with_phase(image, phase_q));
      tcr_chan_set_channel(100.0, 2.0, fe_gain, fe_dc);
      lay_sectors(1);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq, 1'b0);
      end_read_after(laid[0]);
      drain();
      check_loop_status(what, 1'b0);
    endtask

    task automatic test_eq_limits();
      zone_image_t image;
      bring_up();
      mark_start();

      image = case_d20;
      image[FLD_EQ_GAIN+:FLD_EQ_GAIN_W] = '1;
      limit_read("equalizer gain at its largest value", image, 1.0, 0.0);

      limit_read("front-end gain 0.22", case_d20, 0.22, 0.0);

      image = case_d20;
      image[FLD_EQ_DC+:FLD_EQ_DC_W] = 8'sd127;
      limit_read("DC offset at +127 with a negative front-end offset", image, 1.0, -3.0);

      image = case_d20;
      image[FLD_EQ_DC+:FLD_EQ_DC_W] = -8'sd128;
      limit_read("DC offset at -128 with a positive front-end offset", image, 1.0, 3.0);

      image = case_d20;
      image[FLD_LMS_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd1;
      limit_read("LMS step shift 1", image, 1.0, 0.0);

      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      set_zone(0, with_phase(case_d20, phase_q));
      clean_read();
      drain();
    endtask

    // The twin must show the case itself: block j failed, block j + 1 passed,
    // and of all symbols only the first nibble of block j + 1 was decoded wrong.
    function automatic void check_boundary_case(int sector, int block);
      int boundary = 16 * (block + 1);
      int wrong = 0;
      if (tcr_twin_edc_failed(block) != 1 || tcr_twin_edc_failed(block + 1) != 0)
        fail($sformatf("twin: EDC of blocks %0d and %0d gives %0d %0d, expected 1 0", block, block + 1,
                       tcr_twin_edc_failed(block), tcr_twin_edc_failed(block + 1)));
      for (int p = 0; p < 3440; p++) begin
        int difference = tcr_twin_received_symbol(p) ^ tcr_chan_disk_symbol(sector, p);
        if (p == boundary ? difference == 0 || (difference & ~'h3C0) != 0 : difference != 0) wrong++;
      end
      if (wrong != 0)
        fail($sformatf("twin: %0d symbols decoded other than with only nibble %0d wrong", wrong, 40 * (block + 1)));
    endfunction

    // DECISION ERROR ON A BLOCK'S LAST BIT
    // The written level of bit 204 of a block is flipped, at a block where the
    // track keeps the MTR rule. That block fails its EDC check with correct
    // codewords, and the next block passes with a wrong first nibble. With
    // thr_edc at 15 the next block's first symbol must be on interleave 0's
    // list, and with the reset ERASE_CFG the lists must still equal the twin's.
    task automatic test_s8_block_boundary();
      logic [31:0] settings[2] = '{32'h282F, ERASE_CFG_RESET};
      bring_up();
      mark_start();
      keep_handoffs = 1'b1;
      foreach (settings[i]) begin
        int seq;
        int block;
        longint give_up;
        step = $sformatf("last bit of a block flipped, ERASE_CFG 0x%04x", settings[i]);
        reg_write(REG_ERASE_CFG, settings[i]);
        lay_sectors(1);
        block = tcr_chan_flip_block_end(laid[0], rng.range(0, 200));
        if (block < 0) begin
          fail("no block whose last level can be flipped");
          continue;
        end
        $display("cycle %0d: level of bit 204 of block %0d flipped, symbol %0d corrupted", cycle, block,
                 16 * (block + 1));
        handoffs.delete();
        begin_read(laid[0], 0, phase_q);
        seq = seq_now();
        expect_sector(laid[0], seq);
        schedule_fall(data_end_cycle(current_read, laid[0]) + 16);
        wait_prediction(seq);
        check_boundary_case(laid[0], block);
        give_up = cycle + 2000;
        while (handoffs.size() == 0 && cycle < give_up) @(posedge clk);
        if (handoffs.size() != 1) begin
          fail($sformatf("%0d erasure list handoffs seen, expected 1", handoffs.size()));
          continue;
        end
        if (settings[i][3:0] == 4'hF && !erasure_listed(0, 4 * (block + 1)))
          fail($sformatf("twin: index %0d not on interleave 0's list", 4 * (block + 1)));
        if (tcr_twin_fail() != 0) fail("twin predicts a failure");
        for (int interleave = 0; interleave < 4; interleave++) begin
          int count = handoffs[0].count[interleave];
          if (count != tcr_twin_erasure_count(interleave))
            fail($sformatf("interleave %0d: %0d erasures handed off, twin %0d", interleave, count,
                           tcr_twin_erasure_count(interleave)));
          for (int entry = 0; entry < count && entry < 40; entry++)
            if (!erasure_listed(interleave, handoffs[0].index[interleave][entry]))
              fail($sformatf("interleave %0d: index %0d handed off, not on the twin's list", interleave,
                             handoffs[0].index[interleave][entry]));
        end
        $display("cycle %0d: lists of %0d %0d %0d %0d erasures equal the twin's", cycle, handoffs[0].count[0],
                 handoffs[0].count[1], handoffs[0].count[2], handoffs[0].count[3]);
        drain();
        if (delivered[$].fail || delivered[$].corrected == 0)
          fail($sformatf("sts_fail %0d, sts_corrected %0d", delivered[$].fail, delivered[$].corrected));
      end
      keep_handoffs = 1'b0;
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      expect_delivered(2);
    endtask

    // FALSE FRAME AFTER A MISSED MARK
    localparam longint QUAL_BIT_FROZEN = 175;  // see mark_window_end
    localparam int FALSE_FRAME_LEAD = 8;
    localparam logic [31:0] SYNC_WINDOW_LONGEST = 32'hFFFF;

    // Smallest of the NRZI and the two NRZ distances between the mark and
    // the written levels of the 24 track bits ending at end_track.
    function automatic int written_mark_distance(longint end_track);
      logic [23:0] mark = 24'h94882A;
      logic [23:0] mark_levels;
      logic [23:0] nrzi;
      logic [23:0] levels;
      logic level = 1'b0;
      int best;
      int plain;
      int inverted;
      for (int j = 23; j >= 0; j--) begin
        level ^= mark[j];
        mark_levels[j] = level;
      end
      for (int i = 0; i < 24; i++) begin
        longint t = end_track - 23 + longint'(i);
        levels[23-i] = tcr_chan_track_level(t) != 0;
        nrzi[23-i] = (tcr_chan_track_level(t) != 0) ^ (tcr_chan_track_level(t - 1) != 0);
      end
      best = $countones(nrzi ^ mark);
      plain = $countones(levels ^ mark_levels);
      inverted = $countones(levels ^ ~mark_levels);
      if (plain < best) best = plain;
      if (inverted < best) best = inverted;
      return best;
    endfunction

    // First read bit after qualification at which the written levels match
    // the mark, with the loop frozen so that read bit k decides track bit
    // b_0 + k - d. The first word holding a match wins, and inside it the
    // smallest distance, then the earliest bit.
    function automatic longint predicted_frame(int sector, int lead, longint window, output int distance);
      longint first_track = tcr_chan_sector_bit(sector, 0) + longint'(lead);
      longint best = -1;
      distance = 99;
      for (longint e = QUAL_BIT_FROZEN + 1; e <= QUAL_BIT_FROZEN + window; e++) begin
        int d;
        if (best >= 0 && e / 8 != best / 8) break;
        d = written_mark_distance(first_track + e - longint'(zone_delay[0]));
        if (d <= MARK_ERRORS_FOUND && d < distance) begin
          distance = d;
          best = e;
        end
      end
      return best;
    endfunction

    // One sector whose mark carries one error more than the search accepts.
    // The late frame is predicted from the written track before the read.
    task automatic false_frame_read(bit hold_gate, output longint late_first_bit);
      int sector;
      int distance;
      int mark;
      longint mark_end;
      longint frame_end;
      longint late_bits;
      longint fall;
      longint first_track;

      lay_sectors(1);
      sector = laid[0];
      tcr_chan_corrupt_mark(sector, MARK_ERRORS_FOUND + 1);
      first_track = tcr_chan_sector_bit(sector, 0) + longint'(FALSE_FRAME_LEAD);
      mark_end = tcr_chan_sector_bit(sector, 2) - 1;
      if (written_mark_distance(mark_end) <= MARK_ERRORS_FOUND)
        fail($sformatf("written mark at distance %0d", written_mark_distance(mark_end)));
      frame_end = predicted_frame(sector, FALSE_FRAME_LEAD, longint'(SYNC_WINDOW_LONGEST), distance);
      late_first_bit = frame_end + 1;
      late_bits = frame_end - (mark_end - first_track + longint'(zone_delay[0]));
      $display("mark written at distance %0d, predicted frame on read bit %0d at distance %0d, %0d bits late",
               written_mark_distance(mark_end), frame_end, distance, late_bits);
      if (frame_end < 0 || late_bits <= 0 || late_bits > FIELD_BITS - 256) begin
        fail("no match in the data field ahead of its last bits with this seed");
        late_first_bit = -1;
        return;
      end
      if (hold_gate) void'(tcr_chan_add_gap(int'(late_bits) + 64));

      mark = tcr_twin_event_count(EV_SYNC_FOUND);
      begin_read(sector, 0, phase_q, FALSE_FRAME_LEAD);
      fall = hold_gate ? last_tap_cycle(current_read, late_first_bit + FIELD_BITS - 1) + 16 :
          data_end_cycle(current_read, sector) + 16;
      schedule_fall(fall);
      wait_idle();

      if (tcr_twin_event_count(EV_SYNC_FOUND) != mark + 1) begin
        fail("twin framed no sector");
        return;
      end
      if (current_read.open_loop ? tcr_twin_sector_first_bit(mark) != late_first_bit :
          tcr_twin_sector_first_bit(mark) < late_first_bit - 1 || tcr_twin_sector_first_bit(mark) > late_first_bit + 1)
        fail($sformatf("twin D %0d, written track gives %0d%s", tcr_twin_sector_first_bit(mark), late_first_bit,
                       current_read.open_loop ? "" : " +/- 1"));
      late_first_bit = tcr_twin_sector_first_bit(mark);
      $display("cycle %0d: twin framed D %0d", cycle, late_first_bit);
      reg_check(REG_SYNC_POS, 32'(late_first_bit), "SYNC_POS after the late frame");
    endtask

    // The window is set to its largest value, so every read runs on into the
    // data field. The first read's gate falls as for the written sector, so
    // the late field is aborted. The second holds the gate past the late
    // field, which must come out flagged. The third repeats the first with
    // the timing loop closed, where D is known to within a bit only.
    task automatic test_false_frame_after_miss();
      longint late_first_bit;
      bring_up();
      set_loop_cfg(FREEZE_TIMING);
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_LONGEST);
      mark_start();

      step = "late frame, gate falls after the written field";
      false_frame_read(1'b0, late_first_bit);
      drain();
      expect_events(EV_SYNC_FOUND, 1);
      expect_events(EV_ABORT, 1);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_events(EV_SECTOR_END, 0);
      expect_delivered(0);
      reg_check(REG_CNT_ABORT, 32'(cnt_abort), "CNT_ABORT after the late frame");
      reg_check(REG_CNT_TIMEOUT, 32'(cnt_timeout), "CNT_TIMEOUT after the late frame");

      step = "late frame, gate held past the late field";
      mark_start();
      false_frame_read(1'b1, late_first_bit);
      drain();
      expect_events(EV_SYNC_FOUND, 1);
      expect_events(EV_SECTOR_END, 1);
      expect_events(EV_ABORT, 0);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_delivered(1);
      if (delivered.size() > delivered_at_start && !delivered[$].fail)
        fail($sformatf("late frame delivered with sts_fail low, sts_corrected %0d", delivered[$].corrected));
      if (delivered.size() > delivered_at_start && delivered[$].first_bit != late_first_bit)
        fail($sformatf("late frame delivered from D %0d, expected %0d", delivered[$].first_bit, late_first_bit));

      step = "late frame with the timing loop closed, gate falls after the written field";
      set_loop_cfg('0);
      mark_start();
      false_frame_read(1'b0, late_first_bit);
      drain();
      expect_events(EV_SYNC_FOUND, 1);
      expect_events(EV_ABORT, 1);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_events(EV_SECTOR_END, 0);
      expect_delivered(0);

      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      mark_start();
      clean_read();
      drain();
      expect_delivered(1);
    endtask

    // SOFT SYMBOL TAP
    // The tap stays at 0 while it is disabled. Enabled, it must carry every
    // symbol handed to the RS decoder as the twin decodes it, at 26 dB so that
    // scores and candidates vary, under caps of 40, 12 and 50 (shown as 40).
    // A gate fall in the field gives one abort pulse and no complete sector.
    task automatic tap_read(int count, logic [31:0] erase_cfg);
      int seq;
      reg_write(REG_ERASE_CFG, erase_cfg);
      lay_sectors(count);
      begin_read(laid[0], 0, draw_phase());
      seq = seq_now();
      foreach (laid[i]) expect_sector(laid[i], seq + i, 1'b0);
      end_read_after(laid[count-1]);
    endtask

    task automatic test_tap_stream();
      int symbols_before;
      int seen_before;
      int compared_before;
      int aborts_before;
      bring_up();
      mark_start();

      step = "tap disabled";
      lay_sectors(2);
      read_all(0, phase_q);
      drain();
      if (tap_symbols != 0 || tap_aborts != 0)
        fail($sformatf("%0d tap symbols and %0d aborts with the tap disabled", tap_symbols, tap_aborts));

      step = "tap enabled, caps 40, 12 and 50";
      reg_write(REG_TAP_CTRL, 32'h1);
      keep_tap = 1'b1;
      tcr_chan_set_channel(26.0, 2.0, 1.0, 0.0);
      tap_read(3, ERASE_CFG_RESET);
      drain();
      tap_read(2, 32'h0C26);
      drain();
      tap_read(1, 32'h3226);
      drain();
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      if (tap_sectors_seen != 6 || tap_sectors_compared != 6 || tap_done.size() != 0)
        fail($sformatf("%0d sectors complete on the tap, %0d compared with the twin, %0d left, expected 6", tap_sectors_seen,
                       tap_sectors_compared, tap_done.size()));

      step = "gate fall in the field";
      seen_before = tap_sectors_seen;
      aborts_before = tap_aborts;
      lay_sectors(1);
      begin_read(laid[0], 0, draw_phase());
      schedule_fall(data_end_cycle(current_read, laid[0]) - 1500);
      wait_idle();
      tick(64);
      if (tap_aborts - aborts_before != 1 || tap_sectors_seen != seen_before || tap_open)
        fail($sformatf("%0d tap aborts and %0d complete sectors for a read aborted in its field",
                       tap_aborts - aborts_before, tap_sectors_seen - seen_before));
      compared_before = tap_sectors_compared;
      clean_read();
      drain();
      if (tap_sectors_compared != compared_before + 1)
        fail("sector after the abort not compared with the twin");

      step = "tap disabled again";
      reg_write(REG_TAP_CTRL, 32'h0);
      symbols_before = tap_symbols;
      clean_read();
      drain();
      if (tap_symbols != symbols_before) fail("tap symbols after the tap was disabled");
      expect_events(EV_ABORT, 1);
      $display("tap: %0d symbols, %0d sectors compared with the twin, %0d aborts", tap_symbols, tap_sectors_compared,
               tap_aborts);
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
        "sync_replay": test_sync_replay();
        "reset_phases": test_reset_phases();
        "corner_mark_window": test_corner_mark_window();
        "corner_erasures_40": test_corner_erasures_40();
        "corner_pad_erasures": test_corner_pad_erasures();
        "corner_zone_switch": test_corner_zone_switch();
        "corner_overrun": test_corner_overrun();
        "full_rate_b2b": test_full_rate_b2b();
        "counter_races": test_counter_races();
        "fail_erasures_41": test_fail_erasures_41();
        "fail_errors_21": test_fail_errors_21();
        "fail_all_interleaves": test_fail_all_interleaves();
        "fail_miscorrection": test_fail_miscorrection();
        "fail_noise_burst": test_fail_noise_burst();
        "fail_b2b_full_rate": test_fail_b2b_full_rate();
        "erase_edc_blocks": test_erase_edc_blocks();
        "erase_cap_ties": test_erase_cap_ties();
        "erase_invalid_words": test_erase_invalid_words();
        "zone_rate_change": test_zone_rate_change();
        "gate_in_flush": test_gate_in_flush();
        "rs_limit": test_rs_limit();
        "step_clamps": test_step_clamps();
        "acq_timeout": test_acq_timeout();
        "abort_at_mark": test_abort_at_mark();
        "eq_limits": test_eq_limits();
        "s8_block_boundary": test_s8_block_boundary();
        "false_frame_after_miss": test_false_frame_after_miss();
        "ber_point": test_ber_point();
        "det_mark_gap": test_det_mark_gap();
        "b2b_track_delay": test_b2b_track_delay();
        "track_delay_low": test_track_delay_low();
        "acq_limit_edges": test_acq_limit_edges();
        "sync_window_zero": test_sync_window_zero();
        "qual_len_zero": test_qual_len_zero();
        "tap_stream": test_tap_stream();
        "b2b_request_after_abort": test_b2b_request_after_abort();
        "mark_in_last_word": test_mark_in_last_word();
        "rise_after_detection": test_rise_after_detection();
        "apb_held_through_reset": test_apb_held_through_reset();
        "rise_after_qualification": test_rise_after_qualification();
        "zone_error_after_pulse": test_zone_error_after_pulse();
        "abort_before_field_end": test_abort_before_field_end();
        "mark_at_field_end": test_mark_at_field_end();
        "detect_at_field_end": test_detect_at_field_end();
        "acq_at_field_end": test_acq_at_field_end();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
    endtask

    // TRACK DELAY UNDER ONE GATE
    // Tracking of every sector of a read starts by the track_delay of the read
    // start's snapshot. A read is repeated on the same sectors and ADC words
    // with only the other zone's track_delay changed, and the loop registers
    // after the read must not change. The rate offset keeps the integrator
    // moving, so that a tracking start shows in LOOP_FREQ.
    localparam int TRACK_DELAY_FIELD = 208;
    localparam int TRACK_DELAY_WIDTH = 8;
    localparam longint TRACK_RISE_WORD = 40_000;
    localparam real TRACK_PPM = 1000.0;

    typedef logic [13*32-1:0] loop_state_t;  // LOOP_FREQ, EQ_GAIN, EQ_DC, EQ_TAP 0 to 9

    function automatic zone_image_t with_track_delay(zone_image_t image, int delay);
      image[TRACK_DELAY_FIELD+:TRACK_DELAY_WIDTH] = TRACK_DELAY_WIDTH'(delay);
      return image;
    endfunction

    task automatic read_loop_state(output loop_state_t state);
      logic [31:0] value;
      reg_read(REG_LOOP_FREQ, value);
      state[0+:32] = value;
      reg_read(REG_EQ_GAIN, value);
      state[32+:32] = value;
      reg_read(REG_EQ_DC, value);
      state[64+:32] = value;
      for (int t = 0; t < 10; t++) begin
        reg_read(REG_EQ_TAP + 14'(4 * t), value);
        state[96+32*t+:32] = value;
      end
    endtask

    // Reads laid[0] to laid[2] in zones first, other, first.
    task automatic track_delay_read(int first, int first_delay, int other_delay, output loop_state_t state);
      zone_image_t cases[2] = '{case_d20, case_d24};
      int other = 1 - first;
      int seq;
      step = $sformatf("zones %0d, %0d, %0d with track_delay %0d, %0d, %0d", first, other, first, first_delay,
                       other_delay, first_delay);
      set_zone(first, with_track_delay(with_phase(cases[first], phase_q), first_delay));
      set_zone(other, with_track_delay(with_phase(cases[other], phase_q), other_delay));
      begin_read(laid[0], first, phase_q, 8, 0.0, TRACK_RISE_WORD);
      seq = seq_now();
      expect_sector(laid[0], seq, first == 0, first);
      expect_sector(laid[1], seq + 1, other == 0, other);
      expect_sector(laid[2], seq + 2, first == 0, first);
      zone_select_at(data_end_cycle(current_read, laid[0]) + 2, other);
      zone_select_at(data_end_cycle(current_read, laid[1], other) + 2, first);
      end_read_after(laid[2]);
      tick(40);
      check_loop_status(step);
      read_loop_state(state);
      $display("cycle %0d: %s, LOOP_FREQ 0x%07x", cycle, step, state[0+:32]);
    endtask

    task automatic test_b2b_track_delay();
      loop_state_t first_read;
      loop_state_t baseline;
      loop_state_t state;
      bring_up();
      mark_start();
      channel_ppm = TRACK_PPM;
      lay_sectors(3);

      track_delay_read(0, 24, 200, first_read);
      track_delay_read(0, 24, 24, state);
      if (state != first_read) fail("loop registers changed with the track_delay of the back-to-back zone 1");

      track_delay_read(1, 200, 24, baseline);
      track_delay_read(1, 200, 200, state);
      if (state != baseline) fail("loop registers changed with the track_delay of the back-to-back zone 0");

      // The first read with the read start's own delay changed must differ,
      // or the comparisons above prove nothing.
      track_delay_read(0, 200, 200, state);
      if (state == first_read) fail("loop registers equal with track_delay 24 and 200 at the read start");

      channel_ppm = 0.0;
      set_zone(0, with_phase(case_d20, phase_q));
      set_zone(1, with_phase(case_d24, phase_q));
      drain();
      expect_delivered(15);
      expect_events(EV_SECTOR_END, 15);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_events(EV_ZONE_ERROR, 0);
    endtask

    // TRACK DELAY BELOW 24
    // Tracking starts max(track_delay, 24) words after qualification, so one
    // sector read on the same ADC words with delays 0 and 23 must leave the
    // loop registers of delay 24, while 25 must not. Delay 255 is checked
    // against the twin.
    task automatic test_track_delay_low();
      int delays[5] = '{24, 0, 23, 25, 255};
      loop_state_t state[5];
      bring_up();
      mark_start();
      channel_ppm = TRACK_PPM;
      lay_sectors(1);
      foreach (delays[i]) begin
        int seq;
        step = $sformatf("track_delay %0d", delays[i]);
        set_zone(0, with_track_delay(with_phase(case_d20, phase_q), delays[i]));
        begin_read(laid[0], 0, phase_q, 8, 0.0, TRACK_RISE_WORD);
        seq = seq_now();
        expect_sector(laid[0], seq);
        end_read_after(laid[0]);
        tick(40);
        check_loop_status(step);
        read_loop_state(state[i]);
        $display("cycle %0d: %s, LOOP_FREQ 0x%07x", cycle, step, state[i][0+:32]);
      end
      for (int i = 1; i <= 2; i++)
        if (state[i] != state[0]) fail($sformatf("loop registers differ between track_delay %0d and 24", delays[i]));
      if (state[3] == state[0]) fail("loop registers equal with track_delay 25 and 24");

      channel_ppm = 0.0;
      set_zone(0, with_phase(case_d20, phase_q));
      drain();
      expect_delivered(5);
      expect_events(EV_SYNC_TIMEOUT, 0);
    endtask

    // TIMEOUT WITH THE GATE HELD OVER A SECOND SECTOR
    // The sector must time out once and the state must stay WAIT_GATE_LOW
    // while the next sector goes by.
    task automatic held_timeout_read();
      int found_before = all_events[EV_SYNC_FOUND];
      int timeouts_before = all_events[EV_SYNC_TIMEOUT];
      int ends_before = all_events[EV_SECTOR_END];
      longint counted_before = cnt_timeout;
      lay_sectors(2);
      begin_read(laid[0], 0, phase_q, 8);
      wait_event_count(EV_SYNC_TIMEOUT, timeouts_before + 1, 2000, step);
      tick(4);
      reg_check(REG_STATUS, 32'h9, {"STATUS after the timeout, ", step});
      wait_until_cycle(data_end_cycle(current_read, laid[1]) - 40);
      reg_check(REG_STATUS, 32'h9, {"STATUS at the second sector's end, ", step});
      end_read_after(laid[1]);
      if (all_events[EV_SYNC_TIMEOUT] - timeouts_before != 1 || all_events[EV_SYNC_FOUND] != found_before ||
          all_events[EV_SECTOR_END] != ends_before)
        fail($sformatf("%s: %0d timeouts, %0d marks, %0d sector ends, expected 1, 0, 0", step,
                       all_events[EV_SYNC_TIMEOUT] - timeouts_before, all_events[EV_SYNC_FOUND] - found_before,
                       all_events[EV_SECTOR_END] - ends_before));
      if (cnt_timeout != counted_before + 1) fail($sformatf("%s: timeout counted %0d times", step, cnt_timeout - counted_before));
      reg_check(REG_CNT_TIMEOUT, 32'(cnt_timeout), {"CNT_TIMEOUT, ", step});
    endtask

    // ACQUISITION LIMIT EDGES
    // A limit of 0 acts as 1, so both end ACQUIRE on read bit 0, long before
    // the first ready word. With the timing loop frozen the clean preamble
    // qualifies on read bit 175, so a limit of 176 ends on the qualification
    // bit and the mark is found, while 175 times out. That read ends two
    // cycles after the field, because the back-to-back ACQUIRE that follows
    // would time out within 176 bits of a later gate fall.
    task automatic test_acq_limit_edges();
      int limits[3] = '{0, 1, 175};
      int seq;
      bring_up();
      set_loop_cfg(FREEZE_TIMING);
      mark_start();
      foreach (limits[i]) begin
        step = $sformatf("SYNC_ACQ_LIMIT %0d", limits[i]);
        reg_write(REG_SYNC_ACQ_LIMIT, 32'(limits[i]));
        held_timeout_read();
      end

      step = "SYNC_ACQ_LIMIT 176, qualification on its last bit";
      reg_write(REG_SYNC_ACQ_LIMIT, 32'd176);
      lay_sectors(1);
      begin_read(laid[0], 0, phase_q, 8);
      seq = seq_now();
      expect_sector(laid[0], seq);
      end_read_after(laid[0], 2);

      reg_write(REG_SYNC_ACQ_LIMIT, SYNC_ACQ_LIMIT_RESET);
      set_loop_cfg('0);
      clean_read();
      drain();
      expect_delivered(2);
      expect_events(EV_SYNC_FOUND, 2);
      expect_events(EV_SYNC_TIMEOUT, 3);
    endtask

    // EMPTY SEARCH WINDOW
    // SYNC_WINDOW 0 leaves no end bit after the qualification bit q, so the
    // sector times out at q. Read with the timing loop frozen and closed.
    task automatic test_sync_window_zero();
      logic [31:0] loop_settings[2] = '{FREEZE_TIMING, 32'h0};
      bring_up();
      mark_start();
      reg_write(REG_SYNC_WINDOW, 32'h0);
      foreach (loop_settings[i]) begin
        step = $sformatf("SYNC_WINDOW 0, LOOP_CFG 0x%0x", loop_settings[i]);
        set_loop_cfg(loop_settings[i]);
        held_timeout_read();
      end
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      clean_read();
      drain();
      expect_delivered(1);
      expect_events(EV_SYNC_TIMEOUT, 2);
    endtask

    // QUALIFICATION LENGTH 0
    // With SYNC_QUAL.len 0 the first bit of the first ready word qualifies
    // whatever its tentative decision. The read starts in a run ahead of the
    // preamble, so that bit breaks the alternation rule, and a design that
    // waited for one bit following the rule would qualify at least a bit
    // later. The mark then ends on q + SYNC_WINDOW in one read and on
    // q + SYNC_WINDOW + 1 in the other.
    localparam longint QUAL_ZERO_BIT = 128;  // first bit of word DET_READY_READ
    localparam int QUAL_ZERO_RUN = 64;
    localparam int QUAL_ZERO_AHEAD = 16;  // run bits from the qualification bit to the preamble
    localparam int QUAL_ZERO_SPAN = 8;  // run bits kept on either side of the qualification bit

    // Track level under read bit k of a read whose bit 0 decides first_track.
    function automatic int level_at_read_bit(longint first_track, longint k);
      return tcr_chan_track_level(first_track + k - longint'(zone_delay[0]));
    endfunction

    task automatic qual_zero_timeout_read(int start, int lead);
      int found_before = all_events[EV_SYNC_FOUND];
      int timeouts_before = all_events[EV_SYNC_TIMEOUT];
      int twin_found = tcr_twin_event_count(EV_SYNC_FOUND);
      int twin_timeouts = tcr_twin_event_count(EV_SYNC_TIMEOUT);
      longint counted_before = cnt_timeout;
      longint give_up;

      begin_read(start, 0, phase_q, lead);
      give_up = gate_rise_at + 2000;
      while (all_events[EV_SYNC_FOUND] == found_before && all_events[EV_SYNC_TIMEOUT] == timeouts_before) begin
        if (cycle > give_up) $fatal(1, "watchdog: %s gave neither a mark nor a timeout", step);
        @(posedge clk);
      end
      tick(4);
      reg_check(REG_STATUS, 32'h9, {"STATUS after the timeout, ", step});
      schedule_fall(cycle + 40);
      wait_idle();

      if (all_events[EV_SYNC_TIMEOUT] - timeouts_before != 1 || all_events[EV_SYNC_FOUND] != found_before)
        fail($sformatf("%s: %0d timeouts and %0d marks, expected 1 and 0", step,
                       all_events[EV_SYNC_TIMEOUT] - timeouts_before, all_events[EV_SYNC_FOUND] - found_before));
      if (tcr_twin_event_count(EV_SYNC_TIMEOUT) - twin_timeouts != 1 ||
          tcr_twin_event_count(EV_SYNC_FOUND) != twin_found)
        fail($sformatf("%s: twin gave %0d timeouts and %0d marks, the specified q gives 1 and 0", step,
                       tcr_twin_event_count(EV_SYNC_TIMEOUT) - twin_timeouts,
                       tcr_twin_event_count(EV_SYNC_FOUND) - twin_found));
      if (cnt_timeout != counted_before + 1)
        fail($sformatf("%s: timeout counted %0d times", step, cnt_timeout - counted_before));
      reg_check(REG_CNT_TIMEOUT, 32'(cnt_timeout), {"CNT_TIMEOUT, ", step});
    endtask

    task automatic test_qual_len_zero();
      int start;
      int sector;
      int lead;
      int mark;
      int seq;
      longint first_track;
      longint mark_end;
      longint window;
      longint rule_bit = -1;
      bring_up();
      set_loop_cfg(FREEZE_TIMING);
      reg_write(REG_SYNC_QUAL, 32'h0);
      mark_start();

      // LAYOUT
      // The first sector only gives the read a reference. Read bit 0 falls
      // in the gap after it, and the qualification bit in the run.
      void'(tcr_chan_add_gap(400));
      start = tcr_chan_add_sector(512, rng.data_seed());
      void'(tcr_chan_add_gap(64));
      void'(tcr_chan_add_run(QUAL_ZERO_RUN));
      sector = tcr_chan_add_sector(512, rng.data_seed());
      void'(tcr_chan_add_gap(3000));
      first_track = tcr_chan_sector_bit(sector, 0) + longint'(zone_delay[0]) - QUAL_ZERO_BIT -
          longint'(QUAL_ZERO_AHEAD);
      lead = int'(first_track - tcr_chan_sector_bit(start, 0));
      mark_end = tcr_chan_sector_bit(sector, 2) - 1 - first_track + longint'(zone_delay[0]);
      window = mark_end - QUAL_ZERO_BIT;

      // WRITTEN TRACK
      for (longint k = QUAL_ZERO_BIT - QUAL_ZERO_SPAN; k <= QUAL_ZERO_BIT + QUAL_ZERO_SPAN; k++)
        if (level_at_read_bit(first_track, k) != level_at_read_bit(first_track, QUAL_ZERO_BIT))
          fail($sformatf("read bit %0d has a transition within %0d bits of read bit %0d", k, QUAL_ZERO_SPAN,
                         QUAL_ZERO_BIT));
      for (longint k = QUAL_ZERO_BIT; k <= mark_end && rule_bit < 0; k++)
        if (level_at_read_bit(first_track, k) != level_at_read_bit(first_track, k - 2)) rule_bit = k;
      for (longint e = QUAL_ZERO_BIT + 1; e < mark_end; e++)
        if (written_mark_distance(first_track + e - longint'(zone_delay[0])) <= MARK_ERRORS_FOUND)
          fail($sformatf("written track matches the mark at read bit %0d, ahead of its end on %0d", e, mark_end));
      if (written_mark_distance(first_track + mark_end - longint'(zone_delay[0])) != 0)
        fail($sformatf("mark not written at read bit %0d", mark_end));
      $display("q on read bit %0d, first written bit following the rule %0d, mark ends on %0d, window %0d",
               QUAL_ZERO_BIT, rule_bit, mark_end, window);

      step = "SYNC_QUAL.len 0, mark on the last window bit";
      reg_write(REG_SYNC_WINDOW, 32'(window));
      mark = tcr_twin_event_count(EV_SYNC_FOUND);
      begin_read(start, 0, phase_q, lead);
      if (read_bit(current_read, tcr_chan_sector_bit(sector, 2), 0) != mark_end + 1)
        fail($sformatf("read geometry puts D on %0d, layout on %0d",
                       read_bit(current_read, tcr_chan_sector_bit(sector, 2), 0), mark_end + 1));
      seq = seq_now();
      expect_sector(sector, seq);
      end_read_after(sector);
      if (tcr_twin_event_count(EV_SYNC_FOUND) != mark + 1) fail("twin found no mark with the window ending on it");
      else if (tcr_twin_sector_first_bit(mark) != mark_end + 1)
        fail($sformatf("twin D %0d, expected %0d", tcr_twin_sector_first_bit(mark), mark_end + 1));
      reg_check(REG_SYNC_POS, 32'(mark_end + 1), "SYNC_POS with the mark on the last window bit");

      step = "SYNC_QUAL.len 0, mark one bit past the window";
      reg_write(REG_SYNC_WINDOW, 32'(window - 1));
      qual_zero_timeout_read(start, lead);

      reg_write(REG_SYNC_QUAL, SYNC_QUAL_RESET);
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      set_loop_cfg('0);
      clean_read();
      drain();
      expect_delivered(2);
      expect_events(EV_SYNC_FOUND, 2);
      expect_events(EV_SYNC_TIMEOUT, 1);
      expect_events(EV_ABORT, 0);
      expect_events(EV_SECTOR_END, 2);
    endtask

    // READS PLACED BY THE TEST
    // Sets the read geometry and renders the track for a read that rises in
    // cycle rise, with read bit 0 on the track bit lead bits after the
    // sector's first preamble bit. A negative lead starts the read in the gap
    // ahead of the sector, and an offset writes the track that many bits
    // later than the positions. The gate and zone_sel are left to the caller.
    task automatic place_read(int sector, int zone, int lead, longint rise, longint rise_word = -1, real offset = 0.0);
      real first_bit_sample;
      current_read.rise = rise;
      current_read.first_track_bit = tcr_chan_sector_bit(sector, 0) + longint'(lead);
      current_read.phase = longint'(shadow_image[zone][FLD_START_PHASE+:FLD_START_PHASE_W]);
      current_read.omega = zone_omega(shadow_image[zone]);
      current_read.zone = zone;
      current_read.step = real'(current_read.omega) / real'(FRAC_ONE) / (1.0 + channel_ppm * 1.0e-6);
      current_read.open_loop = loop_cfg_value[0] || shadow_image[zone][FLD_KP_ACQ+:FLD_LOOP_SHIFT_W] == '0;
      adc_shift = rise_word < 0 ? 0 : rise_word - rise;
      tcr_chan_set_rate(real'(current_read.omega) / real'(FRAC_ONE), channel_ppm);
      first_bit_sample = 8.0 * real'(rise + START_DELAY) + real'(current_read.phase) / real'(FRAC_ONE) +
          (offset - real'(current_read.first_track_bit)) * current_read.step;
      tcr_chan_render(first_bit_sample + 8.0 * real'(adc_shift));
      splice_at = NEVER;
      splice_bit = NEVER;
      splice_shift = 0.0;
      $display("cycle %0d: read rises in cycle %0d, zone %0d, phase 0x%06x, bit 0 on track bit %0d (lead %0d)", cycle,
               rise, zone, current_read.phase, current_read.first_track_bit, lead);
    endtask

    // Rises three cycles on, or once the previous read is idle.
    task automatic begin_read_at_lead(int sector, int zone, int lead, longint rise_word = -1, real offset = 0.0);
      longint rise = cycle + 3;
      if (gate_fall_at != NEVER && rise < gate_fall_at + FLUSH + 2) rise = gate_fall_at + FLUSH + 2;
      zone_plan.push_back('{cycle + 1, zone});
      place_read(sector, zone, lead, rise, rise_word, offset);
      gate_rise_at = rise;
      gate_fall_at = NEVER;
    endtask

    // Gate low in cycle fall alone, so the next read starts in fall + 9.
    // Returns in that cycle, after the last ADC word of the old read's flush
    // has been driven, so that the caller can render the new read.
    task automatic gate_low_one_cycle(longint fall);
      schedule_fall(fall);
      wait_until_cycle(fall);
      gate_rise_at = fall + 1;
      gate_fall_at = NEVER;
      wait_until_cycle(fall + FLUSH + 1);
    endtask

    // Lead of a read whose bit lead_in decides the sector's first preamble bit.
    function automatic int lead_for(int lead_in, int zone);
      return zone_delay[zone] - lead_in;
    endfunction

    // BACK-TO-BACK REQUEST OF AN ABORTED SECTOR
    // Zone 2 reads with the loop off at ω = 2^24 + 1 and φ_0 = 0, so c(k) =
    // r + 20 + ⌊(k + 4) / 8⌋ exactly. The gate is low for the single cycle
    // f, 3 to 7 cycles before c(k_last), so the sector aborts and makes no
    // back-to-back request, and the next read starts in f + 9 with its own
    // request in r + 1. zone_sel then selects zone 9 (not valid) or zone 5
    // (another rate) from r + 2 to r + 30, over c(k_last) + 8, so a request
    // left over from the aborted sector shows as a zone error or a timeout.
    localparam longint ABORT_READ_OMEGA = (64'd1 << 24) + 1;
    localparam longint OTHER_ZONE_OMEGA = (64'd1 << 24) + (64'd1 << 20);
    localparam int ABORT_READ_LEAD_IN = 100;

    task automatic test_b2b_request_after_abort();
      int offsets[5] = '{-4, -3, -5, -6, -7};
      int other_zones[2] = '{9, 5};
      zone_image_t image = with_phase(case_d20, 0);
      bring_up();
      image[FLD_KP_ACQ+:FLD_LOOP_SHIFT_W] = '0;
      image[FLD_OMEGA+:FLD_OMEGA_W] = FLD_OMEGA_W'(ABORT_READ_OMEGA);
      set_zone(2, image);
      image[FLD_OMEGA+:FLD_OMEGA_W] = FLD_OMEGA_W'(OTHER_ZONE_OMEGA);
      set_zone(5, image);
      set_zone_valid(16'h0027);

      foreach (offsets[i])
        foreach (other_zones[z]) begin
          int lead = lead_for(ABORT_READ_LEAD_IN, 2);
          int seq;
          longint last_bit;
          longint data_end;
          longint fall;
          longint rise;
          longint first_bit;
          step = $sformatf("gate low in c(k_last) %0d, zone %0d from r + 2", offsets[i], other_zones[z]);
          mark_start();
          lay_sectors(2);

          // Read A, aborted
          begin_read_at_lead(laid[0], 2, lead);
          last_bit = read_bit(current_read, tcr_chan_sector_bit(laid[0], 3), 2);
          data_end = data_end_cycle(current_read, laid[0]);
          if (data_end != current_read.rise + START_DELAY + ((last_bit + 4) >>> 3))
            fail($sformatf("read geometry gives c(k_last) %0d for k_last %0d", data_end, last_bit));
          fall = data_end + longint'(offsets[i]);
          gate_low_one_cycle(fall);

          // Read B from f + 9
          rise = fall + FLUSH + 1;
          place_read(laid[1], 2, lead, rise);
          seq = seq_now();
          expect_sector(laid[1], seq, 1'b1, 2);
          zone_select_at(rise + 2, other_zones[z]);
          zone_select_at(rise + 31, 2);
          $display("k_last %0d, c(k_last) %0d, gate low in %0d, read B rises in %0d", last_bit, data_end, fall, rise);
          first_bit = read_bit(current_read, tcr_chan_sector_bit(laid[1], 2), 2);
          end_read_after(laid[1]);
          tick(64);

          expect_events(EV_SYNC_FOUND, 2);
          expect_events(EV_ABORT, 1);
          expect_events(EV_SECTOR_END, 1);
          expect_events(EV_ZONE_ERROR, 0);
          expect_events(EV_SYNC_TIMEOUT, 0);
          if (all_events[EV_SYNC_FOUND] - events_at_start[EV_SYNC_FOUND] == 2 &&
              all_events[EV_ABORT] - events_at_start[EV_ABORT] == 1 &&
              last_event_at[EV_ABORT] >= last_event_at[EV_SYNC_FOUND])
            fail($sformatf("abort of read A in cycle %0d, after the mark of read B in %0d", last_event_at[EV_ABORT],
                           last_event_at[EV_SYNC_FOUND]));
          reg_check(REG_LOOP_FREQ, 32'(ABORT_READ_OMEGA), {"LOOP_FREQ after read B, ", step});
          reg_check(REG_SYNC_POS, 32'(first_bit), {"SYNC_POS after read B, ", step});
          drain();
          expect_delivered(1);
          if (delivered.size() > delivered_at_start) begin
            delivered_t entry = delivered[$];
            if (entry.seq != (seq & SEQ_MASK) || entry.fail || entry.sector != laid[1])
              fail($sformatf("read B delivered seq %0d of track sector %0d with sts_fail %0d, expected seq %0d of %0d",
                             entry.seq, entry.sector, entry.fail, seq & SEQ_MASK, laid[1]));
            if (entry.first_cycle != data_end_cycle(current_read, laid[1]) + LATENCY)
              fail($sformatf("read B first beat in cycle %0d, c(k_last) + L is %0d", entry.first_cycle,
                             data_end_cycle(current_read, laid[1]) + LATENCY));
          end
        end
    endtask

    // MARK ON LANE 7 OF A READ'S LAST WORD
    // With a lead-in of 104 bits the mark's last bit e = 639 is lane 7 of
    // word 79. A gate fall in c(e) - 8 makes word 79 the read's last word, so
    // the mark is found with no data bit after it and the sector aborts. The
    // reads after it must frame every sector as usual. A fall one cycle
    // earlier ends the read before the mark, one cycle later in the field.
    // The first read is made with the timing loop closed and again frozen
    // from the rise. c(e) and D are taken from the twin in a trial read on
    // the same ADC words, held until c(e) is known. The closed loop can
    // decide the track one bit later, so the trial moves the lead-in by a
    // bit until D = e + 1.
    localparam int LAST_WORD_LEAD_IN = 104;
    localparam longint LAST_WORD_MARK_END = 639;
    localparam longint LAST_WORD_RISE_WORD = 30_000;

    task automatic last_word_trial(int sector, int lead, output longint mark_end, output longint first_bit);
      int mark = tcr_twin_event_count(EV_SYNC_FOUND);
      longint give_up;
      begin_read_at_lead(sector, 0, lead, LAST_WORD_RISE_WORD);
      give_up = current_read.rise + 300;
      do begin
        @(posedge clk);
        mark_end = tcr_twin_bit_cycle(LAST_WORD_MARK_END);
        if (cycle > give_up) $fatal(1, "watchdog: c(%0d) never known (step '%s')", LAST_WORD_MARK_END, step);
      end while (mark_end < 0);
      mark_end -= current_read.rise;
      schedule_fall(cycle + 40);
      wait_idle();
      tick(64);
      first_bit = tcr_twin_event_count(EV_SYNC_FOUND) > mark ? tcr_twin_sector_first_bit(mark) : -1;
      $display("lead-in %0d: c(e) = r + %0d, D %0d", zone_delay[0] - lead, mark_end, first_bit);
    endtask

    task automatic test_mark_in_last_word();
      logic [31:0] loop_settings[2] = '{32'h0, FREEZE_TIMING};
      int lead_ins[3] = '{LAST_WORD_LEAD_IN, LAST_WORD_LEAD_IN + 1, LAST_WORD_LEAD_IN - 1};
      int offsets[3] = '{-8, -9, -7};
      int sectors_per_read[3] = '{1, 2, 1};
      int sector;
      bring_up();
      lay_sectors(1);
      sector = laid[0];

      foreach (loop_settings[s]) begin
        string loop = loop_settings[s] == '0 ? "loop closed" : "loop frozen";
        int lead = 0;
        longint mark_end = -1;
        longint first_bit = -1;
        step = $sformatf("c(e) and D from the twin, %s", loop);
        set_loop_cfg(loop_settings[s]);
        foreach (lead_ins[l])
          if (first_bit != LAST_WORD_MARK_END + 1) begin
            lead = lead_for(lead_ins[l], 0);
            last_word_trial(sector, lead, mark_end, first_bit);
          end
        if (first_bit != LAST_WORD_MARK_END + 1)
          fail($sformatf("%s: no lead-in puts D on %0d", loop, LAST_WORD_MARK_END + 1));

        foreach (offsets[i]) begin
          bit found = offsets[i] >= -8;
          longint fall;
          step = $sformatf("gate fall in c(e) %0d, %s", offsets[i], loop);
          mark_start();
          set_zone(0, with_phase(case_d20, phase_q));
          set_loop_cfg(loop_settings[s]);
          begin_read_at_lead(sector, 0, lead, LAST_WORD_RISE_WORD);
          fall = current_read.rise + mark_end + longint'(offsets[i]);
          schedule_fall(fall);
          wait_idle();
          tick(64);
          expect_events(EV_SYNC_FOUND, int'(found));
          expect_events(EV_ABORT, int'(found));
          expect_events(EV_SECTOR_END, 0);
          expect_events(EV_SYNC_TIMEOUT, 0);
          if (found && last_event_at[EV_ABORT] < last_event_at[EV_SYNC_FOUND])
            fail($sformatf("mark found in cycle %0d, abort in %0d", last_event_at[EV_SYNC_FOUND],
                           last_event_at[EV_ABORT]));
          if (found) reg_check(REG_SYNC_POS, 32'(LAST_WORD_MARK_END + 1), {"SYNC_POS, ", step});

          set_loop_cfg('0);
          foreach (sectors_per_read[r]) begin
            step = $sformatf("read %0d after the gate fall in c(e) %0d, %s", r + 1, offsets[i], loop);
            lay_sectors(sectors_per_read[r]);
            read_all(0, draw_phase());
          end
          drain();
          expect_delivered(4);
          expect_events(EV_SECTOR_END, 4);
          expect_events(EV_SYNC_TIMEOUT, 0);
          for (int d = delivered_at_start; d < delivered.size(); d++)
            if (delivered[d].fail || delivered[d].sector < 0)
              fail($sformatf("%s: seq %0d delivered with sts_fail %0d%s", step, delivered[d].seq, delivered[d].fail,
                             delivered[d].sector < 0 ? ", not a sector of the reads" : ""));
        end
      end
      set_zone(0, with_phase(case_d20, phase_q));
    endtask

    // READ START AFTER A 2T DETECTION
    // The gate is low for one cycle f in A(w_d) - 1 to A(w_d) + 1, A(w_d)
    // being the ADC word that holds the last tap of the detection word. The
    // read ends before the jump's first word A(w_d) + 12, so the jump is
    // dropped, and the next read from f + 9 must start without it. A(w_d)
    // comes from a first read on the same ADC words: up to the jump the
    // positions are the open loop's, and the jump adds x to every step of
    // word m_z, so the first bit off φ_0 + kω is the second bit of that word.
    localparam longint DETECT_RISE_WORD = 50_000;
    localparam int DETECT_LEAD = 8;
    localparam longint JUMP_WORDS_AFTER_DETECTION = 12;

    task automatic find_jump_word(output longint jump_word);
      longint k = 0;
      longint give_up = current_read.rise + START_DELAY + 200;
      jump_word = -1;
      wait_until_cycle(current_read.rise + 2);
      if (tcr_twin_read_start() != current_read.rise)
        fail($sformatf("twin read started in cycle %0d, bench rise %0d", tcr_twin_read_start(), current_read.rise));
      while (jump_word < 0) begin
        real at;
        real open_loop_at;
        at = tcr_twin_read_bit_sample(k);
        if (at < 0.0) begin
          if (cycle > give_up) $fatal(1, "watchdog: no jump in the positions of bits 0 to %0d (step '%s')", k, step);
          @(posedge clk);
          continue;
        end
        open_loop_at = 8.0 * real'(current_read.rise + START_DELAY) +
            real'(current_read.phase + k * current_read.omega) / real'(FRAC_ONE);
        if (at < open_loop_at - 1.0e-9) fail($sformatf("bit %0d interpolated %g samples before the open loop", k, open_loop_at - at));
        if (at > open_loop_at + 1.0e-9) begin
          jump_word = (((current_read.phase + (k - 1) * current_read.omega) >>> 24) + 4) >>> 3;
          $display("bit %0d interpolated %g samples after the open loop, jump from ADC word %0d", k,
                   at - open_loop_at, jump_word);
        end
        k++;
      end
    endtask

    // A(v) of the open loop.
    function automatic longint word_last_tap(longint word);
      return (((current_read.phase + (8 * word + 7) * current_read.omega) >>> 24) + 4) >>> 3;
    endfunction

    task automatic test_rise_after_detection();
      int offsets[3] = '{-1, 0, 1};
      longint jump_word;
      longint detect_word = -1;
      longint detect_adc;
      bring_up();
      lay_sectors(2);

      step = "A(w_d) from the twin";
      mark_start();
      begin_read(laid[0], 0, phase_q, DETECT_LEAD, 0.0, DETECT_RISE_WORD);
      find_jump_word(jump_word);
      detect_adc = jump_word - JUMP_WORDS_AFTER_DETECTION;
      for (longint w = 3; w < 64 && detect_word < 0; w++) if (word_last_tap(w) == detect_adc) detect_word = w;
      if (detect_word < 0) fail($sformatf("no word w >= 3 has A(w) = %0d", detect_adc));
      $display("w_d %0d, A(w_d) %0d, jump from ADC word %0d", detect_word, detect_adc, jump_word);
      schedule_fall(current_read.rise + START_DELAY + jump_word + 20);
      wait_idle();
      tick(64);
      expect_events(EV_SYNC_FOUND, 0);

      foreach (offsets[i]) begin
        int seq;
        longint fall;
        step = $sformatf("gate low in A(w_d) %0d", offsets[i]);
        mark_start();
        begin_read(laid[0], 0, phase_q, DETECT_LEAD, 0.0, DETECT_RISE_WORD);
        fall = current_read.rise + START_DELAY + detect_adc + longint'(offsets[i]);
        $display("gate low in cycle %0d, r + %0d", fall, fall - current_read.rise);
        gate_low_one_cycle(fall);
        place_read(laid[1], 0, DETECT_LEAD, fall + FLUSH + 1);
        seq = seq_now();
        expect_sector(laid[1], seq);
        end_read_after(laid[1]);
        drain();
        expect_events(EV_SYNC_FOUND, 1);
        expect_events(EV_SECTOR_END, 1);
        expect_events(EV_ABORT, 0);
        expect_events(EV_SYNC_TIMEOUT, 0);
        expect_delivered(1);
        if (delivered.size() > delivered_at_start &&
            (delivered[$].fail || delivered[$].seq != (seq & SEQ_MASK) || delivered[$].sector != laid[1]))
          fail($sformatf("%s: seq %0d of track sector %0d delivered with sts_fail %0d", step, delivered[$].seq,
                         delivered[$].sector, delivered[$].fail));
      end
    endtask

    // APB ACCESS HELD THROUGH A RESET
    // The master holds an access until pready, which stays low in every reset
    // cycle and through the zone table clear, so an access in progress when
    // rst_n falls completes after the clear as an access made then. rst_n
    // falls in the setup phase or in the first access cycle and stays low
    // for 1 to 6 cycles. Before each reset the registers involved are set
    // away from their reset values.
    typedef struct {
      string name;
      bit write;
      logic [13:0] address;
      logic [31:0] data;
      logic [3:0] strobe;
      logic [31:0] expected;  // read data, or the register after the write
      bit error;
    } held_access_t;

    localparam logic [31:0] HELD_SHADOW_BEFORE = 32'h1357_9BDF;

    function automatic logic [13:0] held_shadow_address();
      return zone_addr(REG_ZONE_SHADOW, 3, 1, 2);
    endfunction

    task automatic held_access_trial(held_access_t access, int reset_phase, int reset_length);
      logic [31:0] data;
      bit error;
      longint after;
      reg_write(REG_SYNC_QUAL, 32'h77);
      reg_write(REG_SYNC_ACQ_LIMIT, 32'h123);
      reg_write(REG_ERASE_CFG, 32'h1111);
      reg_write(held_shadow_address(), HELD_SHADOW_BEFORE);

      reset_from = cycle + 1 + longint'(reset_phase);
      reset_until = reset_from + longint'(reset_length);
      after = reset_until;
      tick();
      apb_access(access.write, access.address, access.data, access.strobe, data, error);
      forget_zones();
      if (error != access.error) fail($sformatf("%s: pslverr %0d, expected %0d", step, error, access.error));
      if (!access.write && !access.error && data !== access.expected)
        fail($sformatf("%s: read 0x%08x, expected 0x%08x", step, data, access.expected));
      if (apb_done_cycle < after + longint'(ZONE_CLEAR) - 1 || apb_done_cycle > after + longint'(ZONE_CLEAR) + 350)
        fail($sformatf("%s: access completed in cycle %0d, reset ended in %0d", step, apb_done_cycle, after - 1));

      reg_check(REG_STATUS, 32'h1, {"STATUS, ", step});
      if (access.write && !access.error) reg_check(access.address, access.expected, {"write effect, ", step});
      if (access.write && access.error) reg_check(access.address, 32'h0, {"refused write, ", step});
      if (!(access.write && access.address == REG_SYNC_QUAL)) reg_check(REG_SYNC_QUAL, SYNC_QUAL_RESET, step);
      if (!(access.write && access.address == REG_ERASE_CFG)) reg_check(REG_ERASE_CFG, ERASE_CFG_RESET, step);
      reg_check(REG_SYNC_ACQ_LIMIT, SYNC_ACQ_LIMIT_RESET, step);
      if (!(access.write && access.address == held_shadow_address()))
        reg_check(held_shadow_address(), 32'h0, {"zone shadow, ", step});
    endtask

    task automatic test_apb_held_through_reset();
      string phases[2] = '{"setup phase", "first access cycle"};
      held_access_t accesses[8] = '{
          '{"write of SYNC_QUAL", 1'b1, REG_SYNC_QUAL, 32'h1234_5655, 4'hF, 32'h55, 1'b0},
          '{"read of ID", 1'b0, REG_ID, 32'h0, 4'h0, ID_VALUE, 1'b0},
          '{"read of SYNC_ACQ_LIMIT", 1'b0, REG_SYNC_ACQ_LIMIT, 32'h0, 4'h0, SYNC_ACQ_LIMIT_RESET, 1'b0},
          '{"write of ERASE_CFG byte 0", 1'b1, REG_ERASE_CFG, 32'hFFFF_FF5A, 4'h1,
            (ERASE_CFG_RESET & 32'h3F00) | 32'h5A, 1'b0},
          '{"write of the zone shadow", 1'b1, zone_addr(REG_ZONE_SHADOW, 3, 1, 2), 32'hA5A5_5A5A, 4'hF,
            32'hA5A5_5A5A, 1'b0},
          '{"read of the zone shadow", 1'b0, zone_addr(REG_ZONE_SHADOW, 3, 1, 2), 32'h0, 4'h0, 32'h0, 1'b0},
          '{"write of the active zone window", 1'b1, zone_addr(REG_ZONE_ACTIVE, 3, 1, 2), 32'hFFFF_FFFF, 4'hF,
            32'h0, 1'b1},
          '{"read of an undefined address", 1'b0, 14'h00C, 32'h0, 4'h0, 32'h0, 1'b1}};
      bring_up();
      mark_start();
      foreach (accesses[a])
        foreach (phases[p])
          for (int length = 1; length <= 6; length++) begin
            step = $sformatf("%s, reset from its %s for %0d cycles", accesses[a].name, phases[p], length);
            held_access_trial(accesses[a], p, length);
          end
      reg_write(REG_SYNC_QUAL, SYNC_QUAL_RESET);
      reg_write(REG_ERASE_CFG, ERASE_CFG_RESET);
      setup_zones();
      clean_read();
      drain();
      expect_delivered(1);
    endtask

    // READ START AFTER A QUALIFICATION
    // Read A runs with the loop closed at 400 ppm from 8 bits into the
    // preamble and qualifies in word 22. The gate is low for one cycle f in
    // A(22) to A(22) + 12, and read B rises in f + 9, 300 bits ahead of the
    // next preamble. B must run as a read with nothing before it: its sector,
    // status, SYNC_POS and LOOP_FREQ must equal those of a reference read on
    // the same ADC words, with B's rise on the same channel word each time.
    // The channel is at 26 dB so that a loop that stops acquiring early also
    // shows in the erasure lists and the status.
    localparam int QUAL_WORD = 22;
    localparam int QUAL_LEAD = 8;
    localparam int QUAL_NEXT_LEAD = -300;
    localparam real QUAL_PPM = 400.0;
    localparam real QUAL_SNR = 26.0;
    localparam longint QUAL_RISE_WORD = 60_000;
    localparam longint QUAL_NEXT_RISE_WORD = 70_000;

    typedef struct {
      longint loop_freq;
      longint sync_pos;
      longint first_beat;  // from the rise
      delivered_t sector;
    } read_outcome_t;

    // A(word) of the read in progress, from the positions the twin interpolates.
    task automatic twin_word_last_tap(longint word, output longint adc_word);
      longint give_up = current_read.rise + START_DELAY + word + 100;
      real at;
      wait_until_cycle(current_read.rise + 2);
      if (tcr_twin_read_start() != current_read.rise)
        fail($sformatf("twin read started in cycle %0d, bench rise %0d", tcr_twin_read_start(), current_read.rise));
      forever begin
        at = tcr_twin_read_bit_sample(8 * word + 7);
        if (at >= 0.0) break;
        if (cycle > give_up) $fatal(1, "watchdog: bit %0d never interpolated (step '%s')", 8 * word + 7, step);
        @(posedge clk);
      end
      adc_word = (longint'($floor(at - 8.0 * real'(current_read.rise + START_DELAY))) + 4) >>> 3;
    endtask

    // Reads the sector of the read placed last to its end and checks it
    // against the twin.
    task automatic qualified_read_end(int sector, output read_outcome_t outcome);
      int seq = seq_now();
      longint rise = current_read.rise;
      expect_sector(sector, seq);
      end_read_after(sector);
      tick(16);
      outcome.loop_freq = tcr_twin_loop_freq();
      outcome.sync_pos = tcr_twin_sync_pos();
      reg_check(REG_LOOP_FREQ, 32'(outcome.loop_freq), {"LOOP_FREQ, ", step});
      reg_check(REG_SYNC_POS, 32'(outcome.sync_pos), {"SYNC_POS, ", step});
      drain();
      expect_events(EV_SYNC_FOUND, 1);
      expect_events(EV_SECTOR_END, 1);
      expect_events(EV_ABORT, 0);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_delivered(1);
      if (delivered.size() == delivered_at_start) return;
      outcome.sector = delivered[$];
      outcome.first_beat = outcome.sector.first_cycle - rise;
      if (outcome.sector.fail || outcome.sector.seq != seq || outcome.sector.sector != sector)
        fail($sformatf("%s: seq %0d of track sector %0d delivered with sts_fail %0d, expected seq %0d of %0d", step,
                       outcome.sector.seq, outcome.sector.sector, outcome.sector.fail, seq, sector));
      if (outcome.sector.first_cycle != outcome.sector.last_tap + LATENCY)
        fail($sformatf("%s: first beat in cycle %0d, c(k_last) + L is %0d", step, outcome.sector.first_cycle,
                       outcome.sector.last_tap + LATENCY));
    endtask

    task automatic test_rise_after_qualification();
      longint qual_adc;
      read_outcome_t reference;
      bring_up();
      channel_ppm = QUAL_PPM;
      tcr_chan_set_channel(QUAL_SNR, 2.0, 1.0, 0.0);
      lay_sectors(2, 400, 400);

      step = "read B with no read before it";
      mark_start();
      begin_read_at_lead(laid[1], 0, QUAL_NEXT_LEAD, QUAL_NEXT_RISE_WORD);
      qualified_read_end(laid[1], reference);
      $display("reference: LOOP_FREQ 0x%08x, SYNC_POS %0d, first beat r + %0d, corrected %0d, erasures %0d",
               reference.loop_freq, reference.sync_pos, reference.first_beat, reference.sector.corrected,
               reference.sector.erasures);

      step = "A(w_q) from the twin";
      begin_read(laid[0], 0, phase_q, QUAL_LEAD, 0.0, QUAL_RISE_WORD);
      twin_word_last_tap(QUAL_WORD, qual_adc);
      $display("A(%0d) = %0d", QUAL_WORD, qual_adc);
      schedule_fall(cycle + 20);
      wait_idle();

      for (int offset = 0; offset <= 12; offset++) begin
        longint fall;
        read_outcome_t outcome;
        step = $sformatf("gate low in A(w_q) + %0d", offset);
        mark_start();
        begin_read(laid[0], 0, phase_q, QUAL_LEAD, 0.0, QUAL_RISE_WORD);
        fall = current_read.rise + START_DELAY + qual_adc + longint'(offset);
        gate_low_one_cycle(fall);
        place_read(laid[1], 0, QUAL_NEXT_LEAD, fall + FLUSH + 1, QUAL_NEXT_RISE_WORD);
        qualified_read_end(laid[1], outcome);
        if (outcome.loop_freq != reference.loop_freq)
          fail($sformatf("%s: twin LOOP_FREQ 0x%08x, 0x%08x with no read before", step, outcome.loop_freq,
                         reference.loop_freq));
        if (outcome.sync_pos != reference.sync_pos)
          fail($sformatf("%s: SYNC_POS %0d, %0d with no read before", step, outcome.sync_pos, reference.sync_pos));
        if (outcome.first_beat != reference.first_beat || outcome.sector.corrected != reference.sector.corrected ||
            outcome.sector.erasures != reference.sector.erasures)
          fail($sformatf("%s: first beat r + %0d, corrected %0d, erasures %0d, with no read before %0d %0d %0d", step,
                         outcome.first_beat, outcome.sector.corrected, outcome.sector.erasures, reference.first_beat,
                         reference.sector.corrected, reference.sector.erasures));
      end
      channel_ppm = 0.0;
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
    endtask

    // ZONE ERROR AFTER A ONE-CYCLE GATE PULSE
    // Read A runs with the loop closed and the gate low for one cycle f in
    // A(w_d) + 14 to A(w_d) + 40, while acquisition errors are due. The ADC
    // words of A's track go on through its flush, and read B, from f + 9,
    // selects zone 9 (not valid) at its request. B must leave LOOP_FREQ at
    // the value of A's last ADC word. A(w_d) comes from a first read on the
    // same ADC words, as in rise_after_detection.
    localparam longint PULSE_RISE_WORD = 80_000;
    localparam int PULSE_INVALID_ZONE = 9;

    task automatic test_zone_error_after_pulse();
      longint jump_word;
      longint detect_adc;
      int moved = 0;
      bring_up();
      lay_sectors(1);

      step = "A(w_d) from the twin";
      begin_read(laid[0], 0, phase_q, DETECT_LEAD, 0.0, PULSE_RISE_WORD);
      find_jump_word(jump_word);
      detect_adc = jump_word - JUMP_WORDS_AFTER_DETECTION;
      if (detect_adc < word_last_tap(3)) fail($sformatf("A(w_d) %0d lies before A(3)", detect_adc));
      $display("A(w_d) %0d, jump from ADC word %0d", detect_adc, jump_word);
      schedule_fall(cycle + 20);
      wait_idle();

      for (int offset = 14; offset <= 40; offset++) begin
        longint fall;
        longint last_freq;
        step = $sformatf("gate low in A(w_d) + %0d, zone %0d at the next request", offset, PULSE_INVALID_ZONE);
        mark_start();
        begin_read(laid[0], 0, phase_q, DETECT_LEAD, 0.0, PULSE_RISE_WORD);
        fall = current_read.rise + START_DELAY + detect_adc + longint'(offset);
        zone_select_at(fall + 1, PULSE_INVALID_ZONE);
        zone_select_at(fall + FLUSH + 4, 0);
        gate_low_one_cycle(fall);
        last_freq = tcr_twin_loop_freq();
        if (last_freq != current_read.omega) moved++;
        wait_event_count(EV_ZONE_ERROR, events_at_start[EV_ZONE_ERROR] + 1, 40, "zone error of read B");
        expect_zone_error_at(fall + FLUSH + 2);
        schedule_fall(fall + 40);
        wait_idle();
        reg_check(REG_LOOP_FREQ, 32'(last_freq), {"LOOP_FREQ after read B, ", step});
        if (tcr_twin_loop_freq() != last_freq)
          fail($sformatf("%s: twin LOOP_FREQ 0x%08x after read B, 0x%08x after read A", step, tcr_twin_loop_freq(),
                         last_freq));
        expect_events(EV_ZONE_ERROR, 1);
        expect_events(EV_SYNC_FOUND, 0);
        expect_events(EV_SYNC_TIMEOUT, 0);
      end
      if (moved == 0) fail("read A never moved the integrator; the test misses its case");
      clean_read();
      drain();
    endtask

    // ABORT BEFORE THE FIELD'S END
    // With the timing loop frozen the read geometry gives c(k_last) exactly.
    // The gate falls and stays low in c(k_last) - j, j = 0 to 6, so the
    // flush emits words past the field while the sector aborts. No sector
    // may start after it: zone 9 (not valid) is selected from f + 1 over
    // c(k_last) + 8, so a snapshot request shows as a zone error, and the
    // equalizer loops, which run on, must end at the twin's values.
    localparam int ABORT_INVALID_ZONE = 9;

    task automatic test_abort_before_field_end();
      bring_up();
      set_loop_cfg(FREEZE_TIMING);
      for (int back = 0; back <= 6; back++) begin
        int seq;
        longint last_bit;
        longint data_end;
        longint fall;
        step = $sformatf("gate falls in c(k_last) - %0d", back);
        mark_start();
        lay_sectors(1);
        begin_read(laid[0], 0, phase_q);
        seq = seq_now();
        last_bit = read_bit(current_read, tcr_chan_sector_bit(laid[0], 3), 0);
        data_end = data_end_cycle(current_read, laid[0]);
        fall = data_end - longint'(back);
        schedule_fall(fall);
        zone_select_at(fall + 1, ABORT_INVALID_ZONE);
        zone_select_at(data_end + 32, 0);
        wait_until_cycle(data_end - 8);
        if (tcr_twin_event_count(EV_SYNC_FOUND) <= seq)
          fail($sformatf("%s: no mark from the twin by c(k_last) - 8", step));
        else if (tcr_twin_sector_first_bit(seq) + FIELD_BITS - 1 != last_bit)
          fail($sformatf("%s: twin k_last %0d, read geometry %0d", step,
                         tcr_twin_sector_first_bit(seq) + FIELD_BITS - 1, last_bit));
        wait_idle();
        tick(40);
        expect_events(EV_SYNC_FOUND, 1);
        expect_events(EV_ABORT, 1);
        expect_events(EV_SECTOR_END, 0);
        expect_events(EV_ZONE_ERROR, 0);
        expect_events(EV_SYNC_TIMEOUT, 0);
        if (last_event_at[EV_ABORT] <= fall || last_event_at[EV_ABORT] > fall + 32)
          fail($sformatf("%s: abort in cycle %0d, gate fall in %0d", step, last_event_at[EV_ABORT], fall));
        check_loop_status(step);
      end
      set_loop_cfg('0);
      mark_start();
      clean_read();
      drain();
      expect_delivered(1);
    endtask

    // MARK AT A FIELD'S END
    // Zone 0 reads with the loop off at ω = 2^24 + 1 and φ_0 = 0, and
    // SYNC_QUAL.len 0, so a read with a lead-in of 102 bits puts D on 638 and
    // k_last on 44,712 (lane 0 of its word). The gap is a run of the field's
    // last level followed by the 2T pattern, which runs on into the next
    // preamble. The case file gives each read a data seed whose field ends
    // within distance 2 of the start of a mark form, the gap holding the rest
    // of it, so that a search from k_last + 1 would take k_last + 5, + 6 or
    // + 7. The rest of that word counts as not ready, so the next sector
    // qualifies on the first bit of word w_s + 48 and its own mark, 600 bits
    // or so after k_last, lies inside the reset window. A search from
    // k_last + 1 would time out before it.
    localparam int FIELD_END_LEAD_IN = 102;
    localparam int FIELD_END_TWO_T = 576;  // 64 gap bits and a 512-bit preamble
    localparam longint FIELD_END_FIRST_BIT = 638;
    localparam longint FIELD_END_LAST_BIT = 44_712;
    localparam int FIELD_END_ERRORS = 19;  // per interleave

    typedef struct {
      int lane;  // e - k_last of the mark form
      int seed;
      int run;
      string form;
      int distance;
    } field_end_read_t;

    task automatic load_field_end_case(output int symbols[$], output int values[$], output field_end_read_t reads[$]);
      string path = {case_dir, "/field_end_marks.txt"};
      string line;
      int file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(line, file) > 0) begin
        int symbol;
        int value;
        field_end_read_t entry;
        if ($sscanf(line, "error %d %d", symbol, value) == 2) begin
          symbols.push_back(symbol);
          values.push_back(value);
        end else if ($sscanf(line, "read %d %d %d %s %d", entry.lane, entry.seed, entry.run, entry.form,
                             entry.distance) == 5)
          reads.push_back(entry);
      end
      $fclose(file);
    endtask

    // End bit that a search of lanes 2 to 7 of k_last's word would take on
    // the written track: smallest distance, then earliest.
    function automatic int field_end_best_lane(longint last_track, output int distance);
      int lane = -1;
      distance = MARK_ERRORS_FOUND + 1;
      for (int l = 2; l <= 7; l++) begin
        int d = written_mark_distance(last_track + longint'(l));
        if (d < distance) begin
          distance = d;
          lane = l;
        end
      end
      return lane;
    endfunction

    task automatic test_mark_at_field_end();
      zone_image_t image = with_phase(case_d20, 0);
      int symbols[$];
      int values[$];
      field_end_read_t reads[$];
      int first_delivered;
      bring_up();
      image[FLD_KP_ACQ+:FLD_LOOP_SHIFT_W] = '0;
      image[FLD_OMEGA+:FLD_OMEGA_W] = FLD_OMEGA_W'(ABORT_READ_OMEGA);
      set_zone(0, image);
      reg_write(REG_SYNC_QUAL, 32'h0);
      load_field_end_case(symbols, values, reads);
      if (symbols.size() != INTERLEAVES * FIELD_END_ERRORS || reads.size() != 3)
        $fatal(1, "field end case: %0d symbol errors and %0d reads", symbols.size(), reads.size());
      first_delivered = delivered.size();

      foreach (reads[r]) begin
        int seq;
        int lane;
        int distance;
        int twin_found = tcr_twin_event_count(EV_SYNC_FOUND);
        int twin_timeouts = tcr_twin_event_count(EV_SYNC_TIMEOUT);
        longint last_bit;
        longint next_mark_end;
        step = $sformatf("%s form at k_last + %0d, seed %0d", reads[r].form, reads[r].lane, reads[r].seed);
        mark_start();

        // LAYOUT
        laid.delete();
        void'(tcr_chan_add_gap(400));
        laid.push_back(tcr_chan_add_sector(512, reads[r].seed));
        foreach (symbols[e]) tcr_chan_corrupt_symbol(laid[0], symbols[e], values[e]);
        void'(tcr_chan_add_run(reads[r].run));
        laid.push_back(tcr_chan_add_sector(FIELD_END_TWO_T, rng.data_seed()));
        void'(tcr_chan_add_gap(3000));
        lane = field_end_best_lane(tcr_chan_sector_bit(laid[0], 3), distance);
        if (lane != reads[r].lane || distance != reads[r].distance)
          fail($sformatf("%s: written track gives lane %0d at distance %0d", step, lane, distance));

        begin_read_at_lead(laid[0], 0, lead_for(FIELD_END_LEAD_IN, 0));
        last_bit = read_bit(current_read, tcr_chan_sector_bit(laid[0], 3), 0);
        next_mark_end = read_bit(current_read, tcr_chan_sector_bit(laid[1], 2), 0) - 1;
        if (last_bit != FIELD_END_LAST_BIT) fail($sformatf("%s: read geometry puts k_last on %0d", step, last_bit));
        if (next_mark_end <= last_bit + 1 + longint'(SYNC_WINDOW_RESET))
          fail($sformatf("%s: next mark ends on %0d, inside a window from k_last + 1", step, next_mark_end));
        seq = seq_now();
        expect_sector(laid[0], seq);
        expect_sector(laid[1], seq + 1);
        end_read_after(laid[1]);
        tick(16);

        expect_events(EV_SYNC_FOUND, 2);
        expect_events(EV_SECTOR_END, 2);
        expect_events(EV_SYNC_TIMEOUT, 0);
        expect_events(EV_ABORT, 0);
        if (tcr_twin_event_count(EV_SYNC_FOUND) - twin_found != 2 ||
            tcr_twin_event_count(EV_SYNC_TIMEOUT) != twin_timeouts)
          fail($sformatf("%s: twin gave %0d marks and %0d timeouts, expected 2 and 0", step,
                         tcr_twin_event_count(EV_SYNC_FOUND) - twin_found,
                         tcr_twin_event_count(EV_SYNC_TIMEOUT) - twin_timeouts));
        reg_check(REG_SYNC_POS, 32'(next_mark_end + 1), {"SYNC_POS, ", step});
      end

      drain();
      if (delivered.size() - first_delivered != 2 * reads.size())
        fail($sformatf("%0d sectors delivered, expected %0d", delivered.size() - first_delivered, 2 * reads.size()));
      for (int d = first_delivered; d < delivered.size(); d++) begin
        int corrected = (d - first_delivered) % 2 == 0 ? INTERLEAVES * FIELD_END_ERRORS : 0;
        if (delivered[d].fail || delivered[d].corrected != corrected || delivered[d].erasures != 0)
          fail($sformatf("seq %0d: sts_fail %0d, sts_corrected %0d, sts_erasures %0d, expected 0, %0d, 0",
                         delivered[d].seq, delivered[d].fail, delivered[d].corrected, delivered[d].erasures,
                         corrected));
      end
      reg_write(REG_SYNC_QUAL, SYNC_QUAL_RESET);
      set_zone(0, with_phase(case_d20, phase_q));
    endtask

    // DETECTION IN THE WORD OF A FIELD'S LAST BIT
    // Zone 0 reads at ω = 2^24 + 1 and φ_0 = 0 with SYNC_QUAL.len 0 and
    // SYNC_WINDOW 0x2000. Read bit 0 lies 300 bits ahead of sector 0, whose
    // preamble of 16 to 20 bits is too short for a detection, so it
    // qualifies on bit 128 undetected. w_s is the word after the one that
    // holds k_last. The track bits under read bits 8(w_s - 4) - 4 to
    // 8w_s - 1 are written with the 2T pattern, so the first four 2T-like
    // words of sector 0 are w_s - 4 to w_s - 1 and it is detected at w_s - 1.
    // The pattern spoils sector 0's last EDC block, which the RS decoder
    // corrects. Sector 1 follows a random gap without three transitions in a
    // row, which the detector reads as written, and its loops hold from w_s
    // until its own detection in its preamble. Most data fields hold four
    // 2T-like words in a row somewhere, so sector 0's data seed comes from a
    // generated case file.
    localparam int TAIL_LEAD_IN = 300;
    localparam int TAIL_AHEAD = 4;  // pattern bits ahead of word w_s - 4
    localparam int TAIL_RUN_WORDS = 4;
    localparam int TAIL_READY_WORDS = 48;  // DET_READY_B2B
    localparam int TAIL_EQ_WORDS = 20;  // word w updates word w + 20
    localparam int TAIL_JUMP_WORDS = 12;  // A(w_d) to the jump's first ADC word
    localparam logic [31:0] TAIL_SYNC_WINDOW = 32'h2000;
    localparam int TAIL_GAP = 5000;
    localparam int TAIL_PREAMBLE_WORDS = 64;
    localparam int TAIL_TRIES = 16;
    localparam longint TAIL_READ_FIRST = 100;  // cycles after c(k_last)
    localparam longint TAIL_READ_STEP = 100;
    localparam longint TAIL_READ_MARGIN = 16;
    localparam int TAIL_ARCTAN[32] = '{13, 38, 63, 88, 114, 139, 165, 191, 217, 243, 270, 297, 324, 352, 381, 410, 439,
                                       469, 500, 531, 564, 597, 631, 666, 703, 740, 779, 820, 862, 905, 951, 999};

    typedef struct {
      longint first_track;  // track bit under read bit 0
      longint last_bit;  // k_last of sector 0
      longint start_word;  // w_s
      longint next_preamble;  // read bit over sector 1's first preamble bit
      longint detection[2];  // w_d of each sector, -1 if none in the open loop
    } tail_layout_t;

    typedef struct {
      int c[];  // C_w
      int s[];  // S_w
      bit two_t[];  // 2T-like
    } two_t_words_t;

    // The d20 case's taps and detector are kept, because tap 0 alone at 256
    // does not give the d20 detector decisions equal to the written levels.
    // The gain lies 5 below the case and eq_dc at -2, so the gain and DC
    // errors are not zero. Tracking is off, so only the jumps and
    // acquisition move the positions.
    function automatic zone_image_t tail_zone(int kp_acq);
      zone_image_t image = with_phase(case_d20, 0);
      image[FLD_OMEGA+:FLD_OMEGA_W] = FLD_OMEGA_W'(ABORT_READ_OMEGA);
      image[FLD_KP_ACQ+:FLD_LOOP_SHIFT_W] = FLD_LOOP_SHIFT_W'(kp_acq);
      image[FLD_KP_TRK+:FLD_LOOP_SHIFT_W] = '0;
      image[FLD_KI_TRK+:FLD_LOOP_SHIFT_W] = '0;
      image[FLD_EQ_GAIN+:FLD_EQ_GAIN_W] = FLD_EQ_GAIN_W'(zone_gain(case_d20) - 5);
      image[FLD_EQ_DC+:FLD_EQ_DC_W] = -8'sd2;
      image[FLD_LMS_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd12;
      image[FLD_GAIN_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd8;
      image[FLD_DC_SHIFT+:FLD_ADAPT_SHIFT_W] = 4'd10;
      return image;
    endfunction

    // OPEN-LOOP 2T DETECTION
    // At φ_0 = 0 and ω = 2^24 + 1 the phase of bit k is 0 below bit 2^18, and
    // row 0 of the interpolator is the unit tap, so y_k = 4·x[k], x[k] being
    // the ADC sample first_sample + k.
    function automatic two_t_words_t open_loop_words(longint first_sample, longint words);
      two_t_words_t result;
      int y[];
      y = new[8 * words];
      foreach (y[k]) begin
        longint m = first_sample + longint'(k);
        y[k] = 4 * int'($signed(6'(tcr_chan_adc_word(m >>> 3) >> (6 * (m & 7)))));
      end
      result.c = new[words];
      result.s = new[words];
      result.two_t = new[words];
      for (longint w = 0; w < words; w++) begin
        int c = 0;
        int s = 0;
        int n = 0;
        int r = 0;
        int m;
        for (int i = 0; i < 8; i++) begin
          longint k = 8 * w + longint'(i);
          int back[3];
          int rest;
          for (int j = 1; j <= 3; j++) back[j-1] = k >= longint'(j) ? y[k-j] : 0;
          if (i % 2 == 0) c += (i & 2) != 0 ? -y[k] : y[k];
          else s += (i & 2) != 0 ? -y[k] : y[k];
          n += y[k] > back[1] ? y[k] - back[1] : back[1] - y[k];
          rest = y[k] + back[1] - back[0] - back[2];
          r += rest < 0 ? -rest : rest;
        end
        m = (c < 0 ? -c : c) + (s < 0 ? -s : s);
        result.c[w] = c;
        result.s[w] = s;
        result.two_t[w] = m >= 64 && 5 * m >= 2 * n && 2 * r <= n;
      end
      return result;
    endfunction

    // First w_d of a sector that starts in word start, up to word last.
    function automatic longint open_loop_detection(two_t_words_t words, longint start, longint last);
      int run = 0;
      for (longint w = start; w <= last; w++) begin
        run = words.two_t[w] ? run + 1 : 0;
        if (run >= TAIL_RUN_WORDS) return w;
      end
      return -1;
    endfunction

    // J in Q2.24 of a detection at w_d.
    function automatic longint zero_phase_jump(two_t_words_t words, longint detection, longint omega);
      longint x = 0;
      longint y = 0;
      longint u;
      longint v;
      longint a;
      longint b;
      int q = 0;
      for (int j = 0; j < TAIL_RUN_WORDS; j++) begin
        x += longint'(words.c[detection-j]);
        y -= longint'(words.s[detection-j]);
      end
      if (x > 0 && y >= 0) {u, v} = {x, y};
      else if (x <= 0 && y > 0) {u, v} = {y, -x};
      else if (x < 0 && y <= 0) {u, v} = {-x, -y};
      else {u, v} = {-y, x};
      a = u < v ? u : v;
      b = u < v ? v : u;
      if (x != 0 || y != 0) begin
        int q1 = 0;
        foreach (TAIL_ARCTAN[i]) if (1024 * a >= longint'(TAIL_ARCTAN[i]) * b) q1++;
        q = v > u ? 64 - q1 : q1;
      end
      return (longint'((64 - q) % 64) * omega) >>> 6;
    endfunction

    // With the loop on, sector 1's words are looked at only up to w_s +
    // open_words, ahead of sector 0's jump.
    function automatic tail_layout_t with_detections(longint first_sample, tail_layout_t layout, longint open_words);
      tail_layout_t result = layout;
      longint last = open_words < 0 ? layout.next_preamble / 8 + TAIL_PREAMBLE_WORDS : layout.start_word + open_words;
      two_t_words_t words = open_loop_words(first_sample, last + 1);
      result.detection[0] = open_loop_detection(words, 0, layout.start_word - 1);
      result.detection[1] = open_loop_detection(words, layout.start_word, last);
      return result;
    endfunction

    function automatic int tail_seed(int offset, int preamble);
      string path = {case_dir, "/tail_detection.txt"};
      string line;
      int file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(line, file) > 0) begin
        int entry_offset;
        int entry_preamble;
        int entry_seed;
        if ($sscanf(line, "field %d %d %d", entry_offset, entry_preamble, entry_seed) == 3 &&
            entry_offset == offset && entry_preamble == preamble) begin
          $fclose(file);
          return entry_seed;
        end
      end
      $fatal(1, "%s holds no seed for an offset of %0d/64 bit and a preamble of %0d bits", path, offset, preamble);
      return 0;
    endfunction

    // The 2T pattern also goes over the last ahead gap bits, in phase with
    // sector 1's preamble. A layout whose lead-in or gap gives a detection
    // elsewhere, or matches the mark ahead of a mark, is laid again further on.
    task automatic lay_tail(int preamble, int gap, int ahead, int offset, longint open_words,
                            output tail_layout_t layout);
      real period = real'(ABORT_READ_OMEGA) / real'(FRAC_ONE);
      int data_seed = tail_seed(offset, preamble);
      for (int attempt = 0; attempt < TAIL_TRIES; attempt++) begin
        longint from;
        longint search_from[2];
        bit usable;
        laid.delete();
        void'(tcr_chan_add_gap(400));
        laid.push_back(tcr_chan_add_sector(preamble, data_seed));
        void'(tcr_chan_add_mtr_gap(gap));
        laid.push_back(tcr_chan_add_sector(512, rng.data_seed()));
        void'(tcr_chan_add_mtr_gap(3000));
        layout.first_track = tcr_chan_sector_bit(laid[0], 0) + longint'(lead_for(TAIL_LEAD_IN, 0));
        layout.last_bit = tcr_chan_sector_bit(laid[0], 3) - layout.first_track + longint'(zone_delay[0]);
        layout.start_word = layout.last_bit / 8 + 1;
        layout.next_preamble = tcr_chan_sector_bit(laid[1], 0) - layout.first_track;
        from = layout.first_track + 8 * (layout.start_word - TAIL_RUN_WORDS) - TAIL_AHEAD;
        tcr_chan_write_2t(from, 8 * TAIL_RUN_WORDS + TAIL_AHEAD);
        tcr_chan_write_2t(tcr_chan_sector_bit(laid[1], 0) - longint'(ahead), ahead);

        // Rendered as for a rise in cycle 0, which puts the samples of any
        // later rise in the same place relative to its bits.
        tcr_chan_set_rate(period, 0.0);
        tcr_chan_render(8.0 * real'(START_DELAY) + (real'(offset) / 64.0 - real'(layout.first_track)) * period);
        layout = with_detections(8 * START_DELAY, layout, open_words);
        usable = layout.detection[0] == layout.start_word - 1 &&
            (open_words < 0 ? layout.detection[1] >= (layout.next_preamble - longint'(ahead)) / 8 :
                              layout.detection[1] < 0);
        if (!usable)
          $display("%s: detections in words %0d and %0d, w_s %0d, laid again", step, layout.detection[0],
                   layout.detection[1], layout.start_word);

        // SEARCHES OVER THE WRITTEN LEVELS
        search_from[0] = QUAL_ZERO_BIT;
        search_from[1] = 8 * (layout.start_word + TAIL_READY_WORDS);
        foreach (laid[s])
          for (longint t = layout.first_track + search_from[s] - longint'(zone_delay[0]) + 1;
               t < tcr_chan_sector_bit(laid[s], 2) - 1 && usable; t++)
            if (written_mark_distance(t) <= MARK_ERRORS_FOUND) begin
              $display("%s: written levels match the mark on track bit %0d, laid again", step, t);
              usable = 1'b0;
            end
        if (usable) return;
      end
      $fatal(1, "%s: no usable layout in %0d tries", step, TAIL_TRIES);
    endtask

    // The read's own samples must give the layout's detections.
    task automatic check_tail_detections(tail_layout_t layout, longint open_words);
      tail_layout_t seen = with_detections(8 * (current_read.rise + START_DELAY + adc_shift), layout, open_words);
      if (seen.detection != layout.detection)
        fail($sformatf("%s: the read's samples give detections in words %0d and %0d, the layout %0d and %0d", step,
                       seen.detection[0], seen.detection[1], layout.detection[0], layout.detection[1]));
    endtask

    // EQ_GAIN and EQ_DC against the values the specification gives, and
    // against the twin.
    task automatic expect_eq_held(string when, int gain, int dc);
      logic [31:0] gain_read;
      logic [31:0] dc_read;
      int twin_gain = tcr_twin_eq_gain();
      int twin_dc = tcr_twin_eq_dc();
      reg_read(REG_EQ_GAIN, gain_read);
      reg_read(REG_EQ_DC, dc_read);
      if (int'(gain_read[9:0]) != gain || int'($signed(dc_read[7:0])) != dc)
        fail($sformatf("%s, %s: EQ_GAIN %0d and EQ_DC %0d, expected %0d and %0d", step, when, gain_read[9:0],
                       $signed(dc_read[7:0]), gain, dc));
      if (twin_gain != gain || twin_dc != dc)
        fail($sformatf("%s, %s: twin EQ_GAIN %0d and EQ_DC %0d, expected %0d and %0d", step, when, twin_gain,
                       twin_dc, gain, dc));
    endtask

    // Detector words of both sectors against the twin, and every data bit
    // decided once and as written.
    function automatic void tail_probe_start();
      det_fields.delete();
      foreach (laid[s]) det_fields.push_back('{tcr_chan_sector_bit(laid[s], 2), tcr_chan_sector_bit(laid[s], 3)});
      det_probe_start(delay_d20);
    endfunction

    function automatic void tail_probe_check();
      if (det_from_design.size() != 0 || det_from_twin.size() != 0)
        fail($sformatf("%s: detector words left unpaired, %0d from the design and %0d from the twin", step,
                       det_from_design.size(), det_from_twin.size()));
      foreach (det_field_bits[s])
        if (det_field_bits[s] != FIELD_BITS || det_field_errors[s] != 0)
          fail($sformatf("%s: sector %0d has %0d data bits decided, %0d of them not as written", step, s,
                         det_field_bits[s], det_field_errors[s]));
    endfunction

    // Both sectors of the read delivered with the events of two sectors.
    task automatic tail_read_end(int twin_found, int twin_timeouts);
      end_read_after(laid[1]);
      tick(16);
      expect_events(EV_SYNC_FOUND, 2);
      expect_events(EV_SECTOR_END, 2);
      expect_events(EV_SYNC_TIMEOUT, 0);
      expect_events(EV_ABORT, 0);
      if (tcr_twin_event_count(EV_SYNC_FOUND) - twin_found != 2 ||
          tcr_twin_event_count(EV_SYNC_TIMEOUT) != twin_timeouts)
        fail($sformatf("%s: twin gave %0d marks and %0d timeouts, expected 2 and 0", step,
                       tcr_twin_event_count(EV_SYNC_FOUND) - twin_found,
                       tcr_twin_event_count(EV_SYNC_TIMEOUT) - twin_timeouts));
      reg_check(REG_SYNC_POS, 32'(tcr_twin_sync_pos()), {"SYNC_POS, ", step});
      tail_probe_check();
    endtask

    task automatic tail_setup(zone_image_t image);
      bring_up();
      set_zone(0, image);
      reg_write(REG_SYNC_QUAL, 32'h0);
      reg_write(REG_SYNC_WINDOW, TAIL_SYNC_WINDOW);
      reg_write(REG_TAP_CTRL, 32'h1);
      keep_tap = 1'b1;
    endtask

    task automatic tail_finish(int first_delivered, int reads, int tap_compared);
      drain();
      det_probe_on = 1'b0;
      if (delivered.size() - first_delivered != 2 * reads)
        fail($sformatf("%0d sectors delivered, expected %0d", delivered.size() - first_delivered, 2 * reads));
      for (int d = first_delivered; d < delivered.size(); d++)
        if (delivered[d].fail || ((d - first_delivered) % 2 == 1 && delivered[d].corrected != 0))
          fail($sformatf("seq %0d: sts_fail %0d, sts_corrected %0d", delivered[d].seq, delivered[d].fail,
                         delivered[d].corrected));
      if (tap_sectors_compared - tap_compared != 2 * reads || tap_done.size() != 0)
        fail($sformatf("%0d sectors compared on the tap, %0d left, expected %0d", tap_sectors_compared - tap_compared,
                       tap_done.size(), 2 * reads));
      reg_write(REG_TAP_CTRL, 32'h0);
      keep_tap = 1'b0;
      reg_write(REG_SYNC_QUAL, SYNC_QUAL_RESET);
      reg_write(REG_SYNC_WINDOW, SYNC_WINDOW_RESET);
      set_zone(0, with_phase(case_d20, phase_q));
    endtask

    function automatic longint tail_last_bit(int preamble);
      return longint'(TAIL_LEAD_IN + preamble + 24 + FIELD_BITS - 1);  // after the 24-bit mark
    endfunction

    task automatic test_detect_at_field_end();
      int preambles[3] = '{20, 16, 17};  // k_last on lanes 2, 6 and 7
      zone_image_t image = tail_zone(0);
      int gain = zone_gain(image);
      int dc = int'($signed(image[FLD_EQ_DC+:FLD_EQ_DC_W]));
      int first_delivered;
      int tap_compared;
      tail_setup(image);
      first_delivered = delivered.size();
      tap_compared = tap_sectors_compared;

      foreach (preambles[r]) begin
        tail_layout_t layout;
        int seq;
        int twin_found = tcr_twin_event_count(EV_SYNC_FOUND);
        int twin_timeouts = tcr_twin_event_count(EV_SYNC_TIMEOUT);
        longint last_tap;
        longint update_cycle;
        step = $sformatf("preamble of %0d bits, k_last on lane %0d", preambles[r], tail_last_bit(preambles[r]) % 8);
        mark_start();

        // LAYOUT
        lay_tail(preambles[r], TAIL_GAP, 0, 0, -1, layout);
        tail_probe_start();

        // READ
        begin_read_at_lead(laid[0], 0, lead_for(TAIL_LEAD_IN, 0));
        check_tail_detections(layout, -1);
        if (read_bit(current_read, tcr_chan_sector_bit(laid[0], 3), 0) != tail_last_bit(preambles[r]))
          fail($sformatf("%s: read geometry puts k_last on %0d", step,
                         read_bit(current_read, tcr_chan_sector_bit(laid[0], 3), 0)));
        seq = seq_now();
        expect_sector(laid[0], seq);
        expect_sector(laid[1], seq + 1);
        last_tap = data_end_cycle(current_read, laid[0]);
        update_cycle = last_tap_cycle(current_read, 8 * (layout.detection[1] + TAIL_RUN_WORDS + TAIL_EQ_WORDS) + 7);
        $display("%s: k_last %0d, w_s %0d, w_d %0d and %0d, c(k_last) %0d, sector 1's updates from cycle %0d", step,
                 layout.last_bit, layout.start_word, layout.detection[0], layout.detection[1], last_tap, update_cycle);

        // REGISTERS
        wait_until_cycle(last_tap - FIELD_BITS / 16);
        expect_eq_held("in sector 0's field", gain, dc);
        for (longint at = last_tap + TAIL_READ_FIRST; at < update_cycle - TAIL_READ_MARGIN; at += TAIL_READ_STEP) begin
          wait_until_cycle(at);
          expect_eq_held($sformatf("c(k_last) + %0d", at - last_tap), gain, dc);
        end
        wait_until_cycle(update_cycle - TAIL_READ_MARGIN);
        expect_eq_held($sformatf("c(k_last) + %0d", cycle - last_tap), gain, dc);

        tail_read_end(twin_found, twin_timeouts);
      end
      tail_finish(first_delivered, $size(preambles), tap_compared);
    endtask

    // ACQUISITION AFTER A DETECTION AT A FIELD'S END
    // The layout of detect_at_field_end with kp_acq 9 and the track written
    // 1/16 bit later than the open loop's positions, so that sector 0's jump
    // J_0 from ADC word m_z = A(w_s - 1) + 12 is not zero. The gap holds
    // random bits up to word w_s + 13 and the 2T pattern from there into
    // sector 1's preamble, and from that word on the track is rendered 3/16
    // bit later still. Sector 0 acquires nothing, because its groups from
    // m_e + 2 on lie after w_s, while an acquisition there would take 2T
    // groups off the phase that J_0 set. Sector 1 is detected in w_s + 15 or
    // later, after J_0 has ended, and runs its own jump and acquisition
    // without ki_acq. The twin's positions must be the open loop's plus J_0
    // up to sector 1's jump, and LOOP_FREQ must keep ω.
    localparam int ACQ_TAIL_OFFSET = 4;  // 64ths of a bit from the positions to the bit centres
    localparam real ACQ_TAIL_SHIFT = 0.1875;  // further shift from word w_s + 13 on
    localparam int ACQ_TAIL_RANDOM_WORDS = 13;
    localparam int ACQ_TAIL_AHEAD = 64;  // 2T gap bits ahead of sector 1's preamble
    localparam int ACQ_TAIL_OPEN_WORDS = 10;  // words after w_s that precede J_0
    localparam int ACQ_TAIL_KP = 9;

    // Positions from group m_z - 2 to group last with the jump alone: the
    // steps of group m_z grow by x = ⌊J / 8⌋ and group m_z + 2 kicks in the
    // rest.
    function automatic void jump_positions(longint omega, longint jump_word, longint jump, longint last,
                                           output longint first_bit, output longint positions[$]);
      longint step_up = jump >>> 3;
      longint rest = 0;
      longint p;
      longint k = 8 * (jump_word - 2) - 4;
      first_bit = k;
      p = k * omega;
      for (longint m = jump_word - 2; m <= last; m++) begin
        int count = 0;
        longint sigma = omega + (m == jump_word ? step_up : 0);
        while ((((p >>> 24) + 4) >>> 3) == m) begin
          longint next = p + sigma;
          positions.push_back(p);
          count++;
          if ((((next >>> 24) + 4) >>> 3) != m && m == jump_word + 2) next += rest;
          p = next;
        end
        if (m == jump_word) rest = jump - longint'(count) * step_up;
      end
    endfunction

    // Follows the twin's positions bit by bit as it interpolates them.
    task automatic check_jump_positions(longint first_bit, longint positions[$], string what);
      longint origin = 8 * (current_read.rise + START_DELAY);
      longint give_up = current_read.rise + START_DELAY + (first_bit + longint'(positions.size())) / 7 + 100;
      int wrong = 0;
      foreach (positions[i]) begin
        real at;
        longint seen;
        forever begin
          at = tcr_twin_read_bit_sample(first_bit + longint'(i));
          if (at >= 0.0) break;
          if (cycle > give_up) $fatal(1, "watchdog: bit %0d never interpolated (step '%s')", first_bit + i, step);
          @(posedge clk);
        end
        seen = longint'((at - real'(origin)) * real'(FRAC_ONE));
        if (seen != positions[i] && wrong++ < 4)
          fail($sformatf("%s: twin puts bit %0d on 0x%0x, %s gives 0x%0x", step, first_bit + i, seen, what,
                         positions[i]));
      end
    endtask

    task automatic test_acq_at_field_end();
      int preambles[2] = '{20, 16};  // k_last on lanes 2 and 6
      zone_image_t image = tail_zone(ACQ_TAIL_KP);
      int first_delivered;
      int tap_compared;
      tail_setup(image);
      first_delivered = delivered.size();
      tap_compared = tap_sectors_compared;

      foreach (preambles[r]) begin
        tail_layout_t layout;
        two_t_words_t words;
        int seq;
        int twin_found = tcr_twin_event_count(EV_SYNC_FOUND);
        int twin_timeouts = tcr_twin_event_count(EV_SYNC_TIMEOUT);
        longint last_bit = tail_last_bit(preambles[r]);
        longint gap;
        longint jump_word;
        longint jump;
        longint first_bit;
        longint positions[$];
        step = $sformatf("loop on, preamble of %0d bits, k_last on lane %0d", preambles[r], last_bit % 8);
        mark_start();

        // LAYOUT
        gap = 8 * (last_bit / 8 + 1 + ACQ_TAIL_RANDOM_WORDS) + ACQ_TAIL_AHEAD - last_bit + longint'(zone_delay[0]) - 1;
        lay_tail(preambles[r], int'(gap), ACQ_TAIL_AHEAD, ACQ_TAIL_OFFSET, ACQ_TAIL_OPEN_WORDS, layout);
        tail_probe_start();

        // READ
        begin_read_at_lead(laid[0], 0, lead_for(TAIL_LEAD_IN, 0), -1, real'(ACQ_TAIL_OFFSET) / 64.0);
        splice_before(laid[1], ACQ_TAIL_SHIFT, data_end_cycle(current_read, laid[1]) + 400, ACQ_TAIL_AHEAD);
        check_tail_detections(layout, ACQ_TAIL_OPEN_WORDS);
        seq = seq_now();
        expect_sector(laid[0], seq);
        expect_sector(laid[1], seq + 1);

        // SECTOR 0'S JUMP
        words = open_loop_words(8 * (current_read.rise + START_DELAY), layout.start_word);
        jump = zero_phase_jump(words, layout.detection[0], current_read.omega);
        jump_word = word_last_tap(layout.detection[0]) + TAIL_JUMP_WORDS;
        jump_positions(current_read.omega, jump_word, jump, word_last_tap(layout.start_word + TAIL_RUN_WORDS +
                       ACQ_TAIL_RANDOM_WORDS - 2) + TAIL_JUMP_WORDS - 1, first_bit, positions);
        $display("%s: k_last %0d, w_s %0d, J_0 %0d/64 bit from ADC word %0d", step, layout.last_bit,
                 layout.start_word, jump >>> 18, jump_word);
        if (jump == 0) fail($sformatf("%s: sector 0's jump is zero; the test misses its case", step));
        check_jump_positions(first_bit, positions, "sector 0's jump without acquisition");

        tail_read_end(twin_found, twin_timeouts);
        reg_check(REG_LOOP_FREQ, 32'(current_read.omega), {"LOOP_FREQ, ", step});
      end
      tail_finish(first_delivered, $size(preambles), tap_compared);
    endtask
