// On-the-fly syndromes of the four interleaves, handed off in one clock at the sector's done.
module tcr_rsdec_syn
  import tcr_pkg::*;
  import tcr_rsdec_gf_pkg::*;
#(
    parameter int unsigned INTERLEAVE_W = $clog2(INTERLEAVES)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // registered symbol stream
    input  logic                                              st_valid,
    input  logic [       SYM_W-1:0]                           st_value,
    input  logic [INTERLEAVE_W-1:0]                           st_interleave,
    input  logic                                              st_start,
    input  logic                                              st_done,
    input  logic                                              st_abort,
    // handoff
    output logic                                              syn_valid,
    output logic [ INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] syn
);

  // HORNER STEP
  // Only the arriving symbol's interleave moves: S_j <= S_j * alpha^j + r.
  logic [INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] acc;
  logic [INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] acc_next;
  logic [  RS_PARITY-1:0][    SYM_W-1:0]            picked;
  logic [  RS_PARITY-1:0][    SYM_W-1:0]            stepped;

  assign picked = acc[st_interleave];

  for (genvar j = 0; j < RS_PARITY; j++) begin : g_root
    localparam logic [SYM_W-1:0] ROOT = gf_alpha(j + RS_FIRST_ROOT);
    assign stepped[j] = gf_mul(picked[j], ROOT) ^ st_value;
  end

  always_comb begin
    acc_next = acc;
    if (st_valid) begin
      acc_next[st_interleave] = stepped;
    end
  end

  // ACCUMULATORS
  always_ff @(posedge clk) begin
    if (st_start || st_done || st_abort) begin
      acc <= '0;
    end else begin
      acc <= acc_next;
    end
  end

  // HANDOFF
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
    end else begin
      syn_valid <= st_done;
    end
  end

  always_ff @(posedge clk) begin
    if (st_done) begin
      syn <= acc_next;
    end
  end

endmodule
