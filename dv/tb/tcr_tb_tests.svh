    function automatic longint test_budget(string name);
      case (name)
        "single_sector": return 20_000;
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

    task automatic test_mark_window_end();
      int sector;
      int low = 0;
      int high = int'(SYNC_WINDOW_RESET);
      int seq;
      bit found;
      longint mark_end;
      bring_up();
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
        schedule_fall(data_end_cycle(current_read, laid[0]) + longint'(offsets[i]));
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
        wait_until_cycle(request - 60);
        write_stream(land - 24, i % 4);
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
      expect_zone_error_at(data_end_cycle(current_read, laid[0]) + 8);

      step = "zone made invalid during a sector";
      lay_sectors(2);
      begin_read(laid[0], 0, phase_q);
      seq = seq_now();
      expect_sector(laid[0], seq);
      wait_until_cycle(data_end_cycle(current_read, laid[0]) - 400);
      set_zone_valid(16'h0002);
      end_read_after(laid[1]);
      expect_zone_error_at(data_end_cycle(current_read, laid[0]) + 8);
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
    // The scoreboard checks each first beat against c(k_last) + L from the
    // read geometry; here reads vary the phase, the rise cycle and the gaps.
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
        if (expect_by_seq.exists(seq) && delivered[i].first_cycle - expect_by_seq[seq].last_tap != LATENCY)
          fail($sformatf("seq %0d: first beat %0d cycles after the last-tap cycle", seq,
                         delivered[i].first_cycle - expect_by_seq[seq].last_tap));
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
    endtask

    task automatic run_test();
      case (test_name)
        "single_sector": test_single_sector();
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
        default: $fatal(1, "unknown test %s", test_name);
      endcase
    endtask
