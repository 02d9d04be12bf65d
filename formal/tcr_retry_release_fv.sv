// Formal harness of the output unit's slot use, queue and release, with a free decode sequence.
module tcr_retry_release_fv
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    // decode sequence
    input logic                                        decode_start,
    input logic          [SLOT_IDX_W-1:0]              decode_slot,
    input logic                                        decode_end,
    input logic                                        corr_valid,
    input logic          [INTERLEAVE_W-1:0]            corr_interleave,
    input logic          [  RS_POS_W-1:0]              corr_index,
    input logic          [     SYM_W-1:0]              corr_value,
    input logic                                        corr_end,
    input logic                                        crc_start,
    input retry_status_t                               status,
    // sector state from capture, held while its slot is busy
    input logic          [     SLOTS-1:0][SEQ_W-1:0]   seq,
    input logic          [     SLOTS-1:0]              overrun,
    input logic          [     SLOTS-1:0][PAD_BITS-1:0] pad,
    // slot RAM read data and the receiver
    input logic          [     SLOTS-1:0][SLOT_DATA_W-1:0] rdata,
    input logic                                        m_axis_tready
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
  // The CRC pass is a free unit and the RAMs give free read data.
  tcr_retry_slot_if slot_bus ();
  tcr_retry_wb_if   wb_bus ();
  tcr_retry_mem_if  mem_bus ();
  tcr_retry_evt_if  evt_bus ();

  typedef enum logic [1:0] {
    SLOT_OTHER,  // free, in capture or waiting for its decode
    SLOT_DECODE,
    SLOT_DECODED
  } slot_state_e;

  slot_state_e [SLOTS-1:0] state;

  for (genvar s = 0; s < SLOTS; s++) begin : g_busy
    assign slot_bus.busy[s] = state[s] != SLOT_OTHER;
  end

  assign slot_bus.seq           = seq;
  assign slot_bus.overrun       = overrun;
  assign slot_bus.pad           = pad;
  assign wb_bus.decode_start    = decode_start;
  assign wb_bus.decode_slot     = decode_slot;
  assign wb_bus.corr_valid      = corr_valid;
  assign wb_bus.corr_interleave = corr_interleave;
  assign wb_bus.corr_index      = corr_index;
  assign wb_bus.corr_value      = corr_value;
  assign wb_bus.corr_end        = corr_end;
  assign wb_bus.crc_start       = crc_start;
  assign wb_bus.decode_end      = decode_end;
  assign wb_bus.status          = status;
  assign mem_bus.rdata          = rdata;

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

  // DECODE SEQUENCE
  // The scheduler decodes one complete sector at a time and runs its write
  // jobs and CRC passes inside the decode, one at a time. Its slot proof
  // asserts these rules. older is the slot decoded first while both are
  // decoded or in decode.
  logic                  decoding;
  logic                  job_open;  // corr_end not yet taken
  logic                  job_wait;  // corr_end taken, write_done not yet seen
  logic                  crc_open;
  logic [SLOT_IDX_W-1:0] older;
  logic                  accept;
  logic                  corr_take;
  logic [SLOT_IDX_W-1:0] decode_slot_q;
  logic [     SLOTS-1:0][SEQ_W-1:0] seq_q;
  logic [     SLOTS-1:0]            overrun_q;

  assign accept    = m_axis_tvalid && m_axis_tready;
  assign corr_take = wb_bus.corr_ready && (corr_valid || corr_end);

  always_ff @(posedge clk) begin
    decode_slot_q <= decode_slot;
    seq_q         <= seq;
    overrun_q     <= overrun;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding <= 1'b0;
      job_open <= 1'b0;
      job_wait <= 1'b0;
      crc_open <= 1'b0;
    end else begin
      if (decode_start) begin
        decoding <= 1'b1;
      end else if (decode_end) begin
        decoding <= 1'b0;
      end
      if (corr_take && corr_end) begin
        job_open <= 1'b0;
        job_wait <= 1'b1;
      end else if (corr_valid) begin
        job_open <= 1'b1;
      end
      if (wb_bus.write_done) begin
        job_wait <= 1'b0;
      end
      if (crc_start) begin
        crc_open <= 1'b1;
      end else if (wb_bus.crc_done) begin
        crc_open <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (state[s] != SLOT_OTHER) begin
          assume (seq[s] == seq_q[s] && overrun[s] == overrun_q[s]);
        end
      end
      if (decode_start) begin
        assume (!decoding && state[decode_slot] == SLOT_OTHER);
      end
      if (decoding && !decode_start) begin
        assume (decode_slot == decode_slot_q);
      end
      if (decode_end) begin
        assume (decoding && !job_open && !job_wait && !crc_open && !corr_valid && !corr_end
                && !crc_start);
      end
      if (corr_valid || corr_end) begin
        assume (decoding && !decode_start && !job_wait && !crc_open);
      end
      if (corr_end) begin
        assume (corr_valid);
      end
      if (job_open && !corr_take) begin
        assume (corr_valid);
      end
      if (crc_start) begin
        assume (decoding && !decode_start && !job_open && !job_wait && !crc_open && !corr_valid);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= {SLOTS{SLOT_OTHER}};
      older <= '0;
    end else begin
      if (decode_start) begin
        state[decode_slot] <= SLOT_DECODE;
        older <= state[~decode_slot] == SLOT_OTHER ? decode_slot : ~decode_slot;
      end
      if (decode_end) begin
        state[decode_slot] <= SLOT_DECODED;
      end
      if (slot_bus.release_valid) begin
        state[slot_bus.release_slot] <= SLOT_OTHER;
        older <= ~slot_bus.release_slot;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // a sector leaves once, with its tlast beat, after its decode
      assert (slot_bus.release_valid == (accept && m_axis_tlast));
      if (slot_bus.release_valid) begin
        assert (state[slot_bus.release_slot] == SLOT_DECODED);
      end
      if (m_axis_tvalid) begin
        assert (state[u_out.out_slot] == SLOT_DECODED);
        assert (sts_seq == seq[u_out.out_slot]);
      end

      // the output touches only the slot in decode and the decoded ones
      for (int s = 0; s < SLOTS; s++) begin
        if (mem_bus.ce[s]) begin
          assert (state[s] == SLOT_DECODE || state[s] == SLOT_DECODED);
        end
        if (mem_bus.we[s]) begin
          assert (state[s] == SLOT_DECODE && decoding && decode_slot == SLOT_IDX_W'(s));
        end
      end

      // sectors leave in decode order
      if (slot_bus.release_valid && state[~slot_bus.release_slot] != SLOT_OTHER) begin
        assert (slot_bus.release_slot == older);
      end
    end
  end

  // HELPERS FOR THE INDUCTION
  // Words of a slot read to the word FIFO and popped from it, with the slot
  // of every FIFO entry.
  localparam int unsigned WORD_W = SLOT_ADDR_W + 1;

  logic [SLOTS-1:0][SLOT_IDX_W-1:0] fifo_tag;
  logic [WORD_W-1:0]               popped;  // by the packet in progress
  logic                            packet;  // a packet is in progress
  logic [SLOT_IDX_W-1:0]           head;  // oldest decoded sector
  logic [SLOT_IDX_W-1:0]           second;
  logic [WORD_W-1:0]               head_read;
  logic [WORD_W-1:0]               head_held;  // in the FIFO or on its way
  logic [WORD_W-1:0]               beat_words;
  logic [WORD_W-1:0]               second_read;
  logic [WORD_W-1:0]               second_held;
  logic [1:0]                      decoded;

  assign packet = u_out.tvalid_q || u_out.beat != '0;
  assign head   = u_out.queue_slot[u_out.queue_rd];
  assign second = u_out.queue_slot[~u_out.queue_rd];

  always_ff @(posedge clk) begin
    if (u_out.push) begin
      fifo_tag[u_out.fifo_wr] <= u_out.rd_pend_slot;
    end
    if (!rst_n) begin
      popped <= '0;
    end else if ((u_out.load && u_out.first_beat) || slot_bus.release_valid) begin
      popped <= '0;
    end else if (u_out.fifo_pop) begin
      popped <= popped + WORD_W'(1);
    end
  end

  always_comb begin
    decoded = '0;
    for (int s = 0; s < SLOTS; s++) begin
      decoded = decoded + 2'(state[s] == SLOT_DECODED);
    end
    if (u_out.read_count != '0) begin
      head_read = WORD_W'(SLOT_WORDS - 1);
    end else if (u_out.rd_active) begin
      head_read = WORD_W'(u_out.rd_addr) - WORD_W'(1);
    end else begin
      head_read = '0;
    end
    if (u_out.read_count == 2'd2) begin
      second_read = WORD_W'(SLOT_WORDS - 1);
    end else if (u_out.read_count == 2'd1 && u_out.rd_active) begin
      second_read = WORD_W'(u_out.rd_addr) - WORD_W'(1);
    end else begin
      second_read = '0;
    end
    head_held   = '0;
    second_held = '0;
    for (int e = 0; e < SLOTS; e++) begin
      if (WORD_W'(e) < WORD_W'(u_out.fifo_count)) begin
        if (fifo_tag[u_out.fifo_rd + 1'(e)] == head) begin
          head_held = head_held + WORD_W'(1);
        end else begin
          second_held = second_held + WORD_W'(1);
        end
      end
    end
    if (u_out.rd_pend) begin
      if (u_out.rd_pend_slot == head) begin
        head_held = head_held + WORD_W'(1);
      end else begin
        second_held = second_held + WORD_W'(1);
      end
    end
    if (!packet) begin
      beat_words = '0;
    end else if (u_out.beat == '0) begin
      beat_words = WORD_W'(SLOT_WORDS - 1);
    end else begin
      beat_words = WORD_W'((u_out.beat - 1'b1) >> 1);
    end
  end

  always_comb begin
    if (rst_n) begin
      // decoded sectors in the output queue
      assert (u_out.queue_count == decoded);
      assert (u_out.queue_wr == u_out.queue_rd + 1'(u_out.queue_count[0]));
      if (u_out.queue_count != '0) begin
        assert (state[head] == SLOT_DECODED);
        if (state[~head] != SLOT_OTHER) begin
          assert (older == head);
        end
      end
      if (u_out.queue_count == 2'd2) begin
        assert (second == ~head);
      end
      if (packet) begin
        assert (u_out.queue_count != '0 && u_out.out_slot == head);
        assert (sts_seq == seq[u_out.out_slot]);
        assert (popped == beat_words);
      end else begin
        assert (popped == '0);
      end
      if (u_out.tvalid_q) begin
        assert (u_out.tlast_q == (u_out.beat == '0));
      end

      // slot reader and word FIFO
      assert (u_out.read_count <= u_out.queue_count);
      assert (u_out.fifo_count + 2'(u_out.rd_pend) <= 2'd2);
      assert (u_out.fifo_wr == u_out.fifo_rd + 1'(u_out.fifo_count[0]));
      if (u_out.rd_active) begin
        assert (u_out.read_count < u_out.queue_count);
        assert (u_out.rd_slot == (u_out.read_count == '0 ? head : second));
        assert (u_out.rd_addr > SLOT_ADDR_W'(1));
      end
      if (u_out.rd_pend) begin
        assert (state[u_out.rd_pend_slot] == SLOT_DECODED);
      end
      for (int e = 0; e < SLOTS; e++) begin
        if (e < int'(u_out.fifo_count)) begin
          assert (state[fifo_tag[u_out.fifo_rd + 1'(e)]] == SLOT_DECODED);
        end
      end
      if (u_out.fifo_count == 2'd2) begin
        assert (fifo_tag[u_out.fifo_rd] == head || fifo_tag[~u_out.fifo_rd] != head);
      end
      if (u_out.fifo_count != '0 && u_out.rd_pend) begin
        assert (fifo_tag[u_out.fifo_rd + 1'(u_out.fifo_count - 2'd1)] == head
                || u_out.rd_pend_slot != head);
      end
      if (u_out.fifo_count != '0 && fifo_tag[u_out.fifo_rd] != head) begin
        assert (u_out.read_count != '0 && head_held == '0);
      end
      if (u_out.rd_pend && u_out.rd_pend_slot != head) begin
        assert (u_out.read_count != '0);
      end
      assert (head_read == popped + head_held || u_out.queue_count == '0);
      assert (second_read == second_held);
      if (second_held != '0) begin
        assert (u_out.queue_count == 2'd2);
      end
      if (u_out.queue_count == '0) begin
        assert (!u_out.rd_active && !u_out.rd_pend && u_out.fifo_count == '0
                && u_out.read_count == '0);
      end

      // decode
      for (int s = 0; s < SLOTS; s++) begin
        assert (state[s] == SLOT_OTHER || state[s] == SLOT_DECODE || state[s] == SLOT_DECODED);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (state[s] == SLOT_DECODE) begin
          assert (decoding && decode_slot == SLOT_IDX_W'(s));
        end
      end
      if (decoding) begin
        assert (state[decode_slot] == SLOT_DECODE);
      end

      // first word
      if (u_out.head_fetch) begin
        assert (decoding && u_out.head_slot == decode_slot);
      end
      if (u_out.head_fetch_pend) begin
        assert (state[u_out.head_slot] != SLOT_OTHER);
      end

      // write jobs and CRC passes
      if (u_out.entry_valid || u_out.op_en || u_out.end_pending || wb_bus.write_done) begin
        assert (job_open || job_wait);
      end
      if (u_out.end_pending || wb_bus.write_done) begin
        assert (job_wait && !job_open);
      end
      if (job_wait) begin
        assert (u_out.end_pending || wb_bus.write_done);
      end
      if (job_open || job_wait) begin
        assert (decoding);
      end
      if (u_out.u_crc.running || wb_bus.crc_done) begin
        assert (crc_open);
      end
      if (crc_open) begin
        assert (decoding && (u_out.u_crc.running || wb_bus.crc_done));
      end
    end
  end

endmodule
