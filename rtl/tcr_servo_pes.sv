// Burst amplitudes, position error ratios and the wedge result.
module tcr_servo_pes
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
          tcr_servo_vec_if.result_sink cordic,
          tcr_servo_res_if.pes         res
);

  localparam int unsigned RATIOS = 2;  // N over A + B, Q over C + D
  localparam int unsigned QUOT_W = PES_FRAC_W + 1;
  localparam int unsigned STEP_W = $clog2(QUOT_W);
  localparam int unsigned DEN_W = AMP_W + 1;
  localparam int unsigned REM_W = DEN_W + 1;
  localparam int unsigned SCALED_W = CORDIC_W - MAG_SHIFT;
  localparam int unsigned TAG_W = 3;
  localparam logic [TAG_W-1:0] TAG_LAST = TAG_W'(BURSTS - 1);
  localparam int unsigned BURST_SEL_W = $clog2(BURSTS);
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(QUOT_W - 1);
  localparam logic [AMP_W-1:0] AMP_MAX = '1;
  localparam int unsigned BURST_A = 0;
  localparam int unsigned BURST_B = 1;
  localparam int unsigned BURST_C = 2;
  localparam int unsigned BURST_D = 3;
  localparam int unsigned RATIO_N = 0;
  localparam int unsigned RATIO_Q = 1;

  // AMPLITUDES
  logic                           burst_in;
  logic [SCALED_W-1:0]            scaled;
  logic [   AMP_W-1:0]            amplitude;
  logic [  BURSTS-1:0][AMP_W-1:0] amp;

  assign burst_in  = cordic.valid && cordic.tag < TAG_W'(BURSTS);
  assign scaled    = cordic.magnitude[CORDIC_W-1:MAG_SHIFT];
  assign amplitude = scaled > SCALED_W'(AMP_MAX) ? AMP_MAX : AMP_W'(scaled);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amp <= '0;
    end else if (burst_in) begin
      amp[cordic.tag[BURST_SEL_W-1:0]] <= amplitude;
    end
  end

  // DIVISION CONTROL
  // Both ratios start in the clock after burst D and share one step count.
  logic              start;
  logic              busy;
  logic [STEP_W-1:0] step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start <= 1'b0;
      busy  <= 1'b0;
      step  <= '0;
    end else if (res.drop) begin
      start <= 1'b0;
      busy  <= 1'b0;
      step  <= '0;
    end else begin
      start <= burst_in && cordic.tag == TAG_LAST;
      if (start) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        busy <= step != STEP_LAST;
        step <= step + STEP_W'(1);
      end
    end
  end

  // RATIOS
  // Restoring division of |N| x 2^14 by the sum. |N| never exceeds the sum, so
  // the remainder starts at |N| and one compare decides each quotient bit.
  logic [RATIOS-1:0][DIFF_W-1:0] diff;
  logic [RATIOS-1:0][ PES_W-1:0] pes;
  logic [RATIOS-1:0]             zero_den;

  for (genvar r = 0; r < RATIOS; r++) begin : g_ratio
    logic [ AMP_W-1:0] plus;
    logic [ AMP_W-1:0] minus;
    logic              minus_larger;
    logic [ AMP_W-1:0] distance;
    logic [ DEN_W-1:0] sum;
    logic              negative;
    logic [ DEN_W-1:0] den;
    logic [ REM_W-1:0] remainder;
    logic [ REM_W-1:0] reduced;
    logic              quot_bit;
    logic [QUOT_W-1:0] quotient;
    logic [ PES_W-1:0] magnitude;

    assign plus         = amp[2*r];
    assign minus        = amp[2*r+1];
    assign minus_larger = minus > plus;
    assign distance     = minus_larger ? minus - plus : plus - minus;
    assign sum          = DEN_W'(plus) + DEN_W'(minus);

    always_ff @(posedge clk) begin
      if (start) begin
        diff[r]     <= DIFF_W'(plus) - DIFF_W'(minus);
        negative    <= minus_larger;
        zero_den[r] <= sum == '0;
        den         <= sum;
      end
    end

    // one quotient bit a clock
    assign quot_bit = remainder >= REM_W'(den);
    assign reduced  = quot_bit ? remainder - REM_W'(den) : remainder;

    always_ff @(posedge clk) begin
      if (start) begin
        remainder <= REM_W'(distance);
        quotient  <= '0;
      end else if (busy) begin
        remainder <= reduced << 1;
        quotient  <= {quotient[QUOT_W-2:0], quot_bit};
      end
    end

    // sign of N, and 0 for a zero sum
    assign magnitude = zero_den[r] ? '0 : PES_W'(quotient);
    assign pes[r]    = negative ? -magnitude : magnitude;
  end

  // WEDGE FIELDS
  servo_wedge_t wedge_held;
  servo_wedge_t wedge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wedge_held <= '0;
    end else if (res.wedge_valid) begin
      wedge_held <= res.wedge;
    end
  end

  assign wedge = res.wedge_valid ? res.wedge : wedge_held;

  // RESULT
  // A drop in the clock of the deliver suppresses the result.
  logic          take;
  servo_result_t assembled;

  assign take = res.deliver && !res.drop;

  always_comb begin
    assembled.found          = wedge.found;
    assembled.coasted        = wedge.coasted;
    assembled.lost           = wedge.lost;
    assembled.zone_change    = wedge.zone_change;
    assembled.restart        = wedge.restart;
    assembled.parity_err     = wedge.parity_err;
    assembled.wedge_mismatch = wedge.wedge_mismatch;
    assembled.zero_den       = |zero_den;
    assembled.mode           = wedge.mode;
    assembled.zone           = wedge.zone;
    assembled.track          = wedge.track;
    assembled.wedge          = wedge.wedge;
    assembled.rel_min        = wedge.rel_min;
    assembled.a              = amp[BURST_A];
    assembled.b              = amp[BURST_B];
    assembled.c              = amp[BURST_C];
    assembled.d              = amp[BURST_D];
    assembled.n              = diff[RATIO_N];
    assembled.q              = diff[RATIO_Q];
    assembled.pes_n          = pes[RATIO_N];
    assembled.pes_q          = pes[RATIO_Q];
    assembled.anchor         = wedge.anchor;
    assembled.interval       = wedge.interval;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res.result_valid <= 1'b0;
      res.result       <= '0;
    end else begin
      res.result_valid <= take;
      if (take) begin
        res.result <= assembled;
      end
    end
  end

endmodule
