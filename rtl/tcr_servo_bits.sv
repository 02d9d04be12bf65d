// Biphase bit decisions, SAM correlator and Gray field capture.
module tcr_servo_bits
  import tcr_pkg::LANES;
  import tcr_pkg::ADC_W;
  import tcr_servo_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          tcr_servo_ctl_if.path  ctl,
          tcr_servo_lane_if.bits lanes,
          tcr_servo_det_if.bits  det
);

  localparam int unsigned SLOTS = 2;  // bits decided in one clock
  localparam int unsigned SEG_W = 2;
  localparam int unsigned LANE_IDX_W = $clog2(LANES);
  localparam int unsigned GRID_INDEX_W = CELL_PHASE_W - PHASE_FRAC_W - 1;
  localparam int unsigned GRID_LSB = PHASE_FRAC_W + 1;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned MISMATCH_W = $clog2(SAM_BITS + 1);
  localparam int unsigned GRAY_COUNT_W = $clog2(GRAY_BITS + 1);
  localparam int unsigned GRAY_PARITY = TRACK_W + WEDGE_W;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W-1:0] FIRST_TEST = COUNT_W'(SAM_BITS);
  localparam logic [SRV_REL_W-1:0] REL_TOP = SRV_REL_W'(REL_MAX);

  typedef struct packed {
    logic [TB_W-1:0]         time_;
    logic [GRID_INDEX_W-1:0] grid;
  } anchor_t;

  typedef struct packed {
    logic                    active;
    logic [GRAY_COUNT_W-1:0] count;
    logic [TRACK_W-1:0]      track;
    logic [WEDGE_W-1:0]      wedge;
    logic                    parity;
    logic [SRV_REL_W-1:0]    rel_min;
  } gray_t;

  function automatic gray_t gray_push(input gray_t state, input logic value,
                                      input logic [SRV_REL_W-1:0] rel);
    gray_t next;
    next = state;
    if (state.count < GRAY_COUNT_W'(TRACK_W)) begin
      next.track = {state.track[TRACK_W-2:0], (state.count != '0 && state.track[0]) ^ value};
    end else if (state.count < GRAY_COUNT_W'(GRAY_PARITY)) begin
      next.wedge = {state.wedge[WEDGE_W-2:0], value};
    end
    next.parity = state.parity ^ value;
    if (state.count == '0 || rel < state.rel_min) begin
      next.rel_min = rel;
    end
    next.count = state.count + 1'b1;
    gray_push  = next;
  endfunction

  // WINDOW SEGMENTS
  // Lanes split at the window ends of the clock. Segment k ends the k-th
  // window, and the segment after the last end stays open.
  logic        [    SEG_W-1:0] segment         [  LANES];
  logic signed [BIT_SUM_W-1:0] part_now        [SLOTS+1];
  logic        [    SEG_W-1:0] ends_now;
  logic        [    SLOTS-1:0] strobe_now;
  logic        [      SLOTS:0] anchor_here;
  anchor_t                     anchor_at       [SLOTS+1];
  anchor_t                     anchor_open;
  anchor_t                     anchor_open_now;
  anchor_t                     anchor_end      [  SLOTS];

  // Window ends before each lane, counted up to two with OR chains rather
  // than an adder chain.
  always_comb begin
    logic one;
    logic two;
    one = 1'b0;
    two = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      segment[l] = {two, one && !two};
      two = two || (one && lanes.bit_last[l]);
      one = one || lanes.bit_last[l];
    end
    ends_now = {two, one && !two};
  end

  always_comb begin
    for (int s = 0; s <= SLOTS; s++) begin
      part_now[s]    = '0;
      anchor_here[s] = 1'b0;
      anchor_at[s]   = '0;
    end
    strobe_now = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s <= SLOTS; s++) begin
        if (segment[l] == SEG_W'(s)) begin
          if (lanes.bit_win[l]) begin
            part_now[s] = part_now[s] + BIT_SUM_W'($signed(lanes.bit_sample[l]));
          end
          if (lanes.bit_anchor[l]) begin
            anchor_here[s]     = 1'b1;
            anchor_at[s].time_ = {lanes.bit_clock, LANE_IDX_W'(l)};
            anchor_at[s].grid  = lanes.bit_grid[l];
          end
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (segment[l] == SEG_W'(s) && lanes.bit_last[l] && lanes.bit_strobe[l]) begin
          strobe_now[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    anchor_end[0]   = anchor_here[0] ? anchor_at[0] : anchor_open;
    anchor_end[1]   = anchor_at[1];
    anchor_open_now = anchor_open;
    for (int s = 0; s <= SLOTS; s++) begin
      if (ends_now == SEG_W'(s) && anchor_here[s]) begin
        anchor_open_now = anchor_at[s];
      end
    end
  end

  logic signed [BIT_SUM_W-1:0] part                                                     [SLOTS+1];
  logic        [    SEG_W-1:0] ends;
  logic        [    SLOTS-1:0] strobe;
  anchor_t                     anchor                                                   [  SLOTS];
  logic        [  DELTA_W-1:0] delta;
  logic                        continued;  // lane 0 extends the previous clock's window
  logic                        grid_new_1;
  logic                        clear_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      anchor_open <= '0;
      ends        <= '0;
      strobe      <= '0;
      continued   <= 1'b0;
      grid_new_1  <= 1'b0;
      clear_1     <= 1'b1;
    end else begin
      anchor_open <= anchor_open_now;
      ends        <= ends_now;
      strobe      <= lanes.bit_run ? strobe_now : '0;
      continued   <= lanes.bit_win_prev && lanes.bit_run && !lanes.bit_rise;
      grid_new_1  <= lanes.bit_grid_new;
      clear_1     <= lanes.bit_rise || !lanes.bit_run;
    end
  end

  always_ff @(posedge clk) begin
    part   <= part_now;
    anchor <= anchor_end;
    delta  <= lanes.bit_delta;
  end

  // DECISIONS
  logic signed [   BIT_SUM_W-1:0] carry;
  logic signed [   BIT_SUM_W-1:0] carry_in;
  logic signed [   BIT_SUM_W-1:0] sum        [SLOTS];
  logic        [       SLOTS-1:0] slot;
  logic        [       SLOTS-1:0] value;
  logic        [   SRV_REL_W-1:0] rel        [SLOTS];
  logic        [        TB_W-1:0] anchor_time[SLOTS];
  logic        [CELL_PHASE_W-1:0] grid_phase [SLOTS];
  logic        [        TB_W-1:0] offset     [SLOTS];  // anchor minus the predicted anchor
  logic                           grid_new_2;
  logic                           clear_2;

  assign carry_in = continued ? carry : '0;
  assign sum[0]   = carry_in + part[0];
  assign sum[1]   = part[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry      <= '0;
      slot       <= '0;
      grid_new_2 <= 1'b0;
      clear_2    <= 1'b1;
    end else begin
      case (ends)
        2'd0:    carry <= carry_in + part[0];
        2'd1:    carry <= part[1];
        default: carry <= part[2];
      endcase
      slot[0]    <= strobe[0] && ends != '0;
      slot[1]    <= strobe[1] && ends == 2'd2;
      grid_new_2 <= grid_new_1;
      clear_2    <= clear_1;
    end
  end

  logic [BIT_SUM_W-1:0] size[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      size[s] = sum[s][BIT_SUM_W-1] ? BIT_SUM_W'(-sum[s]) : BIT_SUM_W'(sum[s]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      value[s] <= sum[s] > 0;
      rel[s] <= size[s] > BIT_SUM_W'(REL_TOP) ? REL_TOP : SRV_REL_W'(size[s]);
      anchor_time[s] <= anchor[s].time_;
      grid_phase[s] <= {anchor[s].grid + GRID_INDEX_W'(delta[DELTA_W-1]), delta[GRID_LSB-1:0]};
      offset[s] <= anchor[s].time_ - ctl.pred_anchor;
    end
  end

  // SAM CORRELATOR
  logic [    SAM_BITS-1:0] history;
  logic [     COUNT_W-1:0] count;
  logic [       SLOTS-1:0] match;
  logic [       SLOTS-1:0] in_search;
  logic [       SLOTS-1:0] last_search;
  logic [       SLOTS-1:0] in_tolerance;
  logic [       SLOTS-1:0] slot_3;
  logic [       SLOTS-1:0] value_3;
  logic [   SRV_REL_W-1:0] rel_3        [SLOTS];
  logic [        TB_W-1:0] anchor_time_3[SLOTS];
  logic [CELL_PHASE_W-1:0] grid_phase_3 [SLOTS];
  logic [     COUNT_W-1:0] last_count;
  logic [  MISMATCH_W-1:0] allowed;
  logic                    clear_3;

  always_comb begin
    last_count = COUNT_W'(SAM_BITS - 1) + (ctl.cfg.sam_search == '0 ? COUNT_W'(1)
        : COUNT_W'(ctl.cfg.sam_search));
    allowed = ctl.cfg.sam_errors == 2'd3 ? MISMATCH_W'(2) : MISMATCH_W'(ctl.cfg.sam_errors);
  end

  logic [SAM_BITS-1:0] history_now;
  logic [ COUNT_W-1:0] count_now;
  logic [   SLOTS-1:0] match_now;
  logic [   SLOTS-1:0] in_search_now;
  logic [   SLOTS-1:0] last_search_now;

  always_comb begin
    history_now     = history;
    count_now       = (grid_new_2 || clear_2) ? '0 : count;
    match_now       = '0;
    in_search_now   = '0;
    last_search_now = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot[s]) begin
        history_now = {history_now[SAM_BITS-2:0], value[s]};
        count_now = count_now == COUNT_MAX ? count_now : count_now + 1'b1;
        match_now[s] = count_now >= FIRST_TEST &&
            MISMATCH_W'($countones(history_now ^ ctl.cfg.sam_pattern)) <= allowed;
        in_search_now[s] = count_now <= last_count;
        last_search_now[s] = count_now == last_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history     <= '0;
      count       <= '0;
      match       <= '0;
      in_search   <= '0;
      last_search <= '0;
      slot_3      <= '0;
      clear_3     <= 1'b1;
    end else begin
      history     <= history_now;
      count       <= count_now;
      match       <= match_now;
      in_search   <= in_search_now;
      last_search <= last_search_now;
      slot_3      <= clear_2 ? '0 : slot;
      clear_3     <= clear_2;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      in_tolerance[s] <= $signed(
          offset[s]
      ) <= $signed(
          TB_W'(ctl.cfg.sam_tol)
      ) && $signed(
          offset[s]
      ) >= -$signed(
          TB_W'(ctl.cfg.sam_tol)
      );
      value_3[s] <= value[s];
      rel_3[s] <= rel[s];
      anchor_time_3[s] <= anchor_time[s];
      grid_phase_3[s] <= grid_phase[s];
    end
  end

  // SAM REPORT
  logic [       SLOTS-1:0] candidate;
  logic                    found_now;
  logic                    pick;  // slot of the SAM
  logic                    found;
  logic                    search_end;
  logic                    sam_done;  // SAM found since the rise
  logic                    disarmed;
  logic [        TB_W-1:0] sam_anchor;
  logic [CELL_PHASE_W-1:0] sam_phase;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      candidate[s] = slot_3[s] && match[s] && (ctl.search ? in_search[s] : in_tolerance[s]);
    end
    found_now = !sam_done && !disarmed && !ctl.sam_disarm && candidate != '0;
    pick = !candidate[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found      <= 1'b0;
      search_end <= 1'b0;
      sam_done   <= 1'b0;
      disarmed   <= 1'b0;
    end else begin
      found <= found_now;
      search_end <= !sam_done && !disarmed && !ctl.sam_disarm && ctl.search && candidate == '0
          && (slot_3 & last_search) != '0;
      if (clear_3) begin
        sam_done <= 1'b0;
      end else if (found_now) begin
        sam_done <= 1'b1;
      end
      if (lanes.bit_rise || !ctl.run) begin
        disarmed <= 1'b0;
      end else if (ctl.sam_disarm) begin
        disarmed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (found_now) begin
      sam_anchor <= anchor_time_3[pick];
      sam_phase  <= grid_phase_3[pick];
    end
  end

  assign det.sam_found  = found;
  assign det.sam_anchor = sam_anchor;
  assign det.sam_phase  = sam_phase;
  assign det.search_end = search_end;

  // GRAY FIELD
  // The bit after the SAM can share the SAM's clock, so the capture starts
  // in the clock of the decision.
  gray_t gray;
  gray_t gray_now;
  logic gray_done;
  logic [TRACK_W-1:0] gray_track;
  logic [WEDGE_W-1:0] gray_wedge;
  logic gray_parity_ok;
  logic [SRV_REL_W-1:0] gray_rel_min;

  always_comb begin
    gray_now = gray;
    if (found_now) begin
      gray_now        = '0;
      gray_now.active = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (gray.active && slot_3[s] && gray_now.count < GRAY_COUNT_W'(GRAY_BITS)) begin
        gray_now = gray_push(gray_now, value_3[s], rel_3[s]);
      end else if (found_now && !pick && s == 1 && slot_3[s]) begin
        gray_now = gray_push(gray_now, value_3[s], rel_3[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gray      <= '0;
      gray_done <= 1'b0;
    end else if (clear_3) begin
      gray      <= '0;
      gray_done <= 1'b0;
    end else begin
      gray_done <= gray_now.active && gray_now.count == GRAY_COUNT_W'(GRAY_BITS);
      gray      <= gray_now;
      if (gray_now.count == GRAY_COUNT_W'(GRAY_BITS)) begin
        gray.active <= 1'b0;
        gray.count  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gray_now.active && gray_now.count == GRAY_COUNT_W'(GRAY_BITS)) begin
      gray_track     <= gray_now.track;
      gray_wedge     <= gray_now.wedge;
      gray_parity_ok <= !gray_now.parity;
      gray_rel_min   <= gray_now.rel_min;
    end
  end

  assign det.gray_done      = gray_done;
  assign det.gray_track     = gray_track;
  assign det.gray_wedge     = gray_wedge;
  assign det.gray_parity_ok = gray_parity_ok;
  assign det.gray_rel_min   = gray_rel_min;

endmodule
