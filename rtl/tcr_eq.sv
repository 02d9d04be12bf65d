// Ten-tap eight-lane equalizer with fixed gain, DC offset and a ternary slicer.
module tcr_eq
  import tcr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          tcr_snap_if.unit   snap,
          tcr_sample_if.sink in,
          tcr_eq_if.source   out
);

  localparam int unsigned HISTORY = EQ_TAPS - 1;  // samples kept from earlier words
  localparam int unsigned PRODUCT_W = EQ_COEF_W + SAMPLE_W;
  localparam int unsigned FIR_W = PRODUCT_W + $clog2(EQ_TAPS);
  localparam int unsigned SCALED_W = FIR_W + EQ_GAIN_W + 1;
  localparam int unsigned ROUND_SHIFT = 16;
  localparam int unsigned LEVEL_W = SCALED_W - ROUND_SHIFT + 1;
  localparam int unsigned SLICE_CMP_W = SLICE_W + 2;
  localparam int unsigned SWITCH_COUNT_W = $clog2(EQ_SWITCH_WORDS + 1);
  localparam logic signed [SCALED_W-1:0] ROUND_HALF = SCALED_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [LEVEL_W-1:0] Z_MAX = LEVEL_W'((1 << (EQ_W - 1)) - 1);
  localparam logic signed [LEVEL_W-1:0] Z_MIN = -LEVEL_W'(1 << (EQ_W - 1));

  function automatic logic signed [PRODUCT_W-1:0] tap_product(
      input logic signed [EQ_COEF_W-1:0] coef, input logic signed [SAMPLE_W-1:0] sample);
    return PRODUCT_W'(coef) * PRODUCT_W'(sample);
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

  // INPUT WORD AND HISTORY
  logic                       s0_valid;
  logic                       s0_load;
  logic        [   LANES-1:0] s0_gate;
  logic                       s0_read_start;
  logic                       s0_sector_start;
  logic                       s0_read_end;
  logic signed [SAMPLE_W-1:0] s0_sample       [  LANES];
  logic signed [SAMPLE_W-1:0] s0_history      [HISTORY];  // index 0 is the bit just before lane 0

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid        <= 1'b0;
      s0_load         <= 1'b0;
      s0_gate         <= '0;
      s0_read_start   <= 1'b0;
      s0_sector_start <= 1'b0;
      s0_read_end     <= 1'b0;
    end else begin
      s0_valid        <= in.valid;
      s0_load         <= load_fields;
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

  // FIELDS
  // Every field is taken from the snapshot on the change-over word. Gain, offset and threshold
  // then move into use as that word reaches their stage, so earlier words in the pipeline
  // finish with the previous sector's values.
  logic signed [EQ_COEF_W-1:0] tap        [EQ_TAPS];
  logic        [EQ_GAIN_W-1:0] next_gain;
  logic signed [  EQ_DC_W-1:0] next_dc;
  logic        [  SLICE_W-1:0] next_slice;
  logic        [EQ_GAIN_W-1:0] gain;
  logic signed [  EQ_DC_W-1:0] dc_offset;
  logic        [  SLICE_W-1:0] slice_thr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        tap[t] <= '0;
      end
      next_gain  <= '0;
      next_dc    <= '0;
      next_slice <= '0;
    end else if (load_fields) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        tap[t] <= $signed(snap.data[F_EQ_TAP+EQ_COEF_W*t+:EQ_COEF_W]);
      end
      next_gain  <= snap.data[F_EQ_GAIN+:EQ_GAIN_W];
      next_dc    <= $signed(snap.data[F_EQ_DC+:EQ_DC_W]);
      next_slice <= snap.data[F_SLICE_THR+:SLICE_W];
    end
  end

  // FIR
  logic                    s1_valid;
  logic                    s1_load;
  logic        [LANES-1:0] s1_gate;
  logic                    s1_read_start;
  logic                    s1_sector_start;
  logic                    s1_read_end;
  logic signed [FIR_W-1:0] fir_sum         [LANES];
  logic signed [FIR_W-1:0] s1_fir          [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fir_sum[lane] = '0;
      for (int t = 0; t < EQ_TAPS; t++) begin
        if (lane >= t) begin
          fir_sum[lane] = fir_sum[lane] + FIR_W'(tap_product(tap[t], s0_sample[lane-t]));
        end else begin
          fir_sum[lane] = fir_sum[lane] + FIR_W'(tap_product(tap[t], s0_history[t-lane-1]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid        <= 1'b0;
      s1_load         <= 1'b0;
      s1_gate         <= '0;
      s1_read_start   <= 1'b0;
      s1_sector_start <= 1'b0;
      s1_read_end     <= 1'b0;
      gain            <= '0;
    end else begin
      s1_valid        <= s0_valid;
      s1_load         <= s0_valid && s0_load;
      s1_gate         <= s0_gate;
      s1_read_start   <= s0_read_start;
      s1_sector_start <= s0_sector_start;
      s1_read_end     <= s0_read_end;
      if (s0_valid && s0_load) begin
        gain <= next_gain;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_fir <= fir_sum;
  end

  // GAIN
  logic                       s2_valid;
  logic        [   LANES-1:0] s2_gate;
  logic                       s2_read_start;
  logic                       s2_sector_start;
  logic                       s2_read_end;
  logic signed [SCALED_W-1:0] s2_scaled       [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid        <= 1'b0;
      s2_gate         <= '0;
      s2_read_start   <= 1'b0;
      s2_sector_start <= 1'b0;
      s2_read_end     <= 1'b0;
      dc_offset       <= '0;
      slice_thr       <= '0;
    end else begin
      s2_valid        <= s1_valid;
      s2_gate         <= s1_gate;
      s2_read_start   <= s1_read_start;
      s2_sector_start <= s1_sector_start;
      s2_read_end     <= s1_read_end;
      if (s1_valid && s1_load) begin
        dc_offset <= next_dc;
        slice_thr <= next_slice;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_scaled[lane] <= SCALED_W'(s1_fir[lane]) * $signed(SCALED_W'(gain));
    end
  end

  // ROUNDING, DC AND SLICER
  logic signed [    LEVEL_W-1:0] level     [LANES];
  logic signed [       EQ_W-1:0] z_next    [LANES];
  logic        [     TENT_W-1:0] tent_next [LANES];
  logic signed [SLICE_CMP_W-1:0] slice_pos;
  logic signed [SLICE_CMP_W-1:0] slice_neg;

  assign slice_pos = $signed({2'b00, slice_thr});
  assign slice_neg = -slice_pos;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      level[lane] = LEVEL_W'((s2_scaled[lane] + ROUND_HALF) >>> ROUND_SHIFT) + LEVEL_W'(dc_offset);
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
