// Bound checker of the servo bit unit.
module tcr_servo_bits_chk
  import tcr_servo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic bit_run,
    input logic bit_rise,
    input logic search,
    input logic sam_disarm,
    input logic sam_found,
    input logic search_end,
    input logic gray_done
);

  default clocking cb @(posedge clk);
  endclocking

  // WEDGE FLAGS
  // The SAM and Gray flags clear with the unit's pipeline clear, three clocks
  // after bit_run falls or bit_rise, because a Gray field whose last bit came
  // before that clear still completes. The clear is rebuilt from the unit's
  // inputs so that a unit that loses it still trips a_gray_after_found.
  logic [2:0] clear_pipe;
  logic       unit_clear;
  logic       found_seen;
  logic       gray_seen;
  logic       disarm_seen;

  assign unit_clear = clear_pipe[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_pipe <= '1;
    end else begin
      clear_pipe <= {clear_pipe[1:0], bit_rise || !bit_run};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || unit_clear) begin
      found_seen <= 1'b0;
      gray_seen  <= 1'b0;
    end else begin
      found_seen <= found_seen || sam_found;
      gray_seen  <= gray_seen || gray_done;
    end
  end

  // SAM window flag
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      disarm_seen <= 1'b0;
    end else begin
      disarm_seen <= disarm_seen || sam_disarm;
    end
  end

  a_found_once :
  assert property (disable iff (!rst_n) sam_found |-> !found_seen)
  else $error("two SAMs found in one wedge");

  a_found_disarmed :
  assert property (disable iff (!rst_n) sam_found |-> !disarm_seen)
  else $error("SAM found after the window closed");

  a_found_or_end :
  assert property (disable iff (!rst_n) !(sam_found && search_end))
  else $error("SAM found and search end together");

  a_end_in_search :
  assert property (disable iff (!rst_n) search_end |-> $past(search))
  else $error("search end outside SEARCH");

  a_gray_after_found :
  assert property (disable iff (!rst_n) gray_done |-> found_seen)
  else $error("Gray field without a SAM");

  a_gray_once :
  assert property (disable iff (!rst_n) gray_done |-> !gray_seen)
  else $error("two Gray fields in one wedge");

endmodule

bind tcr_servo_bits tcr_servo_bits_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(ctl.run),
    .bit_run(lanes.bit_run),
    .bit_rise(lanes.bit_rise),
    .search(ctl.search),
    .sam_disarm(ctl.sam_disarm),
    .sam_found(det.sam_found),
    .search_end(det.search_end),
    .gray_done(det.gray_done)
);
