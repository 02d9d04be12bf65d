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
  logic                                             pending;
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

  // READ-MODIFY-WRITE
  assign pending = judged[work_bank] && count[work_bank] != '0;

  tcr_slot_rmw #(
      .INTERLEAVE_W(INTERLEAVE_W)
  ) u_rmw (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (pending),
      .interleave(bank_interleave[work_bank]),
      .index     (entry_pos[work_bank][0]),
      .value     (entry_value[work_bank][0]),
      .done      (pop),
      .pad_load  (start),
      .pad_in    (pad_in),
      .pad       (pad_out),
      .ram_en    (ram_en),
      .ram_we    (ram_we),
      .ram_addr  (ram_addr),
      .ram_wdata (ram_wdata),
      .ram_rdata (ram_rdata)
  );

endmodule
