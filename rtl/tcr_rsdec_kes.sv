// Inversionless Berlekamp-Massey solver with erasures for one interleave.
module tcr_rsdec_kes
  import tcr_pkg::*;
  import tcr_rsdec_gf_pkg::*;
#(
    parameter int unsigned DEG_W = $clog2(RS_PARITY + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // interleave to solve, sampled with start
    input  logic                                 start,
    input  logic [  RS_PARITY-1:0][   SYM_W-1:0] syn,          // S_1 at index 0
    // erasure list, held while the solver runs
    input  logic [ERASE_CNT_W-1:0]               erase_count,
    input  logic [  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    // result, held from ready until take
    output logic                                 busy,
    output logic                                 ready,
    input  logic                                 take,
    output logic [    RS_PARITY:0][   SYM_W-1:0] lambda,
    output logic [  RS_PARITY-1:0][   SYM_W-1:0] omega,
    output logic [      DEG_W-1:0]               degree
);

  localparam int unsigned STEP_W = $clog2(RS_PARITY);
  localparam int unsigned LEN_W = DEG_W + 1;
  localparam int unsigned LOW_W = 5;
  localparam int unsigned TABLE_SIZE = 1 << LOW_W;

  typedef enum logic [1:0] {
    KES_IDLE,
    KES_SOLVE,
    KES_OMEGA,
    KES_HOLD
  } kes_state_e;

  // LOCATOR TABLES
  // X = alpha^(859 - j) is split as alpha^(859 - j[4:0]) * alpha^(-32 * j[9:5]).
  typedef logic [TABLE_SIZE-1:0][SYM_W-1:0] table_t;

  function automatic table_t low_table();
    low_table[0] = gf_alpha(RS_N - 1);
    for (int unsigned l = 1; l < TABLE_SIZE; l++) begin
      low_table[l] = gf_mul(low_table[l-1], gf_alpha(GF_GROUP - 1));
    end
  endfunction

  function automatic table_t high_table();
    high_table[0] = SYM_W'(1);
    for (int unsigned h = 1; h < TABLE_SIZE; h++) begin
      high_table[h] = gf_mul(high_table[h-1], gf_alpha(GF_GROUP - TABLE_SIZE));
    end
  endfunction

  localparam table_t LOW_TABLE = low_table();
  localparam table_t HIGH_TABLE = high_table();

  function automatic logic [SYM_W-1:0] locator_of(input logic [RS_POS_W-1:0] index);
    return gf_mul(LOW_TABLE[index[LOW_W-1:0]], HIGH_TABLE[index[RS_POS_W-1:LOW_W]]);
  endfunction

  // CONTROL
  kes_state_e                            state;
  logic       [   STEP_W-1:0]            step;
  logic                                  update;  // second cycle of a locator step
  logic                                  step_end;
  logic                                  step_last;
  logic                                  erasing;
  logic       [    LEN_W-1:0]            length;
  logic       [    SYM_W-1:0]            gamma;
  logic       [    SYM_W-1:0]            locator;
  logic       [    SYM_W-1:0]            discrepancy;
  logic       [    SYM_W-1:0]            delta;  // discrepancy of the step, registered
  logic                                  grow;
  logic       [RS_PARITY-1:0][SYM_W-1:0] queue;  // syndromes, rotated once per step
  logic       [RS_PARITY-2:0][SYM_W-1:0] history;  // S_(r-1) down to S_(r-39)
  logic       [RS_PARITY-1:0][SYM_W-1:0] window;
  logic       [RS_PARITY-1:0][SYM_W-1:0] prior;  // B(x)
  logic       [  RS_PARITY:0][SYM_W-1:0] lambda_next;

  // A locator step takes two cycles: the discrepancy is registered in the first and the locator
  // updated in the second. The evaluator pass needs no update and takes one cycle a step.
  assign step_last = step == STEP_W'(RS_PARITY - 1);
  assign step_end = state == KES_OMEGA || (state == KES_SOLVE && update);
  assign erasing = {1'b0, step} < LEN_W'(erase_count);
  assign busy = state != KES_IDLE;
  assign ready = state == KES_HOLD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= KES_IDLE;
      step   <= '0;
      update <= 1'b0;
    end else begin
      case (state)
        KES_IDLE: begin
          update <= 1'b0;
          if (start) begin
            state <= KES_SOLVE;
            step  <= '0;
          end
        end
        KES_SOLVE, KES_OMEGA: begin
          update <= state == KES_SOLVE && !update;
          if (step_end) begin
            step <= step + STEP_W'(1);
            if (step_last) begin
              step  <= '0;
              state <= state == KES_SOLVE ? KES_OMEGA : KES_HOLD;
            end
          end
        end
        default: begin
          if (take) begin
            state <= KES_IDLE;
          end
        end
      endcase
    end
  end

  // SYNDROME WINDOW
  // Step k (r = k + 1) sees window[i] = S_(r-i), zero below S_1. The Omega
  // pass replays the same windows against the final locator.
  assign window = {history, queue[0]};

  always_comb begin
    discrepancy = '0;
    for (int i = 0; i < RS_PARITY; i++) begin
      discrepancy = discrepancy ^ gf_mul(lambda[i], window[i]);
    end
  end

  always_ff @(posedge clk) begin
    delta <= discrepancy;
  end

  always_ff @(posedge clk) begin
    if (state == KES_IDLE) begin
      queue   <= syn;
      history <= '0;
    end else if (state == KES_SOLVE && update && step_last) begin
      queue   <= {queue[0], queue[RS_PARITY-1:1]};
      history <= '0;
    end else if (step_end) begin
      queue   <= {queue[0], queue[RS_PARITY-1:1]};
      history <= {history[RS_PARITY-3:0], queue[0]};
    end
  end

  // ERASURE LOCATORS
  // The locator of erasure k is registered in the first cycle of step k.
  logic [RS_POS_W-1:0] fetched;

  always_comb begin
    fetched = erase_pos[0];
    for (int k = 1; k < ERASE_MAX; k++) begin
      if (step == STEP_W'(k)) begin
        fetched = erase_pos[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == KES_SOLVE && !update) begin
      locator <= locator_of(fetched);
    end
  end

  // LOCATOR UPDATE
  // Erasure step: Lambda += X x Lambda, with B kept equal to Lambda.
  // BM step r: Lambda = gamma Lambda + delta x B.
  logic [LEN_W-1:0] round;

  assign round = LEN_W'(step) + LEN_W'(1);
  assign grow = (delta != '0) && ({length, 1'b0} <= (LEN_W + 1)'(step) + (LEN_W + 1)'(erase_count));

  always_comb begin
    logic [SYM_W-1:0] coef;
    coef = erasing ? locator : delta;
    for (int i = 0; i <= RS_PARITY; i++) begin
      lambda_next[i] = erasing ? lambda[i] : gf_mul(gamma, lambda[i]);
      if (i > 0) begin
        lambda_next[i] = lambda_next[i] ^ gf_mul(coef, prior[i-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == KES_IDLE) begin
      lambda    <= '0;
      lambda[0] <= SYM_W'(1);
      prior     <= '0;
      prior[0]  <= SYM_W'(1);
      gamma     <= SYM_W'(1);
      length    <= '0;
    end else if (state == KES_SOLVE && update) begin
      lambda <= lambda_next;
      if (erasing) begin
        prior  <= lambda_next[RS_PARITY-1:0];
        length <= round;
      end else if (grow) begin
        prior  <= lambda[RS_PARITY-1:0];
        gamma  <= delta;
        length <= round - length + LEN_W'(erase_count);
      end else begin
        prior <= {prior[RS_PARITY-2:0], SYM_W'(0)};
      end
    end
  end

  // EVALUATOR
  // Omega_i is the window dot product of pass i, shifted in from the top.
  always_ff @(posedge clk) begin
    if (state == KES_OMEGA) begin
      omega <= {discrepancy, omega[RS_PARITY-1:1]};
    end
  end

  // DEGREE
  always_comb begin
    degree = '0;
    for (int i = 1; i <= RS_PARITY; i++) begin
      if (lambda[i] != '0) begin
        degree = DEG_W'(i);
      end
    end
  end

endmodule
