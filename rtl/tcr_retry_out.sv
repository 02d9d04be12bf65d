// Write-back of corrections, CRC pass and AXI4-Stream output of the retry decoder.
module tcr_retry_out
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
           tcr_retry_slot_if.out                    slot,
           tcr_retry_wb_if.out                      wb,
           tcr_retry_mem_if.out                     mem,
           tcr_retry_evt_if.out                     evt,
    // AXI4-Stream master
    output logic                 [      AXIS_W-1:0] m_axis_tdata,
    output logic                                    m_axis_tvalid,
    input  logic                                    m_axis_tready,
    output logic                                    m_axis_tlast,
    // status sideband
    output logic                                    sts_fail,
    output logic                 [ STS_COUNT_W-1:0] sts_corrected,
    output logic                 [     STS_K_W-1:0] sts_k_total,
    output logic                 [  STS_ITER_W-1:0] sts_iterations,
    output logic                 [STS_TRIALS_W-1:0] sts_trials,
    output logic                 [       SEQ_W-1:0] sts_seq,
    output logic                                    sts_overrun_before
);

  localparam int unsigned QUEUE_DEPTH = SLOTS;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(SECTOR_BEATS);

  // CORRECTION ENTRY
  // One correction waits here while its one or two word operations run. Check
  // symbols and zero values are taken without an entry.
  logic                    take;
  logic                    take_store;
  logic                    end_take;
  logic                    entry_valid;
  logic [INTERLEAVE_W-1:0] entry_interleave;
  logic [    RS_POS_W-1:0] entry_index;
  logic [       SYM_W-1:0] entry_value;
  logic                    end_pending;
  logic                    pop;

  assign wb.corr_ready = !entry_valid || pop;
  assign take = wb.corr_valid && wb.corr_ready;
  assign take_store = take && wb.corr_value != '0 && wb.corr_index < RS_POS_W'(RS_K);
  assign end_take = wb.corr_end && wb.corr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else if (take_store) begin
      entry_valid <= 1'b1;
    end else if (pop) begin
      entry_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_store) begin
      entry_interleave <= wb.corr_interleave;
      entry_index      <= wb.corr_index;
      entry_value      <= wb.corr_value;
    end
  end

  // READ-MODIFY-WRITE
  logic                   op_en;
  logic                   op_we;
  logic [SLOT_ADDR_W-1:0] op_addr;
  logic [SLOT_DATA_W-1:0] op_wdata;
  logic [SLOT_DATA_W-1:0] decode_rdata;
  logic [   PAD_BITS-1:0] pad;

  assign decode_rdata = mem.rdata[wb.decode_slot];

  tcr_slot_rmw #(
      .INTERLEAVE_W(INTERLEAVE_W)
  ) u_rmw (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (entry_valid),
      .interleave(entry_interleave),
      .index     (entry_index),
      .value     (entry_value),
      .done      (pop),
      .pad_load  (wb.decode_start),
      .pad_in    (slot.pad[wb.decode_slot]),
      .pad       (pad),
      .ram_en    (op_en),
      .ram_we    (op_we),
      .ram_addr  (op_addr),
      .ram_wdata (op_wdata),
      .ram_rdata (decode_rdata)
  );

  // JOB END
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending   <= 1'b0;
      wb.write_done <= 1'b0;
    end else begin
      wb.write_done <= 1'b0;
      if (end_take) begin
        end_pending <= 1'b1;
      end else if (end_pending && !entry_valid && !op_en) begin
        end_pending   <= 1'b0;
        wb.write_done <= 1'b1;
      end
    end
  end

  // CRC PASS
  logic                   crc_rd_en;
  logic [SLOT_ADDR_W-1:0] crc_rd_addr;

  tcr_rsdec_crc u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (wb.crc_start),
      .pad    (pad),
      .rd_en  (crc_rd_en),
      .rd_addr(crc_rd_addr),
      .rd_data(decode_rdata),
      .done   (wb.crc_done),
      .match  (wb.crc_match)
  );

  // FIRST WORD
  // Word 0 of the slot in decode is read once after the start and kept up to
  // date with every write to it, so that beat 0 can follow decode_end in the
  // next cycle.
  logic                   head_fetch;
  logic                   head_fetch_issue;
  logic                   head_fetch_pend;
  logic                   head_valid;
  logic [ SLOT_IDX_W-1:0] head_slot;
  logic [SLOT_DATA_W-1:0] head_word;
  logic                   head_snoop;
  logic                   head_used;

  assign head_fetch_issue = head_fetch && !op_en && !crc_rd_en;
  assign head_snoop = op_we && op_addr == '0 && head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_fetch      <= 1'b0;
      head_fetch_pend <= 1'b0;
      head_valid      <= 1'b0;
      head_slot       <= '0;
    end else begin
      head_fetch_pend <= head_fetch_issue;
      if (wb.decode_start) begin
        head_fetch <= 1'b1;
        head_valid <= 1'b0;
        head_slot  <= wb.decode_slot;
      end else begin
        if (head_fetch_issue) begin
          head_fetch <= 1'b0;
        end
        if (head_fetch_pend) begin
          head_valid <= 1'b1;
        end else if (head_used) begin
          head_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_fetch_pend) begin
      head_word <= decode_rdata;
    end else if (head_snoop) begin
      head_word <= op_wdata;
    end
  end

  // STATUS QUEUE
  // Decoded sectors in decode order, which is the output order. Entry 1 of a
  // view is the sector after the head; a decode_end shows in the view in its
  // own cycle.
  logic          [  QUEUE_DEPTH-1:0][SLOT_IDX_W-1:0] queue_slot;
  retry_status_t [  QUEUE_DEPTH-1:0]                 queue_status;
  logic          [  QUEUE_PTR_W-1:0]                 queue_rd;
  logic          [  QUEUE_PTR_W-1:0]                 queue_wr;
  logic          [QUEUE_COUNT_W-1:0]                 queue_count;
  logic          [  QUEUE_DEPTH-1:0]                 view_valid;
  logic          [  QUEUE_DEPTH-1:0][SLOT_IDX_W-1:0] view_slot;
  retry_status_t [  QUEUE_DEPTH-1:0]                 view_status;
  logic                                              release_beat;

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_view
    always_comb begin
      view_valid[e]  = queue_count > QUEUE_COUNT_W'(e);
      view_slot[e]   = queue_slot[queue_rd+QUEUE_PTR_W'(e)];
      view_status[e] = queue_status[queue_rd+QUEUE_PTR_W'(e)];
      if (wb.decode_end && queue_count == QUEUE_COUNT_W'(e)) begin
        view_valid[e]  = 1'b1;
        view_slot[e]   = wb.decode_slot;
        view_status[e] = wb.status;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_rd    <= '0;
      queue_wr    <= '0;
      queue_count <= '0;
    end else begin
      if (wb.decode_end) begin
        queue_wr <= queue_wr + QUEUE_PTR_W'(1);
      end
      if (release_beat) begin
        queue_rd <= queue_rd + QUEUE_PTR_W'(1);
      end
      queue_count <= queue_count + QUEUE_COUNT_W'(wb.decode_end) - QUEUE_COUNT_W'(release_beat);
    end
  end

  always_ff @(posedge clk) begin
    if (wb.decode_end) begin
      queue_slot[queue_wr]   <= wb.decode_slot;
      queue_status[queue_wr] <= wb.status;
    end
  end

  // SLOT READER
  // Words 1 to 255 of the decoded sectors go through the word FIFO in output
  // order. A sector is read as soon as it shows in the queue view, so word 1
  // is read in the cycle of its decode_end.
  logic                     rd_active;
  logic [   SLOT_IDX_W-1:0] rd_slot;
  logic [  SLOT_ADDR_W-1:0] rd_addr;
  logic                     rd_start;
  logic                     rd_en;
  logic [   SLOT_IDX_W-1:0] rd_slot_now;
  logic [  SLOT_ADDR_W-1:0] rd_addr_now;
  logic                     rd_last;
  logic                     rd_pend;
  logic [   SLOT_IDX_W-1:0] rd_pend_slot;
  logic [QUEUE_COUNT_W-1:0] read_count;  // view entries read to the end
  logic                     read_next_valid;
  logic [   SLOT_IDX_W-1:0] read_next_slot;
  logic                     room;
  logic [ FIFO_COUNT_W-1:0] fifo_count;

  always_comb begin
    read_next_valid = 1'b0;
    read_next_slot  = view_slot[0];
    if (read_count == '0) begin
      read_next_valid = view_valid[0];
    end else if (read_count == QUEUE_COUNT_W'(1)) begin
      read_next_valid = view_valid[1];
      read_next_slot  = view_slot[1];
    end
  end

  assign room = (fifo_count == '0) || ((fifo_count == FIFO_COUNT_W'(1)) && !rd_pend);
  assign rd_start = !rd_active && read_next_valid;
  assign rd_en = (rd_active || rd_start) && room;
  assign rd_slot_now = rd_active ? rd_slot : read_next_slot;
  assign rd_addr_now = rd_active ? rd_addr : SLOT_ADDR_W'(1);
  assign rd_last = rd_en && rd_addr_now == SLOT_ADDR_W'(SLOT_WORDS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active  <= 1'b0;
      rd_slot    <= '0;
      rd_addr    <= '0;
      rd_pend    <= 1'b0;
      read_count <= '0;
    end else begin
      rd_pend <= rd_en;
      if (rd_en) begin
        rd_active <= !rd_last;
        rd_slot   <= rd_slot_now;
        rd_addr   <= rd_addr_now + SLOT_ADDR_W'(1);
      end
      read_count <= read_count + QUEUE_COUNT_W'(rd_last) - QUEUE_COUNT_W'(release_beat);
    end
  end

  always_ff @(posedge clk) begin
    rd_pend_slot <= rd_slot_now;
  end

  // WORD FIFO
  logic [FIFO_DEPTH-1:0][SLOT_DATA_W-1:0] fifo;
  logic [FIFO_PTR_W-1:0]                  fifo_wr;
  logic [FIFO_PTR_W-1:0]                  fifo_rd;
  logic                                   push;
  logic                                   fifo_pop;

  assign push = rd_pend;

  always_ff @(posedge clk) begin
    if (push) begin
      fifo[fifo_wr] <= mem.rdata[rd_pend_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr    <= '0;
      fifo_rd    <= '0;
      fifo_count <= '0;
    end else begin
      if (push) begin
        fifo_wr <= fifo_wr + FIFO_PTR_W'(1);
      end
      if (fifo_pop) begin
        fifo_rd <= fifo_rd + FIFO_PTR_W'(1);
      end
      fifo_count <= fifo_count + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(fifo_pop);
    end
  end

  // OUTPUT REGISTER
  // Even beats take a new word, beat 0 from the first-word register and the
  // others from the FIFO. Odd beats take the upper half of the same word.
  // While the tlast beat waits, the next sector is entry 1 of the view.
  logic                           tvalid_q;
  logic                           tlast_q;
  logic          [    BEAT_W-1:0] beat;
  logic                           accept;
  logic                           load;
  logic                           ready_to_load;
  logic                           first_beat;
  logic                           odd_beat;
  logic                           load_entry;
  logic                           head_ready;
  logic          [SLOT_IDX_W-1:0] load_slot;
  retry_status_t                  load_status;
  logic          [    AXIS_W-1:0] upper_half;
  logic          [SLOT_IDX_W-1:0] out_slot;
  retry_status_t                  out_status;

  assign m_axis_tvalid = tvalid_q && rst_n;
  assign m_axis_tlast = tlast_q;
  assign accept = m_axis_tvalid && m_axis_tready;
  assign release_beat = accept && tlast_q;
  assign first_beat = beat == '0;
  assign odd_beat = beat[0];
  assign load_entry = tvalid_q && tlast_q;
  assign load_slot = load_entry ? view_slot[1] : view_slot[0];
  assign load_status = load_entry ? view_status[1] : view_status[0];
  assign head_ready = (load_entry ? view_valid[1] : view_valid[0]) && head_valid
      && head_slot == load_slot;

  always_comb begin
    if (first_beat) begin
      ready_to_load = head_ready;
    end else if (odd_beat) begin
      ready_to_load = 1'b1;
    end else begin
      ready_to_load = fifo_count != '0;
    end
  end

  assign load = (!tvalid_q || accept) && ready_to_load;
  assign fifo_pop = load && !first_beat && !odd_beat;
  assign head_used = load && first_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
      beat     <= '0;
    end else if (load) begin
      tvalid_q <= 1'b1;
      tlast_q  <= beat == BEAT_W'(SECTOR_BEATS - 1);
      beat     <= beat + BEAT_W'(1);
    end else if (accept) begin
      tvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      if (first_beat) begin
        m_axis_tdata <= head_word[AXIS_W-1:0];
        upper_half   <= head_word[SLOT_DATA_W-1:AXIS_W];
      end else if (odd_beat) begin
        m_axis_tdata <= upper_half;
      end else begin
        m_axis_tdata <= fifo[fifo_rd][AXIS_W-1:0];
        upper_half   <= fifo[fifo_rd][SLOT_DATA_W-1:AXIS_W];
      end
    end
  end

  // STATUS SIDEBAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_slot           <= '0;
      out_status         <= '0;
      sts_seq            <= '0;
      sts_overrun_before <= 1'b0;
    end else if (load && first_beat) begin
      out_slot           <= load_slot;
      out_status         <= load_status;
      sts_seq            <= slot.seq[load_slot];
      sts_overrun_before <= slot.overrun[load_slot];
    end
  end

  assign sts_fail             = out_status.fail;
  assign sts_corrected        = out_status.corrected;
  assign sts_k_total          = out_status.k_total;
  assign sts_iterations       = out_status.iterations;
  assign sts_trials           = out_status.trials;

  // RELEASE AND EVENTS
  assign slot.release_valid   = release_beat;
  assign slot.release_slot    = out_slot;
  assign evt.delivered        = release_beat;
  assign evt.delivered_status = out_status;

  // SLOT PORTS
  // The slot in decode takes the write-back, the CRC pass and the first-word
  // read, one at a time. The reader only reads decoded slots, so the two
  // sides never meet on one slot.
  for (genvar s = 0; s < SLOTS; s++) begin : g_port
    always_comb begin
      mem.ce[s]    = 1'b0;
      mem.we[s]    = 1'b0;
      mem.addr[s]  = rd_addr_now;
      mem.wdata[s] = op_wdata;
      if (wb.decode_slot == SLOT_IDX_W'(s) && op_en) begin
        mem.ce[s]   = 1'b1;
        mem.we[s]   = op_we;
        mem.addr[s] = op_addr;
      end else if (wb.decode_slot == SLOT_IDX_W'(s) && crc_rd_en) begin
        mem.ce[s]   = 1'b1;
        mem.addr[s] = crc_rd_addr;
      end else if (head_slot == SLOT_IDX_W'(s) && head_fetch_issue) begin
        mem.ce[s]   = 1'b1;
        mem.addr[s] = '0;
      end else if (rd_slot_now == SLOT_IDX_W'(s) && rd_en) begin
        mem.ce[s] = 1'b1;
      end
    end
  end

endmodule
