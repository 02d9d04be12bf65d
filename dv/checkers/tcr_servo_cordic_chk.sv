// Bound checker of the servo CORDIC: source exclusion, latency and tags.
module tcr_servo_cordic_chk
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    // inputs
    input logic                block_valid,
    input logic                burst_valid,
    input logic [         2:0] burst_tag,
    input logic                in_valid,
    input logic [         2:0] in_tag,
    // result
    input logic                result_valid,
    input logic [         2:0] result_tag,
    input logic [CORDIC_W-1:0] result_magnitude
);

  default clocking cb @(posedge clk);
  endclocking

  // SOURCES
  a_no_collision :
  assert property (disable iff (!rst_n) !(block_valid && burst_valid))
  else $error("block and burst vectors in the same clock");

  a_burst_tag :
  assert property (disable iff (!rst_n) burst_valid |-> burst_tag < 3'(BURSTS))
  else $error("burst vector with tag %0d", burst_tag);

  a_merged_tag :
  assert property (disable iff (!rst_n) block_valid && !burst_valid |-> in_tag == TAG_BLOCK)
  else $error("block vector merged without its tag");

  // LATENCY
  // Every input comes out exactly CORDIC_LAT clocks later with its tag, and
  // nothing else comes out.
  logic [CORDIC_LAT-1:0]      expect_valid;
  logic [CORDIC_LAT-1:0][2:0] expect_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[CORDIC_LAT-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_tag <= {expect_tag[CORDIC_LAT-2:0], in_tag};
  end

  a_latency :
  assert property (disable iff (!rst_n) result_valid == expect_valid[CORDIC_LAT-1])
  else $error("CORDIC result valid out of step with its input");

  a_tag :
  assert property (disable iff (!rst_n) result_valid |-> result_tag == expect_tag[CORDIC_LAT-1])
  else $error("CORDIC result tag %0d, input tag %0d", result_tag, expect_tag[CORDIC_LAT-1]);

  a_valid_in_reset :
  assert property (!rst_n |=> !result_valid)
  else $error("CORDIC result valid after a reset clock");

  // RESULT
  a_magnitude_sign :
  assert property (disable iff (!rst_n) result_valid |-> !result_magnitude[CORDIC_W-1])
  else $error("negative CORDIC magnitude");

endmodule

bind tcr_servo_cordic tcr_servo_cordic_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .block_valid     (block.valid),
    .burst_valid     (burst.valid),
    .burst_tag       (burst.tag),
    .in_valid        (in_valid),
    .in_tag          (in_tag),
    .result_valid    (result.valid),
    .result_tag      (result.tag),
    .result_magnitude(result.magnitude)
);
