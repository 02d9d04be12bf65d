// Bound checker of the RS decoder.
module tcr_rsdec_chk
  import tcr_pkg::*;
#(
    parameter int unsigned SLOT_IDX_W = $clog2(SLOTS),
    parameter int unsigned CORR_CYCLES = 920,
    parameter int unsigned COUNT_W = $clog2(RS_PARITY + 1),
    parameter int unsigned OUT_FIFO_DEPTH = 2,
    parameter int unsigned OUT_PTR_W = $clog2(OUT_FIFO_DEPTH),
    parameter int unsigned OUT_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1),
    parameter int unsigned FIX_BANKS = 2
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    // inputs
    input logic                                                  found,
    // AXI4-Stream and status
    input logic [     AXIS_W-1:0]                                m_axis_tdata,
    input logic                                                  m_axis_tvalid,
    input logic                                                  m_axis_tready,
    input logic                                                  m_axis_tlast,
    input logic                                                  sts_fail,
    input logic [STS_COUNT_W-1:0]                                sts_corrected,
    input logic [STS_COUNT_W-1:0]                                sts_erasures,
    input logic [      SEQ_W-1:0]                                sts_seq,
    input logic                                                  sts_overrun_before,
    input logic                                                  evt_overrun,
    // slot control
    input logic [      SLOTS-1:0]                                busy,
    input logic [      SLOTS-1:0]                                decoded,
    input logic [ SLOT_IDX_W-1:0]                                head,
    input logic [      SLOTS-1:0]                                alloc,
    input logic                                                  last_ref_take,
    input logic [ SLOT_IDX_W-1:0]                                last_ref_slot,
    input logic                                                  cur_valid,
    input logic                                                  next_valid,
    input logic                                                  st_valid,
    input logic [ SLOT_IDX_W-1:0]                                st_slot,
    input logic                                                  st_done,
    input logic                                                  dec_post,
    input logic [ SLOT_IDX_W-1:0]                                dec_slot,
    // slot ports
    input logic                                                  wr_en,
    input logic [ SLOT_IDX_W-1:0]                                wr_slot,
    input logic                                                  crc_rd_en,
    input logic                                                  out_rd_en,
    input logic [ SLOT_IDX_W-1:0]                                out_rd_slot,
    input logic                                                  out_rd_active,
    input logic [      SLOTS-1:0]                                read_done,
    // output word FIFO
    input logic                                                  out_fifo_push,
    input logic                                                  out_fifo_pop,
    input logic [OUT_COUNT_W-1:0]                                out_fifo_count,
    input logic [  OUT_PTR_W-1:0]                                out_fifo_write_ptr,
    input logic [  OUT_PTR_W-1:0]                                out_fifo_read_ptr,
    // erasure lists
    input logic                                                  sector_done,
    input logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               erase_count,
    input logic [INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    // correction engine
    input logic                                                  corr_start,
    input logic                                                  corr_done,
    input logic                                                  corr_ram_en,
    input logic                                                  kes_start,
    input logic                                                  kes_busy,
    input logic                                                  kes_ready,
    input logic                                                  search_load,
    input logic                                                  chien_busy,
    input logic                                                  chien_scanning,
    input logic                                                  root_push,
    input logic [    COUNT_W-1:0]                                root_fill,
    input logic                                                  root_pop,
    input logic [    COUNT_W-1:0]                                root_count,
    input logic [    COUNT_W-1:0]                                root_drain,
    input logic                                                  fix_store,
    input logic [    COUNT_W-1:0]                                fix_count,
    input logic                                                  fix_pop,
    input logic [    COUNT_W-1:0]                                fix_work_count,
    input logic [  FIX_BANKS-1:0][    COUNT_W-1:0]               fix_bank_count,
    input logic                                                  fix_idle,
    input logic                                                  fix_op_busy
);

  localparam longint FIRST_BEAT_DELAY = longint'(LATENCY_L) - longint'(LAST_REF_DELAY);
  localparam int unsigned BEAT_COUNT_W = 16;
  localparam int unsigned STATUS_W = 1 + 2 * STS_COUNT_W + SEQ_W + 1;  // fail, counts, sequence, overrun
  localparam int unsigned PAYLOAD_W = AXIS_W + 1 + STATUS_W;  // data, tlast, status

  default clocking cb @(posedge clk);
  endclocking

  // CYCLE STAMPS
  longint                    cycle;
  longint                    last_ref_cycle [SLOTS];
  logic   [       SLOTS-1:0] last_ref_seen;
  logic                      decoding;
  logic                      accept;
  logic                      stalled;
  logic                      tlast_accepted;
  logic   [BEAT_COUNT_W-1:0] beat_count;
  logic                      first_shown;
  longint                    first_due;
  logic   [ STS_COUNT_W-1:0] held_corrected;
  logic   [ STS_COUNT_W-1:0] held_erasures;
  logic   [       SEQ_W-1:0] held_seq;
  logic                      held_fail;
  logic                      held_overrun;
  logic   [   PAYLOAD_W-1:0] payload;

  assign accept = m_axis_tvalid & m_axis_tready;
  assign payload = {
    m_axis_tdata, m_axis_tlast, sts_fail, sts_corrected, sts_erasures, sts_seq, sts_overrun_before
  };
  assign first_shown = m_axis_tvalid && beat_count == '0 && !stalled;
  assign first_due = last_ref_cycle[head] + FIRST_BEAT_DELAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle          <= '0;
      last_ref_seen  <= '0;
      decoding       <= 1'b0;
      stalled        <= 1'b0;
      tlast_accepted <= 1'b0;
      beat_count     <= '0;
    end else begin
      cycle          <= cycle + 1;
      stalled        <= m_axis_tvalid & ~m_axis_tready;
      tlast_accepted <= accept & m_axis_tlast;
      if (accept) begin
        beat_count <= m_axis_tlast ? '0 : beat_count + BEAT_COUNT_W'(1);
      end
      if (accept && beat_count == '0) begin
        held_fail      <= sts_fail;
        held_corrected <= sts_corrected;
        held_erasures  <= sts_erasures;
        held_seq       <= sts_seq;
        held_overrun   <= sts_overrun_before;
      end
      if (st_done) begin
        decoding <= 1'b1;
      end else if (dec_post) begin
        decoding <= 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc[s]) begin
          last_ref_seen[s] <= 1'b0;
        end else if (last_ref_take && last_ref_slot == SLOT_IDX_W'(s)) begin
          last_ref_seen[s]  <= 1'b1;
          last_ref_cycle[s] <= cycle;
        end
      end
    end
  end

  // AXI4-STREAM
  a_tvalid_in_reset :
  assert property (!rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  a_payload_held :
  assert property (disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      payload
  ))
  else $error("AXI4-Stream payload or status changed while stalled");

  a_sector_beats :
  assert property (disable iff (!rst_n) accept |-> m_axis_tlast == (beat_count == BEAT_COUNT_W'(SECTOR_BEATS - 1)))
  else $error("tlast not on beat %0d of the sector", SECTOR_BEATS - 1);

  a_status_held :
  assert property (disable iff (!rst_n)
      m_axis_tvalid && beat_count != '0 |->
      sts_fail == held_fail && sts_corrected == held_corrected && sts_erasures == held_erasures
      && sts_seq == held_seq && sts_overrun_before == held_overrun)
  else $error("status changed inside a sector");

  // FIRST BEAT
  a_first_beat_time :
  assert property (disable iff (!rst_n)
      first_shown |->
      cycle == first_due || (tlast_accepted && cycle > first_due))
  else $error("first beat in cycle %0d, due in cycle %0d", cycle, first_due);

  a_first_beat_last_ref :
  assert property (disable iff (!rst_n) first_shown |-> last_ref_seen[head])
  else $error("sector output without its last_ref");

  // DECODE SCHEDULE
  a_handoff_idle :
  assert property (disable iff (!rst_n) st_done |-> !decoding)
  else $error("syndrome handoff while the decoder is busy");

  a_done_after_last_ref :
  assert property (disable iff (!rst_n) st_done |-> last_ref_seen[st_slot])
  else $error("sector done before its last_ref");

  a_stream_depth :
  assert property (disable iff (!rst_n) found |-> !(cur_valid && next_valid))
  else $error("mark found with two sectors already in the symbol stream");

  // ERASURE LISTS
  for (genvar i = 0; i < INTERLEAVES; i++) begin : g_list
    a_list_length :
    assert property (disable iff (!rst_n) sector_done |-> erase_count[i] <= ERASE_CNT_W'(ERASE_MAX))
    else $error("erasure list %0d longer than %0d", i, ERASE_MAX);

    for (genvar k = 0; k < ERASE_MAX; k++) begin : g_entry
      a_list_index :
      assert property (disable iff (!rst_n)
          sector_done && erase_count[i] > ERASE_CNT_W'(k) |-> erase_pos[i][k] < RS_POS_W'(RS_N))
      else $error("erasure %0d of interleave %0d outside the code", k, i);
    end
  end

  // CORRECTION ENGINE
  // Solver: one load, 40 locator steps of two cycles and 40 evaluator steps.
  // Chien: 108 groups of eight positions. The engine hands over at a fixed cycle.
  localparam int unsigned KES_CYCLES = 1 + 3 * RS_PARITY;
  localparam int unsigned CHIEN_GROUP = 8;
  localparam int unsigned CHIEN_GROUPS = (RS_N + CHIEN_GROUP - 1) / CHIEN_GROUP;

  int unsigned passes;

  always_ff @(posedge clk) begin
    if (!rst_n || corr_start) begin
      passes <= 0;
    end else if (search_load) begin
      passes <= passes + 1;
    end
  end

  a_kes_steps :
  assert property (disable iff (!rst_n) kes_start |=> !kes_ready [* KES_CYCLES - 1] ##1 kes_ready)
  else $error("solver result not exactly %0d cycles after its start", KES_CYCLES);

  a_chien_groups :
  assert property (disable iff (!rst_n)
      search_load |=> chien_scanning [* CHIEN_GROUPS] ##1 !chien_scanning)
  else $error("Chien pass not exactly %0d groups", CHIEN_GROUPS);

  a_corr_time :
  assert property (disable iff (!rst_n) corr_start |=> !corr_done [* CORR_CYCLES] ##1 corr_done)
  else $error("correction result not exactly %0d cycles after the handoff", CORR_CYCLES);

  a_corr_idle_at_done :
  assert property (disable iff (!rst_n)
      corr_done |-> passes == INTERLEAVES && !kes_busy && !chien_busy && fix_idle
      && !fix_op_busy)
  else $error("correction engine still busy at its fixed end");

  a_handoff_engine_idle :
  assert property (disable iff (!rst_n) corr_start |-> !kes_busy && !chien_busy && fix_idle)
  else $error("syndrome handoff while the correction engine is busy");

  a_root_fifo :
  assert property (disable iff (!rst_n) root_push |-> root_fill <= COUNT_W'(RS_PARITY))
  else $error("root FIFO overflow");

  a_root_pop :
  assert property (disable iff (!rst_n) root_pop |-> root_drain < root_count)
  else $error("root FIFO read while empty");

  a_root_order :
  assert property (disable iff (!rst_n) root_drain <= root_count)
  else $error("root FIFO read pointer passed the write count");

  a_fix_fifo :
  assert property (disable iff (!rst_n) fix_store |-> fix_count < COUNT_W'(RS_PARITY))
  else $error("correction FIFO overflow");

  a_fix_pop :
  assert property (disable iff (!rst_n) fix_pop |-> fix_work_count != '0)
  else $error("correction FIFO popped while empty");

  for (genvar b = 0; b < FIX_BANKS; b++) begin : g_fix_bank
    a_fix_count :
    assert property (disable iff (!rst_n) fix_bank_count[b] <= COUNT_W'(RS_PARITY))
    else $error("correction bank %0d holds more than %0d entries", b, RS_PARITY);
  end

  // OUTPUT WORD FIFO
  a_out_fifo_push :
  assert property (disable iff (!rst_n) out_fifo_push |-> out_fifo_count < OUT_COUNT_W'(OUT_FIFO_DEPTH))
  else $error("output word FIFO pushed while full");

  a_out_fifo_pop :
  assert property (disable iff (!rst_n) out_fifo_pop |-> out_fifo_count != '0)
  else $error("output word FIFO popped while empty");

  a_out_fifo_count :
  assert property (disable iff (!rst_n)
      out_fifo_count <= OUT_COUNT_W'(OUT_FIFO_DEPTH)
      && OUT_PTR_W'(out_fifo_count) == out_fifo_write_ptr - out_fifo_read_ptr)
  else $error("output word FIFO count differs from its pointers");

  a_fix_slot :
  assert property (disable iff (!rst_n)
      corr_ram_en |-> decoding && busy[dec_slot] && !decoded[dec_slot] && !read_done[dec_slot]
      && !(out_rd_active && out_rd_slot == dec_slot) && !crc_rd_en)
  else $error("correction write-back on slot %0d outside its decode", dec_slot);

  // SLOT OWNERSHIP
  a_overrun_drop :
  assert property (disable iff (!rst_n) evt_overrun |-> found && &busy && alloc == '0)
  else $error("overrun without a mark and two busy slots");

  a_symbol_into_busy :
  assert property (disable iff (!rst_n) st_valid |-> busy[st_slot] && !decoded[st_slot])
  else $error("symbol taken into a free or decoded slot");

  a_write_not_read :
  assert property (disable iff (!rst_n)
      wr_en |-> busy[wr_slot] && !read_done[wr_slot]
      && !(out_rd_active && out_rd_slot == wr_slot) && !(decoding && dec_slot == wr_slot))
  else $error("slot %0d written while it is decoded or read out", wr_slot);

  a_read_decoded :
  assert property (disable iff (!rst_n) out_rd_en |-> busy[out_rd_slot] && decoded[out_rd_slot])
  else $error("output read of a slot that is not decoded");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_one_port_owner :
    assert property (disable iff (!rst_n) $onehot0(
        {
          wr_en && wr_slot == SLOT_IDX_W'(s),
          corr_ram_en && dec_slot == SLOT_IDX_W'(s),
          crc_rd_en && dec_slot == SLOT_IDX_W'(s),
          out_rd_en && out_rd_slot == SLOT_IDX_W'(s)
        }
    ))
    else $error("two requests on slot %0d in one cycle", s);
  end

  // FORMAL PROPERTIES
  // Copies of the slot, stream and decode schedule proofs, with the sector
  // stream rules that those proofs assume. The AXI4-Stream hold is
  // a_payload_held above. Dotted names are looked up in the bound tcr_rsdec.
  localparam longint FV_DONE_MAX = 122;  // last_ref to sector_done
  localparam longint FV_MARGIN = 32;  // decode end to first beat

  logic [SLOTS-1:0] fv_tlast_on;
  logic [SLOTS-1:0] fv_abort_on;
  logic [SLOTS-1:0] fv_fill_owner;
  logic [SLOTS-1:0] fv_out_owner;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      fv_tlast_on[s] = accept && m_axis_tlast && head == SLOT_IDX_W'(s);
      fv_abort_on[s] = u_ctrl.abort_take && u_ctrl.cur_slot == SLOT_IDX_W'(s);
      fv_fill_owner[s] = (u_ctrl.cur_kept && u_ctrl.cur_slot == SLOT_IDX_W'(s))
          || (decoding && dec_slot == SLOT_IDX_W'(s));
      fv_out_owner[s] = busy[s] && (decoded[s] || read_done[s]
          || (out_rd_active && out_rd_slot == SLOT_IDX_W'(s)));
    end
  end

  a_fv_mark_takes_free :
  assert property (disable iff (!rst_n)
      found && !(&busy) |-> !busy[u_ctrl.free_slot] ##1 busy[$past(
      u_ctrl.free_slot
  )])
  else $error("mark did not take a free slot");

  a_fv_overrun_leaves_slots :
  assert property (disable iff (!rst_n) found && &busy |-> evt_overrun && alloc == '0)
  else $error("mark with both slots busy not dropped");

  for (genvar s = 0; s < SLOTS; s++) begin : g_fv_slot
    a_fv_one_owner :
    assert property (disable iff (!rst_n) !(fv_fill_owner[s] && fv_out_owner[s]))
    else $error("slot %0d owned by the decode and the output", s);

    a_fv_owned_busy :
    assert property (disable iff (!rst_n) fv_fill_owner[s] || fv_out_owner[s] |-> busy[s])
    else $error("slot %0d owned while free", s);

    a_fv_freed_by_tlast_or_abort :
    assert property (disable iff (!rst_n) busy[s] && !alloc[s] |=> busy[s] || $past(
        fv_tlast_on[s] || fv_abort_on[s]
    ))
    else $error("slot %0d freed without its tlast or abort", s);
  end

  a_fv_tlast_of_decoded :
  assert property (disable iff (!rst_n) accept && m_axis_tlast |-> busy[head] && decoded[head])
  else $error("tlast accepted for a slot that is not decoded");

  a_fv_decode_margin :
  assert property (disable iff (!rst_n)
      dec_post |-> cycle + FV_MARGIN <= last_ref_cycle[dec_slot] + FIRST_BEAT_DELAY)
  else
    $error(
        "decode ended %0d cycles before the first beat",
        last_ref_cycle[dec_slot] + FIRST_BEAT_DELAY - cycle
    );

  // stream rules the proofs assume
  a_fv_done_after_last_ref :
  assert property (disable iff (!rst_n)
      sector_done && u_ctrl.cur_kept |->
      (u_ctrl.cur_last_ref && cycle - last_ref_cycle[u_ctrl.cur_slot] <= FV_DONE_MAX)
      || (!u_ctrl.cur_last_ref && u_ctrl.last_ref))
  else $error("sector_done %0d cycles after last_ref", cycle - last_ref_cycle[u_ctrl.cur_slot]);

  a_fv_symbol_alone :
  assert property (disable iff (!rst_n) u_ctrl.sym_valid |-> !u_ctrl.sector_done && !u_ctrl.sector_abort)
  else $error("symbol in the cycle of a sector end");

  a_fv_abort_before_last_ref :
  assert property (disable iff (!rst_n)
      u_ctrl.sector_abort |-> !u_ctrl.last_ref && !u_ctrl.cur_last_ref && !u_ctrl.sector_done)
  else $error("abort after the sector's last_ref");

endmodule

bind tcr_rsdec tcr_rsdec_chk #(
    .CORR_CYCLES(CORR_CYCLES)
) u_rsdec_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .found             (syncpos.found),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tlast      (m_axis_tlast),
    .sts_fail          (sts_fail),
    .sts_corrected     (sts_corrected),
    .sts_erasures      (sts_erasures),
    .sts_seq           (sts_seq),
    .sts_overrun_before(sts_overrun_before),
    .evt_overrun       (overrun),
    .busy              (busy),
    .decoded           (decoded),
    .head              (head),
    .alloc             (u_ctrl.alloc),
    .last_ref_take     (u_ctrl.last_ref_take),
    .last_ref_slot     (u_ctrl.cur_slot),
    .cur_valid         (u_ctrl.cur_valid),
    .next_valid        (u_ctrl.next_valid),
    .st_valid          (st_valid),
    .st_slot           (st_slot),
    .st_done           (st_done),
    .dec_post          (dec_post),
    .dec_slot          (dec_slot),
    .wr_en             (wr_en),
    .wr_slot           (wr_slot),
    .crc_rd_en         (crc_rd_en),
    .out_rd_en         (out_rd_en),
    .out_rd_slot       (out_rd_slot),
    .out_rd_active     (u_out.rd_active),
    .read_done         (u_out.read_done),
    .out_fifo_push     (u_out.push),
    .out_fifo_pop      (u_out.pop),
    .out_fifo_count    (u_out.fifo_count),
    .out_fifo_write_ptr(u_out.fifo_wr),
    .out_fifo_read_ptr (u_out.fifo_rd),
    .sector_done       (in.sector_done),
    .erase_count       (in.erase_count),
    .erase_pos         (in.erase_pos),
    .corr_start        (syn_valid),
    .corr_done         (corr_done),
    .corr_ram_en       (corr_ram_en),
    .kes_start         (u_corr.kes_start),
    .kes_busy          (u_corr.kes_busy),
    .kes_ready         (u_corr.kes_ready),
    .search_load       (u_corr.search_load),
    .chien_busy        (u_corr.chien_busy),
    .chien_scanning    (u_corr.u_chien.scanning),
    .root_push         (u_corr.u_chien.way_valid),
    .root_fill         (u_corr.u_chien.fill_next),
    .fix_store         (u_corr.u_fix.store),
    .root_pop          (u_corr.u_chien.pop),
    .root_count        (u_corr.u_chien.fill),
    .root_drain        (u_corr.u_chien.drain),
    .fix_count         (u_corr.u_fix.count[u_corr.u_fix.fill_bank]),
    .fix_pop           (u_corr.u_fix.pop),
    .fix_work_count    (u_corr.u_fix.count[u_corr.u_fix.work_bank]),
    .fix_bank_count    (u_corr.u_fix.count),
    .fix_idle          (u_corr.u_fix.used == '0),
    .fix_op_busy       (u_corr.ram_en)
);
