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

  localparam int unsigned UPPER_W = COUNT_W - AMOUNT_W;

  logic [AMOUNT_W-1:0] added;
  logic [  AMOUNT_W:0] low_sum;
  logic [ UPPER_W-1:0] upper_next;
  logic                upper_full;
  logic [ COUNT_W-1:0] sum;

  // The amount is added to the low bits, and the carry only picks the upper bits or their
  // increment, which runs from the register. The clear comes late from the APB access and picks
  // the result last. A clear meeting an event restarts from the event's amount, so no event is
  // lost.
  assign added = event_in ? amount : '0;
  assign low_sum = {1'b0, count[AMOUNT_W-1:0]} + {1'b0, added};
  assign upper_full = &count[COUNT_W-1:AMOUNT_W];
  assign upper_next = low_sum[AMOUNT_W] ? count[COUNT_W-1:AMOUNT_W] + 1'b1 : count[COUNT_W-1:AMOUNT_W];
  assign sum = (low_sum[AMOUNT_W] && upper_full) ? '1 : {upper_next, low_sum[AMOUNT_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= COUNT_W'(added);
    end else if (event_in) begin
      count <= sum;
    end
  end

endmodule
