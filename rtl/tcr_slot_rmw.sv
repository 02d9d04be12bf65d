// Read-modify-write of one symbol correction into a slot word or the pad register.
module tcr_slot_rmw
  import tcr_pkg::*;
#(
    parameter int unsigned INTERLEAVE_W = $clog2(INTERLEAVES)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // correction, held until done
    input  logic                    valid,
    input  logic [INTERLEAVE_W-1:0] interleave,
    input  logic [    RS_POS_W-1:0] index,
    input  logic [       SYM_W-1:0] value,
    output logic                    done,        // last operation of the correction issues
    // pad register
    input  logic                    pad_load,
    input  logic [    PAD_BITS-1:0] pad_in,
    output logic [    PAD_BITS-1:0] pad,
    // slot port
    output logic                    ram_en,
    output logic                    ram_we,
    output logic [ SLOT_ADDR_W-1:0] ram_addr,
    output logic [ SLOT_DATA_W-1:0] ram_wdata,
    input  logic [ SLOT_DATA_W-1:0] ram_rdata
);

  localparam int unsigned BIT_POS_W = $clog2(DATA_SYMS * SYM_W);
  localparam int unsigned OFFSET_W = $clog2(SLOT_DATA_W);
  localparam int unsigned WORD_W = BIT_POS_W - OFFSET_W;
  localparam int unsigned WINDOW_W = SLOT_DATA_W + SYM_W;

  typedef enum logic [1:0] {
    OP_EMPTY,
    OP_READ,
    OP_WRITE
  } op_state_e;

  // Stream bit n of a word goes to byte n div 8, bit 7 - n mod 8.
  function automatic logic [SLOT_DATA_W-1:0] to_slot_order(input logic [SLOT_DATA_W-1:0] stream);
    for (int b = 0; b < SLOT_DATA_W; b++) begin
      to_slot_order[b^7] = stream[b];
    end
  endfunction

  // OPERATION GENERATOR
  // Symbol p = 4j + interleave covers stream bits 10p to 10p + 9 and may run
  // into the next word, which is a second operation. Word 256 is the pad.
  logic                   half;
  logic [  BIT_POS_W-1:0] bit_pos;
  logic [   OFFSET_W-1:0] offset;
  logic [     WORD_W-1:0] word;
  logic [      SYM_W-1:0] value_stream;
  logic [   WINDOW_W-1:0] window;
  logic                   straddle;
  logic [     WORD_W-1:0] op_word;
  logic [SLOT_DATA_W-1:0] op_stream;
  logic                   to_pad;
  logic                   issue;

  assign bit_pos = BIT_POS_W'({index, 5'b00000})
      + BIT_POS_W'({index, 3'b000})
      + BIT_POS_W'({interleave, 3'b000})
      + BIT_POS_W'({interleave, 1'b0});
  assign offset = bit_pos[OFFSET_W-1:0];
  assign word = bit_pos[BIT_POS_W-1:OFFSET_W];
  assign straddle = offset > OFFSET_W'(SLOT_DATA_W - SYM_W);

  always_comb begin
    for (int k = 0; k < SYM_W; k++) begin
      value_stream[k] = value[SYM_W-1-k];
    end
  end

  assign window = WINDOW_W'(value_stream) << offset;
  assign op_word = word + WORD_W'(half);
  assign op_stream = half ? SLOT_DATA_W'(window[WINDOW_W-1:SLOT_DATA_W]) : window[SLOT_DATA_W-1:0];
  assign to_pad = op_word == WORD_W'(SLOT_WORDS);

  // RAM OPERATIONS
  // Each word is read, then written back with the correction in the next
  // cycle. A pad operation takes only the generator cycle.
  op_state_e                   op_state;
  logic      [SLOT_ADDR_W-1:0] op_addr;
  logic      [SLOT_DATA_W-1:0] op_mask;

  assign issue = valid && op_state != OP_READ;
  assign done  = issue && !(straddle && !half);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_state <= OP_EMPTY;
      half     <= 1'b0;
    end else begin
      if (issue) begin
        op_state <= to_pad ? OP_EMPTY : OP_READ;
        half     <= !done;
      end else if (op_state == OP_READ) begin
        op_state <= OP_WRITE;
      end else begin
        op_state <= OP_EMPTY;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue && !to_pad) begin
      op_addr <= op_word[SLOT_ADDR_W-1:0];
      op_mask <= to_slot_order(op_stream);
    end
  end

  assign ram_en = op_state != OP_EMPTY;
  assign ram_we = op_state == OP_WRITE;
  assign ram_addr = op_addr;
  assign ram_wdata = ram_rdata ^ op_mask;

  // PAD REGISTER
  logic [PAD_BITS-1:0] pad_mask;

  assign pad_mask = {<<{op_stream[PAD_BITS-1:0]}};

  always_ff @(posedge clk) begin
    if (pad_load) begin
      pad <= pad_in;
    end else if (issue && to_pad) begin
      pad <= pad ^ pad_mask;
    end
  end

endmodule
