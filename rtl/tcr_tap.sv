// Soft symbol tap: registered copy of the symbols handed to the RS decoder.
module tcr_tap
  import tcr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           tcr_cfg_if.unit                       cfg,
           tcr_syncpos_if.sink                   syncpos,
           tcr_sym_if.sink                       in,
    // tap
    output logic                                 tap_valid,
    output logic               [      SYM_W-1:0] tap_value,
    output logic               [      REL_W-1:0] tap_score,
    output logic                                 tap_cand,
    output logic                                 tap_first,
    output logic                                 tap_last,
    output logic                                 tap_abort,
    output logic               [      SEQ_W-1:0] tap_seq,
    output logic               [ERASE_CNT_W-1:0] tap_cap
);

  // MARK FIELDS
  // The mark count follows the RS decoder's sequence count. A sector's
  // symbols can still be leaving when the next mark is found, so the fields
  // taken at a mark move to the sector at its symbol 0.
  logic [      SEQ_W-1:0] mark_count;
  logic [      SEQ_W-1:0] mark_seq;
  logic [ERASE_CNT_W-1:0] mark_cap;
  logic [      SEQ_W-1:0] sector_seq;
  logic [ERASE_CNT_W-1:0] sector_cap;
  logic                   sym_first;

  assign sym_first = in.sym_valid && in.sym_index == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_count <= '0;
      mark_seq   <= '0;
      mark_cap   <= '0;
      sector_seq <= '0;
      sector_cap <= '0;
    end else begin
      if (syncpos.found) begin
        mark_count <= mark_count + SEQ_W'(1);
        mark_seq <= mark_count;
        mark_cap   <= cfg.erase_cap > ERASE_CNT_W'(ERASE_MAX) ? ERASE_CNT_W'(ERASE_MAX) : cfg.erase_cap;
      end
      if (sym_first) begin
        sector_seq <= mark_seq;
        sector_cap <= mark_cap;
      end
    end
  end

  // TAP REGISTER
  // Every output is cleared while the enable is off, so the tap does not
  // toggle when nothing listens. The outputs are also gated by the reset,
  // so no symbol is offered in the first cycle of a reset.
  logic                   tap_valid_q;
  logic [      SYM_W-1:0] tap_value_q;
  logic [      REL_W-1:0] tap_score_q;
  logic                   tap_cand_q;
  logic                   tap_first_q;
  logic                   tap_last_q;
  logic                   tap_abort_q;
  logic [      SEQ_W-1:0] tap_seq_q;
  logic [ERASE_CNT_W-1:0] tap_cap_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !cfg.tap_enable) begin
      tap_valid_q <= 1'b0;
      tap_value_q <= '0;
      tap_score_q <= '0;
      tap_cand_q  <= 1'b0;
      tap_first_q <= 1'b0;
      tap_last_q  <= 1'b0;
      tap_abort_q <= 1'b0;
      tap_seq_q   <= '0;
      tap_cap_q   <= '0;
    end else begin
      tap_valid_q <= in.sym_valid;
      tap_value_q <= in.sym_valid ? in.sym_value : '0;
      tap_score_q <= in.sym_valid ? in.sym_score : '0;
      tap_cand_q  <= in.sym_valid && in.sym_cand;
      tap_first_q <= sym_first;
      tap_last_q  <= in.sym_valid && in.sym_index == SYM_IDX_W'(SECTOR_SYMS - 1);
      tap_abort_q <= in.sector_abort;
      tap_seq_q   <= sym_first ? mark_seq : sector_seq;
      tap_cap_q   <= sym_first ? mark_cap : sector_cap;
    end
  end

  assign tap_valid = tap_valid_q & rst_n;
  assign tap_value = rst_n ? tap_value_q : '0;
  assign tap_score = rst_n ? tap_score_q : '0;
  assign tap_cand  = tap_cand_q & rst_n;
  assign tap_first = tap_first_q & rst_n;
  assign tap_last  = tap_last_q & rst_n;
  assign tap_abort = tap_abort_q & rst_n;
  assign tap_seq   = rst_n ? tap_seq_q : '0;
  assign tap_cap   = rst_n ? tap_cap_q : '0;

endmodule
