// Formal harness of the RS decoder's buffer slots and output, with the correction engine abstracted.
module tcr_rsdec_slot_fv
  import tcr_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    // sector stream
    input logic                                    found,
    input logic                                    last_ref,
    input logic                                    sym_valid,
    input logic [      SYM_W-1:0]                  sym_value,
    input logic [  SYM_IDX_W-1:0]                  sym_index,
    input logic                                    sector_done,
    input logic                                    sector_abort,
    // correction engine
    input logic                                    decode_end,
    input logic                                    decode_write,
    input logic                                    dec_fail,
    input logic [STS_COUNT_W-1:0]                  dec_corrected,
    input logic [STS_COUNT_W-1:0]                  dec_erasures,
    // slot RAM read data and the receiver
    input logic [      SLOTS-1:0][SLOT_DATA_W-1:0] rd_data,
    input logic                                    m_axis_tready
);

  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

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

  // SECTOR STREAM
  // A mark opens a sector in the stream, at most one more can wait behind it,
  // and a new mark comes only after the open sector's last_ref. A sector
  // sends last_ref once, then ends with sector_done, possibly in the same
  // cycle, or aborts before it.
  // Neither end comes with a symbol.
  logic open_q;
  logic lr_sent_q;
  logic behind_q;
  logic closing;

  assign closing = open_q & (sector_done | sector_abort);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      lr_sent_q <= 1'b0;
      behind_q  <= 1'b0;
    end else if (closing) begin
      open_q    <= behind_q | found;
      lr_sent_q <= 1'b0;
      behind_q  <= 1'b0;
    end else begin
      if (found && !open_q) begin
        open_q    <= 1'b1;
        lr_sent_q <= 1'b0;
      end
      if (found && open_q) begin
        behind_q <= 1'b1;
      end
      if (last_ref) begin
        lr_sent_q <= 1'b1;
      end
    end
  end

  // The engine takes one sector at a time, which the sector length ensures.
  logic st_done;
  logic handoff_q;
  logic decoding_q;

  always_comb begin
    if (found) begin
      assume (!behind_q && (!open_q || lr_sent_q));
    end
    if (sym_valid || last_ref || sector_abort || sector_done) begin
      assume (open_q);
    end
    if (sym_valid) begin
      assume (!sector_abort && !sector_done);
    end
    if (last_ref) begin
      assume (!lr_sent_q && open_q);
    end
    if (sector_done) begin
      assume ((lr_sent_q || last_ref) && !st_done && !handoff_q && !decoding_q && !sector_abort);
    end
    if (sector_abort) begin
      assume (!lr_sent_q);
    end
  end

  // DESIGN
  logic                                                  st_valid;
  logic [      SYM_W-1:0]                                st_value;
  logic [  SYM_IDX_W-1:0]                                st_index;
  logic [ SLOT_IDX_W-1:0]                                st_slot;
  logic                                                  st_start;
  logic                                                  st_abort;
  logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               st_erase_count;
  logic [INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] st_erase_pos;
  logic [ SLOT_IDX_W-1:0]                                dec_slot;
  logic                                                  dec_post;
  logic [      SLOTS-1:0]                                busy;
  logic [      SLOTS-1:0]                                decoded;
  logic [      SLOTS-1:0]                                due;
  logic [ SLOT_IDX_W-1:0]                                head;
  logic [      SLOTS-1:0]                                slot_fail;
  logic [      SLOTS-1:0][STS_COUNT_W-1:0]               slot_corrected;
  logic [      SLOTS-1:0][STS_COUNT_W-1:0]               slot_erasures;
  logic [      SLOTS-1:0][      SEQ_W-1:0]               slot_seq;
  logic [      SLOTS-1:0]                                slot_overrun;
  logic                                                  overrun;
  logic                                                  out_release;

  tcr_rsdec_ctrl #(
      .SLOT_IDX_W(SLOT_IDX_W)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .found         (found),
      .last_ref      (last_ref),
      .sym_valid     (sym_valid),
      .sym_value     (sym_value),
      .sym_index     (sym_index),
      .sector_done   (sector_done),
      .sector_abort  (sector_abort),
      .erase_count   ('0),
      .erase_pos     ('0),
      .st_valid      (st_valid),
      .st_value      (st_value),
      .st_index      (st_index),
      .st_slot       (st_slot),
      .st_start      (st_start),
      .st_done       (st_done),
      .st_abort      (st_abort),
      .st_erase_count(st_erase_count),
      .st_erase_pos  (st_erase_pos),
      .dec_slot      (dec_slot),
      .dec_post      (dec_post),
      .dec_fail      (dec_fail),
      .dec_corrected (dec_corrected),
      .dec_erasures  (dec_erasures),
      .out_release   (out_release),
      .busy          (busy),
      .decoded       (decoded),
      .due           (due),
      .head          (head),
      .slot_fail     (slot_fail),
      .slot_corrected(slot_corrected),
      .slot_erasures (slot_erasures),
      .slot_seq      (slot_seq),
      .slot_overrun  (slot_overrun),
      .overrun       (overrun)
  );

  logic                   wr_en;
  logic [ SLOT_IDX_W-1:0] wr_slot;
  logic [SLOT_ADDR_W-1:0] wr_addr;
  logic [SLOT_DATA_W-1:0] wr_data;
  logic [   PAD_BITS-1:0] pad;

  tcr_rsdec_fill #(
      .SLOT_IDX_W(SLOT_IDX_W)
  ) u_fill (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(st_valid),
      .st_value(st_value),
      .st_index(st_index),
      .st_slot (st_slot),
      .st_done (st_done),
      .st_abort(st_abort),
      .wr_en   (wr_en),
      .wr_slot (wr_slot),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .pad     (pad)
  );

  logic                   rd_en;
  logic [ SLOT_IDX_W-1:0] rd_slot;
  logic [SLOT_ADDR_W-1:0] rd_addr;
  logic [     AXIS_W-1:0] m_axis_tdata;
  logic                   m_axis_tvalid;
  logic                   m_axis_tlast;
  logic                   sts_fail;
  logic [STS_COUNT_W-1:0] sts_corrected;
  logic [STS_COUNT_W-1:0] sts_erasures;
  logic [      SEQ_W-1:0] sts_seq;
  logic                   sts_overrun_before;

  tcr_rsdec_out #(
      .SLOT_IDX_W(SLOT_IDX_W)
  ) u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .busy              (busy),
      .decoded           (decoded),
      .due               (due),
      .head              (head),
      .slot_fail         (slot_fail),
      .slot_corrected    (slot_corrected),
      .slot_erasures     (slot_erasures),
      .slot_seq          (slot_seq),
      .slot_overrun      (slot_overrun),
      .rd_en             (rd_en),
      .rd_slot           (rd_slot),
      .rd_addr           (rd_addr),
      .rd_data           (rd_data),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .sts_fail          (sts_fail),
      .sts_corrected     (sts_corrected),
      .sts_erasures      (sts_erasures),
      .sts_seq           (sts_seq),
      .sts_overrun_before(sts_overrun_before),
      .out_release       (out_release)
  );

  // CORRECTION ENGINE
  // The syndrome handoff follows st_done by a cycle, and the result comes
  // after any delay. Write-backs may fall in any cycle of the decode.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handoff_q  <= 1'b0;
      decoding_q <= 1'b0;
    end else begin
      handoff_q <= st_done;
      if (handoff_q) begin
        decoding_q <= 1'b1;
      end else if (dec_post) begin
        decoding_q <= 1'b0;
      end
    end
  end

  assign dec_post = decoding_q & decode_end;

