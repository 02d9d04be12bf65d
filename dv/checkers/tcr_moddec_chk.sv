// Invariants of the modulation decoder, bound into tcr_moddec.
module tcr_moddec_chk
  import tcr_pkg::*;
#(
    parameter int unsigned ACC_COUNT_W = $clog2(CW_W + LANES),
    parameter int unsigned CW_IDX_W = $clog2(EDC_BLOCK_WORDS + 1),
    parameter int unsigned HOLD_W = $clog2(BLOCK_SYMS + 1)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  in_valid,
    input logic                                                  in_first,
    input logic                                                  in_last,
    input logic                                                  in_abort,
    input logic [      LANES-1:0]                                data_mask,
    input logic [ACC_COUNT_W-1:0]                                acc_count_q,
    input logic                                                  decode_first,
    input logic [   CW_IDX_W-1:0]                                cw_idx_q,
    input logic                                                  load,
    input logic                                                  load_fail,
    input logic [     HOLD_W-1:0]                                hold_count_q,
    input logic                                                  release_first,
    input logic [  SYM_IDX_W-1:0]                                release_index_q,
    input logic                                                  sym_valid,
    input logic [  SYM_IDX_W-1:0]                                sym_index,
    input logic [      REL_W-1:0]                                sym_score,
    input logic                                                  sym_cand,
    input logic                                                  sector_done,
    input logic                                                  sector_abort,
    input logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               erase_count,
    input logic [INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    input logic [ERASE_CNT_W-1:0]                                cap,
    input logic [      REL_W-1:0]                                thr_edc,
    input logic                                                  list_clear
);

  localparam int unsigned IL_W = $clog2(INTERLEAVES);
  localparam int unsigned BLOCK_SYM_W = $clog2(BLOCK_SYMS);
  localparam int unsigned SYM_COUNT_W = SYM_IDX_W + 1;
  localparam int unsigned SPACING = INTERLEAVES - 1;  // idle cycles of a list after an offer
  localparam int unsigned SEARCH_STAGES = 3;  // registered stages of the worst-entry search
  localparam int unsigned ABORT_DELAY = 3;  // input, alignment and codeword stages
  // The last block is loaded two cycles after the last word, its symbols leave
  // from the fourth cycle on, and sector_done follows the last one.
  localparam int unsigned DONE_DELAY = BLOCK_SYMS + 4;

  // SECTOR TRACKING
  logic                   active_q;
  logic                   seen_q;
  logic [  SYM_IDX_W-1:0] last_index_q;
  logic [SYM_COUNT_W-1:0] sym_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      seen_q       <= 1'b0;
      last_index_q <= '0;
      sym_count_q  <= '0;
    end else begin
      if (in_valid && in_first) begin
        active_q    <= 1'b1;
        seen_q      <= 1'b0;
        sym_count_q <= '0;
      end else if (sector_done || sector_abort) begin
        active_q    <= 1'b0;
        seen_q      <= 1'b0;
        sym_count_q <= '0;
      end else if (sym_valid) begin
        seen_q       <= 1'b1;
        last_index_q <= sym_index;
        sym_count_q  <= sym_count_q + 1'b1;
      end
    end
  end

  // SYMBOL ORDER
  a_symbols_in_sector :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> active_q)
  else $error("symbol outside a sector");

  a_first_index_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid && !seen_q |-> sym_index == '0)
  else $error("first symbol index %0d", $sampled(sym_index));

  a_index_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && seen_q |-> sym_index > last_index_q)
  else $error("symbol index %0d after %0d", $sampled(sym_index), $sampled(last_index_q));

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid |-> sym_index < SYM_IDX_W'(SECTOR_SYMS))
  else $error("symbol index out of range");

  // SECTOR END
  a_sector_symbols :
  assert property (@(posedge clk) disable iff (!rst_n)
      sector_done |-> sym_count_q == SYM_COUNT_W'(SECTOR_SYMS))
  else $error("sector done after %0d symbols", $sampled(sym_count_q));

  a_done_or_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(sector_done && sector_abort))
  else $error("sector done and abort together");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) sector_done |=> !sector_done)
  else $error("sector done longer than one cycle");

  a_done_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last && !in_abort |-> ##DONE_DELAY sector_done)
  else $error("sector done not %0d cycles after the last word", DONE_DELAY);

  a_abort_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_abort |-> ##ABORT_DELAY sector_abort)
  else $error("sector abort not %0d cycles after the field abort", ABORT_DELAY);

  // BLOCK BOUNDARY CANDIDATES
  // EDC results of the block being released and of the one before it.
  logic block_fail_q;
  logic before_fail_q;

  always_ff @(posedge clk) begin
    if (!rst_n || (in_valid && in_first)) begin
      block_fail_q  <= 1'b0;
      before_fail_q <= 1'b0;
    end else if (load) begin
      block_fail_q  <= load_fail;
      before_fail_q <= block_fail_q;
    end
  end

  a_first_after_failure_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && sym_index[BLOCK_SYM_W-1:0] == '0 && sym_index != '0 && before_fail_q
      && sym_score <= thr_edc |-> sym_cand)
  else $error("symbol %0d after a failed block is no candidate", $sampled(sym_index));

  a_failed_block_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && block_fail_q && sym_score <= thr_edc |-> sym_cand)
  else $error("symbol %0d of a failed block is no candidate", $sampled(sym_index));

  // OFFERED SYMBOLS
  // Score and candidate flag of every symbol of the current sector, as offered.
  logic [REL_W-1:0] score_seen[SECTOR_SYMS];
  logic             cand_seen [SECTOR_SYMS];

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      for (int p = 0; p < SECTOR_SYMS; p++) begin
        cand_seen[p] <= 1'b0;
      end
    end else if (sym_valid && sym_index < SYM_IDX_W'(SECTOR_SYMS)) begin
      score_seen[sym_index] <= sym_score;
      cand_seen[sym_index]  <= sym_cand;
    end
  end

  function automatic int unsigned symbol_of(input int unsigned interleave,
                                            input logic [RS_POS_W-1:0] index);
    return INTERLEAVES * int'(index) + interleave;
  endfunction

  // LIST CHANGES
  // The previous cycle's lists, and what an offer with room must append.
  logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               prev_count;
  logic [INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] prev_pos;
  logic [INTERLEAVES-1:0]                                prev_offer;
  logic [INTERLEAVES-1:0]                                prev_clear;
  logic [INTERLEAVES-1:0]                                expect_append;
  logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               expect_slot;
  logic [INTERLEAVES-1:0][   RS_POS_W-1:0]               expect_pos;
  logic [INTERLEAVES-1:0]                                offer;

  always_comb begin
    for (int i = 0; i < INTERLEAVES; i++) begin
      offer[i] = sym_valid && sym_cand && sym_index[IL_W-1:0] == IL_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_offer    <= '0;
      prev_clear    <= '0;
      expect_append <= '0;
    end else begin
      for (int i = 0; i < INTERLEAVES; i++) begin
        prev_offer[i]    <= offer[i];
        prev_clear[i]    <= list_clear;
        expect_append[i] <= offer[i] && !list_clear && erase_count[i] < cap;
      end
    end
    prev_count <= erase_count;
    prev_pos   <= erase_pos;
    for (int i = 0; i < INTERLEAVES; i++) begin
      expect_slot[i] <= erase_count[i];
      expect_pos[i]  <= sym_index[SYM_IDX_W-1:IL_W];
    end
  end

  // Lists with an entry new in this cycle, and what is wrong with it
  logic [INTERLEAVES-1:0] changed;
  logic [INTERLEAVES-1:0] changed_twice;
  logic [INTERLEAVES-1:0] duplicate;
  logic [INTERLEAVES-1:0] not_candidate;
  logic [INTERLEAVES-1:0] not_lower;

  always_comb begin
    logic [REL_W-1:0] new_score;
    logic [REL_W-1:0] old_score;

    changed       = '0;
    changed_twice = '0;
    duplicate     = '0;
    not_candidate = '0;
    not_lower     = '0;
    for (int i = 0; i < INTERLEAVES; i++) begin
      if (!prev_clear[i] && (erase_count[i] != prev_count[i] || erase_pos[i] != prev_pos[i])) begin
        for (int k = 0; k < int'(erase_count[i]); k++) begin
          if (k >= int'(prev_count[i]) || erase_pos[i][k] != prev_pos[i][k]) begin
            changed_twice[i] = changed[i];
            changed[i]       = 1'b1;
            new_score        = score_seen[symbol_of(i, erase_pos[i][k])];
            old_score        = score_seen[symbol_of(i, prev_pos[i][k])];
            if (!cand_seen[symbol_of(i, erase_pos[i][k])]) begin
              not_candidate[i] = 1'b1;
            end
            if (k < int'(prev_count[i]) && new_score >= old_score) begin
              not_lower[i] = 1'b1;
            end
            for (int l = 0; l < int'(erase_count[i]); l++) begin
              if (l != k && erase_pos[i][l] == erase_pos[i][k]) begin
                duplicate[i] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // ERASURE LISTS
  for (genvar i = 0; i < INTERLEAVES; i++) begin : g_list
    a_list_within_max :
    assert property (@(posedge clk) disable iff (!rst_n) erase_count[i] <= ERASE_CNT_W'(ERASE_MAX))
    else $error("interleave %0d list holds %0d entries", i, $sampled(erase_count[i]));

    // The cap changes with the first word, two cycles before the lists clear.
    a_list_within_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        sym_valid || sector_done |-> erase_count[i] <= cap)
    else $error("interleave %0d list over cap %0d", i, $sampled(cap));

    a_list_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) list_clear |=> erase_count[i] == '0)
    else $error("interleave %0d list not cleared", i);

    a_list_change_after_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
        changed[i] |-> prev_offer[i] && !changed_twice[i])
    else $error("interleave %0d list changed without an offer", i);

    a_list_no_shrink :
    assert property (@(posedge clk) disable iff (!rst_n)
        !prev_clear[i] |-> erase_count[i] >= prev_count[i])
    else $error("interleave %0d list shrank", i);

    a_entries_distinct :
    assert property (@(posedge clk) disable iff (!rst_n) !duplicate[i])
    else $error("interleave %0d list holds an index twice", i);

    a_entries_candidates :
    assert property (@(posedge clk) disable iff (!rst_n) !not_candidate[i])
    else $error("interleave %0d list took a symbol that is not a candidate", i);

    a_replace_strictly_lower :
    assert property (@(posedge clk) disable iff (!rst_n) !not_lower[i])
    else $error("interleave %0d entry replaced by a score that is not lower", i);

    a_candidate_kept_with_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        expect_append[i] |-> erase_count[i] == expect_slot[i] + 1'b1
        && erase_pos[i][expect_slot[i]] == expect_pos[i])
    else $error("interleave %0d candidate lost while the list had room", i);

    // The worst-entry search needs three idle cycles after an update.
    a_offer_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        sym_valid && sym_index[IL_W-1:0] == IL_W'(i)
        |=> !(sym_valid && sym_index[IL_W-1:0] == IL_W'(i)) [* SPACING])
    else $error("interleave %0d offered twice within %0d cycles", i, INTERLEAVES);
  end

  // ALIGNMENT
  // The decoder shifts a word down to its lowest field lane, so the field
  // lanes of a word must be one run.
  logic mask_contiguous;

  assign mask_contiguous = $countones({data_mask, 1'b0} ^ {1'b0, data_mask}) <= 2;

  a_mask_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_abort |-> mask_contiguous)
  else $error("field lanes %b are not contiguous", $sampled(data_mask));

  // DECODER STATE
  a_accumulator_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(acc_count_q) < CW_W)
  else $error("codeword accumulator holds %0d bits", $sampled(acc_count_q));

  a_codeword_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cw_idx_q) <= EDC_BLOCK_WORDS)
  else $error("codeword index %0d", $sampled(cw_idx_q));

  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> hold_count_q == '0)
  else $error("hold buffer overflow, %0d symbols pending", $sampled(hold_count_q));

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(hold_count_q) <= BLOCK_SYMS)
  else $error("hold count out of range");

  a_index_at_sector_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_first |-> release_index_q == '0 && hold_count_q == '0)
  else $error("sector starts at symbol %0d", $sampled(release_index_q));

  a_index_at_block_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_first |-> release_index_q[BLOCK_SYM_W-1:0] == '0)
  else $error("block release starts at symbol %0d", $sampled(release_index_q));

  a_done_on_block_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      sector_done |-> acc_count_q == '0 && cw_idx_q == '0)
  else $error("field did not end on a block boundary");

  // FORMAL PROPERTIES
  // Copies of the erasure list proof, for each interleave's list, with the
  // offer rules that the proof assumes. Dotted names are looked up in the
  // bound tcr_moddec.
  localparam int unsigned FV_SLOT_W = $clog2(ERASE_MAX);

  for (genvar i = 0; i < INTERLEAVES; i++) begin : g_fv_list
    logic                   fv_full;
    logic [  FV_SLOT_W-1:0] fv_worst;
    logic [      REL_W-1:0] fv_worst_score;
    logic [   RS_POS_W-1:0] fv_worst_pos;
    logic                   fv_worst_holds;
    logic                   fv_distinct;
    logic                   fv_entries_match;
    logic                   fv_offered_q;
    logic [   RS_POS_W-1:0] fv_last_pos_q;
    logic [ERASE_CNT_W-1:0] fv_cap_q;
    logic                   fv_changed_q;

    assign fv_full        = tcr_moddec.g_list[i].u_list.count_q >= tcr_moddec.g_list[i].u_list.cap;
    assign fv_worst       = tcr_moddec.g_list[i].u_list.worst_slot_q;
    assign fv_worst_score = tcr_moddec.g_list[i].u_list.entry_score_q[fv_worst];
    assign fv_worst_pos   = tcr_moddec.g_list[i].u_list.entry_pos_q[fv_worst];

    always_comb begin
      fv_worst_holds = tcr_moddec.g_list[i].u_list.entry_valid_q[fv_worst];
      fv_distinct    = 1'b1;
      fv_entries_match = 1'b1;
      for (int k = 0; k < ERASE_MAX; k++) begin
        if (tcr_moddec.g_list[i].u_list.entry_valid_q[k] != (k < int'(tcr_moddec.g_list[i].u_list.count_q))) begin
          fv_entries_match = 1'b0;
        end
        if (tcr_moddec.g_list[i].u_list.entry_valid_q[k]) begin
          if (tcr_moddec.g_list[i].u_list.entry_score_q[k] > fv_worst_score
              || (tcr_moddec.g_list[i].u_list.entry_score_q[k] == fv_worst_score
                  && tcr_moddec.g_list[i].u_list.entry_pos_q[k] > fv_worst_pos)) begin
            fv_worst_holds = 1'b0;
          end
          for (int j = 0; j < k; j++) begin
            if (tcr_moddec.g_list[i].u_list.entry_pos_q[j] == tcr_moddec.g_list[i].u_list.entry_pos_q[k]) begin
              fv_distinct = 1'b0;
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      fv_cap_q <= tcr_moddec.g_list[i].u_list.cap;
      if (!rst_n) begin
        fv_offered_q <= 1'b0;
        fv_changed_q <= 1'b1;
      end else begin
        if (tcr_moddec.g_list[i].u_list.clear) begin
          fv_offered_q <= 1'b0;
          fv_changed_q <= 1'b0;
        end else begin
          if (tcr_moddec.g_list[i].u_list.cap != fv_cap_q) begin
            fv_changed_q <= 1'b1;
          end
          if (tcr_moddec.g_list[i].u_list.offer) begin
            fv_offered_q  <= 1'b1;
            fv_last_pos_q <= tcr_moddec.g_list[i].u_list.offer_pos;
          end
        end
      end
    end

    a_fv_list_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        fv_changed_q || tcr_moddec.g_list[i].u_list.count_q <= fv_cap_q)
    else $error("interleave %0d list above its cap", i);

    a_fv_list_entries :
    assert property (@(posedge clk) disable iff (!rst_n) fv_entries_match && fv_distinct)
    else $error("interleave %0d entries do not match the count", i);

    a_fv_list_append :
    assert property (@(posedge clk) disable iff (!rst_n)
        tcr_moddec.g_list[i].u_list.offer && !tcr_moddec.g_list[i].u_list.clear && !fv_full |->
        tcr_moddec.g_list[i].u_list.append && tcr_moddec.g_list[i].u_list.target == FV_SLOT_W'(tcr_moddec.g_list[i].u_list.count_q))
    else $error("interleave %0d candidate not appended", i);

    a_fv_list_replace :
    assert property (@(posedge clk) disable iff (!rst_n)
        tcr_moddec.g_list[i].u_list.offer && !tcr_moddec.g_list[i].u_list.clear && fv_full
        && tcr_moddec.g_list[i].u_list.count_q != '0 |->
        fv_worst_holds && tcr_moddec.g_list[i].u_list.target == fv_worst
        && tcr_moddec.g_list[i].u_list.replace == (tcr_moddec.g_list[i].u_list.offer_score < fv_worst_score))
    else $error("interleave %0d replacement against the rule", i);

    // offer rules the proof assumes
    a_fv_list_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        tcr_moddec.g_list[i].u_list.offer && fv_offered_q |-> tcr_moddec.g_list[i].u_list.offer_pos > fv_last_pos_q)
    else $error("interleave %0d offers out of symbol order", i);

    a_fv_list_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        tcr_moddec.g_list[i].u_list.offer || tcr_moddec.g_list[i].u_list.clear |=> !tcr_moddec.g_list[i].u_list.offer [* SEARCH_STAGES])
    else $error("interleave %0d offers closer than four cycles", i);

    a_fv_list_cap_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        tcr_moddec.g_list[i].u_list.offer |-> !fv_changed_q && tcr_moddec.g_list[i].u_list.cap == fv_cap_q)
    else $error("interleave %0d cap changed inside a sector", i);
  end

endmodule

bind tcr_moddec tcr_moddec_chk #(
    .ACC_COUNT_W(CNT_W),
    .CW_IDX_W   (CW_IDX_W),
    .HOLD_W     (HOLD_W)
) u_moddec_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in.valid),
    .in_first       (in.field_first),
    .in_last        (in.field_last),
    .in_abort       (in.field_abort),
    .data_mask      (in.data_mask),
    .acc_count_q    (acc_count_q),
    .decode_first   (c2_first),
    .cw_idx_q       (cw_idx_q),
    .load           (load),
    .load_fail      (load_fail),
    .hold_count_q   (hold_count_q),
    .release_first  (release_first),
    .release_index_q(release_index_q),
    .sym_valid      (out.sym_valid),
    .sym_index      (out.sym_index),
    .sym_score      (out.sym_score),
    .sym_cand       (out.sym_cand),
    .sector_done    (out.sector_done),
    .sector_abort   (out.sector_abort),
    .erase_count    (out.erase_count),
    .erase_pos      (out.erase_pos),
    .cap            (cap_q),
    .thr_edc        (thr_edc_q),
    .list_clear     (list_clear)
);
