// Bound checker of the servo phase unit.
module tcr_servo_phase_chk
  import tcr_pkg::LANES;
  import tcr_servo_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             run,
    input logic             rise,
    input logic [LANES-1:0] block_last,
    input logic [LANES-1:0] bit_last,
    input logic [LANES-1:0] bit_strobe,
    input logic [LANES-1:0] bit_anchor,
    input logic             burst_clear,
    input logic [LANES-1:0] burst_win,
    input logic             burst_end,
    input logic [      1:0] burst_index,
    input logic             field_end
);

  default clocking cb @(posedge clk);
  endclocking

  // WINDOWS IN A CLOCK
  a_bit_ends :
  assert property (disable iff (!rst_n) $countones(bit_last) <= 2)
  else $error("more than two bit windows end in one clock");

  a_strobe_is_end :
  assert property (disable iff (!rst_n) (bit_strobe & ~bit_last) == '0)
  else $error("bit strobe on a sample that does not end a window");

  a_anchors :
  assert property (disable iff (!rst_n) $countones(bit_anchor) <= 2)
  else $error("more than two anchors in one clock");

  a_block_end :
  assert property (disable iff (!rst_n) run |-> $countones(block_last) <= 1)
  else $error("two block ends in one clock");

  // BURSTS
  // Windows are at least four cells apart, so two ends never meet in
  // adjacent clocks, and each end closes the window of its own index.
  logic [2:0] burst_count;

  always_ff @(posedge clk) begin
    if (!rst_n || burst_clear) begin
      burst_count <= '0;
    end else if (burst_end && burst_count < 3'(BURSTS)) begin
      burst_count <= burst_count + 1'b1;
    end
  end

  a_burst_order :
  assert property (disable iff (!rst_n) burst_end && !burst_clear |-> 3'(burst_index) == burst_count)
  else $error("burst window ends out of order A to D");

  a_burst_count :
  assert property (disable iff (!rst_n) burst_end |-> burst_clear || burst_count < 3'(BURSTS))
  else $error("more than four burst windows after one reference");

  a_burst_spacing :
  assert property (disable iff (!rst_n) burst_end |=> !burst_end)
  else $error("burst windows end in adjacent clocks");

  a_burst_end_in_window :
  assert property (disable iff (!rst_n) burst_end |-> burst_win != '0)
  else $error("burst window end without a window sample");

  // FIELD END
  logic field_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || rise || !run) begin
      field_seen <= 1'b0;
    end else if (field_end) begin
      field_seen <= 1'b1;
    end
  end

  a_field_end_once :
  assert property (disable iff (!rst_n) field_end |-> !field_seen)
  else $error("field end twice in one wedge");

  a_field_end_run :
  assert property (disable iff (!rst_n) field_end |-> $past(run))
  else $error("field end outside a wedge");

endmodule

bind tcr_servo_phase tcr_servo_phase_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(ctl.run),
    .rise(rise),
    .block_last(lanes.block_last),
    .bit_last(lanes.bit_last),
    .bit_strobe(lanes.bit_strobe),
    .bit_anchor(lanes.bit_anchor),
    .burst_clear(lanes.burst_clear),
    .burst_win(lanes.burst_win),
    .burst_end(lanes.burst_end),
    .burst_index(lanes.burst_index),
    .field_end(field_end)
);