`ifdef FV_SLOTS
  // SLOT OWNERSHIP
  // Each sector in the stream records at its mark the slot it takes, the
  // lower free one, or that it found both busy and is dropped.
  logic [     SLOTS-1:0] busy_before_q;
  logic                  found_q;
  logic [SLOT_IDX_W-1:0] pick;
  logic [SLOT_IDX_W-1:0] pick_q;
  logic                  drop_q;
  logic [SLOT_IDX_W-1:0] sector_slot_q;
  logic                  dropped_q;
  logic [SLOT_IDX_W-1:0] behind_slot_q;
  logic                  behind_dropped_q;
  logic                  fill_owner       [SLOTS];
  logic                  out_owner        [SLOTS];
  logic [     SLOTS-1:0] tlast_on_q;
  logic [     SLOTS-1:0] abort_on_q;
  logic [SLOT_IDX_W-1:0] tag_q            [    2];

  assign pick = busy[0] ? SLOT_IDX_W'(1) : SLOT_IDX_W'(0);

  // slot of each word in the output FIFO
  localparam int unsigned FIFO_COUNT_W = 2;

  always_ff @(posedge clk) begin
    if (u_out.push) begin
      tag_q[u_out.fifo_wr] <= u_out.rd_pend_slot;
    end
  end

  // words of each slot read, popped and queued, so that beats follow the reads
  logic [9:0] words_read  [SLOTS];
  logic [9:0] words_popped[SLOTS];
  logic [9:0] words_queued[SLOTS];
  logic [9:0] head_loaded;

  assign head_loaded = (u_out.tvalid_q && u_out.tlast_q) ? 10'(SECTOR_BEATS) : 10'(u_out.beat);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      words_read[s] = !busy[s] ? '0 : u_out.read_done[s] ? 10'(SLOT_WORDS)
          : (u_out.rd_active && rd_slot == SLOT_IDX_W'(s)) ? 10'(rd_addr) : '0;
      words_popped[s] = head == SLOT_IDX_W'(s) ? head_loaded >> 1 : '0;
      words_queued[s] = 10'(u_out.rd_pend && u_out.rd_pend_slot == SLOT_IDX_W'(s))
          + 10'(u_out.fifo_count != '0 && tag_q[u_out.fifo_rd] == SLOT_IDX_W'(s))
          + 10'(u_out.fifo_count == 2'd2 && tag_q[~u_out.fifo_rd] == SLOT_IDX_W'(s));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_before_q    <= '0;
      found_q          <= 1'b0;
      drop_q           <= 1'b0;
      dropped_q        <= 1'b0;
      behind_dropped_q <= 1'b0;
      tlast_on_q       <= '0;
      abort_on_q       <= '0;
    end else begin
      busy_before_q <= busy;
      found_q       <= found;
      pick_q        <= pick;
      drop_q        <= &busy;
      for (int s = 0; s < SLOTS; s++) begin
        tlast_on_q[s] <= out_release && head == SLOT_IDX_W'(s);
        abort_on_q[s] <= closing && sector_abort && !dropped_q && sector_slot_q == SLOT_IDX_W'(s);
      end
      if (closing) begin
        sector_slot_q <= behind_slot_q;
        dropped_q     <= behind_dropped_q;
      end
      if (found) begin
        if (closing && behind_q || !closing && open_q) begin
          behind_slot_q    <= pick;
          behind_dropped_q <= &busy;
        end else begin
          sector_slot_q <= pick;
          dropped_q     <= &busy;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      fill_owner[s] = (open_q && !dropped_q && sector_slot_q == SLOT_IDX_W'(s))
          || ((handoff_q || decoding_q) && dec_slot == SLOT_IDX_W'(s));
      out_owner[s] = busy[s] && (decoded[s] || u_out.read_done[s]
          || (u_out.rd_active && rd_slot == SLOT_IDX_W'(s)));
    end
  end

  always_comb begin
    if (rst_n) begin
      // a mark takes a free slot, or is dropped and leaves both alone
      if (found_q) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (!busy_before_q[s]) begin
            assert (busy[s] == (!drop_q && pick_q == SLOT_IDX_W'(s)));
          end
        end
      end
      if (found && &busy) begin
        assert (overrun);
      end
      if (overrun) begin
        assert (found && &busy);
      end

      // the fill writes only the open sector's own slot
      if (st_valid) begin
        assert (busy[st_slot] && !out_owner[st_slot]);
      end
      if (wr_en) begin
        assert (busy[wr_slot] && !out_owner[wr_slot]);
      end
      if (decoding_q && decode_write) begin
        assert (busy[dec_slot] && !out_owner[dec_slot]);
      end

      // the output reads only decoded slots
      if (rd_en) begin
        assert (busy[rd_slot] && decoded[rd_slot]);
      end

      // no slot has two owners
      for (int s = 0; s < SLOTS; s++) begin
        assert (!(fill_owner[s] && out_owner[s]));
        if (fill_owner[s] || out_owner[s]) begin
          assert (busy[s]);
        end
      end

      // a slot is freed by its tlast acceptance or its sector's abort
      for (int s = 0; s < SLOTS; s++) begin
        if (busy_before_q[s] && !busy[s]) begin
          assert (tlast_on_q[s] || abort_on_q[s]);
        end
      end
      if (out_release) begin
        assert (busy[head] && decoded[head]);
      end

      // helpers for the induction
      assert (open_q == u_ctrl.cur_valid && behind_q == u_ctrl.next_valid);
      assert (open_q || (!lr_sent_q && !behind_q));
      if (open_q) begin
        assert (dropped_q == u_ctrl.cur_drop);
        assert (dropped_q || (sector_slot_q == u_ctrl.cur_slot && busy[sector_slot_q]
                              && !decoded[sector_slot_q]));
        assert (dropped_q || lr_sent_q == u_ctrl.cur_last_ref);
      end
      if (behind_q) begin
        assert (behind_dropped_q == u_ctrl.next_drop);
        assert (behind_dropped_q || (behind_slot_q == u_ctrl.next_slot && busy[behind_slot_q]
                                     && !decoded[behind_slot_q]));
        assert (dropped_q || behind_dropped_q || behind_slot_q != sector_slot_q);
      end
      if (handoff_q || decoding_q) begin
        assert (busy[dec_slot] && !decoded[dec_slot]);
        assert (!(open_q && !dropped_q && sector_slot_q == dec_slot));
        assert (!(behind_q && !behind_dropped_q && behind_slot_q == dec_slot));
      end
      assert (!(handoff_q && decoding_q));
      if (st_done) begin
        assert (!handoff_q && !decoding_q && busy[dec_slot] && !decoded[dec_slot]);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (u_out.read_done[s]) begin
          assert (decoded[s]);
        end
      end
      if (u_out.rd_active) begin
        assert (busy[rd_slot] && decoded[rd_slot] && !u_out.read_done[rd_slot]);
      end
      if (u_out.rd_pend) begin
        assert (busy[u_out.rd_pend_slot] && decoded[u_out.rd_pend_slot]);
      end
      assert (u_out.fifo_count + FIFO_COUNT_W'(u_out.rd_pend) <= FIFO_COUNT_W'(2));
      assert (u_out.fifo_wr == u_out.fifo_rd + u_out.fifo_count[0]);
      if (u_out.fifo_count != '0) begin
        assert (tag_q[u_out.fifo_rd] == (head ^ SLOT_IDX_W'(u_out.tvalid_q & u_out.tlast_q)));
        assert (busy[tag_q[u_out.fifo_rd]] && decoded[tag_q[u_out.fifo_rd]]);
      end
      if (u_out.fifo_count == FIFO_COUNT_W'(2)) begin
        assert (busy[tag_q[~u_out.fifo_rd]] && decoded[tag_q[~u_out.fifo_rd]]);
      end
      if (u_out.tvalid_q) begin
        assert (busy[head] && decoded[head]);
        assert (u_out.tlast_q == (u_out.beat == '0));
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert (words_read[s] == words_popped[s] + words_queued[s]);
      end
    end
  end
`endif

`ifdef FV_AXIS
  // AXI4-STREAM HOLD
  logic                   stalled_q;
  logic [     AXIS_W-1:0] tdata_q;
  logic                   tlast_q;
  logic                   fail_q;
  logic [STS_COUNT_W-1:0] corrected_q;
  logic [STS_COUNT_W-1:0] erasures_q;
  logic [      SEQ_W-1:0] seq_q;
  logic                   overrun_before_q;

  always_ff @(posedge clk) begin
    stalled_q        <= rst_n & m_axis_tvalid & ~m_axis_tready;
    tdata_q          <= m_axis_tdata;
    tlast_q          <= m_axis_tlast;
    fail_q           <= sts_fail;
    corrected_q      <= sts_corrected;
    erasures_q       <= sts_erasures;
    seq_q            <= sts_seq;
    overrun_before_q <= sts_overrun_before;
  end

  always_comb begin
    if (rst_n && stalled_q) begin
      assert (m_axis_tvalid);
      assert (m_axis_tdata == tdata_q && m_axis_tlast == tlast_q);
      assert (sts_fail == fail_q && sts_corrected == corrected_q && sts_erasures == erasures_q
              && sts_seq == seq_q && sts_overrun_before == overrun_before_q);
    end
  end
`endif

endmodule
