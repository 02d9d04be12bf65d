// Bound checker of the soft symbol tap.
module tcr_tap_chk
  import tcr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tap_enable,
    input logic                   sym_valid,
    input logic [  SYM_IDX_W-1:0] sym_index,
    input logic                   sector_abort,
    input logic                   tap_valid,
    input logic [      SYM_W-1:0] tap_value,
    input logic [      REL_W-1:0] tap_score,
    input logic                   tap_cand,
    input logic                   tap_first,
    input logic                   tap_last,
    input logic                   tap_abort,
    input logic [      SEQ_W-1:0] tap_seq,
    input logic [ERASE_CNT_W-1:0] tap_cap
);

  localparam int unsigned TAP_W = 1 + SYM_W + REL_W + 4 + SEQ_W + ERASE_CNT_W;

  default clocking cb @(posedge clk);
  endclocking

  logic [TAP_W-1:0] outputs;

  assign outputs = {
    tap_valid, tap_value, tap_score, tap_cand, tap_first, tap_last, tap_abort, tap_seq, tap_cap
  };

  a_quiet :
  assert property (!tap_enable || !rst_n |=> outputs == '0)
  else $error("tap output with the enable clear or in reset");

  a_reset :
  assert property (!rst_n |-> outputs == '0)
  else $error("tap output in a reset cycle");

  a_copy :
  assert property (disable iff (!rst_n) tap_enable |=> tap_valid == $past(
      sym_valid
  ) && tap_abort == $past(
      sector_abort
  ))
  else $error("tap is not the symbol stream one cycle later");

  a_first_last :
  assert property (disable iff (!rst_n) tap_enable |=> tap_first == $past(
      sym_valid && sym_index == '0
  ) && tap_last == $past(
      sym_valid && sym_index == SYM_IDX_W'(SECTOR_SYMS - 1)
  ))
  else $error("tap_first or tap_last not on symbols 0 and 3,439");

  a_abort_alone :
  assert property (disable iff (!rst_n) tap_abort |-> !tap_valid)
  else $error("tap_abort with a symbol");

  a_flags :
  assert property (disable iff (!rst_n) (tap_first || tap_last || tap_cand) |-> tap_valid)
  else $error("tap flag without a symbol");

  a_cap_range :
  assert property (disable iff (!rst_n) tap_cap <= ERASE_CNT_W'(ERASE_MAX))
  else $error("tap_cap above 40");

  a_sector_fields :
  assert property (disable iff (!rst_n) tap_valid && !tap_first && $past(
      tap_enable
  ) && $past(
      tap_enable, 2
  ) |-> $stable(
      {tap_seq, tap_cap}
  ))
  else $error("tap_seq or tap_cap changed within a sector");

  c_sector_end :
  cover property (disable iff (!rst_n) tap_valid && tap_last);

  c_abort :
  cover property (disable iff (!rst_n) tap_abort);

endmodule

bind tcr_tap tcr_tap_chk u_tap_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tap_enable  (cfg.tap_enable),
    .sym_valid   (in.sym_valid),
    .sym_index   (in.sym_index),
    .sector_abort(in.sector_abort),
    .tap_valid   (tap_valid),
    .tap_value   (tap_value),
    .tap_score   (tap_score),
    .tap_cand    (tap_cand),
    .tap_first   (tap_first),
    .tap_last    (tap_last),
    .tap_abort   (tap_abort),
    .tap_seq     (tap_seq),
    .tap_cap     (tap_cap)
);
