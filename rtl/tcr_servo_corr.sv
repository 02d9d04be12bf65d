// Sine correlator: block sums and levels for qualification, burst window sums for the CORDIC.
module tcr_servo_corr
  import tcr_pkg::LANES;
  import tcr_pkg::ADC_W;
  import tcr_servo_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          tcr_servo_ctl_if.path   ctl,
          tcr_servo_lane_if.corr  lanes,
          tcr_servo_det_if.corr   det,
          tcr_servo_vec_if.source burst
);

  localparam int unsigned TABLE_SIZE = 1 << SINE_ADDR_W;
  localparam logic [SINE_ADDR_W-1:0] QUARTER = SINE_ADDR_W'(TABLE_SIZE / 4);
  localparam int unsigned PAIR_W = BLOCK_SUM_W + 1;
  localparam int unsigned MAG_W = BLOCK_SUM_W;
  localparam int unsigned EST_W = MAG_W + 1;
  localparam int unsigned EST_SHIFT = 6;
  localparam int unsigned E16_W = 16;
  localparam int unsigned F16_W = 16;
  localparam int unsigned LEVEL_SHIFT = 12;
  localparam int unsigned POWER_W = E16_W + F16_W;
  localparam logic [E16_W-1:0] E16_MAX = '1;
  localparam logic [F16_W-1:0] F16_MAX = '1;
  localparam int unsigned VEC_DELAY = BLOCK_LAT - 2;  // vector stage to block_done
  localparam int unsigned BURST_DELAY = BURST_LAT - 3;  // scaled vector to the CORDIC input

  // cos(2 pi a / 64) x 127, rounded half away from zero
  localparam logic signed [SINE_W-1:0] COS_TABLE[TABLE_SIZE] = '{
      8'sd127,
      8'sd126,
      8'sd125,
      8'sd122,
      8'sd117,
      8'sd112,
      8'sd106,
      8'sd98,
      8'sd90,
      8'sd81,
      8'sd71,
      8'sd60,
      8'sd49,
      8'sd37,
      8'sd25,
      8'sd12,
      8'sd0,
      -8'sd12,
      -8'sd25,
      -8'sd37,
      -8'sd49,
      -8'sd60,
      -8'sd71,
      -8'sd81,
      -8'sd90,
      -8'sd98,
      -8'sd106,
      -8'sd112,
      -8'sd117,
      -8'sd122,
      -8'sd125,
      -8'sd126,
      -8'sd127,
      -8'sd126,
      -8'sd125,
      -8'sd122,
      -8'sd117,
      -8'sd112,
      -8'sd106,
      -8'sd98,
      -8'sd90,
      -8'sd81,
      -8'sd71,
      -8'sd60,
      -8'sd49,
      -8'sd37,
      -8'sd25,
      -8'sd12,
      8'sd0,
      8'sd12,
      8'sd25,
      8'sd37,
      8'sd49,
      8'sd60,
      8'sd71,
      8'sd81,
      8'sd90,
      8'sd98,
      8'sd106,
      8'sd112,
      8'sd117,
      8'sd122,
      8'sd125,
      8'sd126
  };

  function automatic logic signed [VEC_W-1:0] saturate(input logic signed [BURST_SUM_W-1:0] value);
    localparam logic signed [BURST_SUM_W-1:0] TOP = BURST_SUM_W'((1 << (VEC_W - 1)) - 1);
    localparam logic signed [BURST_SUM_W-1:0] BOTTOM = -BURST_SUM_W'(1 << (VEC_W - 1));
    if (value > TOP) begin
      saturate = VEC_W'(TOP);
    end else if (value < BOTTOM) begin
      saturate = VEC_W'(BOTTOM);
    end else begin
      saturate = VEC_W'(value);
    end
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [BLOCK_SUM_W-1:0] value);
    magnitude = value[BLOCK_SUM_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] prod_i                                    [LANES];
  logic signed [PRODUCT_W-1:0] prod_q                                    [LANES];
  logic        [    LANES-1:0] block_tail;  // lanes of the current block
  logic        [    LANES-1:0] block_head;  // lanes of the next block
  logic        [    LANES-1:0] tail_now;
  logic                        block_end;
  logic                        block_start;

  always_comb begin
    logic later;
    later = 1'b0;
    for (int l = LANES - 1; l >= 0; l--) begin
      later       = later || lanes.block_last[l];
      tail_now[l] = later || lanes.block_last == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_tail  <= '0;
      block_head  <= '0;
      block_end   <= 1'b0;
      block_start <= 1'b0;
    end else begin
      block_tail  <= lanes.run ? tail_now : '0;
      block_head  <= lanes.run ? ~tail_now : '0;
      block_end   <= lanes.run && lanes.block_last != '0;
      block_start <= lanes.rise || !lanes.run;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      prod_i[l] <= PRODUCT_W'($signed(lanes.sample[l])) * PRODUCT_W'(COS_TABLE[lanes.addr[l]]);
      prod_q[l] <= PRODUCT_W'($signed(
          lanes.sample[l]
      )) * PRODUCT_W'(COS_TABLE[lanes.addr[l]-QUARTER]);
    end
  end

  // BLOCK SUMS
  logic signed [BLOCK_SUM_W-1:0] acc_i;
  logic signed [BLOCK_SUM_W-1:0] acc_q;
  logic signed [BLOCK_SUM_W-1:0] acc_i_now;
  logic signed [BLOCK_SUM_W-1:0] acc_q_now;
  logic signed [BLOCK_SUM_W-1:0] tail_i;
  logic signed [BLOCK_SUM_W-1:0] tail_q;
  logic signed [BLOCK_SUM_W-1:0] head_i;
  logic signed [BLOCK_SUM_W-1:0] head_q;
  logic signed [BLOCK_SUM_W-1:0] block_i;
  logic signed [BLOCK_SUM_W-1:0] block_q;
  logic                          block_valid;

  always_comb begin
    tail_i = '0;
    tail_q = '0;
    head_i = '0;
    head_q = '0;
    for (int l = 0; l < LANES; l++) begin
      if (block_tail[l]) begin
        tail_i = tail_i + BLOCK_SUM_W'(prod_i[l]);
        tail_q = tail_q + BLOCK_SUM_W'(prod_q[l]);
      end
      if (block_head[l]) begin
        head_i = head_i + BLOCK_SUM_W'(prod_i[l]);
        head_q = head_q + BLOCK_SUM_W'(prod_q[l]);
      end
    end
  end

  assign acc_i_now = block_start ? '0 : acc_i;
  assign acc_q_now = block_start ? '0 : acc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_i       <= '0;
      acc_q       <= '0;
      block_valid <= 1'b0;
    end else begin
      block_valid <= block_end;
      if (block_end) begin
        acc_i <= head_i;
        acc_q <= head_q;
      end else begin
        acc_i <= acc_i_now + tail_i;
        acc_q <= acc_q_now + tail_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    block_i <= acc_i_now + tail_i;
    block_q <= acc_q_now + tail_q;
  end

  // BLOCK VECTOR AND MAGNITUDES
  logic signed [BLOCK_SUM_W-1:0] prev_i;
  logic signed [BLOCK_SUM_W-1:0] prev_q;
  logic signed [     PAIR_W-1:0] pair_i;
  logic signed [     PAIR_W-1:0] pair_q;
  logic        [      MAG_W-1:0] mag_i;
  logic        [      MAG_W-1:0] mag_q;
  logic signed [      VEC_W-1:0] vec_i     [VEC_DELAY];
  logic signed [      VEC_W-1:0] vec_q     [VEC_DELAY];
  logic                          mag_valid;
  logic                          start_d;

  assign pair_i = PAIR_W'(prev_i) + PAIR_W'(block_i);
  assign pair_q = PAIR_W'(prev_q) + PAIR_W'(block_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_d   <= 1'b0;
      prev_i    <= '0;
      prev_q    <= '0;
      mag_valid <= 1'b0;
    end else begin
      start_d   <= block_start;
      mag_valid <= block_valid;
      if (block_valid) begin
        prev_i <= block_i;
        prev_q <= block_q;
      end else if (start_d) begin
        prev_i <= '0;
        prev_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    mag_i    <= magnitude(block_i);
    mag_q    <= magnitude(block_q);
    vec_i[0] <= saturate(BURST_SUM_W'(pair_i >>> BLOCK_VEC_SHIFT));
    vec_q[0] <= saturate(BURST_SUM_W'(pair_q >>> BLOCK_VEC_SHIFT));
    for (int d = 1; d < VEC_DELAY; d++) begin
      vec_i[d] <= vec_i[d-1];
      vec_q[d] <= vec_q[d-1];
    end
  end

  // LEVEL
  logic [  EST_W-1:0] est_i_big;
  logic [  EST_W-1:0] est_q_big;
  logic [  EST_W-1:0] est;
  logic [  E16_W-1:0] e16;
  logic [  F16_W-1:0] f16;
  logic [POWER_W-1:0] power;
  logic               est_valid;
  logic               power_valid;
  logic               qualified;
  logic               done;

  assign est_i_big = EST_W'(mag_i) + EST_W'(mag_q >> 1);
  assign est_q_big = EST_W'(mag_q) + EST_W'(mag_i >> 1);
  assign est = mag_i >= mag_q ? est_i_big : est_q_big;

  // 4 samples per cell gives exactly 2^16, which saturates
  assign f16 = (ctl.cfg.freq >> EST_SHIFT) > FREQ_W'(F16_MAX) ? F16_MAX : F16_W'(ctl.cfg.freq >> EST_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      est_valid   <= 1'b0;
      power_valid <= 1'b0;
      done        <= 1'b0;
    end else begin
      est_valid   <= mag_valid;
      power_valid <= est_valid;
      done        <= power_valid;
    end
  end

  always_ff @(posedge clk) begin
    e16       <= (est >> EST_SHIFT) > EST_W'(E16_MAX) ? E16_MAX : E16_W'(est >> EST_SHIFT);
    power     <= POWER_W'(e16) * POWER_W'(f16);
    qualified <= (power >> LEVEL_SHIFT) >= POWER_W'(ctl.cfg.qual_thr);
  end

  assign det.block_done      = done;
  assign det.block_qualified = qualified;
  assign det.block_vec_i     = vec_i[VEC_DELAY-1];
  assign det.block_vec_q     = vec_q[VEC_DELAY-1];

  // BURST SUMS
  // Products wait one clock for the burst windows, which trail their samples by two.
  logic signed [  PRODUCT_W-1:0] window_i    [      LANES];
  logic signed [  PRODUCT_W-1:0] window_q    [      LANES];
  logic signed [BURST_SUM_W-1:0] sum_i;
  logic signed [BURST_SUM_W-1:0] sum_q;
  logic signed [BURST_SUM_W-1:0] bacc_i;
  logic signed [BURST_SUM_W-1:0] bacc_q;
  logic signed [BURST_SUM_W-1:0] bacc_i_now;
  logic signed [BURST_SUM_W-1:0] bacc_q_now;
  logic signed [BURST_SUM_W-1:0] total_i;
  logic signed [BURST_SUM_W-1:0] total_q;
  logic                          total_valid;
  logic        [            1:0] total_tag;
  logic signed [      VEC_W-1:0] out_i       [BURST_DELAY];
  logic signed [      VEC_W-1:0] out_q       [BURST_DELAY];
  logic                          out_valid   [BURST_DELAY];
  logic        [            1:0] out_tag     [BURST_DELAY];

  always_ff @(posedge clk) begin
    window_i <= prod_i;
    window_q <= prod_q;
  end

  always_comb begin
    sum_i = '0;
    sum_q = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lanes.burst_win[l]) begin
        sum_i = sum_i + BURST_SUM_W'(window_i[l]);
        sum_q = sum_q + BURST_SUM_W'(window_q[l]);
      end
    end
  end

  assign bacc_i_now = lanes.burst_clear ? '0 : bacc_i;
  assign bacc_q_now = lanes.burst_clear ? '0 : bacc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bacc_i      <= '0;
      bacc_q      <= '0;
      total_valid <= 1'b0;
      total_tag   <= '0;
    end else begin
      total_valid <= lanes.burst_end;
      total_tag   <= lanes.burst_index;
      if (lanes.burst_end) begin
        bacc_i <= '0;
        bacc_q <= '0;
      end else begin
        bacc_i <= bacc_i_now + sum_i;
        bacc_q <= bacc_q_now + sum_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    total_i <= bacc_i_now + sum_i;
    total_q <= bacc_q_now + sum_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < BURST_DELAY; d++) begin
        out_valid[d] <= 1'b0;
        out_tag[d]   <= '0;
      end
    end else begin
      out_valid[0] <= total_valid;
      out_tag[0]   <= total_tag;
      for (int d = 1; d < BURST_DELAY; d++) begin
        out_valid[d] <= out_valid[d-1];
        out_tag[d]   <= out_tag[d-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    out_i[0] <= saturate(total_i >>> BURST_VEC_SHIFT);
    out_q[0] <= saturate(total_q >>> BURST_VEC_SHIFT);
    for (int d = 1; d < BURST_DELAY; d++) begin
      out_i[d] <= out_i[d-1];
      out_q[d] <= out_q[d-1];
    end
  end

  assign burst.valid = out_valid[BURST_DELAY-1];
  assign burst.tag   = 3'(out_tag[BURST_DELAY-1]);
  assign burst.x     = out_i[BURST_DELAY-1];
  assign burst.y     = out_q[BURST_DELAY-1];

endmodule
