// Bit position accumulator of the timing recovery, one ADC word per clock.
module tcr_itr_nco
  import tcr_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(LANES + 1),
    localparam int unsigned BASE_W  = $clog2(LANES),
    localparam int unsigned PHASE_W = $clog2(PHASES)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               load,
    input  logic [   OMEGA_W-1:0]              omega,
    input  logic [NCO_FRAC_W-1:0]              start_phase,
    input  logic                               advance,
    output logic [   COUNT_W-1:0]              count,        // bits whose last tap is in this word
    output logic [     LANES-1:0][ BASE_W-1:0] tap_base,     // n + 4 less the word's first sample
    output logic [     LANES-1:0][PHASE_W-1:0] phase
);

  // In a read's first word the positions reach 10 samples past the word start,
  // so they carry five integer bits.
  localparam int unsigned POS_INT_W = 5;
  localparam int unsigned POS_W = POS_INT_W + NCO_FRAC_W;
  localparam int unsigned STEPS = LANES + 1;

  typedef logic signed [POS_W-1:0] pos_t;

  localparam pos_t LAST_TAP_LIMIT = pos_t'(LANES / 2) <<< NCO_FRAC_W;
  localparam pos_t WORD_SPAN = pos_t'(LANES) <<< NCO_FRAC_W;

  // first bit of the word, from its sample 0
  pos_t first_q;
  pos_t next_first;
  pos_t next_pos;

  pos_t step_q     [STEPS];
  pos_t lane_pos   [STEPS];

  // OMEGA MULTIPLES
  always_ff @(posedge clk) begin
    if (load) begin
      for (int j = 0; j < STEPS; j++) begin
        step_q[j] <= pos_t'(omega) * pos_t'(j);
      end
    end
  end

  // LANE POSITIONS
  always_comb begin
    for (int j = 0; j < STEPS; j++) begin
      lane_pos[j] = first_q + step_q[j];
    end
  end

  // A bit belongs to this word while its last tap n + 4 is one of the word's samples.
  always_comb begin
    count = '0;
    for (int j = 0; j < LANES; j++) begin
      if (lane_pos[j] < LAST_TAP_LIMIT) begin
        count = count + COUNT_W'(1);
      end
    end
  end

  // ACCUMULATOR
  // Explicit select so that no count value reads past the last step.
  always_comb begin
    next_pos = lane_pos[STEPS-1];
    for (int j = 0; j < STEPS; j++) begin
      if (count == COUNT_W'(j)) begin
        next_pos = lane_pos[j];
      end
    end
  end

  assign next_first = next_pos - WORD_SPAN;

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
      tap_base[j] = lane_pos[j][NCO_FRAC_W+:BASE_W] ^ BASE_W'(LANES / 2);
      phase[j]    = lane_pos[j][NCO_FRAC_W-1-:PHASE_W];
    end
  end

endmodule
