// Cell phase of every lane, bit and burst windows, coasting phase and the field end.
module tcr_servo_phase
  import tcr_pkg::LANES;
  import tcr_pkg::ADC_W;
  import tcr_servo_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                   [LANES*ADC_W-1:0] adc_data,
          tcr_servo_ctl_if.path                     ctl,
          tcr_servo_lane_if.phase                   lanes,
          tcr_servo_det_if.phase                    det
);

  // Taps 0 to LANES+1 hold lanes -1 to LANES, so the neighbours of lanes 0
  // and 7 in the adjacent clocks come from their own accumulators.
  localparam int unsigned TAPS = LANES + 2;
  localparam int unsigned CELL_W = CELL_PHASE_W - PHASE_FRAC_W;
  localparam int unsigned GRID_INDEX_W = CELL_PHASE_W - PHASE_FRAC_W - 1;
  localparam int unsigned GRID_LSB = PHASE_FRAC_W + 1;
  localparam int unsigned WINDOW_BIT = PHASE_FRAC_W;  // r >= 2^24 outside a window
  localparam int unsigned HALF_BIT = PHASE_FRAC_W - 1;  // r >= 2^23 from the grid point on
  localparam int unsigned SINE_LSB = PHASE_FRAC_W + 2 - SINE_ADDR_W;
  localparam int unsigned BLOCK_BIT = PHASE_FRAC_W + $clog2(BLOCK_CELLS);
  localparam int unsigned STEP_SHIFT = $clog2(LANES);
  localparam int unsigned LEAD_SHIFT = STEP_SHIFT + 2;  // field end runs 4 clocks ahead
  localparam int unsigned LANE_IDX_W = $clog2(LANES);
  localparam int unsigned TAP_W = $clog2(TAPS);
  localparam logic [CELL_PHASE_W-1:0] HALF_CELL = CELL_PHASE_W'(1) << HALF_BIT;
  localparam logic [CELL_W-1:0] FIELD_BASE = CELL_W'(GRAY_END_CELLS);
  localparam logic [CELL_W-1:0] BURST_FLOOR = CELL_W'(BURST_MIN);
  localparam logic [CELL_W-1:0] EDGE = CELL_W'(BURST_EDGE_CELLS);
  localparam logic [1:0] LAST_BURST = 2'(BURSTS - 1);

  function automatic logic [CELL_PHASE_W-1:0] lane_multiple(input logic [FREQ_W-1:0] freq,
                                                            input int unsigned tap);
    logic [CELL_PHASE_W-1:0] f;
    f = CELL_PHASE_W'(freq);
    case (tap)
      0: lane_multiple = '0 - f;
      1: lane_multiple = '0;
      2: lane_multiple = f;
      3: lane_multiple = f << 1;
      4: lane_multiple = (f << 1) + f;
      5: lane_multiple = f << 2;
      6: lane_multiple = (f << 2) + f;
      7: lane_multiple = (f << 2) + (f << 1);
      8: lane_multiple = (f << 3) - f;
      default: lane_multiple = f << 3;
    endcase
  endfunction

  function automatic logic below(input logic [CELL_W-1:0] cells, input logic [CELL_W-1:0] limit);
    below = $signed({cells[CELL_W-1], cells}) < $signed({1'b0, limit});
  endfunction

  // LANE PHASES
  // The lane offsets of a rise are registered from the value one clock ahead
  // of freq_next, so the rise only selects between two registered words and
  // synthesis cannot fold the choice into the lane adders.
  logic [      FREQ_W-1:0] freq;
  logic [CELL_PHASE_W-1:0] step;
  logic [CELL_PHASE_W-1:0] lane_phase [TAPS];
  logic [CELL_PHASE_W-1:0] lane_offset[TAPS];
  logic                    rise;

  assign step = CELL_PHASE_W'(freq) << STEP_SHIFT;

  always_ff @(posedge clk) begin
    for (int k = 0; k < TAPS; k++) begin
      lane_offset[k] <= lane_multiple(ctl.freq_early, k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq <= '0;
      rise <= 1'b0;
      for (int k = 0; k < TAPS; k++) begin
        lane_phase[k] <= '0;
      end
    end else begin
      rise <= ctl.rise_next;
      if (ctl.rise_next) begin
        freq <= ctl.freq_next;
        for (int k = 0; k < TAPS; k++) begin
          lane_phase[k] <= lane_offset[k];
        end
      end else begin
        for (int k = 0; k < TAPS; k++) begin
          lane_phase[k] <= lane_phase[k] + step;
        end
      end
    end
  end

  // SAMPLES, SINE ADDRESSES AND BLOCKS
  assign lanes.run  = ctl.run;
  assign lanes.rise = rise;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lanes.sample[l] = adc_data[l*ADC_W+:ADC_W];
    assign lanes.addr[l] = lane_phase[l+1][SINE_LSB+:SINE_ADDR_W];
    assign lanes.block_last[l] = lane_phase[l+1][BLOCK_BIT] ^ lane_phase[l+2][BLOCK_BIT];
  end

  // BURST LIMITS
  // Taken from the wedge's format over three clocks after the rise, long
  // before the wedge reference can arrive.
  logic [CELL_W-1:0] burst_cells;
  logic [CELL_W-1:0] pitch;
  logic [CELL_W-1:0] field_start;
  logic [CELL_W-1:0] burst_cells_d;
  logic [CELL_W-1:0] start_cells   [BURSTS];
  logic [CELL_W-1:0] lower         [BURSTS];
  logic [CELL_W-1:0] upper         [BURSTS];
  logic [CELL_W-1:0] burst_format;

  always_comb begin
    burst_format = CELL_W'(ctl.cfg.burst) & ~CELL_W'(3);
    if (burst_format < BURST_FLOOR) begin
      burst_format = BURST_FLOOR;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_cells   <= '0;
      pitch         <= '0;
      field_start   <= '0;
      burst_cells_d <= '0;
      for (int i = 0; i < BURSTS; i++) begin
        start_cells[i] <= '0;
        lower[i]       <= '0;
        upper[i]       <= '0;
      end
    end else begin
      burst_cells    <= burst_format;
      pitch          <= burst_format + CELL_W'(ctl.cfg.gap);
      field_start    <= FIELD_BASE + CELL_W'(ctl.cfg.pad);
      burst_cells_d  <= burst_cells;
      start_cells[0] <= field_start;
      start_cells[1] <= field_start + pitch;
      start_cells[2] <= field_start + (pitch << 1);
      start_cells[3] <= field_start + (pitch << 1) + pitch;
      for (int i = 0; i < BURSTS; i++) begin
        lower[i] <= start_cells[i] + EDGE;
        upper[i] <= start_cells[i] + burst_cells_d - EDGE;
      end
    end
  end

  // BIT WINDOWS
  logic [     DELTA_W-1:0] delta;
  logic [     DELTA_W-1:0] delta_now;
  logic                    grid_on;
  logic                    grid_now;
  logic                    window_open;  // window in progress at the clock's end gives a bit
  logic                    open_next;
  logic [CELL_PHASE_W-1:0] offset                                                            [TAPS];
  logic [        TAPS-1:0] in_window;
  logic [        TAPS-1:0] past_half;
  logic [       LANES-1:0] win_last;
  logic [       LANES-1:0] win_strobe;
  logic [       LANES-1:0] win_anchor;

  assign delta_now = ctl.grid_set ? ctl.grid_delta : delta;
  assign grid_now  = ctl.run && (ctl.grid_set || (grid_on && !ctl.grid_drop && !rise));

  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      offset[k]    = lane_phase[k] - CELL_PHASE_W'(delta_now) + HALF_CELL;
      in_window[k] = !offset[k][WINDOW_BIT];
      past_half[k] = offset[k][HALF_BIT];
    end
  end

  always_comb begin
    logic open;
    open = window_open && !ctl.grid_set && !rise;
    for (int l = 0; l < LANES; l++) begin
      win_last[l]   = in_window[l+1] && !in_window[l+2];
      win_anchor[l] = in_window[l+1] && past_half[l+1] && !(in_window[l] && past_half[l]);
      if (in_window[l+1] && !in_window[l]) begin
        open = grid_now;
      end
      win_strobe[l] = win_last[l] && open && grid_now;
      if (win_last[l]) begin
        open = 1'b0;
      end
    end
    open_next = open && grid_now;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta              <= '0;
      grid_on            <= 1'b0;
      window_open        <= 1'b0;
      lanes.bit_run      <= 1'b0;
      lanes.bit_rise     <= 1'b0;
      lanes.bit_grid_new <= 1'b0;
      lanes.bit_win_prev <= 1'b0;
      lanes.bit_win      <= '0;
      lanes.bit_last     <= '0;
      lanes.bit_strobe   <= '0;
      lanes.bit_anchor   <= '0;
    end else begin
      delta              <= delta_now;
      grid_on            <= grid_now;
      window_open        <= open_next;
      lanes.bit_run      <= ctl.run;
      lanes.bit_rise     <= rise;
      lanes.bit_grid_new <= ctl.grid_set;
      lanes.bit_win_prev <= in_window[0];
      lanes.bit_win      <= in_window[LANES:1];
      lanes.bit_last     <= win_last;
      lanes.bit_strobe   <= win_strobe;
      lanes.bit_anchor   <= win_anchor;
    end
  end

  always_ff @(posedge clk) begin
    lanes.bit_delta <= delta_now;
    lanes.bit_clock <= ctl.timebase[TB_W-1:LANE_IDX_W];
    for (int l = 0; l < LANES; l++) begin
      lanes.bit_sample[l] <= adc_data[l*ADC_W+:ADC_W];
      lanes.bit_grid[l]   <= offset[l+1][GRID_LSB+:GRID_INDEX_W];
    end
  end

  // BURST WINDOWS
  // Wedge phase in whole cells for lanes 0 to 8, then the compare against
  // the current burst in the next clock.
  logic [CELL_PHASE_W-1:0] reference;
  logic [CELL_PHASE_W-1:0] reference_now;
  logic                    reference_on;
  logic                    reference_on_now;
  logic [      CELL_W-1:0] wedge_cells      [LANES+1];
  logic                    wedge_valid;
  logic                    wedge_clear;
  logic [             1:0] burst;
  logic                    bursts_over;
  logic [             1:0] burst_now;
  logic                    over_now;
  logic [         LANES:0] burst_in;
  logic [       LANES-1:0] burst_last;

  assign reference_now    = ctl.ref_set ? ctl.ref_phase : reference;
  assign reference_on_now = ctl.run && (ctl.ref_set || (reference_on && !rise));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference    <= '0;
      reference_on <= 1'b0;
      wedge_valid  <= 1'b0;
      wedge_clear  <= 1'b0;
    end else begin
      reference    <= reference_now;
      reference_on <= reference_on_now;
      wedge_valid  <= reference_on_now;
      wedge_clear  <= ctl.ref_set || rise;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l <= LANES; l++) begin
      wedge_cells[l] <= CELL_W'((lane_phase[l+1] - reference_now) >> PHASE_FRAC_W);
    end
  end

  assign burst_now = wedge_clear ? '0 : burst;
  assign over_now  = wedge_clear ? 1'b0 : bursts_over;

  always_comb begin
    for (int l = 0; l <= LANES; l++) begin
      burst_in[l] = wedge_valid && !over_now && !below(wedge_cells[l], lower[burst_now]) &&
          below(wedge_cells[l], upper[burst_now]);
    end
    for (int l = 0; l < LANES; l++) begin
      burst_last[l] = burst_in[l] && !burst_in[l+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst             <= '0;
      bursts_over       <= 1'b0;
      lanes.burst_clear <= 1'b0;
      lanes.burst_win   <= '0;
      lanes.burst_end   <= 1'b0;
      lanes.burst_index <= '0;
    end else begin
      burst             <= burst_now + 2'(burst_last != '0);
      bursts_over       <= over_now || (burst_last != '0 && burst_now == LAST_BURST);
      lanes.burst_clear <= wedge_clear;
      lanes.burst_win   <= burst_in[LANES-1:0];
      lanes.burst_end   <= burst_last != '0;
      lanes.burst_index <= burst_now;
    end
  end

  // FIELD END
  // The same wedge phase four clocks ahead, against burst D's upper limit
  // only, so the end flag is ready in the clock of the window's last sample.
  logic [CELL_PHASE_W-1:0] lead_reference;
  logic                    lead_on;
  logic                    lead_valid;
  logic [      CELL_W-1:0] lead_cells                                                       [LANES];
  logic                    ahead_valid;
  logic [       LANES-1:0] ahead;  // at or past the limit, four clocks ahead of the samples
  logic                    next_valid;
  logic [       LANES-1:0] next_ahead;
  logic                    field_done;
  logic                    field_end;
  logic                    crossing;
  logic                    evaluated;  // the field end has been looked for once
  logic                    ended_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_reference <= '0;
      lead_on        <= 1'b0;
      lead_valid     <= 1'b0;
      ahead_valid    <= 1'b0;
      ahead          <= '0;
      next_valid     <= 1'b0;
      next_ahead     <= '0;
    end else begin
      if (ctl.ref_set) begin
        lead_reference <= ctl.ref_phase - (CELL_PHASE_W'(freq) << LEAD_SHIFT);
      end
      lead_on     <= reference_on_now;
      lead_valid  <= lead_on && ctl.run && !rise;
      ahead_valid <= lead_valid && ctl.run && !rise;
      for (int l = 0; l < LANES; l++) begin
        ahead[l] <= !below(lead_cells[l], upper[BURSTS-1]);
      end
      next_valid <= ahead_valid && ctl.run && !rise;
      next_ahead <= ahead;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      lead_cells[l] <= CELL_W'((lane_phase[l+1] - lead_reference) >> PHASE_FRAC_W);
    end
  end

  // Outside the field limits burst D's window can end before the first clock
  // that is looked at, and the end is then that clock, so the gate still falls.
  assign ended_before = !evaluated && next_ahead[0];

  always_comb begin
    crossing = !next_ahead[LANES-1] && ahead[0];
    for (int l = 0; l < LANES - 1; l++) begin
      crossing = crossing || (!next_ahead[l] && next_ahead[l+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field_end  <= 1'b0;
      field_done <= 1'b0;
      evaluated  <= 1'b0;
    end else begin
      field_end <= ctl.run && !rise && !ctl.ref_set && !field_done && ahead_valid && next_valid
          && (crossing || ended_before);
      if (rise || ctl.ref_set || !ctl.run) begin
        field_done <= 1'b0;
        evaluated  <= 1'b0;
      end else begin
        if (field_end) begin
          field_done <= 1'b1;
        end
        if (ahead_valid && next_valid) begin
          evaluated <= 1'b1;
        end
      end
    end
  end

  assign det.field_end = field_end;

  // COASTING PHASE
  // The phase of the coasting sample is taken as that sample passes. A
  // sample at or before the rise takes the phase of the rise, which is 0.
  logic [CELL_PHASE_W-1:0] coast_pick;
  logic                    coast_take;
  logic                    coast_zero;
  logic                    coast_pending;
  logic                    coast_pending_now;
  logic                    coast_here;
  logic                    coast_passed;
  logic [CELL_PHASE_W-1:0] coast_phase;

  assign coast_here = ctl.coast_sample[TB_W-1:LANE_IDX_W] == ctl.timebase[TB_W-1:LANE_IDX_W];
  assign coast_passed = $signed(ctl.coast_sample - ctl.timebase) <= 0;
  assign coast_pending_now = ctl.run && (rise || coast_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coast_pending <= 1'b0;
      coast_take    <= 1'b0;
      coast_zero    <= 1'b0;
      coast_phase   <= '0;
    end else begin
      coast_take    <= coast_pending_now && ((rise && coast_passed) || coast_here);
      coast_zero    <= rise && coast_passed;
      coast_pending <= coast_pending_now && !((rise && coast_passed) || coast_here);
      if (coast_take) begin
        coast_phase <= coast_zero ? '0 : coast_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    coast_pick <= lane_phase[TAP_W'(ctl.coast_sample[LANE_IDX_W-1:0])+TAP_W'(1)];
  end

  assign det.coast_phase = coast_phase;

endmodule
