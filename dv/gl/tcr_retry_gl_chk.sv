// Bound checker for the retry decoder's gate-level run: control outputs are known once reset ends.
module tcr_retry_gl_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tlast,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    sts_fail,
    input logic [ STS_COUNT_W-1:0] sts_corrected,
    input logic [     STS_K_W-1:0] sts_k_total,
    input logic [  STS_ITER_W-1:0] sts_iterations,
    input logic [STS_TRIALS_W-1:0] sts_trials,
    input logic [       SEQ_W-1:0] sts_seq,
    input logic                    sts_overrun_before,
    input logic [             1:0] events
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
  a_status_known :
  assert property (checking |-> !$isunknown(
      {sts_fail, sts_corrected, sts_k_total, sts_iterations, sts_trials, sts_seq, sts_overrun_before}
  ))
  else
    $error(
        "sts_* unknown after reset: fail %b corrected %b k_total %b iterations %b trials %b seq %b overrun_before %b",
        sts_fail,
        sts_corrected,
        sts_k_total,
        sts_iterations,
        sts_trials,
        sts_seq,
        sts_overrun_before
    );

  c_checked : cover property (checking);

endmodule

bind tcr_retry_top tcr_retry_gl_chk u_gl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tlast      (m_axis_tlast),
    .pready            (pready),
    .pslverr           (pslverr),
    .sts_fail          (sts_fail),
    .sts_corrected     (sts_corrected),
    .sts_k_total       (sts_k_total),
    .sts_iterations    (sts_iterations),
    .sts_trials        (sts_trials),
    .sts_seq           (sts_seq),
    .sts_overrun_before(sts_overrun_before),
    .events            ({evt_overrun, evt_protocol})
);
