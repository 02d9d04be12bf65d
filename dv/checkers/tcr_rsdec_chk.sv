// Bound checker for the RS decoder: AXI4-Stream rules, slot ownership and the decode schedule.
module tcr_rsdec_chk
  import tcr_pkg::*;
#(
    parameter int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic                   clk,
    input logic                   rst_n,
    // inputs
    input logic                   found,
    // AXI4-Stream and status
    input logic [     AXIS_W-1:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   m_axis_tlast,
    input logic                   sts_fail,
    input logic [STS_COUNT_W-1:0] sts_corrected,
    input logic [STS_COUNT_W-1:0] sts_erasures,
    input logic [      SEQ_W-1:0] sts_seq,
    input logic                   sts_overrun_before,
    input logic                   evt_overrun,
    // slot control
    input logic [      SLOTS-1:0] busy,
    input logic [      SLOTS-1:0] decoded,
    input logic [ SLOT_IDX_W-1:0] head,
    input logic [      SLOTS-1:0] alloc,
    input logic                   lr_take,
    input logic [ SLOT_IDX_W-1:0] lr_slot,
    input logic                   cur_valid,
    input logic                   next_valid,
    input logic                   st_valid,
    input logic [ SLOT_IDX_W-1:0] st_slot,
    input logic                   st_done,
    input logic                   dec_post,
    input logic [ SLOT_IDX_W-1:0] dec_slot,
    // slot ports
    input logic                   wr_en,
    input logic [ SLOT_IDX_W-1:0] wr_slot,
    input logic                   crc_rd_en,
    input logic                   out_rd_en,
    input logic [ SLOT_IDX_W-1:0] out_rd_slot,
    input logic                   out_rd_active,
    input logic [      SLOTS-1:0] read_done
);

  localparam longint FIRST_BEAT_DELAY = longint'(LATENCY_L) - longint'(LAST_REF_DELAY);
  localparam longint DECODE_MARGIN = 32;

  default clocking cb @(posedge clk);
  endclocking

  // CYCLE STAMPS
  longint                                  cycle;
  longint                                  lr_cycle       [SLOTS];
  logic   [                     SLOTS-1:0] lr_seen;
  logic                                    decoding;
  logic                                    accept;
  logic                                    stalled;
  logic                                    tlast_accepted;
  logic   [                          15:0] beat_count;
  logic                                    first_shown;
  longint                                  first_due;
  logic   [               STS_COUNT_W-1:0] held_corrected;
  logic   [               STS_COUNT_W-1:0] held_erasures;
  logic   [                     SEQ_W-1:0] held_seq;
  logic                                    held_fail;
  logic                                    held_overrun;
  logic   [AXIS_W+2*STS_COUNT_W+SEQ_W+2:0] payload;

  assign accept = m_axis_tvalid & m_axis_tready;
  assign payload = {
    m_axis_tdata, m_axis_tlast, sts_fail, sts_corrected, sts_erasures, sts_seq, sts_overrun_before
  };
  assign first_shown = m_axis_tvalid && beat_count == '0 && !stalled;
  assign first_due = lr_cycle[head] + FIRST_BEAT_DELAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle          <= '0;
      lr_seen        <= '0;
      decoding       <= 1'b0;
      stalled        <= 1'b0;
      tlast_accepted <= 1'b0;
      beat_count     <= '0;
    end else begin
      cycle          <= cycle + 1;
      stalled        <= m_axis_tvalid & ~m_axis_tready;
      tlast_accepted <= accept & m_axis_tlast;
      if (accept) begin
        beat_count <= m_axis_tlast ? '0 : beat_count + 16'd1;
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
          lr_seen[s] <= 1'b0;
        end else if (lr_take && lr_slot == SLOT_IDX_W'(s)) begin
          lr_seen[s]  <= 1'b1;
          lr_cycle[s] <= cycle;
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
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && payload == $past(
      payload
  ))
  else $error("AXI4-Stream payload or status changed while stalled");

  a_sector_beats :
  assert property (disable iff (!rst_n) accept |-> m_axis_tlast == (beat_count == 16'(SECTOR_BEATS - 1)))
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

  a_first_beat_lr :
  assert property (disable iff (!rst_n) first_shown |-> lr_seen[head])
  else $error("sector output without its last_ref");

  // DECODE SCHEDULE
  a_decode_margin :
  assert property (disable iff (!rst_n)
      dec_post |-> cycle + DECODE_MARGIN <= lr_cycle[dec_slot] + FIRST_BEAT_DELAY)
  else
    $error(
        "decode ended %0d cycles before the first beat",
        lr_cycle[dec_slot] + FIRST_BEAT_DELAY - cycle
    );

  a_handoff_idle :
  assert property (disable iff (!rst_n) st_done |-> !decoding)
  else $error("syndrome handoff while the decoder is busy");

  a_done_after_lr :
  assert property (disable iff (!rst_n) st_done |-> lr_seen[st_slot])
  else $error("sector done before its last_ref");

  a_stream_depth :
  assert property (disable iff (!rst_n) found |-> !(cur_valid && next_valid))
  else $error("mark found with two sectors already in the symbol stream");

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
          crc_rd_en && dec_slot == SLOT_IDX_W'(s),
          out_rd_en && out_rd_slot == SLOT_IDX_W'(s)
        }
    ))
    else $error("two requests on slot %0d in one cycle", s);
  end

endmodule

bind tcr_rsdec tcr_rsdec_chk u_rsdec_chk (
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
    .lr_take           (u_ctrl.lr_take),
    .lr_slot           (u_ctrl.cur_slot),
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
    .read_done         (u_out.read_done)
);
