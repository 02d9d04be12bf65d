// Bound checker of the retry decoder's output unit.
module tcr_retry_out_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    parameter int unsigned FIFO_COUNT_W  = 2,
    parameter int unsigned QUEUE_COUNT_W = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    // AXI4-Stream and status
    input logic [       AXIS_W-1:0] m_axis_tdata,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic                     m_axis_tlast,
    input logic                     sts_fail,
    input logic [  STS_COUNT_W-1:0] sts_corrected,
    input logic [      STS_K_W-1:0] sts_k_total,
    input logic [   STS_ITER_W-1:0] sts_iterations,
    input logic [ STS_TRIALS_W-1:0] sts_trials,
    input logic [        SEQ_W-1:0] sts_seq,
    input logic                     sts_overrun_before,
    // jobs
    input logic                     decode_start,
    input logic [   SLOT_IDX_W-1:0] decode_slot,
    input logic                     corr_valid,
    input logic                     corr_ready,
    input logic [ INTERLEAVE_W-1:0] corr_interleave,
    input logic [     RS_POS_W-1:0] corr_index,
    input logic [        SYM_W-1:0] corr_value,
    input logic                     corr_end,
    input logic                     write_done,
    input logic                     crc_start,
    input logic                     crc_done,
    input logic                     decode_end,
    // slots
    input logic [        SLOTS-1:0] busy,
    input logic                     release_valid,
    input logic [   SLOT_IDX_W-1:0] release_slot,
    input logic [        SLOTS-1:0] ram_ce,
    input logic [        SLOTS-1:0] ram_we,
    // internals
    input logic                     entry_valid,
    input logic                     end_pending,
    input logic                     op_busy,
    input logic                     crc_rd_en,
    input logic                     head_fetch,
    input logic                     head_fetch_issue,
    input logic                     head_fetch_pend,
    input logic                     head_valid,
    input logic [ FIFO_COUNT_W-1:0] fifo_count,
    input logic                     fifo_push,
    input logic                     fifo_pop,
    input logic [QUEUE_COUNT_W-1:0] queue_count
);

  localparam int unsigned BEAT_COUNT_W = 16;
  localparam int unsigned STATUS_W = 1 + STS_COUNT_W + STS_K_W + STS_ITER_W + STS_TRIALS_W + SEQ_W + 1;
  localparam int unsigned PAYLOAD_W = AXIS_W + 1 + STATUS_W;
  localparam int unsigned WAIT_W = 16;

  default clocking cb @(posedge clk);
  endclocking

  // TRACKING
  logic                             accept;
  logic [         BEAT_COUNT_W-1:0] beat_count;
  logic [            PAYLOAD_W-1:0] payload;
  logic                             job_open;
  logic [               WAIT_W-1:0] job_cycles;
  logic                             crc_open;
  logic [               WAIT_W-1:0] crc_cycles;
  logic                             decoding;
  logic                             output_idle;
  logic                             taken_before;
  logic [INTERLEAVE_W+RS_POS_W-1:0] last_taken;

  assign accept = m_axis_tvalid && m_axis_tready;
  assign payload = {
    m_axis_tdata,
    m_axis_tlast,
    sts_fail,
    sts_corrected,
    sts_k_total,
    sts_iterations,
    sts_trials,
    sts_seq,
    sts_overrun_before
  };
  assign output_idle = !m_axis_tvalid && queue_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
      job_open <= 1'b0;
      job_cycles <= '0;
      crc_open <= 1'b0;
      crc_cycles <= '0;
      decoding <= 1'b0;
      taken_before <= 1'b0;
    end else begin
      if (accept) begin
        beat_count <= m_axis_tlast ? '0 : beat_count + BEAT_COUNT_W'(1);
      end

      // a job opens with its first offered entry
      if (write_done) begin
        job_open <= 1'b0;
      end else if (!job_open && (corr_valid || corr_end)) begin
        job_open   <= 1'b1;
        job_cycles <= '0;
      end else if (job_open) begin
        job_cycles <= job_cycles + WAIT_W'(1);
      end

      if (corr_valid && corr_ready) begin
        taken_before <= !corr_end;
        last_taken   <= {corr_interleave, corr_index};
      end else if (write_done) begin
        taken_before <= 1'b0;
      end

      if (crc_start) begin
        crc_open   <= 1'b1;
        crc_cycles <= '0;
      end else if (crc_done) begin
        crc_open <= 1'b0;
      end else if (crc_open) begin
        crc_cycles <= crc_cycles + WAIT_W'(1);
      end

      if (decode_start) begin
        decoding <= 1'b1;
      end else if (decode_end) begin
        decoding <= 1'b0;
      end
    end
  end

  // AXI4-STREAM HOLD RULES
  a_tvalid_reset :
  assert property (!rst_n |-> !m_axis_tvalid)
  else $error("tvalid high in reset");

  a_hold_valid :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("tvalid dropped before acceptance");

  a_hold_payload :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(payload))
  else $error("tdata, tlast or status changed before acceptance");

  a_status_kept :
  assert property (disable iff (!rst_n) !m_axis_tvalid |=> !m_axis_tvalid || $stable(
      payload[STATUS_W-1:0]
  ) || beat_count == '0)
  else $error("status changed while tvalid was low in mid-packet");

  a_status_in_packet :
  assert property (disable iff (!rst_n) m_axis_tvalid && beat_count != '0 |-> $stable(
      payload[STATUS_W-1:0]
  ))
  else $error("status changed within a packet");

  // PACKET LENGTH
  a_tlast_beat :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast == (beat_count == BEAT_COUNT_W'(
      SECTOR_BEATS - 1)))
  else $error("tlast not exactly on beat 511");

  // CORRECTION HANDSHAKE
  a_corr_hold :
  assert property (disable iff (!rst_n) corr_valid && !corr_ready |=> corr_valid && $stable(
      {corr_interleave, corr_index, corr_value, corr_end}
  ))
  else $error("correction changed before it was taken");

  a_corr_in_decode :
  assert property (disable iff (!rst_n) corr_valid || corr_end |-> decoding)
  else $error("correction offered outside a decode");

  a_corr_order :
  assert property (disable iff (!rst_n) corr_valid && taken_before |-> {corr_interleave, corr_index} >
      last_taken)
  else $error("corrections out of ascending interleave and index");

  a_write_done_once :
  assert property (disable iff (!rst_n) write_done |-> !entry_valid && !op_busy && !end_pending)
  else $error("write_done with an operation outstanding");

  a_write_bound :
  assert property (disable iff (!rst_n) job_open |-> job_cycles < WAIT_W'(WRITE_CYCLES_MAX))
  else $error("write job longer than WRITE_CYCLES_MAX");

  a_crc_bound :
  assert property (disable iff (!rst_n) crc_open |-> crc_cycles < WAIT_W'(CRC_CYCLES_MAX))
  else $error("CRC pass longer than CRC_CYCLES_MAX");

  a_crc_alone :
  assert property (disable iff (!rst_n) crc_rd_en |-> !op_busy && !entry_valid)
  else $error("CRC pass during a write job");

  a_crc_not_restarted :
  assert property (disable iff (!rst_n) crc_open |-> !crc_start)
  else $error("CRC pass started while one runs");

  // DECODE AND FIRST WORD
  a_end_quiet :
  assert property (disable iff (!rst_n) decode_end |-> !job_open && !crc_open && !op_busy
      && !entry_valid && !crc_rd_en && !head_fetch)
  else $error("decode_end with slot work outstanding");

  // A first-word read is pending only the cycle after it was issued, the
  // first cycle after reset included.
  a_head_pending :
  assert property (rst_n && head_fetch_pend |-> $past(head_fetch_issue))
  else $error("first-word read pending without its issue");

  a_head_free :
  assert property (disable iff (!rst_n) decode_start |-> !head_valid || queue_count == '0)
  else $error("decode_start while the first word of a waiting sector is held");

  a_first_beat :
  assert property (disable iff (!rst_n) decode_end && output_idle |=> m_axis_tvalid)
  else $error("first beat not in the cycle after decode_end");

  a_next_first_beat :
  assert property (disable iff (!rst_n) accept && m_axis_tlast && queue_count == QUEUE_COUNT_W'(2)
      |=> m_axis_tvalid)
  else $error("first beat not in the cycle after the previous tlast acceptance");

  a_no_bubble :
  assert property (disable iff (!rst_n) accept && !m_axis_tlast |=> m_axis_tvalid)
  else $error("bubble within a packet");

  a_queue_bound :
  assert property (disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(SLOTS))
  else $error("more decoded sectors than slots");

  a_queue_no_overflow :
  assert property (disable iff (!rst_n) decode_end |-> queue_count < QUEUE_COUNT_W'(SLOTS))
  else $error("decode_end with both slots already decoded");

  a_queue_no_underflow :
  assert property (disable iff (!rst_n) release_valid |-> queue_count != '0)
  else $error("sector released with no decoded sector queued");

  // WORD FIFO
  a_fifo_bound :
  assert property (disable iff (!rst_n) fifo_count <= FIFO_COUNT_W'(2))
  else $error("word FIFO over its depth");

  a_fifo_no_underflow :
  assert property (disable iff (!rst_n) fifo_pop |-> fifo_count != '0)
  else $error("word FIFO popped empty");

  a_fifo_no_overflow :
  assert property (disable iff (!rst_n) fifo_push && !fifo_pop |-> fifo_count < FIFO_COUNT_W'(2))
  else $error("word FIFO pushed full");

  // SLOT OWNERSHIP
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_access_busy :
    assert property (disable iff (!rst_n) ram_ce[s] |-> busy[s])
    else $error("slot %0d accessed while free", s);

    a_write_decode_slot :
    assert property (disable iff (!rst_n) ram_we[s] |-> decoding && decode_slot == SLOT_IDX_W'(s))
    else $error("slot %0d written outside its decode", s);
  end

  a_release_busy :
  assert property (disable iff (!rst_n) release_valid |-> busy[release_slot])
  else $error("release of a free slot");

  // COVERAGE
  c_stall_first :
  cover property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready && beat_count == '0);

  c_back_to_back :
  cover property (disable iff (!rst_n) accept && m_axis_tlast ##1 m_axis_tvalid);

  c_corr_stall :
  cover property (disable iff (!rst_n) corr_valid && !corr_ready);

endmodule

bind tcr_retry_out tcr_retry_out_chk u_out_chk (
    .clk               (clk),
    .rst_n             (rst_n),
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
    .sts_overrun_before(sts_overrun_before),
    .decode_start      (wb.decode_start),
    .decode_slot       (wb.decode_slot),
    .corr_valid        (wb.corr_valid),
    .corr_ready        (wb.corr_ready),
    .corr_interleave   (wb.corr_interleave),
    .corr_index        (wb.corr_index),
    .corr_value        (wb.corr_value),
    .corr_end          (wb.corr_end),
    .write_done        (wb.write_done),
    .crc_start         (wb.crc_start),
    .crc_done          (wb.crc_done),
    .decode_end        (wb.decode_end),
    .busy              (slot.busy),
    .release_valid     (slot.release_valid),
    .release_slot      (slot.release_slot),
    .ram_ce            (mem.ce),
    .ram_we            (mem.we),
    .entry_valid       (entry_valid),
    .end_pending       (end_pending),
    .op_busy           (op_en),
    .crc_rd_en         (crc_rd_en),
    .head_fetch        (head_fetch),
    .head_fetch_issue  (head_fetch_issue),
    .head_fetch_pend   (head_fetch_pend),
    .head_valid        (head_valid),
    .fifo_count        (fifo_count),
    .fifo_push         (push),
    .fifo_pop          (fifo_pop),
    .queue_count       (queue_count)
);
