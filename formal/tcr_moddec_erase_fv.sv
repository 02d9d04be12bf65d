// Formal harness of one erasure list, checked against the selection rule at every offer.
module tcr_moddec_erase_fv
  import tcr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic [ERASE_CNT_W-1:0] cap,
    input logic                   offer,
    input logic [      REL_W-1:0] offer_score,
    input logic [   RS_POS_W-1:0] offer_pos
);

  localparam int unsigned SLOT_W = $clog2(ERASE_MAX);
  localparam int unsigned GAP = 4;  // cycles between offers

  // RESET AT THE FIRST CYCLE
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // OFFERS
  // The cap may change around a sector start, and no offer comes from such a
  // change to the next clear. Offers come in symbol order, so positions rise,
  // and at least GAP cycles apart, counting the clear.
  logic [ERASE_CNT_W-1:0] cap_q;
  logic [        GAP-2:0] recent_q;
  logic                   offered_q;
  logic [   RS_POS_W-1:0] last_pos_q;
  logic [  ERASE_CNT_W:0] offers_q;
  logic                   changed_q;

  always_ff @(posedge clk) begin
    cap_q <= cap;
    if (!rst_n) begin
      recent_q  <= '1;
      offered_q <= 1'b0;
      offers_q  <= '0;
      changed_q <= 1'b1;
    end else begin
      if (clear) begin
        changed_q <= 1'b0;
      end else if (cap != cap_q) begin
        changed_q <= 1'b1;
      end
      recent_q <= {recent_q[GAP-3:0], offer | clear};
      if (clear) begin
        offered_q <= 1'b0;
        offers_q  <= '0;
      end else if (offer) begin
        offered_q  <= 1'b1;
        last_pos_q <= offer_pos;
        if (offers_q != '1) begin
          offers_q <= offers_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume (cap <= ERASE_CNT_W'(ERASE_MAX));
    if (offer) begin
      assume (recent_q == '0 && !clear && !changed_q && cap == cap_q);
      if (offered_q) begin
        assume (offer_pos > last_pos_q);
      end
    end
  end

  // DESIGN
  logic [ERASE_CNT_W-1:0]               count;
  logic [  ERASE_MAX-1:0][RS_POS_W-1:0] pos;

  tcr_moddec_erase dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .cap        (cap),
      .offer      (offer),
      .offer_score(offer_score),
      .offer_pos  (offer_pos),
      .count      (count),
      .pos        (pos)
  );

  // SELECTION RULE
  // The entry to replace has the highest score and, among those, the latest
  // offered position. A candidate of equal score is not taken.
  logic                list_full;
  logic [  SLOT_W-1:0] worst_slot;
  logic [   REL_W-1:0] worst_score;
  logic [RS_POS_W-1:0] worst_pos;

  assign list_full = count >= cap;

  // SEARCH PIPELINE
  // Each stage holds the worst of its inputs one cycle later, so with no
  // list update for three cycles the worst entry is that of the list.
  localparam int unsigned KEY_W = 1 + REL_W + RS_POS_W;
  localparam int unsigned RANK_W = KEY_W + SLOT_W;
  localparam int unsigned STAGE1 = (ERASE_MAX + 3) / 4;
  localparam int unsigned STAGE2 = (STAGE1 + 3) / 4;

  typedef logic [RANK_W-1:0] rank_t;

  function automatic rank_t worse(input rank_t a, input rank_t b);
    return (b[RANK_W-1-:KEY_W] > a[RANK_W-1-:KEY_W]) ? b : a;
  endfunction

  function automatic rank_t worst_of_four(input rank_t a, input rank_t b, input rank_t c,
                                          input rank_t d);
    return worse(worse(a, b), worse(c, d));
  endfunction

  always_comb begin
    if (rst_n) begin
      if (!recent_q[0]) begin
        for (int g = 0; g < STAGE1; g++) begin
          assert (rank_t'(dut.stage1_q[g]) ==
                  worst_of_four(dut.rank[4*g], dut.rank[4*g+1], dut.rank[4*g+2], dut.rank[4*g+3]));
        end
      end
      if (recent_q[1:0] == '0) begin
        for (int g = 0; g < STAGE2; g++) begin
          assert (rank_t'(dut.stage2_q[g]) == worst_of_four(
              dut.stage1_padded[4*g],
              dut.stage1_padded[4*g+1],
              dut.stage1_padded[4*g+2],
              dut.stage1_padded[4*g+3]
          ));
        end
      end
      if (recent_q == '0) begin
        assert (dut.worst_valid_q == dut.worst.valid && dut.worst_score_q == dut.worst.score
                && dut.worst_slot_q == dut.worst.slot);
      end
    end
  end
  assign worst_slot  = dut.worst_slot_q;
  assign worst_score = dut.entry_score_q[worst_slot];
  assign worst_pos   = dut.entry_pos_q[worst_slot];

  always_comb begin
    if (rst_n) begin
      // never more than the cap, and the count matches the entries
      assert (count <= cap_q || changed_q || first_q);
      assert (count <= ERASE_CNT_W'(ERASE_MAX));
      for (int k = 0; k < ERASE_MAX; k++) begin
        assert (dut.entry_valid_q[k] == (ERASE_CNT_W'(k) < count));
      end
      if (!changed_q && cap == cap_q) begin
        assert ((ERASE_CNT_W + 1)'(count) == ((offers_q < (ERASE_CNT_W + 1)'(cap)) ? offers_q
                                                                              : (ERASE_CNT_W + 1)'(cap)));
      end

      // entries are distinct symbols already offered
      for (int k = 0; k < ERASE_MAX; k++) begin
        if (dut.entry_valid_q[k]) begin
          assert (offered_q && dut.entry_pos_q[k] <= last_pos_q);
          for (int j = 0; j < k; j++) begin
            assert (dut.entry_pos_q[j] != dut.entry_pos_q[k]);
          end
        end
      end

      // every offer is appended while there is room, else replaces the worst
      // entry only if it is strictly better
      if (offer && !clear) begin
        if (!list_full) begin
          assert (dut.append && !dut.replace && dut.target == SLOT_W'(count));
        end else if (count == '0) begin
          assert (!dut.append && !dut.replace);
        end else begin
          assert (dut.entry_valid_q[worst_slot] && dut.target == worst_slot);
          for (int k = 0; k < ERASE_MAX; k++) begin
            if (dut.entry_valid_q[k]) begin
              assert (dut.entry_score_q[k] < worst_score
                      || (dut.entry_score_q[k] == worst_score && dut.entry_pos_q[k] <= worst_pos));
            end
          end
          assert (!dut.append && dut.replace == (offer_score < worst_score));
        end
      end
    end
  end

endmodule
