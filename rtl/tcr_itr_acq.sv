// Acquisition phase detector on each ADC word's bits against the 2T pattern.
module tcr_itr_acq
  import tcr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // group in the NCO
    input logic group_valid,
    input logic [LANE_COUNT_W-1:0] group_count,
    input logic [PATTERN_PHASE_W-1:0] group_first,  // first bit index mod 4
    input logic group_enable,
    input logic [LANES-1:0][LANE_W-1:0] tap_base,
    input logic [LANES-1:0][PHASE_W-1:0] phase,
    // ADC window one cycle later, as the lanes see it
    input logic [2*LANES-1:0][ADC_W-1:0] window,
    input logic [PATTERN_PHASE_W-1:0] pattern,  // 2T phase from the zero-phase start
    input logic [LOOP_SHIFT_W-1:0] kp,
    input logic [LOOP_SHIFT_W-1:0] ki,
    // error of the group, used five ADC words after it
    output logic acq_stop,  // a group broke the 2T pattern
    output logic acq_valid,
    output logic signed [LOOP_PROP_W-1:0] acq_prop,
    output logic signed [LOOP_DELTA_W-1:0] acq_delta
);

  localparam int unsigned WINDOW_IDX_W = $clog2(2 * LANES);
  localparam int unsigned COS_W = 9;  // 256 is one
  localparam int unsigned QUARTER_W = ADC_W + COS_W + 1;  // 1/256 ADC LSB
  localparam int unsigned ERROR_W = QUARTER_W + $clog2(LANES);
  localparam int unsigned PROP_SHIFT = 12;
  localparam int unsigned DELTA_SHIFT = 20;
  localparam logic signed [LOOP_PROP_W-1:0] PROP_LIMIT = LOOP_PROP_W'(1) <<< (NCO_FRAC_W - 2);
  localparam logic [PATTERN_PHASE_W-1:0] PHASE_PLUS = 0;  // bit expected at +A
  localparam logic [PATTERN_PHASE_W-1:0] PHASE_MINUS = 2;  // bit expected at -A

  typedef logic signed [QUARTER_W-1:0] quarter_t;
  typedef logic signed [ERROR_W-1:0] error_t;

  typedef struct packed {
    logic                       valid;
    logic                       enable;
    logic [LANE_COUNT_W-1:0]    count;
    logic [PATTERN_PHASE_W-1:0] first;
  } group_t;

  // POSITION
  group_t              s1_group;
  logic   [LANE_W-1:0] s1_base  [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_group <= '0;
    end else begin
      s1_group <= '{
          valid: group_valid,
          enable: group_enable,
          count: group_count,
          first: group_first
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      s1_base[j] <= tap_base[j];
    end
  end

  // QUARTER-RATE INTERPOLATION
  // Two samples give the bit's value exactly for a sine at a quarter of the
  // sample rate, which the 2T preamble is to within the rate offset:
  // v = c(f) x(n) + c(64 - f) x(n + 1), c(f) = round(256 cos(pi f / 128)).
  // x(n) and x(n + 1) are taps 3 and 4 of the interpolator window. The value is
  // ready three cycles before the interpolator's, which shortens the loop.
  localparam logic [COS_W-1:0] COSINE[PHASES+1] = '{
      9'd256,
      9'd256,
      9'd256,
      9'd255,
      9'd255,
      9'd254,
      9'd253,
      9'd252,
      9'd251,
      9'd250,
      9'd248,
      9'd247,
      9'd245,
      9'd243,
      9'd241,
      9'd239,
      9'd237,
      9'd234,
      9'd231,
      9'd229,
      9'd226,
      9'd223,
      9'd220,
      9'd216,
      9'd213,
      9'd209,
      9'd206,
      9'd202,
      9'd198,
      9'd194,
      9'd190,
      9'd185,
      9'd181,
      9'd177,
      9'd172,
      9'd167,
      9'd162,
      9'd157,
      9'd152,
      9'd147,
      9'd142,
      9'd137,
      9'd132,
      9'd126,
      9'd121,
      9'd115,
      9'd109,
      9'd104,
      9'd98,
      9'd92,
      9'd86,
      9'd80,
      9'd74,
      9'd68,
      9'd62,
      9'd56,
      9'd50,
      9'd44,
      9'd38,
      9'd31,
      9'd25,
      9'd19,
      9'd13,
      9'd6,
      9'd0
  };

  // The coefficients are looked up before the register to keep the table out of
  // the next stage, whose sums feed the error terms.
  logic [COS_W-1:0] s1_near_cosine[LANES];
  logic [COS_W-1:0] s1_far_cosine [LANES];

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      s1_near_cosine[j] <= COSINE[(PHASE_W+1)'(phase[j])];
      s1_far_cosine[j]  <= COSINE[(PHASE_W+1)'(PHASES-int'(phase[j]))];
    end
  end

  logic s2_valid;
  logic s2_enable;
  logic [LANE_COUNT_W-1:0] s2_count;
  quarter_t s2_value[LANES];
  logic [PATTERN_PHASE_W-1:0] s2_phase[LANES];  // pattern phase of each lane's bit
  logic [LANES-1:0] s2_used;  // lanes that hold a bit of the group

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_enable <= 1'b0;
      s2_count  <= '0;
      s2_used   <= '0;
    end else begin
      s2_valid  <= s1_group.valid;
      s2_enable <= s1_group.enable;
      s2_count  <= s1_group.count;
      for (int j = 0; j < LANES; j++) begin
        s2_used[j] <= LANE_COUNT_W'(j) < s1_group.count;
      end
    end
  end

  // Lane controls are set a stage early to keep the detector's sum short.
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      s2_phase[j] <= s1_group.first + pattern + PATTERN_PHASE_W'(j);
    end
  end

  quarter_t lane_value[LANES];

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic signed [ADC_W-1:0] near;
      logic signed [ADC_W-1:0] far;
      near = $signed(window[WINDOW_IDX_W'(s1_base[j])+WINDOW_IDX_W'(4)]);
      far = $signed(window[WINDOW_IDX_W'(s1_base[j])+WINDOW_IDX_W'(5)]);
      lane_value[j] = quarter_t'($signed({1'b0, s1_near_cosine[j]})) * quarter_t'(near) +
          quarter_t'($signed({1'b0, s1_far_cosine[j]})) * quarter_t'(far);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      s2_value[j] <= lane_value[j];
    end
  end

  // PHASE ERROR TERMS
  // With the 2T samples at +A, 0, -A, 0 from pattern phase 0, each bit k adds
  // v(k) p(k-1) - v(k-1) p(k), where one of the two expected values is zero.
  // Gathered per value, a bit at an odd phase counts once, or twice if the next
  // bit is in the group too, and a bit at an even phase not at all. The terms
  // are weighted here so that the next stage adds only five. A negative term is
  // kept as its ones' complement and its one is counted in s2_carry, because a
  // negation after the interpolation would not fit in this stage.
  localparam int unsigned TERM_W = QUARTER_W + 1;
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned CARRY_W = $clog2(PAIRS + 1);

  typedef logic signed [TERM_W-1:0] term_t;

  logic [LANES-1:0] lane_used;
  logic [LANES-1:0] next_used;
  logic [LANES-1:0] lane_minus;
  logic [PATTERN_PHASE_W-1:0] first_phase;
  logic [CARRY_W-1:0] carry_next;
  logic [CARRY_W-1:0] s2_carry;
  term_t lane_term[LANES];
  term_t pair_next[PAIRS];
  term_t s2_pair[PAIRS];
  term_t last_term_next;
  term_t s2_last_term;
  quarter_t last_next;
  quarter_t last_q;  // last bit of the previous group

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (s2_valid) begin
      last_q <= s2_value[LANE_W'(s2_count-1'b1)];
    end
  end

  assign first_phase = s1_group.first + pattern;
  assign last_next   = s2_valid ? s2_value[LANE_W'(s2_count-1'b1)] : last_q;

  always_comb begin
    logic [PATTERN_PHASE_W-1:0] lane_phase;
    for (int j = 0; j < LANES; j++) begin
      lane_used[j] = LANE_COUNT_W'(j) < s1_group.count;
    end
    next_used = lane_used >> 1;

    for (int j = 0; j < LANES; j++) begin
      lane_phase = first_phase + PATTERN_PHASE_W'(j);
      lane_minus[j] = lane_phase[0] && lane_used[j] && lane_phase[1];
      if (lane_phase[0] && next_used[j]) begin
        lane_term[j] = term_t'(lane_value[j]) <<< 1;
      end else if (lane_phase[0] && lane_used[j]) begin
        lane_term[j] = term_t'(lane_value[j]);
      end else begin
        lane_term[j] = '0;
      end
    end

    // Of two neighbouring lanes only the one at an odd phase has a term.
    carry_next = '0;
    for (int i = 0; i < PAIRS; i++) begin
      pair_next[i] = (lane_term[2*i] | lane_term[2*i+1])
          ^ {TERM_W{lane_minus[2*i] || lane_minus[2*i+1]}};
      carry_next = carry_next + CARRY_W'(lane_minus[2*i] || lane_minus[2*i+1]);
    end

    if (!lane_used[0] || first_phase[0]) begin
      last_term_next = '0;
    end else if (first_phase[1]) begin
      last_term_next = term_t'(last_next);
    end else begin
      last_term_next = -term_t'(last_next);
    end
  end

  always_ff @(posedge clk) begin
    s2_pair      <= pair_next;
    s2_carry     <= carry_next;
    s2_last_term <= last_term_next;
  end

  // PHASE ERROR
  // A bit expected at +A or -A with the other sign or zero ends the preamble.
  error_t error;
  logic   broken;
  logic   stopped_q;  // the pattern broke since the window opened

  always_comb begin
    error = error_t'(s2_last_term) + error_t'(s2_carry);
    for (int i = 0; i < PAIRS; i++) begin
      error = error + error_t'(s2_pair[i]);
    end
  end

  always_comb begin
    broken = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      if (s2_used[j]) begin
        case (s2_phase[j])
          PHASE_PLUS: broken = broken || s2_value[j] <= 0;
          PHASE_MINUS: broken = broken || s2_value[j] >= 0;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (s2_valid) begin
      stopped_q <= s2_enable && (stopped_q || broken);
    end
  end

  // LOOP TERMS
  // Saturating the proportional term at a quarter sample changes no result,
  // because the step is clamped to a narrower range.
  function automatic logic signed [LOOP_PROP_W-1:0] to_prop(input error_t value,
                                                            input logic [LOOP_SHIFT_W-1:0] shift);
    logic signed [ERROR_W+PROP_SHIFT-1:0] shifted;
    if (shift == '0) return '0;
    shifted = ((ERROR_W + PROP_SHIFT)'(value) <<< PROP_SHIFT) >>> shift;
    if (shifted > (ERROR_W + PROP_SHIFT)'(PROP_LIMIT)) return PROP_LIMIT;
    if (shifted < -(ERROR_W + PROP_SHIFT)'(PROP_LIMIT)) return -PROP_LIMIT;
    return LOOP_PROP_W'(shifted);
  endfunction

  function automatic logic signed [LOOP_DELTA_W-1:0] to_delta(input error_t value,
                                                              input logic [LOOP_SHIFT_W-1:0] shift);
    logic signed [ERROR_W+DELTA_SHIFT-1:0] shifted;
    if (shift == '0) return '0;
    shifted = (ERROR_W + DELTA_SHIFT)'(value) <<< DELTA_SHIFT;
    return LOOP_DELTA_W'(shifted >>> shift);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_stop  <= 1'b0;
      acq_valid <= 1'b0;
      acq_prop  <= '0;
      acq_delta <= '0;
    end else begin
      acq_stop  <= s2_valid && s2_enable && !stopped_q && broken;
      acq_valid <= s2_valid && s2_enable && !stopped_q && !broken;
      acq_prop  <= (s2_enable && !stopped_q && !broken) ? to_prop(error, kp) : '0;
      acq_delta <= (s2_enable && !stopped_q && !broken) ? to_delta(error, ki) : '0;
    end
  end

endmodule
