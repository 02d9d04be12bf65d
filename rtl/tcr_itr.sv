// Interpolated timing recovery with a fixed phase and rate for each read.
module tcr_itr
  import tcr_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                 [LANES*ADC_W-1:0] adc_data,
    input logic                                   read_gate,
          tcr_snap_if.requester                   snap,
          tcr_syncpos_if.sink                     syncpos,
          tcr_sample_if.source                    out,
          tcr_lastref_if.source                   lastref
);

  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned BASE_W = $clog2(LANES);
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned START_W = $clog2(ITR_START_DELAY + 1);
  localparam int unsigned FALL_W = $clog2(FLUSH_CYCLES + 1);
  localparam int unsigned LANE_SHIFT = $clog2(LANES);

  // The snapshot is read one cycle after its latest ready cycle, and the NCO
  // needs one more cycle for the omega multiples before the first ADC word.
  localparam int unsigned LOAD_CYCLE = RISE_REQ_DELAY + SNAP_LAT + 1;
  localparam int unsigned RUN_CYCLE = ITR_START_DELAY;

  // PIPELINE
  localparam int unsigned LANE_LATENCY = 5;  // NCO cycle to lane output
  localparam int unsigned HIT_LAG = 2;  // last-tap cycle to the last-bit check
  localparam int unsigned REF_STAGES = LAST_REF_DELAY - HIT_LAG;
  localparam int unsigned B2B_STAGES = B2B_REQ_DELAY - HIT_LAG;

  typedef enum logic [1:0] {
    ITR_IDLE,
    ITR_SNAP,       // waiting for the zone snapshot and the first ADC word
    ITR_RUN,
    ITR_ZONE_ERROR
  } itr_state_e;

  itr_state_e                                 state_q;
  logic                                       busy;
  logic                                       start;
  logic       [    START_W-1:0]               since_start_q;
  logic       [     FALL_W-1:0]               since_fall_q;
  logic                                       gate_ok;
  logic                                       gate_now;
  logic                                       last_cycle;
  logic                                       start_req_q;

  logic                                       nco_load;
  logic                                       nco_advance;
  logic       [    COUNT_W-1:0]               nco_count;
  logic       [      LANES-1:0][  BASE_W-1:0] nco_tap_base;
  logic       [      LANES-1:0][ PHASE_W-1:0] nco_phase;
  logic                                       nco_final;

  logic                                       group_valid_q;
  logic       [    COUNT_W-1:0]               group_count_q;
  logic                                       group_gate_q;
  logic                                       group_final_q;

  logic       [LANES*ADC_W-1:0]               adc_q;
  logic       [LANES*ADC_W-1:0]               adc_prev_q;
  logic       [    2*LANES-1:0][   ADC_W-1:0] window;
  logic       [      LANES-1:0][SAMPLE_W-1:0] lane_sample;

  logic       [ WORD_IDX_W-1:0]               word_index;
  logic                                       word_planned;
  logic                                       sector_mark;

  logic                                       found_open;
  logic                                       found_take;
  logic                                       last_pending_q;
  logic       [  BIT_IDX_W-1:0]               last_bit_q;
  logic                                       sector_pending_q;
  logic       [ WORD_IDX_W-1:0]               sector_word_q;
  logic       [  BIT_IDX_W-1:0]               bit_count_q;
  logic                                       counted_q;
  logic                                       counted_gate_q;
  logic                                       hit;
  logic       [ REF_STAGES-1:0]               ref_line_q;
  logic       [ B2B_STAGES-1:0]               b2b_line_q;

  logic                                       out_valid;
  logic       [      LANES-1:0][SAMPLE_W-1:0] out_sample;
  logic       [      LANES-1:0]               out_gate;
  logic                                       out_read_start;
  logic                                       out_sector_start;
  logic                                       out_read_end;
  logic                                       snap_req;
  logic                                       snap_active;

  // READ CONTROL
  assign busy       = state_q != ITR_IDLE;
  assign start      = ~busy & read_gate;
  assign gate_ok    = busy & (since_fall_q == '0);
  assign gate_now   = gate_ok & read_gate;
  assign last_cycle = since_fall_q == FALL_W'(FLUSH_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ITR_IDLE;
      since_start_q <= '0;
      since_fall_q  <= '0;
    end else if (start) begin
      state_q       <= ITR_SNAP;
      since_start_q <= START_W'(1);
      since_fall_q  <= '0;
    end else if (busy) begin
      if (last_cycle) begin
        state_q      <= ITR_IDLE;
        since_fall_q <= '0;
      end else begin
        if (!gate_now) begin
          since_fall_q <= since_fall_q + FALL_W'(1);
        end
        if (state_q == ITR_SNAP) begin
          since_start_q <= since_start_q + START_W'(1);
          if (snap.error) begin
            state_q <= ITR_ZONE_ERROR;
          end else if (since_start_q == START_W'(RUN_CYCLE - 1)) begin
            state_q <= ITR_RUN;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_req_q <= 1'b0;
    end else begin
      start_req_q <= start;
    end
  end

  // SNAPSHOT PORT
  // The back-to-back request needs the gate of its own cycle, so it is not registered.
  assign snap_req = start_req_q | (b2b_line_q[B2B_STAGES-1] & gate_now);
  assign snap_active = rst_n & (busy | read_gate);

  assign snap.req = snap_req;
  assign snap.active = snap_active;

  // NCO
  assign nco_load = (state_q == ITR_SNAP) & (since_start_q == START_W'(LOAD_CYCLE)) & ~snap.error;
  assign nco_advance = state_q == ITR_RUN;
  assign nco_final = nco_advance & last_cycle;

  tcr_itr_nco u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (nco_load),
      .omega      (snap.data[F_OMEGA+:OMEGA_W]),
      .start_phase(snap.data[F_START_PHASE+:NCO_FRAC_W]),
      .advance    (nco_advance),
      .count      (nco_count),
      .tap_base   (nco_tap_base),
      .phase      (nco_phase)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_count_q <= '0;
      group_gate_q  <= 1'b0;
      group_final_q <= 1'b0;
    end else begin
      group_valid_q <= nco_advance;
      group_count_q <= nco_count;
      group_gate_q  <= gate_now;
      group_final_q <= nco_final;
    end
  end

  // ADC WINDOW
  always_ff @(posedge clk) begin
    adc_q      <= adc_data;
    adc_prev_q <= adc_q;
  end

  assign window = {adc_q, adc_prev_q};

  // INTERPOLATOR LANES
  for (genvar j = 0; j < LANES; j++) begin : g_lane
    tcr_itr_lane u_lane (
        .clk     (clk),
        .tap_base(nco_tap_base[j]),
        .phase   (nco_phase[j]),
        .window  (window),
        .sample  (lane_sample[j])
    );
  end

  // GEARBOX
  tcr_itr_gearbox #(
      .PLAN_DELAY(LANE_LATENCY - 1)
  ) u_gearbox (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (start),
      .group_valid     (group_valid_q),
      .group_count     (group_count_q),
      .group_gate      (group_gate_q),
      .group_final     (group_final_q),
      .next_valid      (nco_advance),
      .next_count      (nco_count),
      .next_final      (nco_final),
      .sector_mark     (sector_mark),
      .word_index      (word_index),
      .word_planned    (word_planned),
      .sample          (lane_sample),
      .out_valid       (out_valid),
      .out_sample      (out_sample),
      .out_gate        (out_gate),
      .out_read_start  (out_read_start),
      .out_sector_start(out_sector_start),
      .out_read_end    (out_read_end)
  );

  assign out.valid        = out_valid;
  assign out.sample       = out_sample;
  assign out.gate         = out_gate;
  assign out.read_start   = out_read_start;
  assign out.sector_start = out_sector_start;
  assign out.read_end     = out_read_end;

  // SYNC RESULT
  // A mark found before this read planned DET_READY_READ words belongs to the
  // previous read, whose last words may still be in the later units.
  assign found_open       = busy & (word_index >= WORD_IDX_W'(DET_READY_READ)) & ~last_pending_q;
  assign found_take       = syncpos.found & found_open;
  assign sector_mark      = sector_pending_q & (word_index == sector_word_q);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sector_pending_q <= 1'b0;
      sector_word_q    <= '0;
    end else if (found_take) begin
      sector_pending_q <= 1'b1;
      sector_word_q <= WORD_IDX_W'((syncpos.first_bit + BIT_IDX_W'(FIELD_BITS + LANES - 1)) >> LANE_SHIFT);
    end else if (word_planned && sector_mark) begin
      sector_pending_q <= 1'b0;
    end
  end

  // LAST DATA BIT
  // The bit count passes the last data bit one cycle after that bit's group
  // is planned, HIT_LAG cycles after its last-tap cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      bit_count_q <= '0;
    end else if (group_valid_q) begin
      bit_count_q <= bit_count_q + BIT_IDX_W'(group_count_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_q      <= 1'b0;
      counted_gate_q <= 1'b0;
    end else begin
      counted_q      <= group_valid_q;
      counted_gate_q <= group_gate_q;
    end
  end

  assign hit = last_pending_q & counted_q & (bit_count_q > last_bit_q);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      last_pending_q <= 1'b0;
      last_bit_q     <= '0;
    end else if (found_take) begin
      last_pending_q <= 1'b1;
      last_bit_q     <= syncpos.first_bit + BIT_IDX_W'(FIELD_BITS - 1);
    end else if (hit) begin
      last_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_line_q <= '0;
      b2b_line_q <= '0;
    end else begin
      ref_line_q <= {ref_line_q[REF_STAGES-2:0], hit & counted_gate_q};
      b2b_line_q <= {b2b_line_q[B2B_STAGES-2:0], hit};
    end
  end

  assign lastref.last_ref = ref_line_q[REF_STAGES-1];

endmodule
