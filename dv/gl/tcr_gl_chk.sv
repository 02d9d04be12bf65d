// Bound checker for the gate-level run: control outputs are known once reset ends.
module tcr_gl_chk
  import tcr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tlast,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   sts_fail,
    input logic [STS_COUNT_W-1:0] sts_corrected,
    input logic [STS_COUNT_W-1:0] sts_erasures,
    input logic [      SEQ_W-1:0] sts_seq,
    input logic                   sts_overrun_before,
    input logic [            5:0] events,
    input logic [            4:0] tap_control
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
  a_tvalid_known :
  assert property (checking |-> !$isunknown(m_axis_tvalid))
  else $error("m_axis_tvalid unknown after reset");
  a_tlast_known :
  assert property (checking |-> !$isunknown(m_axis_tlast))
  else $error("m_axis_tlast unknown after reset");
  a_pready_known :
  assert property (checking |-> !$isunknown(pready))
  else $error("pready unknown after reset");
  a_pslverr_known :
  assert property (checking |-> !$isunknown(pslverr))
  else $error("pslverr unknown after reset");
  a_events_known :
  assert property (checking |-> !$isunknown(events))
  else $error("evt_* unknown after reset: %b", events);
  a_tap_known :
  assert property (checking |-> !$isunknown(tap_control))
  else $error("tap valid, cand, first, last or abort unknown after reset: %b", tap_control);
  a_status_known :
  assert property (checking |-> !$isunknown(
      {sts_fail, sts_corrected, sts_erasures, sts_seq, sts_overrun_before}
  ))
  else
    $error(
        "sts_* unknown after reset: fail %b corrected %b erasures %b seq %b overrun_before %b",
        sts_fail,
        sts_corrected,
        sts_erasures,
        sts_seq,
        sts_overrun_before
    );

  c_checked : cover property (checking);

endmodule

bind tcr_top tcr_gl_chk u_gl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tlast      (m_axis_tlast),
    .pready            (pready),
    .pslverr           (pslverr),
    .sts_fail          (sts_fail),
    .sts_corrected     (sts_corrected),
    .sts_erasures      (sts_erasures),
    .sts_seq           (sts_seq),
    .sts_overrun_before(sts_overrun_before),
    .events            ({evt_sync_found, evt_sync_timeout, evt_sector_end,
                         evt_abort, evt_overrun, evt_zone_error}),
    .tap_control       ({tap_valid, tap_cand, tap_first, tap_last, tap_abort})
);
