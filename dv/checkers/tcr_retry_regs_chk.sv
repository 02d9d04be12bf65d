// Bound checker of the retry registers: APB handshake, sticky bits and counters.
module tcr_retry_regs_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    parameter int unsigned COUNTERS = 6
) (
    input logic                                  clk,
    input logic                                  rst_n,
    // APB4
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic [APB_DATA_W-1:0]                 prdata,
    input logic                                  pready,
    input logic                                  pslverr,
    // state
    input logic                                  write,
    input logic [           1:0]                 sticky,
    input logic [           1:0]                 sticky_set,
    input logic [  COUNTERS-1:0]                 bump,
    input logic [  COUNTERS-1:0]                 clear,
    input logic [  COUNTERS-1:0][APB_DATA_W-1:0] counter,
    input logic [  COUNTERS-1:0][APB_DATA_W-1:0] amount
);

  default clocking cb @(posedge clk);
  endclocking

  // APB
  a_pready_access :
  assert property (pready |-> rst_n && psel && penable)
  else $error("pready outside an access phase");

  a_no_wait :
  assert property (rst_n && psel && penable |-> pready)
  else $error("access phase with a wait state");

  a_pslverr_access :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  a_error_no_write :
  assert property (pslverr |-> !write)
  else $error("an erroneous access wrote a register");

  a_rdata_idle :
  assert property (!(pready && !pwrite) |-> prdata == '0)
  else $error("prdata driven outside a read access");

  // STICKY BITS
  logic [1:0] set_before;

  always_ff @(posedge clk) begin
    set_before <= sticky_set;
  end

  a_sticky_set :
  assert property (disable iff (!rst_n) (sticky & set_before) == set_before)
  else $error("event lost by the sticky bits");

  // COUNTERS
  // An update in the cycle of a clearing write leaves its amount, and a
  // counter stops at all ones.
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    logic [  APB_DATA_W:0] sum;
    logic [APB_DATA_W-1:0] saturated;

    logic [APB_DATA_W-1:0] saturated_q;

    assign sum = {1'b0, counter[c]} + {1'b0, amount[c]};
    assign saturated = sum[APB_DATA_W] ? '1 : sum[APB_DATA_W-1:0];

    // Registered here, because Verilator samples $past of this generate-local
    // net after the clock edge.
    always_ff @(posedge clk) saturated_q <= saturated;

    a_update_wins :
    assert property (rst_n && bump[c] && clear[c] |=> counter[c] == $past(amount[c]))
    else $error("counter %0d lost an update in the cycle of its clear", c);

    a_update :
    assert property (rst_n && bump[c] && !clear[c] |=> counter[c] == saturated_q)
    else $error("counter %0d update wrong or not saturated", c);

    a_clear :
    assert property (rst_n && !bump[c] && clear[c] |=> counter[c] == '0)
    else $error("counter %0d not cleared", c);

    a_hold :
    assert property (rst_n && !bump[c] && !clear[c] |=> $stable(counter[c]))
    else $error("counter %0d changed without an update or a clear", c);
  end

endmodule

bind tcr_retry_regs tcr_retry_regs_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .write     (write),
    .sticky    (sticky),
    .sticky_set(sticky_set),
    .bump      (bump),
    .clear     (clear),
    .counter   (counter),
    .amount    (amount)
);
