// Bound checker of the servo bit unit.
module tcr_servo_bits_chk
  import tcr_servo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic search,
    input logic sam_disarm,
    input logic sam_found,
    input logic search_end,
    input logic gray_done
);

  default clocking cb @(posedge clk);
  endclocking

  // Wedge flags clear in the clock after run falls, so reports of the wedge's
  // last samples still count for it.
  logic found_seen;
  logic gray_seen;
  logic disarm_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      found_seen  <= 1'b0;
      gray_seen   <= 1'b0;
      disarm_seen <= 1'b0;
    end else begin
      found_seen  <= found_seen || sam_found;
      gray_seen   <= gray_seen || gray_done;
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
    .search(ctl.search),
    .sam_disarm(ctl.sam_disarm),
    .sam_found(det.sam_found),
    .search_end(det.search_end),
    .gray_done(det.gray_done)
);
