// AXI4-Stream output of the decoded slots in sector order.
module tcr_rsdec_out
  import tcr_pkg::*;
#(
    parameter int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // slot state
    input  logic [      SLOTS-1:0]                  busy,
    input  logic [      SLOTS-1:0]                  decoded,
    input  logic [      SLOTS-1:0]                  due,
    input  logic [ SLOT_IDX_W-1:0]                  head,
    input  logic [      SLOTS-1:0]                  slot_fail,
    input  logic [      SLOTS-1:0][STS_COUNT_W-1:0] slot_corrected,
    input  logic [      SLOTS-1:0][STS_COUNT_W-1:0] slot_erasures,
    input  logic [      SLOTS-1:0][      SEQ_W-1:0] slot_seq,
    input  logic [      SLOTS-1:0]                  slot_overrun,
    // slot read
    output logic                                    rd_en,
    output logic [ SLOT_IDX_W-1:0]                  rd_slot,
    output logic [SLOT_ADDR_W-1:0]                  rd_addr,
    input  logic [      SLOTS-1:0][SLOT_DATA_W-1:0] rd_data,
    // AXI4-Stream master
    output logic [     AXIS_W-1:0]                  m_axis_tdata,
    output logic                                    m_axis_tvalid,
    input  logic                                    m_axis_tready,
    output logic                                    m_axis_tlast,
    // status sideband
    output logic                                    sts_fail,
    output logic [STS_COUNT_W-1:0]                  sts_corrected,
    output logic [STS_COUNT_W-1:0]                  sts_erasures,
    output logic [      SEQ_W-1:0]                  sts_seq,
    output logic                                    sts_overrun_before,
    // tlast beat accepted
    output logic                                    out_release
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(SECTOR_BEATS);

  // SLOT READER
  // Slots are read in output order: the head first, then the next sector as
  // soon as the head's last word is requested.
  logic                    rd_active;
  logic [       SLOTS-1:0] read_done;
  logic [  SLOT_IDX_W-1:0] candidate;
  logic                    rd_last;
  logic                    rd_pend;
  logic [  SLOT_IDX_W-1:0] rd_pend_slot;
  logic                    room;

  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign candidate = read_done[head] ? ~head : head;
  assign room = (fifo_count == '0) | ((fifo_count == FIFO_COUNT_W'(1)) & ~rd_pend);
  assign rd_en = rd_active & room;
  assign rd_last = rd_en & (rd_addr == SLOT_ADDR_W'(SLOT_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_slot   <= '0;
      rd_addr   <= '0;
    end else if (!rd_active) begin
      if (busy[candidate] && decoded[candidate] && !read_done[candidate]) begin
        rd_active <= 1'b1;
        rd_slot   <= candidate;
        rd_addr   <= '0;
      end
    end else if (rd_en) begin
      rd_active <= ~rd_last;
      rd_addr   <= rd_addr + SLOT_ADDR_W'(1);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_done[s] <= 1'b0;
      end else if (rd_last && rd_slot == SLOT_IDX_W'(s)) begin
        read_done[s] <= 1'b1;
      end else if (!busy[s]) begin
        read_done[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pend <= 1'b0;
    end else begin
      rd_pend <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    rd_pend_slot <= rd_slot;
  end

  // WORD FIFO
  logic [FIFO_DEPTH-1:0][SLOT_DATA_W-1:0] fifo;
  logic [FIFO_PTR_W-1:0]                  fifo_wr;
  logic [FIFO_PTR_W-1:0]                  fifo_rd;
  logic                                   push;
  logic                                   pop;

  assign push = rd_pend;

  always_ff @(posedge clk) begin
    if (push) begin
      fifo[fifo_wr] <= rd_data[rd_pend_slot];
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
      if (pop) begin
        fifo_rd <= fifo_rd + FIFO_PTR_W'(1);
      end
      fifo_count <= fifo_count + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop);
    end
  end

  // OUTPUT REGISTER
  // Beat 0 of a sector waits for its due cycle; the slot behind a loaded tlast
  // beat is the other one.
  logic                  tvalid_q;
  logic                  tlast_q;
  logic [    BEAT_W-1:0] beat;
  logic                  accept;
  logic                  load;
  logic                  first_beat;
  logic [SLOT_IDX_W-1:0] load_slot;

  assign m_axis_tvalid = tvalid_q & rst_n;
  assign m_axis_tlast = tlast_q;
  assign accept = m_axis_tvalid & m_axis_tready;
  assign first_beat = beat == '0;
  assign load_slot = head ^ SLOT_IDX_W'(tvalid_q & tlast_q);
  assign load = (~tvalid_q | accept) & (fifo_count != '0) & (~first_beat | due[load_slot]);
  assign pop = load & beat[0];
  assign out_release = accept & tlast_q;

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
      m_axis_tdata <= beat[0] ? fifo[fifo_rd][SLOT_DATA_W-1:AXIS_W] : fifo[fifo_rd][AXIS_W-1:0];
    end
  end

  // STATUS SIDEBAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sts_fail           <= 1'b0;
      sts_corrected      <= '0;
      sts_erasures       <= '0;
      sts_seq            <= '0;
      sts_overrun_before <= 1'b0;
    end else if (load && first_beat) begin
      sts_fail           <= slot_fail[load_slot];
      sts_corrected      <= slot_corrected[load_slot];
      sts_erasures       <= slot_erasures[load_slot];
      sts_seq            <= slot_seq[load_slot];
      sts_overrun_before <= slot_overrun[load_slot];
    end
  end

endmodule
