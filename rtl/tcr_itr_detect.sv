// 2T preamble detection on the output words and the zero-phase estimate.
module tcr_itr_detect
  import tcr_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,              // read start
    input  logic [        OMEGA_W-1:0]               omega,
    // output words
    input  logic                                     word_valid,
    input  logic [          LANES-1:0][SAMPLE_W-1:0] word_sample,
    input  logic                                     word_read_start,
    input  logic                                     word_sector_start,
    input  logic [     WORD_IDX_W-1:0]               word_index,
    // detection
    output logic                                     detect,
    output logic [     WORD_IDX_W-1:0]               detect_word,
    // zero-phase start
    output logic                                     jump_valid,
    output logic [        OMEGA_W-1:0]               jump,
    output logic [PATTERN_PHASE_W-1:0]               pattern             // 2T phase after the jump
);

  localparam int unsigned RUN_WORDS = 4;
  localparam int unsigned HISTORY = 3;  // bits of the previous word that the terms reach back to
  localparam int unsigned MIN_AMPLITUDE = 64;  // |C| + |S| of one word, interpolator LSBs
  localparam int unsigned DFT_W = SAMPLE_W + 3;  // one word's C or S
  localparam int unsigned SUM_W = DFT_W + $clog2(RUN_WORDS);
  localparam int unsigned SPREAD_W = SAMPLE_W + 6;
  localparam int unsigned AMP_W = DFT_W + 1;
  localparam int unsigned RUN_W = $clog2(RUN_WORDS + 1);
  localparam int unsigned ANGLE_STEPS = 64;  // a quarter turn, one bit
  localparam int unsigned OCTANT_STEPS = ANGLE_STEPS / 2;
  localparam int unsigned INDEX_W = $clog2(OCTANT_STEPS);
  localparam int unsigned ANGLE_W = $clog2(ANGLE_STEPS + 1);
  localparam int unsigned TAN_W = 10;
  localparam int unsigned TAN_SHIFT = 10;  // thresholds are tan times 1024
  localparam int unsigned MAG_W = SUM_W;
  localparam int unsigned PRODUCT_W = MAG_W + TAN_W;
  localparam int unsigned FRAC_W = $clog2(ANGLE_STEPS);

  // round(1024 tan((2i + 1) pi / 256)): octant boundaries halfway between the 64ths of a quarter turn
  localparam logic [TAN_W-1:0] TAN_LIMIT[OCTANT_STEPS] = '{
      10'd13,
      10'd38,
      10'd63,
      10'd88,
      10'd114,
      10'd139,
      10'd165,
      10'd191,
      10'd217,
      10'd243,
      10'd270,
      10'd297,
      10'd324,
      10'd352,
      10'd381,
      10'd410,
      10'd439,
      10'd469,
      10'd500,
      10'd531,
      10'd564,
      10'd597,
      10'd631,
      10'd666,
      10'd703,
      10'd740,
      10'd779,
      10'd820,
      10'd862,
      10'd905,
      10'd951,
      10'd999
  };

  typedef logic signed [DFT_W-1:0] dft_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // QUARTER-RATE DFT OF ONE WORD
  // Lane i of every word is bit 8w + i, so its quarter-rate phase is i mod 4.
  logic signed [SAMPLE_W-1:0] y[LANES+HISTORY];  // previous word's last bits first
  logic signed [SAMPLE_W-1:0] last_q[HISTORY];
  dft_t cosine;
  dft_t sine;
  logic [SPREAD_W-1:0] spread;  // sum of |y(k) - y(k-2)|
  logic [SAMPLE_W+2:0] bend_flip[LANES];  // y(k) + y(k-2) - y(k-1) - y(k-3), ones' complement if negative
  logic [LANES-1:0] bend_sign;

  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      y[i] = word_read_start ? '0 : last_q[i];
    end
    for (int i = 0; i < LANES; i++) begin
      y[i+HISTORY] = $signed(word_sample[i]);
    end
  end

  // Each bend magnitude is kept as its ones' complement and its sign bit, and
  // the 2T test sums them, so the eight negations share the carry chain of
  // that sum.
  always_comb begin
    logic signed [  SAMPLE_W:0] difference;
    logic        [  SAMPLE_W:0] magnitude;
    logic signed [SAMPLE_W+2:0] bend;
    logic                       bend_negative;
    cosine = '0;
    sine   = '0;
    spread = '0;
    for (int i = 0; i < LANES; i++) begin
      case (i % 4)
        0: cosine = cosine + dft_t'(y[i+HISTORY]);
        1: sine = sine + dft_t'(y[i+HISTORY]);
        2: cosine = cosine - dft_t'(y[i+HISTORY]);
        default: sine = sine - dft_t'(y[i+HISTORY]);
      endcase
      difference = (SAMPLE_W + 1)'(y[i+HISTORY]) - (SAMPLE_W + 1)'(y[i+1]);
      magnitude = difference[SAMPLE_W] ? -difference : difference;
      spread = spread + SPREAD_W'(magnitude);
      bend = (SAMPLE_W + 3)'(y[i+HISTORY]) + (SAMPLE_W + 3)'(y[i+1]) - (SAMPLE_W + 3)'(y[i+2])
          - (SAMPLE_W + 3)'(y[i]);
      bend_negative = bend[SAMPLE_W+2];
      bend_flip[i] = bend ^ {(SAMPLE_W + 3) {bend_negative}};
      bend_sign[i] = bend_negative;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < HISTORY; i++) begin
        last_q[i] <= '0;
      end
    end else if (word_valid) begin
      for (int i = 0; i < HISTORY; i++) begin
        last_q[i] <= y[LANES+i];
      end
    end
  end

  logic                  s1_valid;
  logic                  s1_sector_start;
  logic [WORD_IDX_W-1:0] s1_word;
  dft_t                  s1_cosine;
  dft_t                  s1_sine;
  logic [  SPREAD_W-1:0] s1_spread;
  logic [  SAMPLE_W+2:0] s1_bend_flip    [LANES];
  logic [     LANES-1:0] s1_bend_sign;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid        <= 1'b0;
      s1_sector_start <= 1'b0;
      s1_word         <= '0;
      s1_cosine       <= '0;
      s1_sine         <= '0;
      s1_spread       <= '0;
      s1_bend_flip    <= '{default: '0};
      s1_bend_sign    <= '0;
    end else begin
      s1_valid        <= word_valid;
      s1_sector_start <= word_valid && word_sector_start;
      s1_word         <= word_index;
      s1_cosine       <= cosine;
      s1_sine         <= sine;
      s1_spread       <= spread;
      s1_bend_flip    <= bend_flip;
      s1_bend_sign    <= bend_sign;
    end
  end

  // 2T RUN
  // A word is 2T-like when its quarter-rate part M is at least 2/5 of its spread
  // and its residue at most half of it. Spread and residue ignore DC, and every
  // test is a ratio, so the gain does not matter. A detection needs RUN_WORDS
  // such words in a row, which keeps a short 2T-like stretch of data from
  // passing.
  logic [   AMP_W-1:0] amplitude;
  logic                like;
  logic                armed_q;
  logic [   RUN_W-1:0] run_q;
  logic [   RUN_W-1:0] run_next;
  dft_t                cosine_q                                             [RUN_WORDS-1];
  dft_t                sine_q                                               [RUN_WORDS-1];
  sum_t                cosine_sum;
  sum_t                sine_sum;
  sum_t                cosine_negated;
  sum_t                sine_negated;
  logic                found;

  logic [SPREAD_W-1:0] residue;  // sum of |y(k) + y(k-2) - y(k-1) - y(k-3)|

  always_comb begin
    residue = '0;
    for (int i = 0; i < LANES; i++) begin
      residue = residue + SPREAD_W'(s1_bend_flip[i]) + SPREAD_W'(s1_bend_sign[i]);
    end
  end

  assign amplitude = AMP_W'(s1_cosine[DFT_W-1] ? -s1_cosine : s1_cosine)
      + AMP_W'(s1_sine[DFT_W-1] ? -s1_sine : s1_sine);
  assign like = amplitude >= AMP_W'(MIN_AMPLITUDE)
      && (SPREAD_W + 3)'(5) * (SPREAD_W + 3)'(amplitude) >= (SPREAD_W + 3)'(2) * (SPREAD_W + 3)'(s1_spread)
      && (SPREAD_W + 2)'(2) * (SPREAD_W + 2)'(residue) <= (SPREAD_W + 2)'(s1_spread);

  always_comb begin
    if (!like) begin
      run_next = '0;
    end else if (s1_sector_start) begin
      run_next = RUN_W'(1);
    end else if (run_q == RUN_W'(RUN_WORDS)) begin
      run_next = run_q;
    end else begin
      run_next = run_q + 1'b1;
    end
  end

  assign found = s1_valid && (armed_q || s1_sector_start) && run_next == RUN_W'(RUN_WORDS);

  // The negated sums are formed beside the sums rather than behind them.
  always_comb begin
    cosine_sum     = sum_t'(s1_cosine);
    sine_sum       = sum_t'(s1_sine);
    cosine_negated = -sum_t'(s1_cosine);
    sine_negated   = -sum_t'(s1_sine);
    for (int w = 0; w < RUN_WORDS - 1; w++) begin
      cosine_sum     = cosine_sum + sum_t'(cosine_q[w]);
      sine_sum       = sine_sum + sum_t'(sine_q[w]);
      cosine_negated = cosine_negated - sum_t'(cosine_q[w]);
      sine_negated   = sine_negated - sum_t'(sine_q[w]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      armed_q <= 1'b0;
      run_q   <= '0;
      for (int w = 0; w < RUN_WORDS - 1; w++) begin
        cosine_q[w] <= '0;
        sine_q[w]   <= '0;
      end
    end else if (s1_valid) begin
      armed_q <= (armed_q || s1_sector_start) && !found;
      run_q <= run_next;
      cosine_q[0] <= s1_cosine;
      sine_q[0] <= s1_sine;
      for (int w = 1; w < RUN_WORDS - 1; w++) begin
        cosine_q[w] <= cosine_q[w-1];
        sine_q[w]   <= sine_q[w-1];
      end
    end
  end

  // X and Y are the sums' cosine and minus sine parts, so the 2T phase is atan2(Y, X).
  sum_t             s2_x;
  sum_t             s2_y;
  logic [MAG_W-1:0] s2_x_size;  // |X|
  logic [MAG_W-1:0] s2_y_size;  // |Y|

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      detect      <= 1'b0;
      detect_word <= '0;
      s2_x        <= '0;
      s2_y        <= '0;
      s2_x_size   <= '0;
      s2_y_size   <= '0;
    end else begin
      detect <= found;
      if (found) begin
        detect_word <= s1_word;
        s2_x        <= cosine_sum;
        s2_y        <= sine_negated;
        s2_x_size   <= MAG_W'(cosine_sum[SUM_W-1] ? cosine_negated : cosine_sum);
        s2_y_size   <= MAG_W'(sine_negated[SUM_W-1] ? sine_sum : sine_negated);
      end
    end
  end

  // QUADRANT AND OCTANT
  // Every quadrant folds (X, Y) onto |X| and |Y|, which swap places in quadrants 1 and 3.
  logic [PATTERN_PHASE_W-1:0] quadrant;  // a quarter turn of the 2T period is one bit
  logic [MAG_W-1:0] along;
  logic [MAG_W-1:0] across;

  always_comb begin
    if (s2_x > 0 && s2_y >= 0) begin
      quadrant = 2'd0;
    end else if (s2_x <= 0 && s2_y > 0) begin
      quadrant = 2'd1;
    end else if (s2_x < 0 && s2_y <= 0) begin
      quadrant = 2'd2;
    end else if (s2_y < 0) begin
      quadrant = 2'd3;
    end else begin
      quadrant = 2'd0;
    end
    along  = quadrant[0] ? s2_y_size : s2_x_size;
    across = quadrant[0] ? s2_x_size : s2_y_size;
  end

  // ARCTANGENT
  // The octant index is the number of thresholds with 1024 a >= T b, a and b the
  // smaller and larger magnitude. All 32 tests are made for both orders of |X|
  // and |Y| and registered apart, and the count stage picks one set. Picking
  // before the register would let synthesis share one set of tests behind a
  // mux of the magnitudes, which is too slow.
  localparam int unsigned LOW_W = FRAC_W / 2;  // fraction bits of each partial jump
  localparam int unsigned PARTIAL_W = OMEGA_W + LOW_W;

  // The difference is formed whole so that the product and the test share one carry chain.
  function automatic logic passes(input logic [MAG_W-1:0] minor, input logic [MAG_W-1:0] major,
                                  input logic [TAN_W-1:0] limit);
    logic signed [PRODUCT_W+1:0] difference;
    difference = ((PRODUCT_W + 2)'(minor) << TAN_SHIFT) - (PRODUCT_W + 2)'(major) * (PRODUCT_W + 2)'(limit);
    return !difference[PRODUCT_W+1];
  endfunction

  // Each group of eight tests reads its own copy of the magnitudes, kept apart
  // in synthesis, because one pair of registers would drive all 64.
  localparam int unsigned SIZE_COPIES = 4;
  localparam int unsigned TESTS_PER_COPY = OCTANT_STEPS / SIZE_COPIES;

  (* keep *)logic [MAG_W-1:0] x_size_copy[SIZE_COPIES];
  (* keep *)logic [MAG_W-1:0] y_size_copy[SIZE_COPIES];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      x_size_copy <= '{default: '0};
      y_size_copy <= '{default: '0};
    end else if (found) begin
      for (int c = 0; c < SIZE_COPIES; c++) begin
        x_size_copy[c] <= MAG_W'(cosine_sum[SUM_W-1] ? cosine_negated : cosine_sum);
        y_size_copy[c] <= MAG_W'(sine_negated[SUM_W-1] ? sine_sum : sine_negated);
      end
    end
  end

  logic [OCTANT_STEPS-1:0] x_minor_passed;
  logic [OCTANT_STEPS-1:0] y_minor_passed;

  always_comb begin
    for (int i = 0; i < OCTANT_STEPS; i++) begin
      x_minor_passed[i] =
          passes(x_size_copy[i/TESTS_PER_COPY], y_size_copy[i/TESTS_PER_COPY], TAN_LIMIT[i]);
      y_minor_passed[i] =
          passes(y_size_copy[i/TESTS_PER_COPY], x_size_copy[i/TESTS_PER_COPY], TAN_LIMIT[i]);
    end
  end

  logic                       s3_valid;
  logic [   OCTANT_STEPS-1:0] s3_x_minor;
  logic [   OCTANT_STEPS-1:0] s3_y_minor;
  logic                       s3_x_larger;
  logic [   OCTANT_STEPS-1:0] s3_passed;
  logic                       s3_upper;
  logic                       s3_zero;
  logic [PATTERN_PHASE_W-1:0] s3_quadrant;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid    <= 1'b0;
      s3_x_minor  <= '0;
      s3_y_minor  <= '0;
      s3_x_larger <= 1'b0;
      s3_upper    <= 1'b0;
      s3_zero     <= 1'b0;
      s3_quadrant <= '0;
    end else begin
      s3_valid <= detect;
      if (detect) begin
        s3_x_minor  <= x_minor_passed;
        s3_y_minor  <= y_minor_passed;
        s3_x_larger <= s2_x_size > s2_y_size;
        s3_upper    <= across > along;
        s3_zero     <= along == '0;
        s3_quadrant <= quadrant;
      end
    end
  end

  // OCTANT COUNT
  // The tests pass for a run of the lowest thresholds, because these rise, so a
  // count is the place of the last test that passes. Every fourth test gives
  // the coarse count, and the three tests below the first one that failed
  // give the rest.
  localparam int unsigned FINE_STEPS = 4;  // tests per coarse step
  localparam int unsigned FINE_W = $clog2(FINE_STEPS);
  localparam int unsigned FINE = FINE_STEPS - 1;
  localparam int unsigned COARSE = OCTANT_STEPS / FINE_STEPS;
  localparam int unsigned COARSE_W = $clog2(COARSE + 1);

  function automatic logic [COARSE_W-1:0] run_length(input logic [COARSE-1:0] passed);
    logic [  COARSE-1:0] last;
    logic [COARSE_W-1:0] length;
    last   = passed & ~(passed >> 1);
    length = '0;
    for (int j = 0; j < COARSE; j++) begin
      if (last[j]) begin
        length = length | COARSE_W'(j + 1);
      end
    end
    return length;
  endfunction

  logic [  COARSE-1:0] coarse_passed;
  logic [COARSE_W-1:0] s3_coarse;
  logic [    FINE-1:0] fine_passed;
  logic [   INDEX_W:0] octant_count;
  logic [ ANGLE_W-1:0] remainder;  // 64 less the octant count
  logic [ ANGLE_W-1:0] angle;
  logic [  FRAC_W-1:0] fraction;

  assign s3_passed = s3_x_larger ? s3_y_minor : s3_x_minor;

  always_comb begin
    for (int j = 0; j < COARSE; j++) begin
      coarse_passed[j] = s3_passed[FINE_STEPS*j+FINE];
    end
    s3_coarse = run_length(coarse_passed);
    for (int i = 0; i < FINE; i++) begin
      fine_passed[i] = s3_passed[INDEX_W'(s3_coarse)*INDEX_W'(FINE_STEPS)+INDEX_W'(i)];
    end
    if (s3_coarse != COARSE_W'(COARSE)) begin
      octant_count = {COARSE_W'(s3_coarse), FINE_W'(run_length(COARSE'(fine_passed)))};
    end else begin
      octant_count = (INDEX_W + 1)'(s3_coarse) << FINE_W;
    end
  end

  // q in 64ths of a quarter turn; the upper octant counts down from 64.
  // The jump is d = (64 - q) mod 64 in 64ths of a bit.
  assign remainder = ANGLE_W'(ANGLE_STEPS) - ANGLE_W'(octant_count);
  assign angle = s3_zero ? '0 : s3_upper ? remainder : ANGLE_W'(octant_count);
  assign fraction = s3_zero ? '0 : s3_upper ? FRAC_W'(octant_count) : FRAC_W'(remainder);

  // OMEGA MULTIPLES
  // The jump is omega times d, taken as two partial products of three bits
  // each. omega is fixed for the read, so its eight multiples are registers.
  localparam int unsigned MULTIPLES = 1 << LOW_W;

  logic [PARTIAL_W-1:0] omega_times[MULTIPLES];

  always_ff @(posedge clk) begin
    for (int j = 0; j < MULTIPLES; j++) begin
      omega_times[j] <= PARTIAL_W'(omega) * PARTIAL_W'(j);
    end
  end

  logic                       s4_valid;
  logic [      PARTIAL_W-1:0] s4_low;
  logic [      PARTIAL_W-1:0] s4_high;
  logic                       s4_turned;  // q is not zero
  logic [PATTERN_PHASE_W-1:0] s4_quadrant;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s4_valid    <= 1'b0;
      s4_low      <= '0;
      s4_high     <= '0;
      s4_turned   <= 1'b0;
      s4_quadrant <= '0;
    end else begin
      s4_valid <= s3_valid;
      if (s3_valid) begin
        s4_low      <= omega_times[fraction[LOW_W-1:0]];
        s4_high     <= omega_times[fraction[FRAC_W-1:LOW_W]];
        s4_turned   <= angle != '0;
        s4_quadrant <= s3_quadrant;
      end
    end
  end

  // JUMP
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      jump_valid <= 1'b0;
      jump       <= '0;
      pattern    <= '0;
    end else begin
      jump_valid <= s4_valid;
      if (s4_valid) begin
        jump <= OMEGA_W'((((OMEGA_W + FRAC_W)'(s4_high) << LOW_W) + (OMEGA_W + FRAC_W)'(s4_low)) >> FRAC_W);
        pattern <= s4_quadrant + PATTERN_PHASE_W'(s4_turned);
      end
    end
  end

endmodule
