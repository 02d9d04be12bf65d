// Correction FIFOs of two interleaves and read-modify-write of the slot and pad register.
module tcr_rsdec_fix
  import tcr_pkg::*;
#(
    parameter int unsigned INTERLEAVE_W = $clog2(INTERLEAVES)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // sector
    input  logic                    start,
    input  logic [    PAD_BITS-1:0] pad_in,
    output logic [    PAD_BITS-1:0] pad_out,          // as corrected, CRC bit 31 first
    // interleave in the Chien pass
    input  logic                    open,
    input  logic [INTERLEAVE_W-1:0] open_interleave,
    output logic                    open_ready,       // the interleave's bank is free
    input  logic                    err_valid,
    input  logic [    RS_POS_W-1:0] err_pos,
    input  logic [       SYM_W-1:0] err_value,
    input  logic                    verdict,
    input  logic                    verdict_pass,
    // slot port, on the slot being decoded
    output logic                    ram_en,
    output logic                    ram_we,
    output logic [ SLOT_ADDR_W-1:0] ram_addr,
    output logic [ SLOT_DATA_W-1:0] ram_wdata,
    input  logic [ SLOT_DATA_W-1:0] ram_rdata
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned DEPTH = RS_PARITY;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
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

  // BANKS
  // Bank b holds the corrections of interleaves b and b + 2 in index order,
  // data symbols with a nonzero value only. Head entry 0 is the next to apply.
  logic [BANKS-1:0]                                 used;
  logic [BANKS-1:0]                                 judged;
  logic [BANKS-1:0][INTERLEAVE_W-1:0]               bank_interleave;
  logic [BANKS-1:0][     COUNT_W-1:0]               count;
  logic [BANKS-1:0][       DEPTH-1:0][RS_POS_W-1:0] entry_pos;
  logic [BANKS-1:0][       DEPTH-1:0][   SYM_W-1:0] entry_value;
  logic                                             fill_bank;
  logic                                             store;
  logic                                             work_bank;
  logic                                             pop;
  logic                                             bank_done;

  assign open_ready = !used[open_interleave[0]];
  assign store = err_valid && err_value != '0 && err_pos < RS_POS_W'(RS_K);
  assign bank_done = judged[work_bank] && count[work_bank] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      used      <= '0;
      judged    <= '0;
      count     <= '0;
      fill_bank <= 1'b0;
      work_bank <= 1'b0;
    end else begin
      if (open) begin
        fill_bank                           <= open_interleave[0];
        used[open_interleave[0]]            <= 1'b1;
        bank_interleave[open_interleave[0]] <= open_interleave;
      end
      if (store) begin
        count[fill_bank] <= count[fill_bank] + COUNT_W'(1);
      end
      if (verdict) begin
        judged[fill_bank] <= 1'b1;
        if (!verdict_pass) begin
          count[fill_bank] <= '0;
        end
      end
      if (pop) begin
        count[work_bank] <= count[work_bank] - COUNT_W'(1);
      end
      if (bank_done) begin
        used[work_bank]   <= 1'b0;
        judged[work_bank] <= 1'b0;
        work_bank         <= ~work_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      entry_pos[fill_bank][count[fill_bank]]   <= err_pos;
      entry_value[fill_bank][count[fill_bank]] <= err_value;
    end
    if (pop) begin
      entry_pos[work_bank]   <= {RS_POS_W'(0), entry_pos[work_bank][DEPTH-1:1]};
      entry_value[work_bank] <= {SYM_W'(0), entry_value[work_bank][DEPTH-1:1]};
    end
  end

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
  logic                   pending;
  logic                   issue;

  assign bit_pos = BIT_POS_W'({entry_pos[work_bank][0], 5'b00000})
      + BIT_POS_W'({entry_pos[work_bank][0], 3'b000})
      + BIT_POS_W'({bank_interleave[work_bank], 3'b000})
      + BIT_POS_W'({bank_interleave[work_bank], 1'b0});
  assign offset = bit_pos[OFFSET_W-1:0];
  assign word = bit_pos[BIT_POS_W-1:OFFSET_W];
  assign straddle = offset > OFFSET_W'(SLOT_DATA_W - SYM_W);

  always_comb begin
    for (int k = 0; k < SYM_W; k++) begin
      value_stream[k] = entry_value[work_bank][0][SYM_W-1-k];
    end
  end

  assign window = WINDOW_W'(value_stream) << offset;
  assign op_word = word + WORD_W'(half);
  assign op_stream = half ? SLOT_DATA_W'(window[WINDOW_W-1:SLOT_DATA_W]) : window[SLOT_DATA_W-1:0];
  assign to_pad = op_word == WORD_W'(SLOT_WORDS);
  assign pending = judged[work_bank] && count[work_bank] != '0;

  // RAM OPERATIONS
  // Each word is read, then written back with the correction in the next
  // cycle; a pad operation takes only the generator cycle.
  op_state_e                   op_state;
  logic      [SLOT_ADDR_W-1:0] op_addr;
  logic      [SLOT_DATA_W-1:0] op_mask;

  assign issue = pending && (op_state != OP_READ);
  assign pop   = issue && !(straddle && !half);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_state <= OP_EMPTY;
      half     <= 1'b0;
    end else begin
      if (issue) begin
        op_state <= to_pad ? OP_EMPTY : OP_READ;
        half     <= !pop;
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
    if (start) begin
      pad_out <= pad_in;
    end else if (issue && to_pad) begin
      pad_out <= pad_out ^ pad_mask;
    end
  end

endmodule
