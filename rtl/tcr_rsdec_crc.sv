// CRC-32 read pass over a decoded slot, 128 bits a cycle, compared with the pad field.
module tcr_rsdec_crc
  import tcr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic [   PAD_BITS-1:0] pad,      // expected CRC, held through the pass
    // slot read
    output logic                   rd_en,
    output logic [SLOT_ADDR_W-1:0] rd_addr,
    input  logic [SLOT_DATA_W-1:0] rd_data,
    // result
    output logic                   done,
    output logic                   match
);

  localparam int unsigned CRC_W = 32;

  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_rows_t;
  typedef logic [CRC_W-1:0][SLOT_DATA_W-1:0] data_rows_t;

  // Slot bit 8i + b is bit b of byte i, so the reflected CRC takes a word's
  // bits in index order.
  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] crc,
                                                input logic [SLOT_DATA_W-1:0] data);
    crc_step = crc;
    for (int b = 0; b < SLOT_DATA_W; b++) begin
      crc_step = (crc_step >> 1) ^ ((crc_step[0] ^ data[b]) ? CRC_POLY_REFLECTED : '0);
    end
  endfunction

  // The step is linear, so each new CRC bit is the parity of fixed subsets of
  // the old CRC and the word. The bit-serial form above builds a chain of
  // XORs that synthesis does not rebalance.
  function automatic crc_rows_t crc_rows();
    logic [CRC_W-1:0] column;
    for (int i = 0; i < CRC_W; i++) begin
      column = crc_step(CRC_W'(1) << i, '0);
      for (int j = 0; j < CRC_W; j++) begin
        crc_rows[j][i] = column[j];
      end
    end
  endfunction

  function automatic data_rows_t data_rows();
    logic [CRC_W-1:0] column;
    for (int b = 0; b < SLOT_DATA_W; b++) begin
      column = crc_step('0, SLOT_DATA_W'(1) << b);
      for (int j = 0; j < CRC_W; j++) begin
        data_rows[j][b] = column[j];
      end
    end
  endfunction

  localparam crc_rows_t CRC_ROWS = crc_rows();
  localparam data_rows_t DATA_ROWS = data_rows();

  // READ ADDRESSES
  logic rd_last;

  assign rd_last = rd_en & (rd_addr == SLOT_ADDR_W'(SLOT_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_en   <= 1'b0;
      rd_addr <= '0;
    end else if (start) begin
      rd_en   <= 1'b1;
      rd_addr <= '0;
    end else if (rd_en) begin
      rd_en   <= ~rd_last;
      rd_addr <= rd_addr + SLOT_ADDR_W'(1);
    end
  end

  // DATA CAPTURE
  logic                   data_pend;
  logic                   data_pend_last;
  logic                   data_valid;
  logic                   data_last;
  logic [SLOT_DATA_W-1:0] data_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_pend      <= 1'b0;
      data_pend_last <= 1'b0;
      data_valid     <= 1'b0;
      data_last      <= 1'b0;
    end else begin
      data_pend      <= rd_en;
      data_pend_last <= rd_last;
      data_valid     <= data_pend;
      data_last      <= data_pend_last;
    end
  end

  always_ff @(posedge clk) begin
    if (data_pend) begin
      data_word <= rd_data;
    end
  end

  // CRC UPDATE
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] crc_next;

  always_comb begin
    for (int j = 0; j < CRC_W; j++) begin
      crc_next[j] = ^(crc & CRC_ROWS[j]) ^ ^(data_word & DATA_ROWS[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      crc <= '1;
    end else if (data_valid) begin
      crc <= crc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= data_valid & data_last;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid && data_last) begin
      match <= (~crc_next == pad);
    end
  end

endmodule
