// Bound checker for the top-level ports: stream, status, event and APB rules.
module tcr_top_chk
  import tcr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    // AXI4-Stream and status
    input logic [      AXIS_W-1:0] m_axis_tdata,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic                    m_axis_tlast,
    input logic                    sts_fail,
    input logic [ STS_COUNT_W-1:0] sts_corrected,
    input logic [ STS_COUNT_W-1:0] sts_erasures,
    input logic [       SEQ_W-1:0] sts_seq,
    input logic                    sts_overrun_before,
    // events
    input logic                    evt_sync_found,
    input logic                    evt_sync_timeout,
    input logic                    evt_sector_end,
    input logic                    evt_abort,
    input logic                    evt_overrun,
    input logic                    evt_zone_error,
    // APB4
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [             2:0] pprot,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pready,
    input logic                    pslverr
);

  default clocking cb @(posedge clk);
  endclocking

  localparam int unsigned STATUS_W = 1 + 2 * STS_COUNT_W + SEQ_W + 1;  // fail, counts, sequence, overrun
  localparam int unsigned EVENTS = 6;
  localparam int unsigned BEAT_W = $clog2(SECTOR_BEATS);
  localparam int unsigned REQUEST_W = $bits({paddr, pwrite, pwdata, pstrb, pprot});

  logic [STATUS_W-1:0] status;
  logic [STATUS_W-1:0] packet_status;
  logic [EVENTS-1:0] events;
  logic [BEAT_W-1:0] beat;
  logic accepted;
  logic [REQUEST_W-1:0] apb_request;

  assign status = {sts_fail, sts_corrected, sts_erasures, sts_seq, sts_overrun_before};
  assign events = {
    evt_zone_error, evt_overrun, evt_abort, evt_sector_end, evt_sync_timeout, evt_sync_found
  };
  assign accepted = m_axis_tvalid && m_axis_tready;
  assign apb_request = {paddr, pwrite, pwdata, pstrb, pprot};

  // BEAT COUNT AND PACKET STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      packet_status <= '0;
    end else if (accepted) begin
      beat <= m_axis_tlast ? '0 : beat + 1'b1;
      if (beat == '0) begin
        packet_status <= status;
      end
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (!rst_n |-> !pready && !m_axis_tvalid && events == '0)
  else $error("pready, tvalid or an event high in a reset cycle");

  a_known_out_of_reset :
  assert property (disable iff (!rst_n) !$isunknown({m_axis_tvalid, pready, pslverr, events}))
  else $error("tvalid, pready, pslverr or an event unknown");

  // STREAM
  a_payload_known :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast, status}
  ))
  else $error("beat with unknown data, tlast or status");

  a_payload_stable :
  assert property (disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      status
  ))
  else $error("beat changed or withdrawn before it was accepted");

  a_tready_known :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(m_axis_tready))
  else $error("tready unknown while a beat is presented");

  a_tlast_position :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast == (beat == BEAT_W'(SECTOR_BEATS - 1)))
  else $error("tlast not on beat 511 (beat %0d)", beat);

  a_status_held :
  assert property (disable iff (!rst_n) m_axis_tvalid && beat != '0 |-> status == packet_status)
  else $error("status changed inside a sector");

  // EVENTS
  a_overrun_with_mark :
  assert property (disable iff (!rst_n) evt_overrun |-> evt_sync_found)
  else $error("overrun without a sync mark in the same cycle");

  for (genvar kind = 0; kind < EVENTS; kind++) begin : g_event
    a_single_cycle :
    assert property (disable iff (!rst_n) events[kind] |=> !events[kind])
    else $error("event %0d high for two cycles", kind);
  end

  // APB
  a_setup_then_access :
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_request_held :
  assert property (disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      apb_request
  ))
  else $error("APB request changed before pready");

  a_prdata_known :
  assert property (disable iff (!rst_n) pready && !pwrite |-> !$isunknown(prdata))
  else $error("APB read completed with unknown prdata");

  a_slverr_with_ready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  a_ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("pready outside an access phase");

  // COVER POINTS
  c_stall :
  cover property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_packets_back_to_back :
  cover property (disable iff (!rst_n) accepted && m_axis_tlast ##1 m_axis_tvalid);
  c_reset_in_packet :
  cover property (m_axis_tvalid && beat != '0 ##1 !rst_n);
  c_overrun :
  cover property (disable iff (!rst_n) evt_overrun);
  c_overrun_before :
  cover property (disable iff (!rst_n) m_axis_tvalid && sts_overrun_before);
  c_fail :
  cover property (disable iff (!rst_n) m_axis_tvalid && sts_fail);
  c_timeout :
  cover property (disable iff (!rst_n) evt_sync_timeout);
  c_abort :
  cover property (disable iff (!rst_n) evt_abort);
  c_zone_error :
  cover property (disable iff (!rst_n) evt_zone_error);
  c_slverr :
  cover property (disable iff (!rst_n) pslverr);
  c_wait_state :
  cover property (disable iff (!rst_n) psel && penable && !pready);

endmodule

bind tcr_top tcr_top_chk u_top_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tlast      (m_axis_tlast),
    .sts_fail          (sts_fail),
    .sts_corrected     (sts_corrected),
    .sts_erasures      (sts_erasures),
    .sts_seq           (sts_seq),
    .sts_overrun_before(sts_overrun_before),
    .evt_sync_found    (evt_sync_found),
    .evt_sync_timeout  (evt_sync_timeout),
    .evt_sector_end    (evt_sector_end),
    .evt_abort         (evt_abort),
    .evt_overrun       (evt_overrun),
    .evt_zone_error    (evt_zone_error),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pprot             (pprot),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr)
);
