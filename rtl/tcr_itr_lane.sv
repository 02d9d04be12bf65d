// One lane of the polyphase interpolator, an 8-tap multiply-accumulate in four stages.
module tcr_itr_lane
  import tcr_pkg::*;
(
    input  logic                           clk,
    input  logic [  LANE_W-1:0]            tap_base,
    input  logic [ PHASE_W-1:0]            phase,
    input  logic [ 2*LANES-1:0][ADC_W-1:0] window,    // previous and current ADC word
    output logic [SAMPLE_W-1:0]            sample
);

  localparam int unsigned WINDOW_IDX_W = $clog2(2 * LANES);
  localparam int unsigned TAP_W = $clog2(INTERP_TAPS);
  localparam int unsigned PROD_W = INTERP_COEF_W + ADC_W;
  localparam int unsigned HALF_TAPS = INTERP_TAPS / 2;
  localparam int unsigned ACC_W = PROD_W + $clog2(INTERP_TAPS);
  // Rows sum to 256 and the output carries four LSBs per ADC LSB.
  localparam int unsigned OUT_SHIFT = 6;
  localparam logic signed [ACC_W-1:0] ROUND_BIAS = ACC_W'(1) <<< (OUT_SHIFT - 1);
  localparam int unsigned SCALED_W = ACC_W - OUT_SHIFT;
  localparam logic signed [SCALED_W-1:0] SAMPLE_MAX = SCALED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] SAMPLE_MIN = -SAMPLE_MAX - SCALED_W'(1);

  logic        [       LANE_W-1:0] base_q;
  logic        [      PHASE_W-1:0] phase_q;
  logic signed [        ADC_W-1:0] tap_q    [INTERP_TAPS];
  logic signed [INTERP_COEF_W-1:0] coef_q   [INTERP_TAPS];
  logic signed [       PROD_W-1:0] product_q[INTERP_TAPS];
  logic signed [        ACC_W-1:0] half_sum [          2];
  logic signed [        ACC_W-1:0] half_q   [          2];
  logic signed [        ACC_W-1:0] total;
  logic signed [     SCALED_W-1:0] scaled;

  // POSITION
  always_ff @(posedge clk) begin
    base_q  <= tap_base;
    phase_q <= phase;
  end

  // TAP SELECT AND COEFFICIENTS
  // Tap t of a bit at n takes window sample n - 3 + t + 8, that is base + 1 + t.
  always_ff @(posedge clk) begin
    for (int t = 0; t < INTERP_TAPS; t++) begin
      tap_q[t]  <= window[WINDOW_IDX_W'(base_q)+WINDOW_IDX_W'(t+1)];
      coef_q[t] <= tcr_interp_pkg::coef(phase_q, TAP_W'(t));
    end
  end

  // PRODUCTS
  always_ff @(posedge clk) begin
    for (int t = 0; t < INTERP_TAPS; t++) begin
      product_q[t] <= PROD_W'(coef_q[t]) * PROD_W'(tap_q[t]);
    end
  end

  // HALF SUMS
  always_comb begin
    half_sum[0] = ROUND_BIAS;
    half_sum[1] = '0;
    for (int t = 0; t < HALF_TAPS; t++) begin
      half_sum[0] = half_sum[0] + ACC_W'(product_q[t]);
      half_sum[1] = half_sum[1] + ACC_W'(product_q[t+HALF_TAPS]);
    end
  end

  always_ff @(posedge clk) begin
    half_q <= half_sum;
  end

  // ROUND AND SATURATE
  assign total  = half_q[0] + half_q[1];
  assign scaled = SCALED_W'(total >>> OUT_SHIFT);

  always_ff @(posedge clk) begin
    if (scaled > SAMPLE_MAX) begin
      sample <= SAMPLE_W'(SAMPLE_MAX);
    end else if (scaled < SAMPLE_MIN) begin
      sample <= SAMPLE_W'(SAMPLE_MIN);
    end else begin
      sample <= SAMPLE_W'(scaled);
    end
  end

endmodule
