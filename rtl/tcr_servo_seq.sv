// Servo sequencer: modes, gate, grid, SAM decisions, wedge timing and results.
module tcr_servo_seq
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                        [ZONE_W-1:0] zone_sel,
           tcr_servo_cfg_if.seq                      cfg,
           tcr_servo_ctl_if.seq                      ctl,
           tcr_servo_det_if.seq                      det,
           tcr_servo_vec_if.source                   block,
           tcr_servo_vec_if.result_sink              cordic,
           tcr_servo_res_if.seq                      res,
    output logic                                     servo_gate
);

  localparam int unsigned QUAL_COUNT_MIN = 2;
  localparam int unsigned QUAL_COUNT_MAX = 8;
  localparam int unsigned LOW_W = $clog2(RESTART_LOW + 1);
  localparam int unsigned RUN_W = $clog2(QUAL_COUNT_MAX + 1);
  localparam int unsigned GRID_WAIT = GRID_LATENCY - BLOCK_LAT;
  localparam int unsigned GRID_CNT_W = $clog2(GRID_WAIT + 1);
  localparam int unsigned BLANK_W = $clog2(BLOCK_LAT + 1);
  localparam int unsigned RESULT_CNT_W = $clog2(RESULT_LATENCY);
  localparam int unsigned TIMER_W = SEARCH_LIMIT_W + SEARCH_UNIT_W;
  localparam int unsigned DECIDE_LAT = SAM_LATENCY - SAM_DET_LAT;
  localparam int unsigned LATE_OFFSET = LANES * (1 + RESTART_LOW) - 1;
  localparam int unsigned CLOSE_OFFSET = CLOSE_MARGIN - (LANES - 1);
  localparam int unsigned WEDGE_CNT_W = WEDGE_W + 1;
  localparam int unsigned RESULT_ANCHOR_W = 32;

  // The decision pipeline has one capture, one compute and one commit stage.
  if (DECIDE_LAT != 3) begin : g_decide_lat_check
    $error("decision pipeline assumes SAM_LATENCY - SAM_DET_LAT = 3");
  end

  typedef enum logic [1:0] {
    GRID_IDLE,
    GRID_PENDING,
    GRID_ACTIVE
  } grid_state_e;

  // TIMEBASE
  logic [TB_W-1:0] timebase;
  logic [TB_W-1:0] timebase_next;  // first sample of the next clock

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timebase      <= '0;
      timebase_next <= TB_W'(LANES);
    end else begin
      timebase      <= timebase_next;
      timebase_next <= timebase_next + TB_W'(LANES);
    end
  end

  assign cfg.timebase = timebase;
  assign ctl.timebase = timebase;

  // MODE AND GATE STATE
  servo_mode_e mode;
  logic gate;
  logic [LOW_W-1:0] low_count;  // clocks before the first allowed rise_next
  logic wait_search;
  logic wait_track;
  logic search_after;  // SEARCH from the fall
  logic late;  // the next TRACK rise is late
  logic [ZONE_W-1:0] zone_prev;

  // WEDGE STATE
  servo_mode_e wedge_mode;  // mode at the rise
  servo_cfg_t wedge_cfg;
  logic search_rules;
  logic [TB_W-1:0] coast_sample;
  logic [TB_W-1:0] pred_anchor;
  logic [BLANK_W-1:0] block_blank;
  logic [BLANK_W-1:0] sam_blank;
  logic [TIMER_W-1:0] timer;
  logic timer_on;
  grid_state_e grid_state;
  logic [GRID_CNT_W-1:0] grid_count;
  logic [RUN_W-1:0] run_count;
  logic window_armed;
  logic [SAM_DET_LAT-1:0] close_pipe;
  logic decided;  // SAM taken or window closed
  logic found;  // found wedge committed
  logic placed;  // wedge phase reference sent

  // TIMING STATE
  logic [PERIOD_W-1:0] period;  // T
  logic [PRED_W-1:0] pred;  // P
  logic [TB_W-1:0] pred_sample;  // floor(P)
  logic [TB_W-1:0] rise_target;  // R
  logic [TB_W-1:0] rise_before;  // first sample of the clock before R's clock
  logic [TB_W-1:0] late_base;
  logic [TB_W-1:0] close_base;
  logic [TB_W-1:0] close_limit;
  logic [TB_W-1:0] anchor_prev;
  logic prev_found;
  logic [MISS_W-1:0] misses;
  logic expected_held;
  logic [WEDGE_W-1:0] expected;

  // DECISION PIPELINE
  logic stage1_found;
  logic stage1_miss;
  logic stage2_found;
  logic stage2_miss;
  logic commit_found;
  logic commit_miss;
  logic [TB_W-1:0] anchor;
  logic [RESULT_ANCHOR_W-1:0] interval;
  logic [CELL_PHASE_W-1:0] phase_hold;
  logic [MISS_W-1:0] misses_next;
  logic miss_lost;
  logic [PERIOD_W-1:0] period_next;
  logic [PRED_W-1:0] pred_next;
  logic [PRED_W-1:0] pred_found_next;
  logic [PRED_W-1:0] pred_miss_next;

  assign pred_sample = pred[PRED_W-1:PERIOD_FRAC_W];

  // REQUESTS
  logic active;
  logic clear;
  logic zone_change;
  logic timeout;
  logic request;
  logic start;
  logic defer;
  logic restart;
  logic wedge_reset;

  assign active = mode != MODE_IDLE;
  assign clear = cfg.enable_clear;
  assign zone_change = active && zone_sel != zone_prev;
  assign timeout = mode == MODE_SEARCH && gate && timer_on && timer == '0;
  assign request = active && (zone_change || cfg.search_write || timeout);
  assign start = cfg.enable_set && !active;

  // In TRACK with the gate high the wedge runs to its end and SEARCH follows
  // from the fall.
  assign defer = !clear && request && mode == MODE_TRACK && gate;
  assign restart = !clear && (start || (request && !(mode == MODE_TRACK && gate)));
  assign wedge_reset = clear || restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zone_prev <= '0;
    end else begin
      zone_prev <= zone_sel;
    end
  end

  // DETECTIONS
  logic take_block;
  logic take_sam;
  logic take_search_end;
  logic take_gray;
  logic take_field_end;
  logic decide_miss;
  logic sam_seen;
  logic search_end_seen;

  assign take_block = det.block_done && gate && block_blank == '0 && grid_state == GRID_IDLE
      && !wedge_reset;
  assign sam_seen = det.sam_found && gate && sam_blank == '0 && !decided
      && (wedge_mode == MODE_SEARCH || window_armed || close_pipe != '0);
  assign search_end_seen = det.search_end && gate && sam_blank == '0 && !decided
      && wedge_mode == MODE_SEARCH && grid_state == GRID_ACTIVE;
  assign take_sam = sam_seen && !wedge_reset;
  assign take_search_end = search_end_seen && !wedge_reset;
  assign take_gray = det.gray_done && gate && found && !clear;
  assign take_field_end = det.field_end && gate && placed && !clear;

  // A miss is decided once every window that ends up to the close clock has
  // had its detection.
  assign decide_miss = close_pipe[SAM_DET_LAT-1] && !decided && !take_sam && !clear;

  // TIME COMPARES
  logic            rise_due;
  logic            rise_next;
  logic            rise_match;
  logic            close_now;
  logic [TB_W-1:0] coast_diff;
  logic [TB_W-1:0] close_diff;
  logic [TB_W-1:0] late_diff;

  // The compare is registered from the next clock's timebase. rise_before
  // settles two clocks after a commit, long before the fall that arms it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_match <= 1'b0;
    end else begin
      rise_match <= timebase_next == rise_before;
    end
  end
  assign rise_due = active && !gate && low_count == '0
      && (wait_search || (wait_track && (late || rise_match)));
  assign rise_next = rise_due && !clear && !request;

  assign coast_diff = pred_sample - timebase_next;
  assign close_diff = timebase - close_limit;
  assign close_now = window_armed && !close_diff[TB_W-1];
  assign late_diff = timebase - late_base;

  // MODE AND GATE
  logic enter_search;

  assign enter_search = restart || (take_field_end && (search_after || defer));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mode         <= MODE_IDLE;
      gate         <= 1'b0;
      low_count    <= '0;
      wait_search  <= 1'b0;
      wait_track   <= 1'b0;
      search_after <= 1'b0;
      late         <= 1'b0;
    end else if (restart) begin
      mode        <= MODE_SEARCH;
      gate        <= 1'b0;
      low_count   <= LOW_W'(RESTART_LOW - 1);
      wait_search <= 1'b1;
      wait_track  <= 1'b0;
    end else begin
      if (low_count != '0) begin
        low_count <= low_count - LOW_W'(1);
      end
      if (defer || (commit_miss && miss_lost)) begin
        search_after <= 1'b1;
      end
      if (commit_found) begin
        mode <= MODE_TRACK;
      end
      if (rise_next) begin
        gate        <= 1'b1;
        wait_search <= 1'b0;
        wait_track  <= 1'b0;
      end
      if (take_field_end) begin
        gate         <= 1'b0;
        low_count    <= LOW_W'(RESTART_LOW - 1);
        search_after <= 1'b0;
        wait_search  <= enter_search;
        wait_track   <= !enter_search;
        late         <= !late_diff[TB_W-1];
        if (enter_search) begin
          mode <= MODE_SEARCH;
        end
      end
    end
  end

  assign servo_gate = gate;
  assign cfg.mode   = mode;
  assign cfg.gate   = gate;

  // WEDGE SNAPSHOT
  // The values are taken two clocks before the rise clock. The extra register
  // keeps the zone mux and the APB writes off the sample path's lane phases.
  servo_cfg_t live_early;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_early <= '0;
    end else begin
      live_early <= cfg.live;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wedge_cfg    <= '0;
      wedge_mode   <= MODE_IDLE;
      search_rules <= 1'b0;
      coast_sample <= '0;
      pred_anchor  <= '0;
      close_limit  <= '0;
    end else if (rise_next) begin
      wedge_cfg    <= live_early;
      wedge_mode   <= mode;
      search_rules <= mode == MODE_SEARCH;
      coast_sample <= coast_diff[TB_W-1] ? timebase_next : pred_sample;
      pred_anchor  <= pred_sample;
      close_limit  <= close_base + TB_W'(live_early.sam_tol);
    end
  end

  // The sample path takes the rise without the requests of this clock, which
  // arrive late from the APB port. A rise they cancel leaves the gate low, and
  // the path's state is reloaded at the next rise.
  assign ctl.rise_next = rise_due;
  assign ctl.freq_next = live_early.freq;
  assign ctl.freq_early = cfg.live.freq;
  assign ctl.cfg = wedge_cfg;
  assign ctl.run = gate;
  assign ctl.search = search_rules;
  assign ctl.pred_anchor = pred_anchor;
  assign ctl.coast_sample = coast_sample;

  // SEARCH TIMEOUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer    <= '0;
      timer_on <= 1'b0;
    end else if (wedge_reset) begin
      timer_on <= 1'b0;
    end else if (rise_next) begin
      timer    <= {live_early.search_limit, SEARCH_UNIT_W'(0)} - TIMER_W'(1);
      timer_on <= mode == MODE_SEARCH && live_early.search_limit != '0;
    end else if (timer != '0) begin
      timer <= timer - TIMER_W'(1);
    end
  end

  // QUALIFICATION AND GRID
  logic [  RUN_W-1:0] run_next;
  logic [  RUN_W-1:0] qual_count;
  logic               grid_request;
  logic               grid_set;
  logic [DELTA_W-1:0] grid_delta;

  always_comb begin
    qual_count = RUN_W'(wedge_cfg.qual_count);
    if (wedge_cfg.qual_count < QUAL_COUNT_W'(QUAL_COUNT_MIN)) begin
      qual_count = RUN_W'(QUAL_COUNT_MIN);
    end else if (wedge_cfg.qual_count > QUAL_COUNT_W'(QUAL_COUNT_MAX)) begin
      qual_count = RUN_W'(QUAL_COUNT_MAX);
    end
  end

  always_comb begin
    run_next = '0;
    if (det.block_qualified) begin
      run_next = run_count == RUN_W'(QUAL_COUNT_MAX) ? run_count : run_count + RUN_W'(1);
    end
  end

  assign grid_request = take_block && run_next >= qual_count;
  assign grid_set = grid_state == GRID_PENDING && grid_count == GRID_CNT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grid_state  <= GRID_IDLE;
      grid_count  <= '0;
      run_count   <= '0;
      block_blank <= '0;
    end else if (wedge_reset || rise_next) begin
      grid_state  <= GRID_IDLE;
      grid_count  <= '0;
      run_count   <= '0;
      block_blank <= BLANK_W'(BLOCK_LAT);
    end else begin
      if (block_blank != '0) begin
        block_blank <= block_blank - BLANK_W'(1);
      end
      if (take_block) begin
        run_count <= run_next;
      end
      if (grid_request) begin
        grid_state <= GRID_PENDING;
        grid_count <= GRID_CNT_W'(GRID_WAIT);
      end else if (grid_count != '0) begin
        grid_count <= grid_count - GRID_CNT_W'(1);
      end
      if (grid_set) begin
        grid_state <= GRID_ACTIVE;
      end

      // Blocks that ended up to the search end clock are still on their way,
      // so block_done stays blank for the rest of the latency difference.
      if (take_search_end) begin
        grid_state  <= GRID_IDLE;
        grid_count  <= '0;
        run_count   <= '0;
        block_blank <= BLANK_W'(BLOCK_LAT - SAM_DET_LAT);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cordic.valid && cordic.tag == TAG_BLOCK && grid_state == GRID_PENDING) begin
      grid_delta <= {cordic.phase, (DELTA_W - ANGLE_W)'(0)};
    end
  end

  // The pair goes to the CORDIC in the block_done clock, so that its phase is
  // back one clock before the grid becomes active.
  assign block.valid = grid_request;
  assign block.tag = TAG_BLOCK;
  assign block.x = det.block_vec_i;
  assign block.y = det.block_vec_q;

  assign ctl.grid_set = grid_set;
  assign ctl.grid_delta = grid_delta;
  // The drop and the disarm leave out the requests of this clock, which come
  // late from the APB port. A restart clears the sample path anyway.
  assign ctl.grid_drop = search_end_seen;

  // SAM WINDOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sam_blank    <= '0;
      window_armed <= 1'b0;
      close_pipe   <= '0;
    end else if (wedge_reset || rise_next) begin
      sam_blank    <= BLANK_W'(SAM_DET_LAT);
      window_armed <= rise_next && mode == MODE_TRACK;
      close_pipe   <= '0;
    end else begin
      if (sam_blank != '0) begin
        sam_blank <= sam_blank - BLANK_W'(1);
      end
      if (close_now || take_sam) begin
        window_armed <= 1'b0;
      end
      close_pipe <= {close_pipe[SAM_DET_LAT-2:0], close_now && !take_sam};
    end
  end

  // The bits unit blocks SAM decisions from the clock of the disarm on, and it
  // decides a window SAM_DET_LAT - 1 clocks after its end clock. The disarm is
  // therefore sent with the miss decision, so windows that end up to the close
  // clock still count.
  assign ctl.sam_disarm = close_pipe[SAM_DET_LAT-1] && !decided && !sam_seen;

  // DECISION
  logic [  MISS_W-1:0] miss_limit;
  logic [  MISS_W-1:0] misses_step;
  logic                entering;
  logic [PERIOD_W-1:0] period_pick;

  assign entering = wedge_mode == MODE_SEARCH;
  assign miss_limit = wedge_cfg.miss_limit == '0 ? MISS_W'(1) : wedge_cfg.miss_limit;
  assign misses_step = misses == '1 ? misses : misses + MISS_W'(1);
  assign commit_found = stage2_found && !wedge_reset;
  assign commit_miss = stage2_miss && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided      <= 1'b0;
      found        <= 1'b0;
      stage1_found <= 1'b0;
      stage1_miss  <= 1'b0;
      stage2_found <= 1'b0;
      stage2_miss  <= 1'b0;
    end else if (wedge_reset || rise_next) begin
      decided      <= 1'b0;
      found        <= 1'b0;
      stage1_found <= 1'b0;
      stage1_miss  <= 1'b0;
      stage2_found <= 1'b0;
      stage2_miss  <= 1'b0;
    end else begin
      if (take_sam || decide_miss) begin
        decided <= 1'b1;
      end
      if (commit_found) begin
        found <= 1'b1;
      end
      stage1_found <= take_sam;
      stage1_miss  <= decide_miss;
      stage2_found <= stage1_found;
      stage2_miss  <= stage1_miss;
    end
  end

  // capture
  always_ff @(posedge clk) begin
    if (take_sam) begin
      anchor     <= det.sam_anchor;
      interval   <= RESULT_ANCHOR_W'(det.sam_anchor - anchor_prev);
      phase_hold <= det.sam_phase;
    end
    if (decide_miss) begin
      anchor      <= pred_sample;
      interval    <= '0;
      phase_hold  <= det.coast_phase;
      misses_next <= misses_step;
      miss_lost   <= misses_step >= miss_limit;
    end
  end

  // compute
  always_comb begin
    period_pick = period;
    if (entering) begin
      period_pick = wedge_cfg.period;
    end else if (prev_found) begin
      period_pick = {interval[PERIOD_W-PERIOD_FRAC_W-1:0], PERIOD_FRAC_W'(0)};
    end
  end

  // Both sums are kept apart and picked at the commit, so that no decision
  // lies in front of the 48-bit adds.
  always_ff @(posedge clk) begin
    if (stage1_found) begin
      period_next <= period_pick;
    end
    if (stage1_miss) begin
      period_next <= period;
    end
    pred_found_next <= {anchor, PERIOD_FRAC_W'(0)} + PRED_W'(period_pick);
    pred_miss_next  <= pred + PRED_W'(period);
  end

  assign pred_next = commit_found ? pred_found_next : pred_miss_next;

  // commit
  logic [WEDGE_W-1:0] expected_step;
  logic               advance;

  always_comb begin
    expected_step = expected + WEDGE_W'(1);
    if (WEDGE_CNT_W'(expected) + WEDGE_CNT_W'(1)
        >= {wedge_cfg.wedge_count == '0, wedge_cfg.wedge_count}) begin
      expected_step = '0;
    end
  end

  assign advance = (commit_found || commit_miss) && wedge_mode == MODE_TRACK && expected_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period        <= '0;
      pred          <= '0;
      anchor_prev   <= '0;
      prev_found    <= 1'b0;
      misses        <= '0;
      expected_held <= 1'b0;
      expected      <= '0;
    end else if (!clear && enter_search) begin
      prev_found    <= 1'b0;
      misses        <= '0;
      expected_held <= 1'b0;
    end else begin
      if (commit_found || commit_miss) begin
        period <= period_next;
        pred   <= pred_next;
      end
      if (advance) begin
        expected <= expected_step;
      end
      if (commit_found) begin
        anchor_prev <= anchor;
        prev_found  <= 1'b1;
        misses      <= '0;
      end
      if (commit_miss) begin
        prev_found <= 1'b0;
        misses     <= misses_next;
      end
      if (take_gray && det.gray_parity_ok && !expected_held) begin
        expected      <= det.gray_wedge;
        expected_held <= 1'b1;
      end
    end
  end

  assign cfg.misses = misses;
  assign cfg.expected_held = expected_held;
  assign cfg.expected = expected;
  assign cfg.period_est = period;

  // RISE TARGET
  // Recomputed every clock from P and the wedge's values, which change only at
  // a commit and at a rise.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_target <= '0;
      rise_before <= '0;
      late_base   <= '0;
      close_base  <= '0;
    end else begin
      rise_target <= pred_sample - TB_W'(wedge_cfg.gate_lead);
      rise_before <= {rise_target[TB_W-1:LANE_W], LANE_W'(0)} - TB_W'(LANES);
      late_base   <= rise_target - TB_W'(LATE_OFFSET);
      close_base  <= pred_sample + TB_W'(CLOSE_OFFSET);
    end
  end

  // WEDGE PHASE REFERENCE
  logic                    ref_set;
  logic [CELL_PHASE_W-1:0] ref_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_set <= 1'b0;
      placed  <= 1'b0;
    end else if (wedge_reset || rise_next) begin
      ref_set <= 1'b0;
      placed  <= 1'b0;
    end else begin
      ref_set <= commit_found || commit_miss;
      if (commit_found || commit_miss) begin
        placed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_found || commit_miss) begin
      ref_phase <= phase_hold;
    end
  end

  assign ctl.ref_set   = ref_set;
  assign ctl.ref_phase = ref_phase;

  // WEDGE FIELDS
  servo_wedge_t wedge;
  servo_wedge_t wedge_next;
  servo_wedge_t wedge_out;
  logic         wedge_valid;

  always_comb begin
    wedge_next = wedge;
    if (rise_next) begin
      wedge_next      = '0;
      wedge_next.mode = mode;
      wedge_next.zone = live_early.zone;
    end
    if (commit_found) begin
      wedge_next.found    = 1'b1;
      wedge_next.anchor   = anchor[RESULT_ANCHOR_W-1:0];
      wedge_next.interval = prev_found && !entering ? interval : '0;
    end
    if (commit_miss) begin
      wedge_next.coasted = 1'b1;
      wedge_next.lost    = miss_lost;
      wedge_next.anchor  = anchor[RESULT_ANCHOR_W-1:0];
      wedge_next.wedge   = advance ? expected_step : '0;
    end
    if (take_gray) begin
      wedge_next.track = det.gray_track;
      wedge_next.wedge = det.gray_wedge;
      wedge_next.rel_min = det.gray_rel_min;
      wedge_next.parity_err = !det.gray_parity_ok;
      wedge_next.wedge_mismatch = det.gray_parity_ok && expected_held && det.gray_wedge != expected;
    end
    if (defer && zone_change) begin
      wedge_next.zone_change = 1'b1;
    end
    if (defer && cfg.search_write) begin
      wedge_next.restart = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wedge       <= '0;
      wedge_out   <= '0;
      wedge_valid <= 1'b0;
    end else begin
      wedge       <= wedge_next;
      wedge_valid <= take_field_end;
      if (take_field_end) begin
        wedge_out <= wedge_next;
      end
    end
  end

  assign res.wedge_valid = wedge_valid;
  assign res.wedge = wedge_out;

  // RESULT DELIVERY
  logic [RESULT_CNT_W-1:0] result_count;
  logic                    deliver;

  assign deliver = result_count == RESULT_CNT_W'(1) && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      result_count <= '0;
    end else if (take_field_end) begin
      result_count <= RESULT_CNT_W'(RESULT_LATENCY - 1);
    end else if (result_count != '0) begin
      result_count <= result_count - RESULT_CNT_W'(1);
    end
  end

  assign res.deliver = deliver;
  assign res.drop = clear;

  // EVENTS
  logic [EVENTS-1:0] events;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      events <= '0;
    end else begin
      events[EV_SAM_FOUND]      <= commit_found;
      events[EV_RESULT]         <= deliver;
      events[EV_MISS]           <= commit_miss;
      events[EV_LOST]           <= commit_miss && miss_lost;
      events[EV_SEARCH_TIMEOUT] <= timeout;
      events[EV_LATE_GATE]      <= rise_next && wait_track && late;
      events[EV_ZONE_CHANGE]    <= zone_change;
    end
  end

  assign cfg.events = events;

  // The CORDIC magnitude serves the bursts only, and enable is seen through its
  // set and clear pulses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{cordic.magnitude, cfg.enable};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
