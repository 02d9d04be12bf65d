// Formal harness of the rank lists with a free symbol stream, clears and slot selects.
module tcr_retry_rank_fv
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    valid,
    input logic [  SLOT_IDX_W-1:0] slot,
    input logic [INTERLEAVE_W-1:0] interleave,
    input logic [    RS_POS_W-1:0] index,
    input logic [  RANK_KEY_W-1:0] key,
    input logic                    clear,
    input logic [  SLOT_IDX_W-1:0] clear_slot
);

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

  // DESIGN
  tcr_retry_rank_if rank_bus ();

  assign rank_bus.valid      = valid;
  assign rank_bus.slot       = slot;
  assign rank_bus.interleave = interleave;
  assign rank_bus.index      = index;
  assign rank_bus.key        = key;
  assign rank_bus.clear      = clear;
  assign rank_bus.clear_slot = clear_slot;

  tcr_retry_rank u_rank (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.rank)
  );

  // WATCHED LIST
  // The lists share one generate body and no state, so one list picked
  // freely at the start stands for all of them. The picks are registers
  // without reset that hold their first value. An induction step with the
  // helpers below did not finish in useful time at 40 entries, so the proof
  // is bounded.
  logic [  SLOT_IDX_W-1:0] watch_slot;
  logic [INTERLEAVE_W-1:0] watch_interleave;

  always_ff @(posedge clk) begin
    watch_slot       <= watch_slot;
    watch_interleave <= watch_interleave;
  end

  logic                                   list_hit;
  logic                                   list_cleared;
  logic [RANK_LEN-1:0]                    list_valid;
  logic [RANK_LEN-1:0][  RANK_KEY_W-1:0] list_key;
  logic [RANK_LEN-1:0][    RS_POS_W-1:0] list_index;
  logic [RANK_LEN-1:0]                    list_stay;  // entries ahead of the incoming key

  assign list_hit     = u_rank.hit[watch_slot][watch_interleave];
  assign list_cleared = u_rank.in_clear && u_rank.in_clear_slot == watch_slot;
  assign list_valid   = u_rank.valid[watch_slot][watch_interleave];
  assign list_key     = u_rank.key[watch_slot][watch_interleave];
  assign list_index   = u_rank.index[watch_slot][watch_interleave];
  assign list_stay    = u_rank.stay[watch_slot][watch_interleave];

  // SYMBOL ORDER
  // Symbols come in disk order, so after a clear the indices of one list
  // ascend. seen and last follow the stream as the list takes it, and
  // ahead_* add the symbol in the input register.
  logic                seen;
  logic [RS_POS_W-1:0] last;
  logic                ahead_seen;
  logic [RS_POS_W-1:0] ahead_last;

  assign ahead_seen = list_hit || (seen && !list_cleared);
  assign ahead_last = list_hit ? u_rank.in_index : last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else begin
      seen <= ahead_seen;
    end
    last <= ahead_last;
  end

  always_comb begin
    if (valid) begin
      assume (index < RS_POS_W'(RS_N));
      if (slot == watch_slot && interleave == watch_interleave && ahead_seen
          && !(clear && clear_slot == slot)) begin
        assume (index > ahead_last);
      end
    end
  end

  // LIST SHAPE
  always_comb begin
    if (rst_n) begin
      for (int i = 1; i < RANK_LEN; i++) begin
        if (list_valid[i]) begin
          assert (list_valid[i-1]);
          assert ({list_key[i-1], list_index[i-1]} < {list_key[i], list_index[i]});
          for (int j = 0; j < i; j++) begin
            assert (list_index[j] != list_index[i]);
          end
        end
      end

      // helpers for the induction
      for (int i = 0; i < RANK_LEN; i++) begin
        if (list_valid[i]) begin
          assert (seen && list_index[i] <= last);
        end
      end
      if (list_hit && !list_cleared && seen) begin
        assert (u_rank.in_index > last);
      end
      for (int i = 1; i < RANK_LEN; i++) begin
        if (list_stay[i]) begin
          assert (list_stay[i-1]);
        end
      end
    end
  end

endmodule
