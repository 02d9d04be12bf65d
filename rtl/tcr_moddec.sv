// Rate-4/5 decoding, EDC block check, symbol assembly and erasure marking of the data field.
module tcr_moddec
  import tcr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          tcr_cfg_if.unit   cfg,
          tcr_frame_if.sink in,
          tcr_sym_if.source out
);

  localparam int unsigned ACC_W = CW_W - 1 + LANES;  // 4 leftover and 8 new bits
  localparam int unsigned CNT_W = $clog2(ACC_W + 1);
  localparam int unsigned CW_PER_WORD = 2;
  localparam int unsigned WORDS_OUT_W = $clog2(CW_PER_WORD + 1);
  localparam int unsigned BLOCK_NIBBLES = EDC_BLOCK_WORDS;
  localparam int unsigned BLOCK_BITS = BLOCK_NIBBLES * NIBBLE_W;
  localparam int unsigned CW_IDX_W = $clog2(BLOCK_NIBBLES + 1);
  localparam int unsigned HOLD_W = $clog2(BLOCK_SYMS + 1);
  localparam int unsigned IL_W = $clog2(INTERLEAVES);
  localparam logic [SYM_IDX_W-1:0] LAST_SYM = SYM_IDX_W'(SECTOR_SYMS - 1);
  localparam logic [NIBBLE_W:0] INVALID_WORD = {1'b1, NIBBLE_W'(0)};

  typedef logic [CW_W-1:0] cw_t;
  typedef logic [LANE_COUNT_W-1:0] lane_count_t;
  typedef logic [REL_W-1:0] rel_t;

  function automatic rel_t lower(input rel_t a, input rel_t b);
    return (b < a) ? b : a;
  endfunction

  // EDC syndrome after one more block bit
  function automatic logic [EDC_SYN_W-1:0] edc_shift(input logic [EDC_SYN_W-1:0] syndrome,
                                                     input logic bit_value);
    logic [EDC_SYN_W:0] next;
    next = {syndrome, bit_value};
    return next[EDC_SYN_W] ? next[EDC_SYN_W-1:0] ^ EDC_POLY[EDC_SYN_W-1:0] : next[EDC_SYN_W-1:0];
  endfunction

  // Nibble of a codeword sent MSB first. The top bit flags a word outside the code table.
  // Every item assigns a result and the function returns once, because Verilator counts
  // no line coverage on a case item that is a return.
  function automatic logic [NIBBLE_W:0] decode_word(input cw_t word);
    logic [NIBBLE_W:0] nibble;
    case (word)
      5'b00001: nibble = 5'd0;
      5'b00010: nibble = 5'd1;
      5'b00100: nibble = 5'd2;
      5'b00101: nibble = 5'd3;
      5'b00110: nibble = 5'd4;
      5'b01000: nibble = 5'd5;
      5'b01001: nibble = 5'd6;
      5'b01010: nibble = 5'd7;
      5'b01100: nibble = 5'd8;
      5'b01101: nibble = 5'd9;
      5'b10000: nibble = 5'd10;
      5'b10001: nibble = 5'd11;
      5'b10010: nibble = 5'd12;
      5'b10100: nibble = 5'd13;
      5'b10101: nibble = 5'd14;
      5'b10110: nibble = 5'd15;
      default:  nibble = INVALID_WORD;
    endcase
    return nibble;
  endfunction

  // ALIGNMENT
  // Field lanes are contiguous, so the word is shifted down to its first field lane.
  // An NRZI bit takes the lower reliability of the two decisions it is formed from.
  logic                     prev_level_q;
  rel_t                     prev_rel_q;
  logic        [ LANES-1:0] nrzi;
  logic        [ LANES-1:0] field_lanes;
  rel_t        [ LANES-1:0] field_rel;
  logic        [LANE_W-1:0] low_lane;
  lane_count_t              lane_count;
  logic                     in_field;

  assign field_lanes = in.data_mask;
  assign in_field    = in.valid && !in.field_abort && field_lanes != '0;

  always_comb begin
    nrzi[0] = in.nrz[0] ^ prev_level_q;
    for (int i = 1; i < LANES; i++) begin
      nrzi[i] = in.nrz[i] ^ in.nrz[i-1];
    end
    field_rel[0] = field_lanes[0] ? lower(in.rel[0], prev_rel_q) : '0;
    for (int i = 1; i < LANES; i++) begin
      field_rel[i] = field_lanes[i] ? lower(in.rel[i], in.rel[i-1]) : '0;
    end
    low_lane   = '0;
    lane_count = '0;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (field_lanes[i]) low_lane = LANE_W'(i);
    end
    for (int i = 0; i < LANES; i++) begin
      lane_count = lane_count + lane_count_t'(field_lanes[i]);
    end
  end

  logic                    a1_valid;
  logic                    a1_first;
  logic                    a1_abort;
  logic        [LANES-1:0] a1_nrzi;
  logic        [LANES-1:0] a1_nrz;
  rel_t        [LANES-1:0] a1_rel;
  lane_count_t             a1_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_level_q <= 1'b0;
      prev_rel_q   <= '0;
      a1_valid     <= 1'b0;
      a1_first     <= 1'b0;
      a1_abort     <= 1'b0;
      a1_count     <= '0;
    end else begin
      if (in.valid) begin
        prev_level_q <= in.nrz[LANES-1];
        prev_rel_q   <= in.rel[LANES-1];
      end
      a1_valid <= in_field;
      a1_first <= in.valid && in.field_first && !in.field_abort;
      a1_abort <= in.valid && in.field_abort;
      a1_count <= lane_count;
    end
  end

  always_ff @(posedge clk) begin
    a1_nrzi <= (nrzi & field_lanes) >> low_lane;
    a1_nrz  <= (in.nrz & field_lanes) >> low_lane;
    a1_rel  <= field_rel >> (REL_W * low_lane);
  end

  // ERASURE CONFIGURATION
  // Sampled with the field's first word and held for the whole sector.
  rel_t                   thr_edc_q;
  rel_t                   thr_low_q;
  logic [ERASE_CNT_W-1:0] cap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      thr_edc_q <= '0;
      thr_low_q <= '0;
      cap_q     <= '0;
    end else if (in.valid && in.field_first && !in.field_abort) begin
      thr_edc_q <= cfg.erase_thr_edc;
      thr_low_q <= cfg.erase_thr_low;
      cap_q <= (cfg.erase_cap > ERASE_CNT_W'(ERASE_MAX)) ? ERASE_CNT_W'(ERASE_MAX) : cfg.erase_cap;
    end
  end

  // CODEWORD ACCUMULATOR
  // Bit 0 is the earliest bit. Up to two codewords leave per word.
  logic [      ACC_W-1:0] acc_nrzi_q;
  logic [      ACC_W-1:0] acc_nrz_q;
  rel_t [      ACC_W-1:0] acc_rel_q;
  logic [      CNT_W-1:0] acc_count_q;
  logic [      ACC_W-1:0] joined_nrzi;
  logic [      ACC_W-1:0] joined_nrz;
  rel_t [      ACC_W-1:0] joined_rel;
  logic [      CNT_W-1:0] joined_count;
  logic [      CNT_W-1:0] kept;
  logic [WORDS_OUT_W-1:0] words_out;
  rel_t [CW_PER_WORD-1:0] word_rel;

  always_comb begin
    logic [CNT_W-1:0] base;
    rel_t             first_pair;
    rel_t             second_pair;

    base         = a1_first ? '0 : acc_count_q;
    joined_nrzi  = (a1_first ? '0 : acc_nrzi_q) | (ACC_W'(a1_nrzi) << base);
    joined_nrz   = (a1_first ? '0 : acc_nrz_q) | (ACC_W'(a1_nrz) << base);
    joined_rel   = (a1_first ? '0 : acc_rel_q) | ((REL_W * ACC_W)'(a1_rel) << (REL_W * base));
    joined_count = base + CNT_W'(a1_count);
    if (joined_count >= CNT_W'(CW_PER_WORD * CW_W)) begin
      words_out = WORDS_OUT_W'(CW_PER_WORD);
      kept      = joined_count - CNT_W'(CW_PER_WORD * CW_W);
    end else if (joined_count >= CNT_W'(CW_W)) begin
      words_out = WORDS_OUT_W'(1);
      kept      = joined_count - CNT_W'(CW_W);
    end else begin
      words_out = '0;
      kept      = joined_count;
    end

    // codeword reliability
    for (int w = 0; w < CW_PER_WORD; w++) begin
      first_pair  = lower(joined_rel[CW_W*w], joined_rel[CW_W*w+1]);
      second_pair = lower(joined_rel[CW_W*w+2], joined_rel[CW_W*w+3]);
      word_rel[w] = lower(lower(first_pair, second_pair), joined_rel[CW_W*w+4]);
    end
  end

  logic [CW_PER_WORD-1:0] c2_valid;
  cw_t  [CW_PER_WORD-1:0] c2_word;
  cw_t  [CW_PER_WORD-1:0] c2_nrz;
  rel_t [CW_PER_WORD-1:0] c2_rel;
  logic                   c2_first;
  logic                   c2_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_count_q <= '0;
      c2_valid    <= '0;
      c2_first    <= 1'b0;
      c2_abort    <= 1'b0;
    end else begin
      if (a1_abort) begin
        acc_count_q <= '0;
      end else if (a1_valid) begin
        acc_count_q <= kept;
      end
      for (int w = 0; w < CW_PER_WORD; w++) begin
        c2_valid[w] <= a1_valid && words_out > WORDS_OUT_W'(w);
      end
      c2_first <= a1_first;
      c2_abort <= a1_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (a1_valid) begin
      case (words_out)
        WORDS_OUT_W'(CW_PER_WORD): begin
          acc_nrzi_q <= joined_nrzi >> (CW_PER_WORD * CW_W);
          acc_nrz_q  <= joined_nrz >> (CW_PER_WORD * CW_W);
          acc_rel_q  <= joined_rel >> (REL_W * CW_PER_WORD * CW_W);
        end
        WORDS_OUT_W'(1): begin
          acc_nrzi_q <= joined_nrzi >> CW_W;
          acc_nrz_q  <= joined_nrz >> CW_W;
          acc_rel_q  <= joined_rel >> (REL_W * CW_W);
        end
        default: begin
          acc_nrzi_q <= joined_nrzi;
          acc_nrz_q  <= joined_nrz;
          acc_rel_q  <= joined_rel;
        end
      endcase
    end
    c2_rel <= word_rel;
    for (int w = 0; w < CW_PER_WORD; w++) begin
      for (int b = 0; b < CW_W; b++) begin
        c2_word[w][CW_W-1-b] <= joined_nrzi[CW_W*w+b];
        c2_nrz[w][CW_W-1-b]  <= joined_nrz[CW_W*w+b];
      end
    end
  end

  // DECODE AND EDC BLOCK
  logic [     CW_IDX_W-1:0] cw_idx_q;
  logic [    EDC_SYN_W-1:0] syndrome_q;
  logic [   BLOCK_BITS-1:0] fill_q;
  logic [BLOCK_NIBBLES-1:0] fill_bad_q;
  rel_t [BLOCK_NIBBLES-1:0] fill_rel_q;
  logic [     CW_IDX_W-1:0] cw_idx_d;
  logic [    EDC_SYN_W-1:0] syndrome_d;
  logic [   BLOCK_BITS-1:0] fill_d;
  logic [BLOCK_NIBBLES-1:0] fill_bad_d;
  rel_t [BLOCK_NIBBLES-1:0] fill_rel_d;
  logic                     load;
  logic [   BLOCK_BITS-1:0] load_data;
  logic [BLOCK_NIBBLES-1:0] load_bad;
  rel_t [BLOCK_NIBBLES-1:0] load_rel;
  logic                     load_fail;

  always_comb begin
    logic [NIBBLE_W:0] decoded;
    logic [EDC_SYN_W-1:0] final_syndrome;

    decoded        = '0;
    final_syndrome = '0;
    cw_idx_d       = c2_first ? '0 : cw_idx_q;
    syndrome_d     = c2_first ? '0 : syndrome_q;
    fill_d         = fill_q;
    fill_bad_d     = fill_bad_q;
    fill_rel_d     = fill_rel_q;
    load           = 1'b0;
    load_data      = fill_q;
    load_bad       = fill_bad_q;
    load_rel       = fill_rel_q;
    load_fail      = 1'b0;

    for (int w = 0; w < CW_PER_WORD; w++) begin
      if (c2_valid[w]) begin
        if (cw_idx_d == CW_IDX_W'(BLOCK_NIBBLES)) begin
          // The parity word's bits carry fixed columns rather than powers of x.
          final_syndrome = syndrome_d;
          for (int b = 0; b < CW_W; b++) begin
            final_syndrome = edc_shift(final_syndrome, 1'b0);
          end
          for (int b = 0; b < CW_W; b++) begin
            if (c2_nrz[w][CW_W-1-b]) begin
              final_syndrome = final_syndrome ^ EDC_TAIL[EDC_SYN_W*(CW_W-1-b)+:EDC_SYN_W];
            end
          end
          load       = 1'b1;
          load_data  = fill_d;
          load_bad   = fill_bad_d;
          load_rel   = fill_rel_d;
          load_fail  = final_syndrome != '0;
          syndrome_d = '0;
          cw_idx_d   = '0;
        end else begin
          for (int b = 0; b < CW_W; b++) begin
            syndrome_d = edc_shift(syndrome_d, c2_nrz[w][CW_W-1-b]);
          end
          decoded    = decode_word(c2_word[w]);
          fill_d     = {fill_d[BLOCK_BITS-NIBBLE_W-1:0], decoded[NIBBLE_W-1:0]};
          fill_bad_d = {fill_bad_d[BLOCK_NIBBLES-2:0], decoded[NIBBLE_W]};
          fill_rel_d = {fill_rel_d[BLOCK_NIBBLES-2:0], c2_rel[w]};
          cw_idx_d   = cw_idx_d + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cw_idx_q   <= '0;
      syndrome_q <= '0;
    end else if (c2_abort) begin
      cw_idx_q   <= '0;
      syndrome_q <= '0;
    end else begin
      cw_idx_q   <= cw_idx_d;
      syndrome_q <= syndrome_d;
    end
  end

  always_ff @(posedge clk) begin
    fill_q     <= fill_d;
    fill_bad_q <= fill_bad_d;
    fill_rel_q <= fill_rel_d;
  end

  // SYMBOL SCORES
  // Symbol j of a block takes the block's data bits 10j to 10j + 9, so it meets
  // the three codewords of nibbles 10j / 4 to (10j + 9) / 4.
  logic [BLOCK_SYMS-1:0] load_invalid;
  rel_t [BLOCK_SYMS-1:0] load_score;

  always_comb begin
    for (int j = 0; j < BLOCK_SYMS; j++) begin
      load_invalid[BLOCK_SYMS-1-j] = 1'b0;
      load_score[BLOCK_SYMS-1-j]   = '1;
      for (int n = (SYM_W * j) / NIBBLE_W; n <= (SYM_W * j + SYM_W - 1) / NIBBLE_W; n++) begin
        load_invalid[BLOCK_SYMS-1-j] = load_invalid[BLOCK_SYMS-1-j] | load_bad[BLOCK_NIBBLES-1-n];
        load_score[BLOCK_SYMS-1-j] = lower(load_score[BLOCK_SYMS-1-j], load_rel[BLOCK_NIBBLES-1-n]);
      end
    end
  end

  // HOLD BUFFER AND RELEASE
  // One block is held while the next one fills. A block takes at least 25
  // words, so the 16 releases always end before the next load.
  logic [BLOCK_BITS-1:0] hold_data_q;
  logic [BLOCK_SYMS-1:0] hold_invalid_q;
  rel_t [BLOCK_SYMS-1:0] hold_score_q;
  logic                  hold_fail_q;  // the held block failed, cleared at a sector start
  logic                  hold_after_fail_q;  // the block before the held one failed
  logic [    HOLD_W-1:0] hold_count_q;
  logic [ SYM_IDX_W-1:0] release_index_q;
  logic                  release_sym;
  logic                  release_first;
  logic                  release_edc;
  rel_t                  release_score;
  logic                  release_cand;

  // A wrong last bit of a failed block also corrupts the next block's first
  // nibble, which that block's own check cannot see.
  assign release_sym = hold_count_q != '0;
  assign release_first = hold_count_q == HOLD_W'(BLOCK_SYMS);
  assign release_edc = hold_fail_q || (hold_after_fail_q && release_first);
  assign release_score = hold_score_q[BLOCK_SYMS-1];
  assign release_cand  = hold_invalid_q[BLOCK_SYMS-1] || release_score <= thr_low_q
      || (release_edc && release_score <= thr_edc_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count_q    <= '0;
      release_index_q <= '0;
    end else if (c2_abort) begin
      hold_count_q    <= '0;
      release_index_q <= '0;
    end else begin
      if (load) begin
        hold_count_q <= HOLD_W'(BLOCK_SYMS);
      end else if (release_sym) begin
        hold_count_q <= hold_count_q - 1'b1;
      end
      if (release_sym) begin
        release_index_q <= (release_index_q == LAST_SYM) ? '0 : release_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_fail_q       <= 1'b0;
      hold_after_fail_q <= 1'b0;
    end else if (c2_first || c2_abort) begin
      hold_fail_q <= 1'b0;
    end else if (load) begin
      hold_fail_q       <= load_fail;
      hold_after_fail_q <= hold_fail_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      hold_data_q    <= load_data;
      hold_invalid_q <= load_invalid;
      hold_score_q   <= load_score;
    end else if (release_sym) begin
      hold_data_q    <= hold_data_q << SYM_W;
      hold_invalid_q <= hold_invalid_q << 1;
      hold_score_q   <= hold_score_q << REL_W;
    end
  end

  // SYMBOL OUTPUT
  logic                 sym_valid_q;
  logic [    SYM_W-1:0] sym_value_q;
  logic [SYM_IDX_W-1:0] sym_index_q;
  rel_t                 sym_score_q;
  logic                 sym_cand_q;
  logic                 sector_done_q;
  logic                 sector_abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_valid_q    <= 1'b0;
      sector_done_q  <= 1'b0;
      sector_abort_q <= 1'b0;
    end else begin
      sym_valid_q    <= release_sym && !c2_abort;
      sector_done_q  <= sym_valid_q && sym_index_q == LAST_SYM;
      sector_abort_q <= c2_abort;
    end
  end

  always_ff @(posedge clk) begin
    sym_value_q <= hold_data_q[BLOCK_BITS-1-:SYM_W];
    sym_index_q <= release_index_q;
    sym_score_q <= release_score;
    sym_cand_q  <= release_cand;
  end

  // ERASURE LISTS
  // A list takes the symbols of its interleave as they leave on the symbol
  // bus, so the last one is in place when sector_done rises.
  logic                   list_clear;
  logic [INTERLEAVES-1:0] list_offer;

  assign list_clear = c2_first || c2_abort;

  for (genvar il = 0; il < INTERLEAVES; il++) begin : g_list
    assign list_offer[il] = out.sym_valid && out.sym_cand && out.sym_index[IL_W-1:0] == IL_W'(il);

    tcr_moddec_erase u_list (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (list_clear),
        .cap        (cap_q),
        .offer      (list_offer[il]),
        .offer_score(out.sym_score),
        .offer_pos  (out.sym_index[SYM_IDX_W-1:IL_W]),
        .count      (out.erase_count[il]),
        .pos        (out.erase_pos[il])
    );
  end

  assign out.sym_valid    = sym_valid_q;
  assign out.sym_value    = sym_value_q;
  assign out.sym_index    = sym_index_q;
  assign out.sym_score    = sym_score_q;
  assign out.sym_cand     = sym_cand_q;
  assign out.sector_done  = sector_done_q;
  assign out.sector_abort = sector_abort_q;

endmodule
