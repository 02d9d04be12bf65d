// Bound checker of the rank lists.
module tcr_retry_rank_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input logic                                                                 in_valid,
    input logic [     SLOTS-1:0][INTERLEAVES-1:0]                               hit,
    input logic                                                                 in_clear,
    input logic [SLOT_IDX_W-1:0]                                                in_clear_slot,
    input logic [     SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0]                 valid,
    input logic [     SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0][RANK_KEY_W-1:0] key,
    input logic [     SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0][  RS_POS_W-1:0] index
);

  default clocking cb @(posedge clk);
  endclocking

  // LIST SHAPE
  logic unordered;
  logic repeated;
  logic gapped;

  always_comb begin
    unordered = 1'b0;
    repeated  = 1'b0;
    gapped    = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int u = 0; u < INTERLEAVES; u++) begin
        for (int i = 1; i < RANK_LEN; i++) begin
          if (valid[s][u][i] && !valid[s][u][i-1]) begin
            gapped = 1'b1;
          end
          if (valid[s][u][i] && {key[s][u][i-1], index[s][u][i-1]} > {key[s][u][i], index[s][u][i]})
          begin
            unordered = 1'b1;
          end
          for (int j = 0; j < i; j++) begin
            if (valid[s][u][i] && index[s][u][j] == index[s][u][i]) begin
              repeated = 1'b1;
            end
          end
        end
      end
    end
  end

  // The valid entries form a prefix of RANK_LEN flags, so a list never holds more than RANK_LEN.
  a_prefix :
  assert property (disable iff (!rst_n) !gapped)
  else $error("rank list with a gap in its valid entries");

  a_sorted :
  assert property (disable iff (!rst_n) !unordered)
  else $error("rank list out of (key, index) order");

  a_unique :
  assert property (disable iff (!rst_n) !repeated)
  else $error("rank list holds an index twice");

  // LIST LENGTH
  // A list holds every symbol since its clear, up to RANK_LEN.
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_IDX_W-1:0] inserted;
  logic                                              miscounted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inserted <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int u = 0; u < INTERLEAVES; u++) begin
          if (in_clear && in_clear_slot == SLOT_IDX_W'(s)) begin
            inserted[s][u] <= RANK_IDX_W'(hit[s][u]);
          end else if (hit[s][u] && inserted[s][u] < RANK_IDX_W'(RANK_LEN)) begin
            inserted[s][u] <= inserted[s][u] + RANK_IDX_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    miscounted = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int u = 0; u < INTERLEAVES; u++) begin
        if ($countones(valid[s][u]) != int'(inserted[s][u])) begin
          miscounted = 1'b1;
        end
      end
    end
  end

  a_length :
  assert property (disable iff (!rst_n) !miscounted)
  else $error("rank list length differs from its symbols since the clear, capped at RANK_LEN");

  a_hit_valid :
  assert property (disable iff (!rst_n) hit != '0 |-> in_valid && $onehot(hit))
  else $error("rank symbol reaches other than exactly one list");

endmodule

bind tcr_retry_rank tcr_retry_rank_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .hit(hit),
    .in_clear(in_clear),
    .in_clear_slot(in_clear_slot),
    .valid(valid),
    .key(key),
    .index(index)
);
