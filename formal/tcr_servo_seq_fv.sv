// Formal harness of the servo sequencer's gate, result and mode rules, with a free sample path and registers.
module tcr_servo_seq_fv
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
#(
    parameter bit CHECK_GATE   = 1'b1,
    parameter bit CHECK_RESULT = 1'b1,
    parameter bit CHECK_MODE   = 1'b1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic        [  ZONE_W-1:0] zone_sel,
    // registers
    input servo_cfg_t                 live,
    input logic                       enable_set,
    input logic                       enable_clear,
    input logic                       search_write,
    // sample path
    input logic                       block_done,
    input logic                       block_qualified,
    input logic signed [   VEC_W-1:0] block_vec_i,
    input logic signed [   VEC_W-1:0] block_vec_q,
    input logic                       sam_found,
    input logic        [    TB_W-1:0] sam_anchor,
    input logic                       search_end,
    input logic                       gray_done,
    input logic        [ TRACK_W-1:0] gray_track,
    input logic        [ WEDGE_W-1:0] gray_wedge,
    input logic                       gray_parity_ok,
    input logic                       field_end,
    // CORDIC
    input logic        [ ANGLE_W-1:0] cordic_phase
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned COUNT_W = MISS_LIMIT_W + 1;
  localparam int unsigned FIELD_END_GAP = 5;
  localparam int unsigned LOW_W = $clog2(RESTART_LOW + 1);
  localparam logic [TB_W-1:0] LOW_SAMPLES = TB_W'(LANES * RESTART_LOW);

  // RESET AT THE FIRST CYCLE
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // DESIGN
  tcr_servo_cfg_if cfg_bus ();
  tcr_servo_ctl_if ctl_bus ();
  tcr_servo_det_if det_bus ();
  tcr_servo_vec_if block_bus ();
  tcr_servo_vec_if cordic_bus ();
  tcr_servo_res_if res_bus ();
  logic            servo_gate;
  logic            enable;

  assign cfg_bus.live         = live;
  assign cfg_bus.enable       = enable;
  assign cfg_bus.enable_set   = enable_set;
  assign cfg_bus.enable_clear = enable_clear;
  assign cfg_bus.search_write = search_write;

  assign det_bus.block_done      = block_done;
  assign det_bus.block_qualified = block_qualified;
  assign det_bus.block_vec_i     = block_vec_i;
  assign det_bus.block_vec_q     = block_vec_q;
  assign det_bus.sam_found       = sam_found;
  assign det_bus.sam_anchor      = sam_anchor;
  assign det_bus.sam_phase       = '0;
  assign det_bus.search_end      = search_end;
  assign det_bus.gray_done       = gray_done;
  assign det_bus.gray_track      = gray_track;
  assign det_bus.gray_wedge      = gray_wedge;
  assign det_bus.gray_parity_ok  = gray_parity_ok;
  assign det_bus.gray_rel_min    = '0;
  assign det_bus.coast_phase     = '0;
  assign det_bus.field_end       = field_end;

  tcr_servo_seq dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .zone_sel  (zone_sel),
      .cfg       (cfg_bus.seq),
      .ctl       (ctl_bus.seq),
      .det       (det_bus.seq),
      .block     (block_bus.source),
      .cordic    (cordic_bus.result_sink),
      .res       (res_bus.seq),
      .servo_gate(servo_gate)
  );

  servo_mode_e       mode;
  logic [EVENTS-1:0] events;

  assign mode   = cfg_bus.mode;
  assign events = cfg_bus.events;

  // CORDIC
  // Every block pair comes back CORDIC_LAT clocks after its request.
  logic [CORDIC_LAT-1:0] cordic_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cordic_pipe <= '0;
    end else begin
      cordic_pipe <= {cordic_pipe[CORDIC_LAT-2:0], block_bus.valid};
    end
  end

  assign cordic_bus.valid     = cordic_pipe[CORDIC_LAT-1];
  assign cordic_bus.tag       = TAG_BLOCK;
  assign cordic_bus.phase     = cordic_phase;
  assign cordic_bus.magnitude = '0;

  // REGISTERS
  // enable_set and enable_clear are the edges of CTRL.enable, and a search
  // write leaves enable set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
    end else if (enable_set) begin
      enable <= 1'b1;
    end else if (enable_clear) begin
      enable <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(enable_set && enable_clear));
      if (enable_set) begin
        assume (!enable);
      end
      if (enable_clear) begin
        assume (enable);
      end
      if (search_write) begin
        assume (!enable_clear && (enable || enable_set));
      end
    end
  end

  // HISTORY
  logic              gate_q;
  servo_mode_e       mode_q;
  logic              clear_q;
  logic [ZONE_W-1:0] zone_q;
  servo_cfg_t        live_q1;
  servo_cfg_t        live_q2;
  logic [  TB_W-1:0] sample_time;  // 8n in clock n

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_q      <= 1'b0;
      mode_q      <= MODE_IDLE;
      clear_q     <= 1'b0;
      zone_q      <= '0;
      live_q1     <= '0;
      live_q2     <= '0;
      sample_time <= '0;
    end else begin
      gate_q      <= servo_gate;
      mode_q      <= mode;
      clear_q     <= enable_clear;
      zone_q      <= zone_sel;
      live_q1     <= live;
      live_q2     <= live_q1;
      sample_time <= sample_time + TB_W'(LANES);
    end
  end

  logic rise;
  logic fall;

  assign rise = servo_gate && !gate_q;
  assign fall = gate_q && !servo_gate;

  // WEDGE
  // The wedge's values are those of live two clocks before its rise clock.
  logic [GATE_LEAD_W-1:0] wedge_lead;
  logic [MISS_LIMIT_W-1:0] wedge_miss_limit;
  logic                   wedge_track;  // TRACK seen with this wedge's gate high
  logic                   wedge_lost;
  logic [AGE_W-1:0]       ref_age;  // clocks since the reference, 0 before it
  logic                   field_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wedge_lead       <= '0;
      wedge_miss_limit <= '0;
      wedge_track      <= 1'b0;
      wedge_lost       <= 1'b0;
      ref_age          <= '0;
      field_seen       <= 1'b0;
    end else begin
      if (rise) begin
        wedge_lead       <= live_q2.gate_lead;
        wedge_miss_limit <= live_q2.miss_limit;
      end
      if (!servo_gate) begin
        wedge_track <= 1'b0;
        wedge_lost  <= 1'b0;
        ref_age     <= '0;
        field_seen  <= 1'b0;
      end else begin
        wedge_track <= (wedge_track && !rise) || mode == MODE_TRACK;
        wedge_lost  <= (wedge_lost && !rise) || events[EV_LOST];
        if (ctl_bus.ref_set) begin
          ref_age <= AGE_W'(1);
        end else if (rise) begin
          ref_age <= '0;
        end else if (ref_age != '0 && ref_age != '1) begin
          ref_age <= ref_age + AGE_W'(1);
        end
        field_seen  <= (field_seen && !rise) || field_end;
      end
    end
  end

  // RESULT IN FLIGHT
  logic             wedge_end;
  logic             wedge_end_q;
  logic             result_waiting;
  logic [AGE_W-1:0] result_age;  // clocks since the wedge end clock W

  assign wedge_end = field_end && !enable_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wedge_end_q <= 1'b0;
    end else begin
      wedge_end_q <= wedge_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || enable_clear) begin
      result_waiting <= 1'b0;
      result_age     <= '0;
    end else if (wedge_end) begin
      result_waiting <= 1'b1;
      result_age     <= AGE_W'(1);
    end else if (result_waiting) begin
      result_waiting <= result_age != AGE_W'(RESULT_LATENCY);
      result_age     <= result_age + AGE_W'(1);
    end
  end

  // SAMPLE PATH
  // Burst D ends once a wedge with the gate high. The phase unit's look-ahead
  // pipeline puts field_end at least FIELD_END_GAP clocks after ref_set, and
  // the field limits keep one result in flight.
  always_comb begin
    if (rst_n && field_end) begin
      assume (servo_gate && ref_age >= AGE_W'(FIELD_END_GAP) && !field_seen);
      assume (!result_waiting);
    end
  end

  // RESTART
  // A request in clock c, or a fall into SEARCH in clock c + 1, starts the
  // count of low clocks. A timeout is seen by its event in c + 1.
  logic             zone_change;
  logic             request;
  logic             restart;
  logic             restart_q;
  logic             low_start;
  logic [AGE_W-1:0] low_age;
  logic [AGE_W-1:0] low_age_q;

  assign zone_change = mode != MODE_IDLE && zone_sel != zone_q;
  assign request = mode != MODE_IDLE && (zone_change || search_write);
  assign restart = !enable_clear && ((enable_set && mode == MODE_IDLE)
      || (request && !(mode == MODE_TRACK && servo_gate)));
  assign low_start = restart_q || events[EV_SEARCH_TIMEOUT] || (fall && mode == MODE_SEARCH);

  always_comb begin
    low_age = '0;
    if (clear_q) begin
      low_age = '0;
    end else if (low_start) begin
      low_age = AGE_W'(1);
    end else if (low_age_q != '0 && low_age_q <= AGE_W'(RESTART_LOW)) begin
      low_age = low_age_q + AGE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      low_age_q <= '0;
    end else begin
      restart_q <= restart;
      low_age_q <= low_age;
    end
  end

  // TRACK RISE TIME
  // R is taken from P in the wedge end clock W, with the wedge's GATE_LEAD,
  // and the gate falls in f = W + 1.
  logic [TB_W-1:0] rise_target;
  logic [TB_W-1:0] fall_time;
  logic [TB_W-1:0] late_diff;
  logic [TB_W-1:0] rise_target_q;
  logic [TB_W-1:0] fall_time_q;
  logic            late_q;
  logic [TB_W-1:0] track_rise_q;
  logic            track_wait;

  assign rise_target = dut.pred[PRED_W-1:PERIOD_FRAC_W] - TB_W'(wedge_lead);
  assign fall_time   = sample_time + TB_W'(LANES);
  assign late_diff   = rise_target - (fall_time + LOW_SAMPLES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_target_q <= '0;
      fall_time_q   <= '0;
      late_q        <= 1'b0;
      track_rise_q  <= '0;
      track_wait    <= 1'b0;
    end else begin
      if (wedge_end) begin
        rise_target_q <= rise_target;
        fall_time_q   <= fall_time;
        late_q        <= late_diff[TB_W-1];
        track_rise_q  <= late_diff[TB_W-1] ? fall_time + LOW_SAMPLES
            : {rise_target[TB_W-1:LANE_W], LANE_W'(0)};
      end
      track_wait <= !servo_gate && mode == MODE_TRACK && (track_wait || fall);
    end
  end

  // MISS RUN
  logic [COUNT_W-1:0] miss_run;
  logic [COUNT_W-1:0] miss_limit;
  logic               lost_due;

  assign miss_limit = wedge_miss_limit == '0 ? COUNT_W'(1) : COUNT_W'(wedge_miss_limit);
  assign lost_due   = {1'b0, miss_run} + (COUNT_W + 1)'(1) >= {1'b0, miss_limit};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_run <= '0;
    end else if (events[EV_SAM_FOUND] || (mode == MODE_SEARCH && mode_q != MODE_SEARCH)) begin
      miss_run <= '0;
    end else if (events[EV_MISS] && miss_run != '1) begin
      miss_run <= miss_run + COUNT_W'(1);
    end
  end

  // GATE
  if (CHECK_GATE) begin : g_gate
    a_fall_after_field_end :
    assert property (@(posedge clk) !rst_n || !wedge_end_q || !servo_gate);

    a_track_rise_time :
    assert property (@(posedge clk) !rst_n || !(rise && mode == MODE_TRACK)
        || (track_wait && sample_time == track_rise_q));

    a_track_rise_due :
    assert property (@(posedge clk) !rst_n
        || !(track_wait && mode == MODE_TRACK && sample_time == track_rise_q) || servo_gate);

    a_restart_low :
    assert property (@(posedge clk) !rst_n || low_age == '0 || low_age > AGE_W'(RESTART_LOW)
        || !servo_gate);

    a_restart_rise :
    assert property (@(posedge clk) !rst_n || low_age != AGE_W'(RESTART_LOW + 1)
        || (servo_gate && mode == MODE_SEARCH));
  end

  // RESULTS
  if (CHECK_RESULT) begin : g_result
    a_result_track :
    assert property (@(posedge clk) !rst_n || !wedge_end || mode == MODE_TRACK);

    a_deliver_time :
    assert property (@(posedge clk) !rst_n || res_bus.deliver
        == (result_waiting && result_age == AGE_W'(RESULT_LATENCY - 1) && !enable_clear));

    a_result_time :
    assert property (@(posedge clk) !rst_n
        || events[EV_RESULT] == (result_waiting && result_age == AGE_W'(RESULT_LATENCY)));

    a_track_wedge_result :
    assert property (@(posedge clk) !rst_n || !(fall && wedge_track) || wedge_end_q || clear_q);

    a_quiet_after_clear :
    assert property (@(posedge clk) !rst_n || !clear_q || (events == '0 && !res_bus.deliver));
  end

  // MODE
  if (CHECK_MODE) begin : g_mode
    a_track_kept :
    assert property (@(posedge clk) !rst_n || !(gate_q && mode_q == MODE_TRACK)
        || (servo_gate && mode == MODE_TRACK) || wedge_end_q || clear_q);

    a_lost_with_miss :
    assert property (@(posedge clk) !rst_n || !events[EV_LOST] || events[EV_MISS]);

    a_lost_at_limit :
    assert property (@(posedge clk) !rst_n || !events[EV_MISS] || events[EV_LOST] == lost_due);

    a_lost_search :
    assert property (@(posedge clk) !rst_n || !(fall && wedge_lost && !clear_q)
        || mode == MODE_SEARCH);
  end

  // HELPERS FOR THE INDUCTION
  // The sequencer's timing state follows P from the commit on, and stays with
  // the values of the wedge end while the gate is low in TRACK.
  logic [TB_W-1:0] since_fall;
  logic [TB_W-1:0] rise_span;  // fall to rise, when not late
  logic            waiting;

  assign since_fall = sample_time - fall_time_q;
  assign rise_span  = track_rise_q - fall_time_q;
  assign waiting    = dut.wait_track;

  if (CHECK_GATE || CHECK_MODE) begin : g_helpers
    h_timebase :
    assert property (@(posedge clk) !rst_n || (dut.timebase == sample_time
        && sample_time[LANE_W-1:0] == '0
        && dut.timebase_next == sample_time + TB_W'(LANES)));

    h_gate_state :
    assert property (@(posedge clk) !rst_n || (servo_gate
        ? (mode != MODE_IDLE && dut.low_count == '0 && !dut.wait_search && !dut.wait_track)
        : (!(dut.wait_search && dut.wait_track)
           && (!dut.wait_search || mode == MODE_SEARCH)
           && (!dut.wait_track || mode == MODE_TRACK)
           && (mode == MODE_IDLE || dut.wait_search || dut.wait_track))));

    h_placed :
    assert property (@(posedge clk) !rst_n || !(dut.placed && servo_gate)
        || (mode == MODE_TRACK && dut.decided));

    h_search_wedge :
    assert property (@(posedge clk) !rst_n || !servo_gate || (dut.wedge_mode == MODE_TRACK
        ? mode == MODE_TRACK
        : (dut.wedge_mode == MODE_SEARCH && !dut.window_armed && dut.close_pipe == '0
           && !dut.stage1_miss && !dut.stage2_miss && (mode == MODE_TRACK || !dut.placed))));

    h_low_decisions :
    assert property (@(posedge clk) !rst_n || servo_gate || (!dut.window_armed
        && dut.close_pipe == '0 && !dut.stage1_found && !dut.stage1_miss && !dut.stage2_found
        && !dut.stage2_miss));

    h_decided_window :
    assert property (@(posedge clk) !rst_n || ((!dut.decided || !dut.window_armed)
        && (dut.close_pipe == '0 || (!dut.window_armed
            && (dut.close_pipe & (dut.close_pipe - 1'b1)) == '0))
        && (ref_age < AGE_W'(2) || !servo_gate || dut.close_pipe == '0)));

    h_low_count :
    assert property (@(posedge clk) !rst_n || dut.low_count < LOW_W'(RESTART_LOW));

    h_lead :
    assert property (@(posedge clk) !rst_n || ((rise || wedge_lead == dut.wedge_cfg.gate_lead)
        && live_q1 == dut.live_early));

    h_restart :
    assert property (@(posedge clk) !rst_n || low_age == '0 || low_age > AGE_W'(RESTART_LOW)
        || (mode == MODE_SEARCH && !servo_gate && dut.wait_search && !dut.wait_track
            && AGE_W'(dut.low_count) == AGE_W'(RESTART_LOW) - low_age));

    h_decided :
    assert property (@(posedge clk) !rst_n || ref_age == '0 || !servo_gate || (dut.placed
        && dut.decided && !dut.stage1_found && !dut.stage1_miss && !dut.stage2_found
        && !dut.stage2_miss));

  end

  if (CHECK_GATE) begin : g_gate_helpers
    h_settled :
    assert property (@(posedge clk) !rst_n || ref_age == '0 || !servo_gate
        || (dut.rise_target == rise_target
            && (ref_age == AGE_W'(1)
                || (dut.rise_before == {rise_target[TB_W-1:LANE_W], LANE_W'(0)} - TB_W'(LANES)
                    && dut.late_base == rise_target - TB_W'(LANES * (1 + RESTART_LOW) - 1)))));

    h_wait :
    assert property (@(posedge clk) !rst_n || !waiting
        || (mode == MODE_TRACK && !servo_gate && (track_wait || fall) && !dut.wait_search
            && dut.decided && !dut.stage1_found && !dut.stage1_miss && !dut.stage2_found
            && !dut.stage2_miss
            && dut.late == late_q && dut.rise_target == rise_target_q
            && dut.rise_before == {rise_target_q[TB_W-1:LANE_W], LANE_W'(0)} - TB_W'(LANES)
            && rise_target_q == rise_target
            && track_rise_q == (late_q ? fall_time_q + LOW_SAMPLES
                                       : {rise_target_q[TB_W-1:LANE_W], LANE_W'(0)})
            && dut.rise_match == (sample_time == dut.rise_before)));

    h_wait_low :
    assert property (@(posedge clk) !rst_n || !waiting || dut.low_count == '0
        || since_fall == TB_W'(LANES) * (TB_W'(RESTART_LOW - 1) - TB_W'(dut.low_count)));

    h_wait_late :
    assert property (@(posedge clk) !rst_n || !waiting || !late_q
        || since_fall == TB_W'(LANES) * (TB_W'(RESTART_LOW - 1) - TB_W'(dut.low_count)));

    h_wait_due :
    assert property (@(posedge clk) !rst_n || !waiting || late_q
        || (rise_span >= LOW_SAMPLES && since_fall < rise_span));

    h_track_wait :
    assert property (@(posedge clk) !rst_n || !track_wait || mode != MODE_TRACK || waiting
        || servo_gate);
  end

  // The miss count is the sequencer's own, one clock after the events.
  logic [COUNT_W-1:0] miss_now;
  logic [ MISS_W-1:0] miss_held;

  always_comb begin
    miss_now = miss_run;
    if (events[EV_SAM_FOUND] || (mode == MODE_SEARCH && mode_q != MODE_SEARCH)) begin
      miss_now = '0;
    end else if (events[EV_MISS] && miss_run != '1) begin
      miss_now = miss_run + COUNT_W'(1);
    end
    miss_held = miss_now > COUNT_W'({MISS_W{1'b1}}) ? '1 : MISS_W'(miss_now);
  end

  if (CHECK_MODE) begin : g_mode_helpers
    h_misses :
    assert property (@(posedge clk) !rst_n || (dut.misses == miss_held
        && (mode != MODE_SEARCH || miss_now == '0)
        && (rise || wedge_miss_limit == dut.wedge_cfg.miss_limit)));

    h_lost :
    assert property (@(posedge clk) !rst_n || !servo_gate || !(wedge_lost || events[EV_LOST])
        || dut.search_after);

    h_miss_pending :
    assert property (@(posedge clk) !rst_n || !(dut.stage1_miss || dut.stage2_miss)
        || (dut.misses_next == (dut.misses == '1 ? dut.misses : dut.misses + MISS_W'(1))
            && dut.miss_lost == (dut.misses_next >= dut.miss_limit)
            && servo_gate && dut.wedge_mode == MODE_TRACK && mode == MODE_TRACK
            && !dut.stage1_found && !dut.stage2_found));
  end

endmodule
