// Ten-tap eight-lane equalizer with adaptive taps, gain and DC offset and a ternary slicer.
module tcr_eq
  import tcr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          tcr_snap_if.unit    snap,
          tcr_cfg_if.unit     cfg,
          tcr_sample_if.sink  in,
          tcr_det_if.sink     det,
          tcr_syncpos_if.sink syncpos,
          tcr_ted_if.eq       ted,
          tcr_eq_if.source    out,
          tcr_adapt_if.eq     adapt
);

  localparam int unsigned HISTORY = EQ_TAPS - 1;  // samples kept from earlier words
  localparam int unsigned PRODUCT_W = EQ_COEF_W + SAMPLE_W;
  localparam int unsigned FIR_W = PRODUCT_W + $clog2(EQ_TAPS);
  localparam int unsigned SCALED_W = FIR_W + EQ_GAIN_W + 1;
  localparam int unsigned GAIN_LOW = 4;  // gain bits of the low partial product
  localparam int unsigned GAIN_MID = 7;  // first gain bit of the high partial product
  localparam int unsigned PARTIAL_W = FIR_W + GAIN_LOW;
  localparam int unsigned ROUND_SHIFT = 16;
  localparam int unsigned LEVEL_W = SCALED_W - ROUND_SHIFT + 1;
  localparam int unsigned SLICE_CMP_W = SLICE_W + 2;
  localparam int unsigned SWITCH_COUNT_W = $clog2(EQ_SWITCH_WORDS + 1);
  localparam logic signed [SCALED_W-1:0] ROUND_HALF = SCALED_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [LEVEL_W-1:0] Z_MAX = LEVEL_W'((1 << (EQ_W - 1)) - 1);
  localparam logic signed [LEVEL_W-1:0] Z_MIN = -LEVEL_W'(1 << (EQ_W - 1));

  // ADAPTATION
  localparam int unsigned ACC_FRAC = 16;  // accumulator bits below each value's LSB
  localparam int unsigned TAP_ACC_W = EQ_COEF_W + ACC_FRAC;
  localparam int unsigned GAIN_ACC_W = EQ_GAIN_W + ACC_FRAC;
  localparam int unsigned DC_ACC_W = EQ_DC_W + ACC_FRAC;
  localparam int unsigned STEP_W = EQ_LEVEL_SUM_W + ACC_FRAC;

  typedef logic signed [TAP_ACC_W-1:0] tap_acc_t;
  typedef logic signed [GAIN_ACC_W+1:0] gain_sum_t;
  typedef logic signed [DC_ACC_W+1:0] dc_sum_t;
  typedef logic signed [TAP_ACC_W+1:0] tap_sum_t;
  typedef logic signed [STEP_W-1:0] step_t;

  localparam tap_acc_t TAP_ACC_MAX = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
  localparam tap_acc_t TAP_ACC_MIN = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};
  localparam logic [GAIN_ACC_W-1:0] GAIN_ACC_MAX = '1;
  localparam logic signed [DC_ACC_W-1:0] DC_ACC_MAX = {1'b0, {(DC_ACC_W - 1) {1'b1}}};
  localparam logic signed [DC_ACC_W-1:0] DC_ACC_MIN = {1'b1, {(DC_ACC_W - 1) {1'b0}}};

  function automatic logic signed [PRODUCT_W-1:0] tap_product(
      input logic signed [EQ_COEF_W-1:0] coef, input logic signed [SAMPLE_W-1:0] sample);
    return PRODUCT_W'(coef) * PRODUCT_W'(sample);
  endfunction

  // An error sum of one word, scaled to accumulator units by 2^(16 - shift).
  function automatic step_t scaled_step(input logic signed [EQ_LEVEL_SUM_W-1:0] value,
                                        input logic [ADAPT_SHIFT_W-1:0] shift);
    step_t widened;
    widened = step_t'(value) <<< ACC_FRAC;
    return widened >>> shift;
  endfunction

  // CHANGE-OVER WORD
  logic                      switch_armed;
  logic [SWITCH_COUNT_W-1:0] switch_count;
  logic                      switch_word;
  logic                      load_fields;

  always_comb begin
    switch_word = 1'b0;
    if (in.read_start) begin
      switch_word = 1'b1;
    end else if (switch_armed && switch_count == SWITCH_COUNT_W'(EQ_SWITCH_WORDS)) begin
      switch_word = 1'b1;
    end
  end

  // Without a snapshot (invalid zone) the old fields stay, so nothing unknown is loaded.
  assign load_fields = in.valid && switch_word && snap.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_armed <= 1'b0;
      switch_count <= '0;
    end else if (in.valid) begin
      if (switch_word) begin
        switch_armed <= 1'b0;
      end else if (in.sector_start) begin
        switch_armed <= 1'b1;
        switch_count <= SWITCH_COUNT_W'(1);
      end else if (switch_armed) begin
        switch_count <= switch_count + 1'b1;
      end
    end
  end

  // FIELDS
  logic [      SLICE_W-1:0]             slice_thr;
  logic [ADAPT_SHIFT_W-1:0]             gain_shift;
  logic [ADAPT_SHIFT_W-1:0]             dc_shift;
  logic [    RESP_TAPS-1:0][RESP_W-1:0] resp;
  logic [TRACK_DELAY_W-1:0]             track_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_thr   <= '0;
      gain_shift  <= '0;
      dc_shift    <= '0;
      resp        <= '0;
      track_delay <= '0;
    end else if (load_fields) begin
      slice_thr  <= snap.data[F_SLICE_THR+:SLICE_W];
      gain_shift <= snap.data[F_GAIN_SHIFT+:ADAPT_SHIFT_W];
      dc_shift   <= snap.data[F_DC_SHIFT+:ADAPT_SHIFT_W];
      for (int i = 0; i < RESP_TAPS; i++) begin
        resp[i] <= snap.data[F_RESP+RESP_W*i+:RESP_W];
      end
      // The tracking delay is a timing field and stays with the read.
      if (in.read_start) begin
        track_delay <= snap.data[F_TRACK_DELAY+:TRACK_DELAY_W];
      end
    end
  end

  // Every tap has its own copy of the LMS shift, because one decoded shift for
  // all ten taps is a fan-out on the update path. The keep attribute stops
  // synthesis from joining the copies again. Copy 0 also feeds the zero test
  // that turns the LMS loop off.
  (* keep *) logic [ADAPT_SHIFT_W-1:0] tap_shift[EQ_TAPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        tap_shift[t] <= '0;
      end
    end else if (load_fields) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        tap_shift[t] <= snap.data[F_LMS_SHIFT+:ADAPT_SHIFT_W];
      end
    end
  end

  // FREEZE BITS
  // A word enters the equalizer ENTRY_DELAY cycles after the last-tap cycle of
  // its last bit, and its update takes the freeze bits of that earlier cycle.
  localparam int unsigned ENTRY_DELAY = 6;

  typedef struct packed {
    logic gain;
    logic dc;
    logic lms;
  } freeze_t;

  freeze_t freeze_line[ENTRY_DELAY];
  freeze_t freeze;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_line <= '{default: '0};
    end else begin
      freeze_line[0] <= '{gain: cfg.freeze_gain, dc: cfg.freeze_dc, lms: cfg.freeze_lms};
      for (int s = 1; s < ENTRY_DELAY; s++) begin
        freeze_line[s] <= freeze_line[s-1];
      end
    end
  end

  assign freeze = freeze_line[ENTRY_DELAY-1];

  // LOOP ERRORS
  logic                             apply_gain;
  logic                             apply_dc;
  logic                             apply_lms;
  logic signed [EQ_LEVEL_SUM_W-1:0] gain_error;
  logic signed [EQ_LEVEL_SUM_W-1:0] dc_error;
  logic signed [ EQ_SIGN_SUM_W-1:0] lms_error  [EQ_TAPS];

  tcr_eq_adapt u_adapt (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in.valid),
      .in_sample      (in.sample),
      .in_read_start  (in.read_start),
      .in_sector_start(in.sector_start),
      .in_read_end    (in.read_end),
      .in_change      (load_fields),
      .out_valid      (out.valid),
      .out_z          (out.z),
      .out_read_start (out.read_start),
      .resp           (resp),
      .track_delay    (track_delay),
      // a step shift of zero turns its loop off
      .freeze_gain    (freeze.gain || gain_shift == '0),
      .freeze_dc      (freeze.dc || dc_shift == '0),
      .freeze_lms     (freeze.lms || tap_shift[0] == '0),
      .det            (det),
      .syncpos        (syncpos),
      .ted            (ted),
      .apply_gain     (apply_gain),
      .apply_dc       (apply_dc),
      .apply_lms      (apply_lms),
      .gain_error     (gain_error),
      .dc_error       (dc_error),
      .lms_error      (lms_error)
  );

  // TAP, GAIN AND DC ACCUMULATORS
  // Each entering word takes the update that falls due on it, or the snapshot on
  // its change-over word, and uses the values that result.
  tap_acc_t                     tap_acc_q     [EQ_TAPS];
  tap_acc_t                     tap_acc_next  [EQ_TAPS];
  logic        [GAIN_ACC_W-1:0] gain_acc_q;
  logic        [GAIN_ACC_W-1:0] gain_acc_next;
  logic signed [  DC_ACC_W-1:0] dc_acc_q;
  logic signed [  DC_ACC_W-1:0] dc_acc_next;

  always_comb begin
    tap_sum_t  tap_sum;
    gain_sum_t gain_sum;
    dc_sum_t   dc_sum;
    for (int t = 0; t < EQ_TAPS; t++) begin
      tap_sum = tap_sum_t'(tap_acc_q[t])
          - (tap_sum_t'(lms_error[t]) <<< (ACC_FRAC - int'(tap_shift[t])));
      if (load_fields) begin
        tap_acc_next[t] = tap_acc_t'($signed(snap.data[F_EQ_TAP+EQ_COEF_W*t+:EQ_COEF_W])) <<<
            ACC_FRAC;
      end else if (!apply_lms) begin
        tap_acc_next[t] = tap_acc_q[t];
      end else if (tap_sum > tap_sum_t'(TAP_ACC_MAX)) begin
        tap_acc_next[t] = TAP_ACC_MAX;
      end else if (tap_sum < tap_sum_t'(TAP_ACC_MIN)) begin
        tap_acc_next[t] = TAP_ACC_MIN;
      end else begin
        tap_acc_next[t] = tap_acc_t'(tap_sum);
      end
    end

    gain_sum = gain_sum_t'(gain_acc_q) - gain_sum_t'(scaled_step(gain_error, gain_shift));
    if (load_fields) begin
      gain_acc_next = GAIN_ACC_W'(snap.data[F_EQ_GAIN+:EQ_GAIN_W]) << ACC_FRAC;
    end else if (!apply_gain) begin
      gain_acc_next = gain_acc_q;
    end else if (gain_sum > gain_sum_t'(GAIN_ACC_MAX)) begin
      gain_acc_next = GAIN_ACC_MAX;
    end else if (gain_sum < 0) begin
      gain_acc_next = '0;
    end else begin
      gain_acc_next = GAIN_ACC_W'(gain_sum);
    end

    dc_sum = dc_sum_t'(dc_acc_q) - dc_sum_t'(scaled_step(dc_error, dc_shift));
    if (load_fields) begin
      dc_acc_next = DC_ACC_W'($signed(snap.data[F_EQ_DC+:EQ_DC_W])) <<< ACC_FRAC;
    end else if (!apply_dc) begin
      dc_acc_next = dc_acc_q;
    end else if (dc_sum > dc_sum_t'(DC_ACC_MAX)) begin
      dc_acc_next = DC_ACC_MAX;
    end else if (dc_sum < dc_sum_t'(DC_ACC_MIN)) begin
      dc_acc_next = DC_ACC_MIN;
    end else begin
      dc_acc_next = DC_ACC_W'(dc_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        tap_acc_q[t] <= '0;
      end
      gain_acc_q <= '0;
      dc_acc_q   <= '0;
    end else if (in.valid) begin
      tap_acc_q  <= tap_acc_next;
      gain_acc_q <= gain_acc_next;
      dc_acc_q   <= dc_acc_next;
    end
  end

  // Every pair of lanes has its own copy of the taps in use, kept apart in
  // synthesis, because one set drives 80 multipliers.
  localparam int unsigned LANES_PER_COPY = 2;
  localparam int unsigned TAP_COPIES = LANES / LANES_PER_COPY;

  (* keep *) logic signed [EQ_COEF_W-1:0] lane_tap[TAP_COPIES][EQ_TAPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_tap <= '{default: '0};
    end else if (in.valid) begin
      for (int c = 0; c < TAP_COPIES; c++) begin
        for (int t = 0; t < EQ_TAPS; t++) begin
          lane_tap[c][t] <= tap_acc_next[t][TAP_ACC_W-1-:EQ_COEF_W];
        end
      end
    end
  end

  // ADAPTED VALUES
  always_comb begin
    for (int t = 0; t < EQ_TAPS; t++) begin
      adapt.tap[t] = tap_acc_q[t][TAP_ACC_W-1-:EQ_COEF_W];
    end
  end

  assign adapt.gain = gain_acc_q[GAIN_ACC_W-1-:EQ_GAIN_W];
  assign adapt.dc   = dc_acc_q[DC_ACC_W-1-:EQ_DC_W];

  // INPUT WORD AND HISTORY
  logic                       s0_valid;
  logic        [   LANES-1:0] s0_gate;
  logic                       s0_read_start;
  logic                       s0_sector_start;
  logic                       s0_read_end;
  logic signed [SAMPLE_W-1:0] s0_sample       [  LANES];
  logic signed [SAMPLE_W-1:0] s0_history      [HISTORY];  // index 0 is the bit just before lane 0

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid        <= 1'b0;
      s0_gate         <= '0;
      s0_read_start   <= 1'b0;
      s0_sector_start <= 1'b0;
      s0_read_end     <= 1'b0;
    end else begin
      s0_valid        <= in.valid;
      s0_gate         <= in.gate;
      s0_read_start   <= in.read_start;
      s0_sector_start <= in.sector_start;
      s0_read_end     <= in.read_end;
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        s0_sample[lane] <= $signed(in.sample[lane]);
      end
      for (int t = 0; t < HISTORY; t++) begin
        if (in.read_start) begin
          s0_history[t] <= '0;
        end else if (t < LANES) begin
          s0_history[t] <= s0_sample[LANES-1-t];
        end else begin
          s0_history[t] <= s0_history[t-LANES];
        end
      end
    end
  end

  // FIR
  logic                      s1_valid;
  logic        [  LANES-1:0] s1_gate;
  logic                      s1_read_start;
  logic                      s1_sector_start;
  logic                      s1_read_end;
  logic signed [EQ_DC_W-1:0] s1_dc;
  logic        [SLICE_W-1:0] s1_slice;
  logic signed [  FIR_W-1:0] fir_sum         [LANES];
  logic signed [  FIR_W-1:0] s1_fir          [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fir_sum[lane] = '0;
      for (int t = 0; t < EQ_TAPS; t++) begin
        if (lane >= t) begin
          fir_sum[lane] = fir_sum[lane] +
              FIR_W'(tap_product(lane_tap[lane/LANES_PER_COPY][t], s0_sample[lane-t]));
        end else begin
          fir_sum[lane] = fir_sum[lane] +
              FIR_W'(tap_product(lane_tap[lane/LANES_PER_COPY][t], s0_history[t-lane-1]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid        <= 1'b0;
      s1_gate         <= '0;
      s1_read_start   <= 1'b0;
      s1_sector_start <= 1'b0;
      s1_read_end     <= 1'b0;
    end else begin
      s1_valid        <= s0_valid;
      s1_gate         <= s0_gate;
      s1_read_start   <= s0_read_start;
      s1_sector_start <= s0_sector_start;
      s1_read_end     <= s0_read_end;
    end
  end

  // The gain has a copy for each lane, kept apart in synthesis, to cut its fan-out.
  (* keep *) logic [EQ_GAIN_W-1:0] s1_gain[LANES];

  // The accumulators and the slicer threshold change only as a word enters,
  // so here they still hold the values of the word in stage 0.
  always_ff @(posedge clk) begin
    s1_fir <= fir_sum;
    for (int lane = 0; lane < LANES; lane++) begin
      s1_gain[lane] <= adapt.gain;
    end
    s1_dc    <= adapt.dc;
    s1_slice <= slice_thr;
  end

  // GAIN
  // The gain multiply is split into partial products of four, three and three
  // gain bits, and the rounding stage adds them.
  logic                        s2_valid;
  logic        [    LANES-1:0] s2_gate;
  logic                        s2_read_start;
  logic                        s2_sector_start;
  logic                        s2_read_end;
  logic signed [  EQ_DC_W-1:0] s2_dc;
  logic        [  SLICE_W-1:0] s2_slice;
  logic signed [PARTIAL_W-1:0] s2_low          [LANES];
  logic signed [PARTIAL_W-1:0] s2_mid          [LANES];
  logic signed [PARTIAL_W-1:0] s2_high         [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid        <= 1'b0;
      s2_gate         <= '0;
      s2_read_start   <= 1'b0;
      s2_sector_start <= 1'b0;
      s2_read_end     <= 1'b0;
    end else begin
      s2_valid        <= s1_valid;
      s2_gate         <= s1_gate;
      s2_read_start   <= s1_read_start;
      s2_sector_start <= s1_sector_start;
      s2_read_end     <= s1_read_end;
    end
  end

  always_ff @(posedge clk) begin
    s2_dc    <= s1_dc;
    s2_slice <= s1_slice;
    for (int lane = 0; lane < LANES; lane++) begin
      s2_low[lane]  <= s1_fir[lane] * $signed({1'b0, s1_gain[lane][GAIN_LOW-1:0]});
      s2_mid[lane]  <= s1_fir[lane] * $signed({1'b0, s1_gain[lane][GAIN_MID-1:GAIN_LOW]});
      s2_high[lane] <= s1_fir[lane] * $signed({1'b0, s1_gain[lane][EQ_GAIN_W-1:GAIN_MID]});
    end
  end

  // ROUNDING, DC AND SLICER
  logic signed [   SCALED_W-1:0] rounded   [LANES];
  logic signed [    LEVEL_W-1:0] level     [LANES];
  logic signed [       EQ_W-1:0] z_next    [LANES];
  logic        [     TENT_W-1:0] tent_next [LANES];
  logic signed [SLICE_CMP_W-1:0] slice_pos;
  logic signed [SLICE_CMP_W-1:0] slice_neg;

  assign slice_pos = SLICE_CMP_W'(s2_slice);
  assign slice_neg = -slice_pos;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rounded[lane] = (SCALED_W'(s2_high[lane]) <<< GAIN_MID) + (SCALED_W'(s2_mid[lane]) <<< GAIN_LOW)
          + SCALED_W'(s2_low[lane]) + ROUND_HALF;
      level[lane] = LEVEL_W'(rounded[lane] >>> ROUND_SHIFT) + LEVEL_W'(s2_dc);
      if (level[lane] > Z_MAX) begin
        z_next[lane] = EQ_W'(Z_MAX);
      end else if (level[lane] < Z_MIN) begin
        z_next[lane] = EQ_W'(Z_MIN);
      end else begin
        z_next[lane] = EQ_W'(level[lane]);
      end
      if (SLICE_CMP_W'(z_next[lane]) > slice_pos) begin
        tent_next[lane] = TENT_POS;
      end else if (SLICE_CMP_W'(z_next[lane]) < slice_neg) begin
        tent_next[lane] = TENT_NEG;
      end else begin
        tent_next[lane] = TENT_ZERO;
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid        <= 1'b0;
      out.gate         <= '0;
      out.read_start   <= 1'b0;
      out.sector_start <= 1'b0;
      out.read_end     <= 1'b0;
    end else begin
      out.valid        <= s2_valid;
      out.gate         <= s2_gate;
      out.read_start   <= s2_read_start;
      out.sector_start <= s2_sector_start;
      out.read_end     <= s2_read_end;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      out.z[lane]    <= z_next[lane];
      out.tent[lane] <= tent_next[lane];
    end
  end

endmodule
