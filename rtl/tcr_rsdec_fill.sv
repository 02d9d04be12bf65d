// Packs the user bits of the data symbols into slot words and the pad bits into the pad register.
module tcr_rsdec_fill
  import tcr_pkg::*;
#(
    parameter int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // registered symbol stream
    input  logic                   st_valid,
    input  logic [      SYM_W-1:0] st_value,
    input  logic [  SYM_IDX_W-1:0] st_index,
    input  logic [ SLOT_IDX_W-1:0] st_slot,
    input  logic                   st_done,
    input  logic                   st_abort,
    // slot write
    output logic                   wr_en,
    output logic [ SLOT_IDX_W-1:0] wr_slot,
    output logic [SLOT_ADDR_W-1:0] wr_addr,
    output logic [SLOT_DATA_W-1:0] wr_data,
    // pad field, CRC bit 31 first, held from the sector's done to the next
    output logic [   PAD_BITS-1:0] pad
);

  localparam int unsigned BIT_POS_W = $clog2(DATA_SYMS * SYM_W);
  localparam int unsigned OFFSET_W = $clog2(SLOT_DATA_W);
  localparam int unsigned WINDOW_W = SLOT_DATA_W + SYM_W;
  localparam int unsigned PAD_WORD = SLOT_WORDS;

  // Buffer bits are kept in stream order (user bit n of the word at bit n);
  // the slot holds each byte with its first bit as the MSB.
  function automatic logic [SLOT_DATA_W-1:0] to_slot_order(input logic [SLOT_DATA_W-1:0] stream);
    for (int b = 0; b < SLOT_DATA_W; b++) begin
      to_slot_order[b^7] = stream[b];
    end
  endfunction

  // SYMBOL PLACEMENT
  logic [         BIT_POS_W-1:0] bit_pos;
  logic [          OFFSET_W-1:0] offset;
  logic [BIT_POS_W-OFFSET_W-1:0] word;
  logic [             SYM_W-1:0] sym_stream;
  logic [          WINDOW_W-1:0] place_data;
  logic [       SLOT_DATA_W-1:0] place_mask;
  logic                          is_data;
  logic                          word_end;
  logic [       SLOT_DATA_W-1:0] word_buf;
  logic [       SLOT_DATA_W-1:0] merged;

  // The first stream bit of a symbol is ten times its index, made of two shifts.
  assign bit_pos = BIT_POS_W'({st_index, 3'b000}) + BIT_POS_W'({st_index, 1'b0});
  assign offset = bit_pos[OFFSET_W-1:0];
  assign word = bit_pos[BIT_POS_W-1:OFFSET_W];
  assign is_data = st_valid & (st_index < SYM_IDX_W'(DATA_SYMS));
  assign word_end = offset > OFFSET_W'(SLOT_DATA_W - SYM_W - 1);

  always_comb begin
    for (int k = 0; k < SYM_W; k++) begin
      sym_stream[k] = st_value[SYM_W-1-k];
    end
  end

  assign place_data = WINDOW_W'(sym_stream) << offset;
  assign place_mask = SLOT_DATA_W'({SYM_W{1'b1}}) << offset;
  assign merged = (word_buf & ~place_mask) | place_data[SLOT_DATA_W-1:0];

  // WORD BUFFER
  always_ff @(posedge clk) begin
    if (is_data) begin
      if (word_end) begin
        word_buf[SYM_W-1:0] <= place_data[WINDOW_W-1:SLOT_DATA_W];
      end else begin
        word_buf <= merged;
      end
    end
  end

  // SLOT WRITE
  // A write still pending when its sector is aborted is dropped, because the
  // slot is free from the next cycle.
  logic wr_pend;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pend <= 1'b0;
    end else begin
      wr_pend <= is_data & word_end & (word < (BIT_POS_W - OFFSET_W)'(PAD_WORD));
    end
  end

  assign wr_en = wr_pend & ~st_abort;

  always_ff @(posedge clk) begin
    if (is_data && word_end) begin
      wr_slot <= st_slot;
      wr_addr <= word[SLOT_ADDR_W-1:0];
      wr_data <= to_slot_order(merged);
    end
  end

  // PAD REGISTER
  logic [PAD_BITS-1:0] pad_stream;

  assign pad_stream = (is_data && !word_end) ? merged[PAD_BITS-1:0] : word_buf[PAD_BITS-1:0];

  always_ff @(posedge clk) begin
    if (st_done) begin
      pad <= {<<{pad_stream}};
    end
  end

endmodule
