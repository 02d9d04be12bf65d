// Bound checker of the servo correlator.
module tcr_servo_corr_chk
  import tcr_pkg::LANES;
  import tcr_servo_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             run,
    input logic [LANES-1:0] block_last,
    input logic             burst_clear,
    input logic             burst_end,
    input logic             block_done,
    input logic             burst_valid,
    input logic [      2:0] burst_tag
);

  // Burst windows reach the correlator two clocks after their samples.
  localparam int unsigned BURST_WINDOW_LAT = 2;
  localparam int unsigned BLOCK_CLOCKS = 8;  // 16 cells at 4 samples a cell

  default clocking cb @(posedge clk);
  endclocking

  // History since reset, so that the latency checks look back only that far
  logic [3:0] history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else if (history != '1) begin
      history <= history + 1'b1;
    end
  end

  // BLOCKS
  a_block_latency :
  assert property (disable iff (!rst_n) history > 4'(BLOCK_LAT) |-> block_done == $past(
      run && block_last != '0, BLOCK_LAT
  ))
  else $error("block_done not exactly BLOCK_LAT after the block end clock");

  a_block_spacing :
  assert property (disable iff (!rst_n) block_done |=> !block_done [* BLOCK_CLOCKS - 1])
  else $error("block_done closer than one 16-cell block");

  // BURSTS
  logic [2:0] tag_next;
  logic       clear_seen;  // wedge reference as its vectors reach the CORDIC

  assign clear_seen = history > 4'(BURST_LAT) && $past(burst_clear, BURST_LAT - BURST_WINDOW_LAT);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_seen) begin
      tag_next <= '0;
    end else if (burst_valid) begin
      tag_next <= tag_next + 1'b1;
    end
  end

  a_burst_latency :
  assert property (disable iff (!rst_n) history > 4'(BURST_LAT) |-> burst_valid == $past(
      burst_end, BURST_LAT - BURST_WINDOW_LAT
  ))
  else $error("burst vector not exactly BURST_LAT after the window end clock");

  a_burst_tag :
  assert property (disable iff (!rst_n) burst_valid |-> burst_tag == tag_next && burst_tag < 3'(BURSTS))
  else $error("burst tags out of order A to D");

  a_burst_spacing :
  assert property (disable iff (!rst_n) burst_valid |=> !burst_valid)
  else $error("burst vectors in adjacent clocks");

endmodule

bind tcr_servo_corr tcr_servo_corr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(lanes.run),
    .block_last(lanes.block_last),
    .burst_clear(lanes.burst_clear),
    .burst_end(lanes.burst_end),
    .block_done(det.block_done),
    .burst_valid(burst.valid),
    .burst_tag(burst.tag)
);
