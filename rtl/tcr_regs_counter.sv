// Saturating event counter cleared by a register write.
module tcr_regs_counter #(
    parameter int unsigned COUNT_W  = 32,
    parameter int unsigned AMOUNT_W = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,     // clearing write completes this cycle
    input  logic                event_in,
    input  logic [AMOUNT_W-1:0] amount,
    output logic [ COUNT_W-1:0] count
);

  logic [COUNT_W-1:0] added;
  logic [  COUNT_W:0] sum;

  // The sum does not wait for the clear, which comes late from the APB access and only picks
  // the result. A clear meeting an event restarts from the event's amount, so no event is lost.
  assign added = event_in ? COUNT_W'(amount) : '0;
  assign sum   = {1'b0, count} + {1'b0, added};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= added;
    end else if (event_in) begin
      count <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
    end
  end

endmodule
