// Invariants of the modulation decoder, bound into tcr_moddec.
module tcr_moddec_chk
  import tcr_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  in_valid,
    input logic                                                  in_first,
    input logic                                                  in_last,
    input logic                                                  in_abort,
    input logic [       $clog2(CW_W+LANES)-1:0]                  acc_count_q,
    input logic [$clog2(EDC_BLOCK_WORDS+1)-1:0]                  cw_idx_q,
    input logic                                                  load,
    input logic [     $clog2(BLOCK_SYMS+1)-1:0]                  hold_count_q,
    input logic                                                  sym_valid,
    input logic [                SYM_IDX_W-1:0]                  sym_index,
    input logic [                    REL_W-1:0]                  sym_score,
    input logic                                                  sector_done,
    input logic                                                  sector_abort,
    input logic [              INTERLEAVES-1:0][ERASE_CNT_W-1:0] erase_count
);

  localparam int unsigned DONE_LIMIT = 40;

  // SECTOR TRACKING
  logic                 active_q;
  logic                 seen_q;
  logic [SYM_IDX_W-1:0] last_index_q;
  logic [  SYM_IDX_W:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      seen_q       <= 1'b0;
      last_index_q <= '0;
      count_q      <= '0;
    end else begin
      if (in_valid && in_first) begin
        active_q <= 1'b1;
        seen_q   <= 1'b0;
        count_q  <= '0;
      end else if (sector_done || sector_abort) begin
        active_q <= 1'b0;
        seen_q   <= 1'b0;
        count_q  <= '0;
      end else if (sym_valid) begin
        seen_q       <= 1'b1;
        last_index_q <= sym_index;
        count_q      <= count_q + 1'b1;
      end
    end
  end

  // SYMBOL ORDER
  symbols_in_sector :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> active_q)
  else $error("symbol outside a sector");

  first_index_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid && !seen_q |-> sym_index == '0)
  else $error("first symbol index %0d", sym_index);

  index_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && seen_q |-> sym_index > last_index_q)
  else $error("symbol index %0d after %0d", sym_index, last_index_q);

  index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid |-> sym_index < SYM_IDX_W'(SECTOR_SYMS))
  else $error("symbol index out of range");

  hard_score :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> sym_score == '1)
  else $error("symbol score not 15");

  // SECTOR END
  sector_symbols :
  assert property (@(posedge clk) disable iff (!rst_n)
      sector_done |-> count_q == (SYM_IDX_W + 1)'(SECTOR_SYMS))
  else $error("sector done after %0d symbols", count_q);

  done_or_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(sector_done && sector_abort))
  else $error("sector done and abort together");

  done_single :
  assert property (@(posedge clk) disable iff (!rst_n) sector_done |=> !sector_done)
  else $error("sector done longer than one cycle");

  done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last && !in_abort |-> ##[1:DONE_LIMIT] sector_done)
  else $error("sector done later than %0d cycles", DONE_LIMIT);

  abort_follows :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_abort |-> ##[1:4] sector_abort)
  else $error("field abort without sector abort");

  empty_lists :
  assert property (@(posedge clk) disable iff (!rst_n) sector_done |-> erase_count == '0)
  else $error("erasure list not empty");

  // DECODER STATE
  accumulator_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(acc_count_q) < CW_W)
  else $error("codeword accumulator holds %0d bits", acc_count_q);

  codeword_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cw_idx_q) <= EDC_BLOCK_WORDS)
  else $error("codeword index %0d", cw_idx_q);

  hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> hold_count_q == '0)
  else $error("hold buffer overflow, %0d symbols pending", hold_count_q);

  hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(hold_count_q) <= BLOCK_SYMS)
  else $error("hold count out of range");

  done_on_codeword_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      sector_done |-> acc_count_q == '0 && cw_idx_q == '0)
  else $error("field did not end on a block boundary");

endmodule

bind tcr_moddec tcr_moddec_chk u_moddec_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in.valid),
    .in_first    (in.field_first),
    .in_last     (in.field_last),
    .in_abort    (in.field_abort),
    .acc_count_q (acc_count_q),
    .cw_idx_q    (cw_idx_q),
    .load        (load),
    .hold_count_q(hold_count_q),
    .sym_valid   (out.sym_valid),
    .sym_index   (out.sym_index),
    .sym_score   (out.sym_score),
    .sector_done (out.sector_done),
    .sector_abort(out.sector_abort),
    .erase_count (out.erase_count)
);
