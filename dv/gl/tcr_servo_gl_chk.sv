// Bound checker for the servo demodulator's gate-level run: control outputs are known once reset ends.
module tcr_servo_gl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       servo_gate,
    input logic       srv_valid,
    input logic       pready,
    input logic       pslverr,
    input logic [6:0] events
);

  default clocking cb @(posedge clk);
  endclocking

  // Set at the first edge that samples the reset asserted, so the checks
  // below start with the cycle after the reset is released.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  logic checking;
  assign checking = reset_seen && rst_n === 1'b1;

  // OUTPUTS KNOWN
  a_gate_known :
  assert property (checking |-> !$isunknown(servo_gate))
  else $error("servo_gate unknown after reset");
  a_valid_known :
  assert property (checking |-> !$isunknown(srv_valid))
  else $error("srv_valid unknown after reset");
  a_pready_known :
  assert property (checking |-> !$isunknown(pready))
  else $error("pready unknown after reset");
  a_pslverr_known :
  assert property (checking |-> !$isunknown(pslverr))
  else $error("pslverr unknown after reset");
  a_events_known :
  assert property (checking |-> !$isunknown(events))
  else $error("evt_* unknown after reset: %b", events);

  c_checked : cover property (checking);

endmodule

bind tcr_servo_top tcr_servo_gl_chk u_gl_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .servo_gate(servo_gate),
    .srv_valid (srv_valid),
    .pready    (pready),
    .pslverr   (pslverr),
    .events    ({
      evt_sam_found,
      evt_result,
      evt_miss,
      evt_lost,
      evt_search_timeout,
      evt_late_gate,
      evt_zone_change
    })
);
