// Rank lists of both slots, kept sorted by parallel insertion at the symbol rate.
module tcr_retry_rank
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          tcr_retry_rank_if.rank rank
);

  // INPUT REGISTER
  logic                    in_valid;
  logic [  SLOT_IDX_W-1:0] in_slot;
  logic [INTERLEAVE_W-1:0] in_interleave;
  logic [    RS_POS_W-1:0] in_index;
  logic [  RANK_KEY_W-1:0] in_key;
  logic                    in_clear;
  logic [  SLOT_IDX_W-1:0] in_clear_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_clear <= 1'b0;
    end else begin
      in_valid <= rank.valid;
      in_clear <= rank.clear;
    end
  end

  always_ff @(posedge clk) begin
    in_slot       <= rank.slot;
    in_interleave <= rank.interleave;
    in_index      <= rank.index;
    in_key        <= rank.key;
    in_clear_slot <= rank.clear_slot;
  end

  // LIST ENTRIES
  // Entries are a valid prefix in ascending (key, index) order. Indices of a
  // list arrive in ascending order, so a new symbol goes after every entry
  // whose key is at most its own.
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0] valid;
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0][RANK_KEY_W-1:0] key;
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0][RS_POS_W-1:0] index;

  logic [SLOTS-1:0][INTERLEAVES-1:0] hit;
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0] kept;  // valid after a clear
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0] stay;  // entry ahead of the new key
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0] place;  // new symbol lands here

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar u = 0; u < INTERLEAVES; u++) begin : g_interleave
      assign hit[s][u] = in_valid && in_slot == SLOT_IDX_W'(s) && in_interleave == INTERLEAVE_W'(u);
      assign kept[s][u] = (in_clear && in_clear_slot == SLOT_IDX_W'(s)) ? '0 : valid[s][u];

      for (genvar i = 0; i < RANK_LEN; i++) begin : g_entry
        assign stay[s][u][i] = kept[s][u][i] && key[s][u][i] <= in_key;
        if (i == 0) begin : g_head
          assign place[s][u][i] = !stay[s][u][i];
        end else begin : g_body
          assign place[s][u][i] = !stay[s][u][i] && stay[s][u][i-1];
        end
      end
    end
  end

  // INSERTION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int u = 0; u < INTERLEAVES; u++) begin
          valid[s][u] <= kept[s][u];
          if (hit[s][u]) begin
            valid[s][u][0] <= kept[s][u][0] || place[s][u][0];
            for (int i = 1; i < RANK_LEN; i++) begin
              if (place[s][u][i]) begin
                valid[s][u][i] <= 1'b1;
              end else if (!stay[s][u][i]) begin
                valid[s][u][i] <= kept[s][u][i-1];
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int u = 0; u < INTERLEAVES; u++) begin
        if (hit[s][u]) begin
          if (place[s][u][0]) begin
            key[s][u][0]   <= in_key;
            index[s][u][0] <= in_index;
          end
          for (int i = 1; i < RANK_LEN; i++) begin
            if (place[s][u][i]) begin
              key[s][u][i]   <= in_key;
              index[s][u][i] <= in_index;
            end else if (!stay[s][u][i]) begin
              key[s][u][i]   <= key[s][u][i-1];
              index[s][u][i] <= index[s][u][i-1];
            end
          end
        end
      end
    end
  end

  assign rank.list = index;

endmodule
