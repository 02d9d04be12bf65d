// Formal harness of the retry output stream, with every unit around the output unit left free.
module tcr_retry_axis_fv
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    // slot state
    input logic          [SLOTS-1:0]                           busy,
    input logic          [SLOTS-1:0][      SEQ_W-1:0]          seq,
    input logic          [SLOTS-1:0]                           overrun,
    input logic          [SLOTS-1:0][   PAD_BITS-1:0]          pad,
    // decode jobs
    input logic                                                decode_start,
    input logic          [SLOT_IDX_W-1:0]                      decode_slot,
    input logic                                                corr_valid,
    input logic          [INTERLEAVE_W-1:0]                    corr_interleave,
    input logic          [  RS_POS_W-1:0]                      corr_index,
    input logic          [     SYM_W-1:0]                      corr_value,
    input logic                                                corr_end,
    input logic                                                crc_start,
    input logic                                                decode_end,
    input retry_status_t                                       status,
    // slot RAM read data and the receiver
    input logic          [SLOTS-1:0][SLOT_DATA_W-1:0]          rdata,
    input logic                                                m_axis_tready
);

  // RESET AT THE FIRST CYCLE
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // DESIGN
  tcr_retry_slot_if slot_bus ();
  tcr_retry_wb_if   wb_bus ();
  tcr_retry_mem_if  mem_bus ();
  tcr_retry_evt_if  evt_bus ();

  assign slot_bus.busy         = busy;
  assign slot_bus.seq          = seq;
  assign slot_bus.overrun      = overrun;
  assign slot_bus.pad          = pad;
  assign wb_bus.decode_start   = decode_start;
  assign wb_bus.decode_slot    = decode_slot;
  assign wb_bus.corr_valid     = corr_valid;
  assign wb_bus.corr_interleave = corr_interleave;
  assign wb_bus.corr_index     = corr_index;
  assign wb_bus.corr_value     = corr_value;
  assign wb_bus.corr_end       = corr_end;
  assign wb_bus.crc_start      = crc_start;
  assign wb_bus.decode_end     = decode_end;
  assign wb_bus.status         = status;
  assign mem_bus.rdata         = rdata;

  logic [      AXIS_W-1:0] m_axis_tdata;
  logic                    m_axis_tvalid;
  logic                    m_axis_tlast;
  logic                    sts_fail;
  logic [ STS_COUNT_W-1:0] sts_corrected;
  logic [     STS_K_W-1:0] sts_k_total;
  logic [  STS_ITER_W-1:0] sts_iterations;
  logic [STS_TRIALS_W-1:0] sts_trials;
  logic [       SEQ_W-1:0] sts_seq;
  logic                    sts_overrun_before;

  tcr_retry_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot              (slot_bus.out),
      .wb                (wb_bus.out),
      .mem               (mem_bus.out),
      .evt               (evt_bus.out),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .sts_fail          (sts_fail),
      .sts_corrected     (sts_corrected),
      .sts_k_total       (sts_k_total),
      .sts_iterations    (sts_iterations),
      .sts_trials        (sts_trials),
      .sts_seq           (sts_seq),
      .sts_overrun_before(sts_overrun_before)
  );

  // OBSERVED STREAM
  localparam int unsigned STATUS_W = 1 + STS_COUNT_W + STS_K_W + STS_ITER_W + STS_TRIALS_W + SEQ_W + 1;
  localparam int unsigned BEAT_W = $clog2(SECTOR_BEATS);

  logic [STATUS_W-1:0] sts;
  logic                accept;
  logic                stalled_q;
  logic                packet_q;  // between the first and the tlast beat of a packet
  logic [  AXIS_W-1:0] tdata_q;
  logic                tlast_q;
  logic [STATUS_W-1:0] sts_q;
  logic [  BEAT_W-1:0] beats_q;  // beats accepted in the current packet

  assign sts = {sts_fail, sts_corrected, sts_k_total, sts_iterations, sts_trials, sts_seq,
                sts_overrun_before};
  assign accept = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    tdata_q <= m_axis_tdata;
    tlast_q <= m_axis_tlast;
    sts_q   <= sts;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      packet_q  <= 1'b0;
      beats_q   <= '0;
    end else begin
      stalled_q <= m_axis_tvalid && !m_axis_tready;
      if (accept) begin
        packet_q <= !m_axis_tlast;
        beats_q  <= beats_q + BEAT_W'(1);
      end
    end
  end

  // HOLD RULES
  always_comb begin
    if (!rst_n) begin
      assert (!m_axis_tvalid);
    end
    if (rst_n && stalled_q) begin
      assert (m_axis_tvalid);
      assert (m_axis_tdata == tdata_q && m_axis_tlast == tlast_q);
      assert (sts == sts_q);
    end
  end

  // PACKET LENGTH AND STATUS
  // A packet is 512 beats, so the wrapping beat count is zero at every first beat.
  always_comb begin
    if (rst_n) begin
      if (m_axis_tvalid) begin
        assert (m_axis_tlast == (beats_q == BEAT_W'(SECTOR_BEATS - 1)));
      end
      assert (packet_q == (beats_q != '0));
      if (packet_q) begin
        assert (sts == sts_q);
      end

      // helpers for the induction
      assert (u_out.beat == beats_q + BEAT_W'(u_out.tvalid_q));
      if (u_out.tvalid_q) begin
        assert (u_out.tlast_q == (u_out.beat == '0));
      end
    end
  end

endmodule
