// Bound checker of the PES unit: burst order, division time, drop and delivery.
module tcr_servo_pes_chk
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    // bursts
    input logic                burst_in,
    input logic          [2:0] burst_tag,
    // division
    input logic                start,
    input logic                busy,
    // sequencer
    input logic                wedge_valid,
    input logic                deliver,
    input logic                drop,
    // result
    input logic                result_valid,
          servo_result_t       result
);

  localparam logic [2:0] TAG_D = 3'(BURSTS - 1);

  default clocking cb @(posedge clk);
  endclocking

  // BURST ORDER
  // A wedge's bursts come A to D. A dropped wedge may stop part way, so a new
  // sequence can begin at A at any time.
  logic [2:0] last_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_tag <= TAG_D;
    end else if (burst_in) begin
      last_tag <= burst_tag;
    end
  end

  a_burst_order :
  assert property (disable iff (!rst_n) burst_in && burst_tag != '0 |-> burst_tag == last_tag + 3'(1))
  else $error("burst %0d after burst %0d", burst_tag, last_tag);

  // DIVISION
  a_done_by_deliver :
  assert property (disable iff (!rst_n) deliver |-> !start && !busy)
  else $error("PES division still running at the deliver");

  a_drop_clears :
  assert property (disable iff (!rst_n) drop |=> !start && !busy)
  else $error("division still running after a drop");

  a_start_once :
  assert property (disable iff (!rst_n) start |-> !busy)
  else $error("burst D while a division runs");

  // DELIVERY
  // Every deliver follows a division and a wedge hand-over since the last one.
  logic divided;
  logic wedge_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || drop || deliver) begin
      divided    <= 1'b0;
      wedge_seen <= 1'b0;
    end else begin
      divided    <= divided || start;
      wedge_seen <= wedge_seen || wedge_valid;
    end
  end

  a_deliver_divided :
  assert property (disable iff (!rst_n) deliver && !drop |-> divided)
  else $error("deliver without burst D");

  a_deliver_wedge :
  assert property (disable iff (!rst_n) deliver && !drop |-> wedge_seen || wedge_valid)
  else $error("deliver without wedge fields");

  a_one_result :
  assert property (rst_n && deliver && !drop |=> result_valid)
  else $error("deliver without a result in the next clock");

  a_no_extra_result :
  assert property (!(rst_n && deliver && !drop) |=> !result_valid)
  else $error("result without a deliver in the clock before");

  a_result_hold :
  assert property (rst_n && !(deliver && !drop) |=> $stable(result))
  else $error("result fields changed outside a result clock");

  a_result_reset :
  assert property (!rst_n |=> result == '0)
  else $error("result fields not 0 after reset");

endmodule

bind tcr_servo_pes tcr_servo_pes_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .burst_in    (burst_in),
    .burst_tag   (cordic.tag),
    .start       (start),
    .busy        (busy),
    .wedge_valid (res.wedge_valid),
    .deliver     (res.deliver),
    .drop        (res.drop),
    .result_valid(res.result_valid),
    .result      (res.result)
);
