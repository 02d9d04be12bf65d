// Unit testbench of the servo sequencer.
module tcr_servo_seq_tb;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  localparam int unsigned CELL = 8;  // samples per cell of the test zone
  localparam int unsigned PERIOD = 32000;  // samples
  localparam int unsigned BLOCK_CLOCKS = BLOCK_CELLS * CELL / LANES;
  localparam int unsigned FIELD_CLOCKS = 230;  // SAM window end to burst D's end
  localparam logic [ANGLE_W-1:0] GRID_THETA = 16'h1234;
  localparam int unsigned TIMEOUT_CLOCKS = 200_000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [ZONE_W-1:0] zone_sel = '0;
  logic servo_gate;

  tcr_servo_cfg_if cfg_bus ();
  tcr_servo_ctl_if ctl_bus ();
  tcr_servo_det_if det_bus ();
  tcr_servo_vec_if block_vec ();
  tcr_servo_vec_if cordic_out ();
  tcr_servo_res_if res_bus ();

  tcr_servo_seq dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .zone_sel  (zone_sel),
      .cfg       (cfg_bus.seq),
      .ctl       (ctl_bus.seq),
      .det       (det_bus.seq),
      .block     (block_vec.source),
      .cordic    (cordic_out.result_sink),
      .res       (res_bus.seq),
      .servo_gate(servo_gate)
  );

  always #5 clk = ~clk;

  // LIVE CONFIGURATION
  servo_cfg_t live;

  initial begin
    live              = '0;
    live.freq         = FREQ_W'((1 << PHASE_FRAC_W) / CELL);
    live.period       = PERIOD_W'(PERIOD << PERIOD_FRAC_W);
    live.pad          = 16;
    live.burst        = 32;
    live.gap          = 8;
    live.sam_pattern  = 16'hF1A4;
    live.wedge_count  = 256;
    live.qual_thr     = 8000;
    live.qual_count   = 4;
    live.sam_errors   = 1;
    live.sam_search   = 64;
    live.sam_tol      = 64;
    live.miss_limit   = 3;
    live.search_limit = 1024;
    live.gate_lead    = 2048;
  end

  always_comb begin
    cfg_bus.live      = live;
    cfg_bus.live.zone = zone_sel;
  end

  // SCHEDULE
  // Detections are queued by clock number and driven in that clock.
  int n = 0;
  bit sched_enable_set[int];
  bit sched_enable_clear[int];
  bit sched_block[int];
  longint sched_sam[int];  // anchor
  int sched_gray[int];  // wedge number
  bit sched_field_end[int];
  bit sched_search_end[int];
  int sched_cordic[int];

  always @(posedge clk) begin
    if (rst_n) n <= n + 1;
  end

  always @(negedge clk) begin
    cfg_bus.enable_set      <= sched_enable_set.exists(n);
    cfg_bus.enable_clear    <= sched_enable_clear.exists(n);
    cfg_bus.search_write    <= 1'b0;
    cfg_bus.enable          <= 1'b1;
    det_bus.block_done      <= sched_block.exists(n);
    det_bus.block_qualified <= 1'b1;
    det_bus.block_vec_i     <= VEC_W'(1000);
    det_bus.block_vec_q     <= VEC_W'(-200);
    det_bus.sam_found       <= sched_sam.exists(n);
    det_bus.sam_anchor      <= sched_sam.exists(n) ? TB_W'(sched_sam[n]) : '0;
    det_bus.sam_phase       <= 36'h0_0123_4567;
    det_bus.search_end      <= sched_search_end.exists(n);
    det_bus.gray_done       <= sched_gray.exists(n);
    det_bus.gray_track      <= 20'h12345;
    det_bus.gray_wedge      <= sched_gray.exists(n) ? WEDGE_W'(sched_gray[n]) : '0;
    det_bus.gray_parity_ok  <= 1'b1;
    det_bus.gray_rel_min    <= 8'd77;
    det_bus.coast_phase     <= 36'h0_0abc_def0;
    det_bus.field_end       <= sched_field_end.exists(n);
    cordic_out.valid        <= sched_cordic.exists(n);
    cordic_out.tag          <= TAG_BLOCK;
    cordic_out.phase        <= GRID_THETA;
    cordic_out.magnitude    <= '0;
  end

  // MONITOR
  int last_rise = -1;
  int last_fall = -1;
  int last_rise_next = -1;
  int last_grid_set = -1;
  int last_grid_drop = -1;
  int last_ref_set = -1;
  int last_disarm = -1;
  int last_deliver = -1;
  int last_wedge_valid = -1;
  int last_event[EVENTS];
  int event_count[EVENTS];
  logic gate_prev = 1'b0;
  servo_wedge_t last_wedge;
  int errors = 0;

  initial begin
    for (int e = 0; e < EVENTS; e++) begin
      last_event[e]  = -1;
      event_count[e] = 0;
    end
  end

  // Sampled at the edge that ends each clock, so n is still that clock's number.
  always @(posedge clk) begin
    if (rst_n) begin
      if (ctl_bus.timebase != TB_W'(LANES * n)) begin
        $error("clock %0d: timebase %0d", n, ctl_bus.timebase);
        errors++;
      end
      if (servo_gate && !gate_prev) last_rise = n;
      if (!servo_gate && gate_prev) last_fall = n;
      gate_prev = servo_gate;
      if (ctl_bus.rise_next) last_rise_next = n;
      if (ctl_bus.grid_set) last_grid_set = n;
      if (ctl_bus.grid_drop) last_grid_drop = n;
      if (ctl_bus.ref_set) last_ref_set = n;
      if (ctl_bus.sam_disarm) last_disarm = n;
      if (res_bus.deliver) last_deliver = n;
      if (res_bus.wedge_valid) begin
        last_wedge_valid = n;
        last_wedge = res_bus.wedge;
      end
      for (int e = 0; e < EVENTS; e++) begin
        if (cfg_bus.events[e]) begin
          last_event[e] = n;
          event_count[e]++;
        end
      end
      if (block_vec.valid) sched_cordic[n+CORDIC_LAT] = 1;
    end
  end

  task automatic check(string what, longint got, longint want);
    if (got != want) begin
      $error("%s: got %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  task automatic wait_clock(int k);
    while (n < k) @(negedge clk);
  endtask

  task automatic wait_rise(output int r);
    int start = last_rise;
    while (last_rise == start) @(negedge clk);
    r = last_rise;
  endtask

  // SCENARIO
  int r0, r1, r2, r3, r4, r5, r6, r7, r8, r9, r10;
  int d, w, cx, e3, results, sams;
  longint a0, a1, p2, p3, a4, rise_target;

  // Four qualified blocks from the given clock on, returns the grid_set clock.
  function automatic int qualify(int first);
    for (int b = 0; b < 4; b++) begin
      sched_block[first+BLOCK_CLOCKS*b] = 1;
    end
    return first + BLOCK_CLOCKS * 3 + GRID_LATENCY - BLOCK_LAT;
  endfunction

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    sched_enable_set[3] = 1;

    // SEARCH rise after the enable, blocks, grid and SAM
    wait_rise(r0);
    check("search rise", r0, 3 + RESTART_LOW + 1);
    check("rise_next", last_rise_next, r0 - 1);
    check("mode", cfg_bus.mode, MODE_SEARCH);
    for (int b = 0; b < 6; b++) begin
      sched_block[r0+BLOCK_CLOCKS*(b+1)-1+BLOCK_LAT] = 1;
    end
    e3 = r0 + BLOCK_CLOCKS * 4 - 1;
    d = e3 + 40;
    a0 = longint'(LANES) * d + 3;
    sched_sam[d+SAM_DET_LAT] = a0;
    sched_gray[d+30] = 5;
    w = d + FIELD_CLOCKS;
    sched_field_end[w] = 1;
    wait_clock(w + RESULT_LATENCY + 2);
    check("grid_set", last_grid_set, e3 + GRID_LATENCY);
    check("grid_delta", ctl_bus.grid_delta, {GRID_THETA, 10'b0});
    check("sam found", last_event[EV_SAM_FOUND], d + SAM_LATENCY);
    check("ref_set", last_ref_set, d + SAM_LATENCY);
    check("fall", last_fall, w + 1);
    check("wedge_valid", last_wedge_valid, w + 1);
    check("deliver", last_deliver, w + RESULT_LATENCY - 1);
    check("evt_result", last_event[EV_RESULT], w + RESULT_LATENCY);
    check("mode 0", last_wedge.mode, MODE_SEARCH);
    check("found 0", last_wedge.found, 1);
    check("anchor 0", last_wedge.anchor, a0);
    check("interval 0", last_wedge.interval, 0);
    check("wedge 0", last_wedge.wedge, 5);
    check("period", cfg_bus.period_est, PERIOD << PERIOD_FRAC_W);
    check("expected", cfg_bus.expected, 5);

    // first TRACK wedge, found 4 samples late
    rise_target = a0 + PERIOD - live.gate_lead;
    wait_rise(r1);
    check("track rise 1", r1, rise_target / LANES);
    check("pred_anchor 1", ctl_bus.pred_anchor, a0 + PERIOD);
    a1 = a0 + PERIOD + 4;
    d = int'((a1 + 4) / LANES);
    sched_sam[d+SAM_DET_LAT] = a1;
    sched_gray[d+30] = 7;
    w = d + FIELD_CLOCKS;
    sched_field_end[w] = 1;
    wait_clock(w + RESULT_LATENCY + 2);
    check("sam found 1", last_event[EV_SAM_FOUND], d + SAM_LATENCY);
    check("deliver 1", last_deliver, w + RESULT_LATENCY - 1);
    check("mode 1", last_wedge.mode, MODE_TRACK);
    check("interval 1", last_wedge.interval, PERIOD + 4);
    check("mismatch 1", last_wedge.wedge_mismatch, 1);
    check("period 1", cfg_bus.period_est, (PERIOD + 4) << PERIOD_FRAC_W);
    check("expected 1", cfg_bus.expected, 6);

    // second TRACK wedge missed, with a long gate lead that makes the next rise late
    live.gate_lead = 31000;
    p2 = a1 + PERIOD + 4;
    wait_rise(r2);
    check("track rise 2", r2, (p2 - 2048) / LANES);
    check("coast sample 2", ctl_bus.coast_sample, p2);
    cx = int'((p2 + live.sam_tol + CLOSE_MARGIN) / LANES);
    w = cx + FIELD_CLOCKS;
    sched_field_end[w] = 1;
    wait_clock(w + 2);
    check("disarm 2", last_disarm, cx + SAM_DET_LAT);
    check("miss 2", last_event[EV_MISS], cx + SAM_LATENCY);
    check("ref_set 2", last_ref_set, cx + SAM_LATENCY);
    check("ref_phase 2", ctl_bus.ref_phase, 36'h0_0abc_def0);
    check("coasted 2", last_wedge.coasted, 1);
    check("anchor 2", last_wedge.anchor, p2);
    check("wedge 2", last_wedge.wedge, 7);
    check("misses 2", cfg_bus.misses, 1);

    // late rise, zone change with the gate high, then SEARCH from the fall
    wait_rise(r3);
    check("late rise 3", r3, w + 1 + RESTART_LOW);
    check("late event 3", last_event[EV_LATE_GATE], r3);
    live.gate_lead = 2048;
    live.search_limit = 1;
    p3 = p2 + PERIOD + 4;
    check("coast sample 3", ctl_bus.coast_sample, p3);
    wait_clock(r3 + 10);
    zone_sel = 4'd3;
    cx = int'((p3 + live.sam_tol + CLOSE_MARGIN) / LANES);
    w = cx + FIELD_CLOCKS;
    sched_field_end[w] = 1;
    wait_clock(w + 2);
    check("zone event 3", last_event[EV_ZONE_CHANGE], r3 + 11);
    check("miss 3", last_event[EV_MISS], cx + SAM_LATENCY);
    check("zone change 3", last_wedge.zone_change, 1);
    check("lost 3", last_wedge.lost, 0);
    check("mode after 3", cfg_bus.mode, MODE_SEARCH);
    check("misses after 3", cfg_bus.misses, 0);

    // SEARCH rise from the fall, timeout after 64 clocks
    wait_rise(r4);
    check("search rise 4", r4, w + 1 + RESTART_LOW);
    check("snapshot zone 4", ctl_bus.cfg.zone, 3);
    wait_rise(r5);
    check("timeout 4", last_event[EV_SEARCH_TIMEOUT], r4 + 64);
    check("timeout fall 4", last_fall, r4 + 64);
    check("timeout rise 4", r5, r4 + 64 + RESTART_LOW);
    check("result count", event_count[EV_RESULT], 4);

    // enable clear
    sched_enable_clear[r5+10] = 1;
    wait_clock(r5 + 20);
    check("clear fall", last_fall, r5 + 11);
    check("idle", cfg_bus.mode, MODE_IDLE);

    // search end drops the grid, blocks up to its clock are not counted
    live.search_limit = 0;
    live.miss_limit = 2;
    sched_enable_set[r5+30] = 1;
    wait_rise(r6);
    check("search rise 6", r6, r5 + 30 + RESTART_LOW + 1);
    d = qualify(r6 + BLOCK_CLOCKS + BLOCK_LAT - 1) + 100;
    sched_search_end[d+SAM_DET_LAT] = 1;
    sched_block[d+SAM_DET_LAT] = 1;
    sched_block[d+BLOCK_LAT] = 1;
    e3 = qualify(d + BLOCK_LAT + 4);
    wait_clock(e3 + 2);
    check("grid drop 6", last_grid_drop, d + SAM_DET_LAT);
    check("grid set 6", last_grid_set, e3);

    // zone change one clock before evt_sam_found restarts SEARCH and drops the SAM
    d = e3 + 40;
    sched_sam[d+SAM_DET_LAT] = longint'(LANES) * d;
    sams = event_count[EV_SAM_FOUND];
    wait_clock(d + SAM_LATENCY - 1);
    zone_sel = 4'd5;
    wait_rise(r7);
    check("restart rise 7", r7, d + SAM_LATENCY - 1 + RESTART_LOW + 1);
    check("dropped SAM 7", event_count[EV_SAM_FOUND], sams);
    check("zone event 7", last_event[EV_ZONE_CHANGE], d + SAM_LATENCY);
    check("mode 7", cfg_bus.mode, MODE_SEARCH);

    // zone change with evt_sam_found lets the wedge finish, SEARCH from the fall
    d = qualify(r7 + BLOCK_CLOCKS + BLOCK_LAT - 1) + 40;
    sched_sam[d+SAM_DET_LAT] = longint'(LANES) * d;
    sched_gray[d+30] = 9;
    w = d + FIELD_CLOCKS;
    sched_field_end[w] = 1;
    wait_clock(d + SAM_LATENCY);
    zone_sel = 4'd6;
    wait_rise(r8);
    check("sam found 7", last_event[EV_SAM_FOUND], d + SAM_LATENCY);
    check("search rise 8", r8, w + 1 + RESTART_LOW);
    check("zone change 7", last_wedge.zone_change, 1);
    check("zone 7", last_wedge.zone, 5);
    check("held after 7", cfg_bus.expected_held, 0);
    wait_clock(w + RESULT_LATENCY + 1);
    check("result 7", last_event[EV_RESULT], w + RESULT_LATENCY);

    // found, then two misses reach MISS_LIMIT 2
    d = qualify(r8 + BLOCK_CLOCKS + BLOCK_LAT - 1) + 40;
    a4 = longint'(LANES) * d + 5;
    sched_sam[d+SAM_DET_LAT] = a4;
    sched_gray[d+30] = 10;
    sched_field_end[d+FIELD_CLOCKS] = 1;
    wait_rise(r9);
    check("track rise 9", r9, (a4 + PERIOD - 2048) / LANES);
    cx = int'((a4 + PERIOD + live.sam_tol + CLOSE_MARGIN) / LANES);
    sched_field_end[cx+FIELD_CLOCKS] = 1;
    wait_rise(r10);
    check("miss 9", last_event[EV_MISS], cx + SAM_LATENCY);
    check("lost 9", last_event[EV_LOST], -1);
    check("wedge 9", last_wedge.wedge, 11);
    check("track rise 10", r10, (a4 + 2 * PERIOD - 2048) / LANES);
    cx = int'((a4 + 2 * PERIOD + live.sam_tol + CLOSE_MARGIN) / LANES);
    w = cx + FIELD_CLOCKS;
    sched_field_end[w] = 1;
    results = event_count[EV_RESULT];
    sched_enable_clear[w+20] = 1;
    wait_clock(w + RESULT_LATENCY + 10);
    check("miss 10", last_event[EV_MISS], cx + SAM_LATENCY);
    check("lost 10", last_event[EV_LOST], cx + SAM_LATENCY);
    check("lost flag 10", last_wedge.lost, 1);
    check("wedge 10", last_wedge.wedge, 12);
    check("search rise 10", last_rise, w + 1 + RESTART_LOW);
    check("clear fall 10", last_fall, w + 21);
    check("dropped result 10", event_count[EV_RESULT], results);

    $display("servo_seq: %0d errors", errors);
    if (errors != 0) $error("servo_seq unit test failed");
    $finish;
  end

  initial begin
    #(TIMEOUT_CLOCKS * 10 * 10);
    $error("testbench timeout");
    $finish;
  end

endmodule
