// Erasure list of one interleave with a pipelined search for its worst entry.
module tcr_moddec_erase
  import tcr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic [ERASE_CNT_W-1:0]               cap,          // at most ERASE_MAX
    input  logic                                 offer,
    input  logic [      REL_W-1:0]               offer_score,
    input  logic [   RS_POS_W-1:0]               offer_pos,
    output logic [ERASE_CNT_W-1:0]               count,
    output logic [  ERASE_MAX-1:0][RS_POS_W-1:0] pos
);

  localparam int unsigned SLOT_W = $clog2(ERASE_MAX);
  localparam int unsigned GROUP = 4;  // entries per comparison tree in every stage
  localparam int unsigned STAGE1 = (ERASE_MAX + GROUP - 1) / GROUP;
  localparam int unsigned STAGE2 = (STAGE1 + GROUP - 1) / GROUP;

  // The worst entry has the highest score and, among equal scores, the
  // highest position, which is the latest offered. Positions in a list are
  // distinct, so the order is total over valid entries.
  typedef struct packed {
    logic                valid;
    logic [REL_W-1:0]    score;
    logic [RS_POS_W-1:0] pos;
    logic [SLOT_W-1:0]   slot;
  } rank_t;

  function automatic rank_t worse(input rank_t a, input rank_t b);
    return ({b.valid, b.score, b.pos} > {a.valid, a.score, a.pos}) ? b : a;
  endfunction

  function automatic rank_t worst_of_four(input rank_t a, input rank_t b, input rank_t c,
                                          input rank_t d);
    return worse(worse(a, b), worse(c, d));
  endfunction

  // ENTRIES
  logic [  ERASE_MAX-1:0]               entry_valid_q;
  logic [  ERASE_MAX-1:0][   REL_W-1:0] entry_score_q;
  logic [  ERASE_MAX-1:0][RS_POS_W-1:0] entry_pos_q;
  logic [ERASE_CNT_W-1:0]               count_q;

  // WORST ENTRY
  logic                                 worst_valid_q;
  logic [      REL_W-1:0]               worst_score_q;
  logic [     SLOT_W-1:0]               worst_slot_q;

  // UPDATE
  // Offers to one list come at least 4 cycles apart, and the search below
  // takes 3, so the worst entry always reflects the previous update.
  logic                                 full;
  logic                                 append;
  logic                                 replace;
  logic [     SLOT_W-1:0]               target;

  assign full    = count_q >= cap;
  assign append  = offer && !full;
  assign replace = offer && full && worst_valid_q && offer_score < worst_score_q;
  assign target  = append ? SLOT_W'(count_q) : worst_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q       <= '0;
      entry_valid_q <= '0;
    end else if (clear) begin
      count_q       <= '0;
      entry_valid_q <= '0;
    end else if (append) begin
      count_q               <= count_q + 1'b1;
      entry_valid_q[target] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!clear && (append || replace)) begin
      entry_score_q[target] <= offer_score;
      entry_pos_q[target]   <= offer_pos;
    end
  end

  // SEARCH
  // Three registered stages of four-way comparisons, free running over the
  // entries. Empty slots rank below every entry.
  rank_t [GROUP*STAGE1-1:0] rank;
  rank_t [      STAGE1-1:0] stage1_q;
  rank_t [GROUP*STAGE2-1:0] stage1_padded;
  rank_t [      STAGE2-1:0] stage2_q;
  rank_t [       GROUP-1:0] stage2_padded;
  // The position of the worst entry only orders the search.
  /* verilator lint_off UNUSEDSIGNAL */
  rank_t                    worst;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rank = '0;
    for (int k = 0; k < ERASE_MAX; k++) begin
      if (entry_valid_q[k]) begin
        rank[k] = '{1'b1, entry_score_q[k], entry_pos_q[k], SLOT_W'(k)};
      end
    end
    stage1_padded = '0;
    for (int g = 0; g < STAGE1; g++) begin
      stage1_padded[g] = stage1_q[g];
    end
    stage2_padded = '0;
    for (int g = 0; g < STAGE2; g++) begin
      stage2_padded[g] = stage2_q[g];
    end
    worst = worst_of_four(stage2_padded[0], stage2_padded[1], stage2_padded[2], stage2_padded[3]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_q      <= '0;
      stage2_q      <= '0;
      worst_valid_q <= 1'b0;
      worst_score_q <= '0;
      worst_slot_q  <= '0;
    end else begin
      for (int g = 0; g < STAGE1; g++) begin
        stage1_q[g] <=
            worst_of_four(rank[GROUP*g], rank[GROUP*g+1], rank[GROUP*g+2], rank[GROUP*g+3]);
      end
      for (int g = 0; g < STAGE2; g++) begin
        stage2_q[g] <= worst_of_four(
            stage1_padded[GROUP*g],
            stage1_padded[GROUP*g+1],
            stage1_padded[GROUP*g+2],
            stage1_padded[GROUP*g+3]
        );
      end
      worst_valid_q <= worst.valid;
      worst_score_q <= worst.score;
      worst_slot_q  <= worst.slot;
    end
  end

  assign count = count_q;
  assign pos   = entry_pos_q;

endmodule
