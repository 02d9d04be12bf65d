// Reed-Solomon decoder with its two-sector buffer and AXI4-Stream output.
module tcr_rsdec
  import tcr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           tcr_syncpos_if.sink                   syncpos,
           tcr_lastref_if.sink                   lastref,
           tcr_sym_if.sink                       in,
           tcr_evt_if.rsdec                      evt,
    // AXI4-Stream master
    output logic               [     AXIS_W-1:0] m_axis_tdata,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic                                 m_axis_tlast,
    // status sideband
    output logic                                 sts_fail,
    output logic               [STS_COUNT_W-1:0] sts_corrected,
    output logic               [STS_COUNT_W-1:0] sts_erasures,
    output logic               [      SEQ_W-1:0] sts_seq,
    output logic                                 sts_overrun_before
);

  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned INTERLEAVE_W = $clog2(INTERLEAVES);
  // Handoff to the correction result. The solver takes 122 cycles to its
  // first handoff, a Chien pass with the longest Forney drain 152, and four
  // write-backs of 40 straddling corrections 160 each, so the engine is idle
  // 915 cycles after the handoff.
  localparam int unsigned CORR_CYCLES = 920;

  // SLOT CONTROL
  logic                                                  st_valid;
  logic [      SYM_W-1:0]                                st_value;
  logic [  SYM_IDX_W-1:0]                                st_index;
  logic [ SLOT_IDX_W-1:0]                                st_slot;
  logic                                                  st_start;
  logic                                                  st_done;
  logic                                                  st_abort;
  logic [ SLOT_IDX_W-1:0]                                dec_slot;
  logic                                                  dec_post;
  logic                                                  dec_fail;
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

  logic                                                  corr_done;
  logic                                                  corr_fail;
  logic [STS_COUNT_W-1:0]                                corr_corrected;
  logic [STS_COUNT_W-1:0]                                corr_erasures;
  logic [   PAD_BITS-1:0]                                corr_pad;
  logic                                                  crc_match;

  // erasure lists, held from st_done
  logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               st_erase_count;
  logic [INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] st_erase_pos;

  tcr_rsdec_ctrl #(
      .SLOT_IDX_W(SLOT_IDX_W)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .found         (syncpos.found),
      .last_ref      (lastref.last_ref),
      .sym_valid     (in.sym_valid),
      .sym_value     (in.sym_value),
      .sym_index     (in.sym_index),
      .sector_done   (in.sector_done),
      .sector_abort  (in.sector_abort),
      .erase_count   (in.erase_count),
      .erase_pos     (in.erase_pos),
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
      .dec_corrected (corr_corrected),
      .dec_erasures  (corr_erasures),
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

  // SLOT FILL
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

  // SYNDROMES
  logic                                             syn_valid;
  logic [INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] syn;

  tcr_rsdec_syn #(
      .INTERLEAVE_W(INTERLEAVE_W)
  ) u_syn (
      .clk          (clk),
      .rst_n        (rst_n),
      .st_valid     (st_valid),
      .st_value     (st_value),
      .st_interleave(st_index[INTERLEAVE_W-1:0]),
      .st_start     (st_start),
      .st_done      (st_done),
      .st_abort     (st_abort),
      .syn_valid    (syn_valid),
      .syn          (syn)
  );

  // CORRECTION
  logic                                    corr_ram_en;
  logic                                    corr_ram_we;
  logic [SLOT_ADDR_W-1:0]                  corr_ram_addr;
  logic [SLOT_DATA_W-1:0]                  corr_ram_wdata;
  logic [      SLOTS-1:0][SLOT_DATA_W-1:0] ram_rdata;

  tcr_rsdec_corr #(
      .CORR_CYCLES(CORR_CYCLES)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (syn_valid),
      .syn        (syn),
      .erase_count(st_erase_count),
      .erase_pos  (st_erase_pos),
      .pad_in     (pad),
      .ram_en     (corr_ram_en),
      .ram_we     (corr_ram_we),
      .ram_addr   (corr_ram_addr),
      .ram_wdata  (corr_ram_wdata),
      .ram_rdata  (ram_rdata[dec_slot]),
      .done       (corr_done),
      .fail       (corr_fail),
      .corrected  (corr_corrected),
      .erasures   (corr_erasures),
      .pad_out    (corr_pad)
  );

  // CRC PASS
  logic                   crc_rd_en;
  logic [SLOT_ADDR_W-1:0] crc_rd_addr;

  tcr_rsdec_crc u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (corr_done),
      .pad    (corr_pad),
      .rd_en  (crc_rd_en),
      .rd_addr(crc_rd_addr),
      .rd_data(ram_rdata[dec_slot]),
      .done   (dec_post),
      .match  (crc_match)
  );

  assign dec_fail = corr_fail | ~crc_match;

  // OUTPUT
  logic                   out_rd_en;
  logic [ SLOT_IDX_W-1:0] out_rd_slot;
  logic [SLOT_ADDR_W-1:0] out_rd_addr;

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
      .rd_en             (out_rd_en),
      .rd_slot           (out_rd_slot),
      .rd_addr           (out_rd_addr),
      .rd_data           (ram_rdata),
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

  // SLOT RAMS
  // The fill, the decoder and the output never own one slot at the same time,
  // and the correction writes end before the CRC pass starts, so the order
  // below only settles the mux.
  logic [SLOTS-1:0]                  ram_ce;
  logic [SLOTS-1:0]                  ram_we;
  logic [SLOTS-1:0][SLOT_ADDR_W-1:0] ram_addr;
  logic [SLOTS-1:0][SLOT_DATA_W-1:0] ram_wdata;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_comb begin
      ram_ce[s]    = 1'b0;
      ram_we[s]    = 1'b0;
      ram_addr[s]  = out_rd_addr;
      ram_wdata[s] = wr_data;
      if (wr_en && wr_slot == SLOT_IDX_W'(s)) begin
        ram_ce[s]   = 1'b1;
        ram_we[s]   = 1'b1;
        ram_addr[s] = wr_addr;
      end else if (corr_ram_en && dec_slot == SLOT_IDX_W'(s)) begin
        ram_ce[s]    = 1'b1;
        ram_we[s]    = corr_ram_we;
        ram_addr[s]  = corr_ram_addr;
        ram_wdata[s] = corr_ram_wdata;
      end else if (crc_rd_en && dec_slot == SLOT_IDX_W'(s)) begin
        ram_ce[s]   = 1'b1;
        ram_addr[s] = crc_rd_addr;
      end else if (out_rd_en && out_rd_slot == SLOT_IDX_W'(s)) begin
        ram_ce[s] = 1'b1;
      end
    end

    tcr_ram_sp #(
        .DEPTH(SLOT_WORDS),
        .WIDTH(SLOT_DATA_W)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce[s]),
        .we   (ram_we[s]),
        .addr (ram_addr[s]),
        .wdata(ram_wdata[s]),
        .rdata(ram_rdata[s])
    );
  end

  // EVENTS
  assign evt.overrun   = overrun;
  assign evt.delivered = out_release;
  assign evt.failed    = out_release & sts_fail;
  assign evt.corrected = out_release ? sts_corrected : '0;
  assign evt.erasures  = out_release ? sts_erasures : '0;

endmodule
