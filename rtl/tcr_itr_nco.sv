// Bit position accumulator of the timing recovery, one ADC word per clock.
module tcr_itr_nco
  import tcr_pkg::*;
#(
    localparam int unsigned STEPS = LANES + 1
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic [NCO_FRAC_W-1:0] start_phase,
    input logic advance,
    input logic signed [NCO_POS_W-1:0] step_mult[STEPS],  // j times the step
    input logic [OMEGA_W-1:0] kick,  // extra on the word's last step
    output logic [LANE_COUNT_W-1:0] count,  // bits whose last tap is in this word
    output logic [LANES-1:0][LANE_W-1:0] tap_base,  // n + 4 less the word's first sample
    output logic [LANES-1:0][PHASE_W-1:0] phase
);

  typedef logic signed [NCO_POS_W-1:0] pos_t;

  localparam pos_t WORD_SPAN = pos_t'(LANES) <<< NCO_FRAC_W;

  // first bit of the word, from its sample 0
  pos_t first_q;
  pos_t advance_by;
  pos_t lane_pos[STEPS];
  pos_t next_pos[STEPS];
  pos_t next_first;

  // LANE POSITIONS
  // Every candidate for the next word's first bit is formed beside the lane
  // positions, so the kick adds no adder after the count.
  assign advance_by = pos_t'(kick) - WORD_SPAN;

  always_comb begin
    for (int j = 0; j < STEPS; j++) begin
      lane_pos[j] = first_q + step_mult[j];
      next_pos[j] = first_q + step_mult[j] + advance_by;
    end
  end

  // A bit belongs to this word while its last tap n + 4 is one of the word's
  // samples, that is while its position is below 4. The test takes the integer
  // parts and the fraction carry apart, so it waits on a 24-bit compare rather
  // than on the whole sum.
  localparam int unsigned INT_W = NCO_POS_W - NCO_FRAC_W;
  localparam int unsigned SUM_INT_W = INT_W + 2;

  typedef logic signed [SUM_INT_W-1:0] int_sum_t;

  localparam int_sum_t LAST_INT = int_sum_t'(LANES / 2 - 1);  // largest integer part below the limit

  logic [LANES-1:0] below_limit;

  always_comb begin
    int_sum_t whole;
    logic     carry;
    for (int j = 0; j < LANES; j++) begin
      whole = int_sum_t'($signed(first_q[NCO_POS_W-1:NCO_FRAC_W])) +
          int_sum_t'($signed(step_mult[j][NCO_POS_W-1:NCO_FRAC_W]));
      carry = step_mult[j][NCO_FRAC_W-1:0] > ~first_q[NCO_FRAC_W-1:0];
      below_limit[j] = whole < LAST_INT || (whole == LAST_INT && !carry);
    end
  end

  always_comb begin
    count = '0;
    for (int j = 0; j < LANES; j++) begin
      if (below_limit[j]) begin
        count = count + LANE_COUNT_W'(1);
      end
    end
  end

  // ACCUMULATOR
  // Explicit select so that no count value reads past the last step.
  always_comb begin
    next_first = next_pos[STEPS-1];
    for (int j = 0; j < STEPS; j++) begin
      if (count == LANE_COUNT_W'(j)) begin
        next_first = next_pos[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (load) begin
      first_q <= pos_t'(start_phase);
    end else if (advance) begin
      first_q <= next_first;
    end
  end

  // TAP BASE AND PHASE
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      tap_base[j] = lane_pos[j][NCO_FRAC_W+:LANE_W] ^ LANE_W'(LANES / 2);
      phase[j]    = lane_pos[j][NCO_FRAC_W-1-:PHASE_W];
    end
  end

endmodule
