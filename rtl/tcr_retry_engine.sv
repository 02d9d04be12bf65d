// Erasure trial of one interleave with its verdict and trial buffer.
module tcr_retry_engine
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    parameter int unsigned DEG_W = $clog2(RS_PARITY + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // trial, inputs held from start to done
    input  logic                                 start,
    input  logic [  RS_PARITY-1:0][   SYM_W-1:0] syn,          // S_1 at index 0
    input  logic [ERASE_CNT_W-1:0]               erase_count,
    input  logic [  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    input  logic                                 fixed,        // trial 0, may be provisional
    input  logic [ERASE_CNT_W-1:0]               slack,        // 40 - M
    // verdict and corrections, held from done to the next start
    output logic                                 done,
    output logic                                 accept,
    output logic                                 provisional,
    output logic [      DEG_W-1:0]               corr_count,
    output logic [   CORR_MAX-1:0][RS_POS_W-1:0] corr_index,
    output logic [   CORR_MAX-1:0][   SYM_W-1:0] corr_value
);

  localparam int unsigned LIMIT_W = DEG_W + 1;

  // SOLVER
  logic                            kes_busy;
  logic                            kes_ready;
  logic [  RS_PARITY:0][SYM_W-1:0] lambda;
  logic [RS_PARITY-1:0][SYM_W-1:0] omega;
  logic [    DEG_W-1:0]            degree;
  logic                            load;
  logic                            kes_start;

  // A start while the solver still holds a result would be lost, so it is refused.
  assign kes_start = start && !kes_busy;

  tcr_rsdec_kes #(
      .DEG_W(DEG_W)
  ) u_kes (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (kes_start),
      .syn        (syn),
      .erase_count(erase_count),
      .erase_pos  (erase_pos),
      .busy       (kes_busy),
      .ready      (kes_ready),
      .take       (load),
      .lambda     (lambda),
      .omega      (omega),
      .degree     (degree)
  );

  // CHIEN SEARCH AND FORNEY
  logic                chien_busy;
  logic                finish;
  logic [   DEG_W-1:0] root_count;
  logic                flat;
  logic                err_valid;
  logic [RS_POS_W-1:0] err_pos;
  logic [   SYM_W-1:0] err_value;

  assign load = kes_ready && !chien_busy;

  tcr_rsdec_chien #(
      .COUNT_W(DEG_W)
  ) u_chien (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .lambda    (lambda),
      .omega     (omega),
      .busy      (chien_busy),
      .finish    (finish),
      .root_count(root_count),
      .flat      (flat),
      .err_valid (err_valid),
      .err_pos   (err_pos),
      .err_value (err_value)
  );

  // TRIAL END
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= finish;
    end
  end

  // LIMITS
  // Both bounds on 2d are formed at the start, so the verdict is only compares.
  logic [LIMIT_W-1:0] limit_code;  // 40 + k
  logic [LIMIT_W-1:0] limit_margin;  // 40 - M + k
  logic               trial_fixed;
  logic [  DEG_W-1:0] trial_degree;

  always_ff @(posedge clk) begin
    if (start) begin
      limit_code   <= LIMIT_W'(RS_PARITY) + LIMIT_W'(erase_count);
      limit_margin <= LIMIT_W'(slack) + LIMIT_W'(erase_count);
      trial_fixed  <= fixed;
    end
    if (load) begin
      trial_degree <= degree;
    end
  end

  // VERDICT
  logic [LIMIT_W-1:0] twice_degree;
  logic               solved;
  logic               within_margin;

  assign twice_degree = {trial_degree, 1'b0};
  assign solved = root_count == trial_degree && !flat && twice_degree <= limit_code;
  assign within_margin = twice_degree <= limit_margin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept      <= 1'b0;
      provisional <= 1'b0;
    end else if (start) begin
      accept      <= 1'b0;
      provisional <= 1'b0;
    end else if (finish) begin
      accept      <= solved && (within_margin || trial_fixed);
      provisional <= solved && !within_margin && trial_fixed;
    end
  end

  // TRIAL BUFFER
  // Roots with a zero value change nothing and are not kept.
  logic keep;

  assign keep = err_valid && err_value != '0 && corr_count < DEG_W'(CORR_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_count <= '0;
    end else if (start) begin
      corr_count <= '0;
    end else if (keep) begin
      corr_count <= corr_count + DEG_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CORR_MAX; i++) begin
      if (keep && corr_count == DEG_W'(i)) begin
        corr_index[i] <= err_pos;
        corr_value[i] <= err_value;
      end
    end
  end

endmodule
