// Soft symbol capture: input rules, slot ownership, slot fill, syndromes and the rank stream.
module tcr_retry_capture
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    // soft symbols
    input logic                                 s_sym_valid,
    input logic                     [SYM_W-1:0] s_sym_value,
    input logic                     [REL_W-1:0] s_sym_score,
    input logic                                 s_sym_cand,
    input logic                                 s_sym_first,
    input logic                                 s_sym_last,
    input logic                                 s_sym_abort,
    input logic                     [SEQ_W-1:0] s_sym_seq,
    input logic                     [CAP_W-1:0] s_sym_cap,
    // units
          tcr_retry_cfg_if.capture              cfg,
          tcr_retry_rank_if.capture             rank,
          tcr_retry_slot_if.capture             slot,
          tcr_retry_mem_if.capture              mem,
          tcr_retry_evt_if.capture              evt
);

  localparam logic [SYM_IDX_W-1:0] LAST_INDEX = SYM_IDX_W'(SECTOR_SYMS - 1);

  // SECTOR STATE
  logic                  active;  // a sector is in progress
  logic                  held;  // the sector in progress owns cur_slot
  logic [SLOT_IDX_W-1:0] cur_slot;
  logic [ SYM_IDX_W-1:0] count;  // symbols of the sector so far
  logic [     SLOTS-1:0] busy;
  logic                  lost;  // a sector was dropped for lack of a slot
  logic [     SLOTS-1:0] slot_overrun;

  // INPUT RULES
  logic                  sym;
  logic                  abort;
  logic                  live;
  logic                  restart;
  logic                  begin_sector;
  logic                  next_sym;
  logic [ SYM_IDX_W-1:0] sym_index;
  logic                  at_last;
  logic                  bad_last;
  logic                  complete_now;
  logic                  protocol;

  assign sym = rst_n && s_sym_valid;
  assign abort = rst_n && s_sym_abort;
  assign live = active && !abort;
  assign restart = sym && s_sym_first && live;
  assign begin_sector = sym && s_sym_first && (!live || restart) && cfg.cfg.enable;
  assign next_sym = sym && live && !s_sym_first;

  assign sym_index = begin_sector ? '0 : count;
  assign at_last = sym_index == LAST_INDEX;
  assign bad_last = (begin_sector || next_sym) && (s_sym_last != at_last);
  assign complete_now = next_sym && s_sym_last && at_last;
  assign protocol = restart || bad_last;

  // SLOT TAKE AND DROP
  // busy is still set in the cycle of a release or a drop, so a first symbol
  // in that cycle never takes the slot being freed.
  logic                  full;
  logic [SLOT_IDX_W-1:0] free_slot;
  logic                  take;
  logic                  overrun;
  logic                  keep_new;  // the new sector survives its first symbol
  logic                  drop_cur;  // the held sector in progress is dropped
  logic                  drop_flag;
  logic                  store;
  logic                  done_now;

  assign full = &busy;
  assign free_slot = busy[0] ? SLOT_IDX_W'(1) : SLOT_IDX_W'(0);
  assign take = begin_sector && !full;
  assign overrun = begin_sector && full;
  assign keep_new = take && !bad_last;
  assign drop_cur = held && active && (abort || restart || (next_sym && bad_last));
  assign drop_flag = drop_cur && slot_overrun[cur_slot];
  assign store = keep_new || (next_sym && held && !bad_last);
  assign done_now = complete_now && held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= 1'b0;
      held     <= 1'b0;
      cur_slot <= '0;
      count    <= '0;
    end else begin
      if (begin_sector || next_sym) begin
        active <= !bad_last && !complete_now;
        count  <= sym_index + SYM_IDX_W'(1);
      end else if (restart || abort) begin
        active <= 1'b0;
      end
      if (begin_sector) begin
        held     <= take;
        cur_slot <= free_slot;
      end
    end
  end

  // SLOT OWNERSHIP
  // A dropped sector's overrun flag goes back to pending, so it reaches the
  // next sector that takes a slot.
  logic [SLOTS-1:0]            taken;
  logic [SLOTS-1:0]            freed;
  logic [SLOTS-1:0][CAP_W-1:0] slot_cap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost <= 1'b0;
    end else if (overrun) begin
      lost <= 1'b1;
    end else if (keep_new) begin
      lost <= 1'b0;
    end else if (drop_flag) begin
      lost <= 1'b1;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign taken[s] = keep_new && free_slot == SLOT_IDX_W'(s);
    assign freed[s] = (drop_cur && cur_slot == SLOT_IDX_W'(s))
        || (slot.release_valid && slot.release_slot == SLOT_IDX_W'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy[s]         <= 1'b0;
        slot_overrun[s] <= 1'b0;
      end else if (taken[s]) begin
        busy[s]         <= 1'b1;
        slot_overrun[s] <= lost || drop_flag;
      end else if (freed[s]) begin
        busy[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (taken[s]) begin
        slot.seq[s] <= s_sym_seq;
        slot.cfg[s] <= cfg.cfg;
        slot_cap[s] <= s_sym_cap > CAP_W'(CAP_MAX) ? CAP_W'(CAP_MAX) : s_sym_cap;
      end
    end
  end

  assign slot.busy = busy;
  assign slot.overrun = slot_overrun;

  // EVENTS
  // Every input term carries rst_n, so the pulses stay low in reset.
  logic [SLOTS-1:0] take_mask;

  assign take_mask = take ? SLOTS'(1) << free_slot : '0;

  assign evt.overrun = overrun;
  assign evt.protocol = protocol;
  assign evt.captured = done_now;
  assign evt.slot_busy = rst_n ? busy | take_mask : '0;

  // SYMBOL STREAM
  // Stage 1 feeds the rank lists and the candidate counts, stage 2 the fill
  // and the syndromes. The syndrome accumulators clear on the stage 1 start,
  // one cycle ahead of symbol 0.
  logic                  s1_valid;
  logic                  s1_start;
  logic                  s1_done;
  logic                  s1_drop;
  logic [     SYM_W-1:0] s1_value;
  logic [ SYM_IDX_W-1:0] s1_index;
  logic [SLOT_IDX_W-1:0] s1_slot;
  logic                  s1_cand;
  logic [     REL_W-1:0] s1_score;

  logic                  st_valid;
  logic                  st_done;
  logic                  st_drop;
  logic [     SYM_W-1:0] st_value;
  logic [ SYM_IDX_W-1:0] st_index;
  logic [SLOT_IDX_W-1:0] st_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_start <= 1'b0;
      s1_done  <= 1'b0;
      s1_drop  <= 1'b0;
      st_valid <= 1'b0;
      st_done  <= 1'b0;
      st_drop  <= 1'b0;
    end else begin
      s1_valid <= store;
      s1_start <= keep_new;
      s1_done  <= done_now;
      s1_drop  <= drop_cur;
      st_valid <= s1_valid;
      st_done  <= s1_done;
      st_drop  <= s1_drop;
    end
  end

  always_ff @(posedge clk) begin
    s1_value <= s_sym_value;
    s1_index <= sym_index;
    s1_slot  <= keep_new ? free_slot : cur_slot;
    s1_cand  <= s_sym_cand;
    s1_score <= s_sym_score;
    st_value <= s1_value;
    st_index <= s1_index;
    st_slot  <= s1_slot;
  end

  // RANK STREAM
  assign rank.valid = s1_valid;
  assign rank.slot = s1_slot;
  assign rank.interleave = s1_index[INTERLEAVE_W-1:0];
  assign rank.index = s1_index[SYM_IDX_W-1:INTERLEAVE_W];
  assign rank.key = {~s1_cand, s1_score};
  assign rank.clear = s1_start;
  assign rank.clear_slot = s1_slot;

  // CANDIDATE COUNTS
  logic [INTERLEAVES-1:0][CAND_CNT_W-1:0] cand_count;

  always_ff @(posedge clk) begin
    for (int u = 0; u < INTERLEAVES; u++) begin
      if (s1_start) begin
        cand_count[u] <= CAND_CNT_W'(s1_cand && s1_index[INTERLEAVE_W-1:0] == INTERLEAVE_W'(u));
      end else if (s1_valid && s1_cand && s1_index[INTERLEAVE_W-1:0] == INTERLEAVE_W'(u)
                   && cand_count[u] < CAND_CNT_W'(CAP_MAX)) begin
        cand_count[u] <= cand_count[u] + CAND_CNT_W'(1);
      end
    end
  end

  // FILL
  logic [PAD_BITS-1:0] pad;

  tcr_rsdec_fill #(
      .SLOT_IDX_W(SLOT_IDX_W)
  ) u_fill (
      .clk     (clk),
      .rst_n   (rst_n),
      .st_valid(st_valid),
      .st_value(st_value),
      .st_index(st_index),
      .st_slot (st_slot),
      .st_done (st_done),
      .st_abort(st_drop),
      .wr_en   (mem.wr_en),
      .wr_slot (mem.wr_slot),
      .wr_addr (mem.wr_addr),
      .wr_data (mem.wr_data),
      .pad     (pad)
  );

  // SYNDROMES
  // The accumulators are cleared by every start, so a dropped sector needs no
  // abort here. An abort on stage 2 would clear symbol 0 of a sector that
  // starts in the cycle of the drop.
  logic                                             syn_valid;
  logic [INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] syn;

  tcr_rsdec_syn #(
      .INTERLEAVE_W(INTERLEAVE_W)
  ) u_syn (
      .clk          (clk),
      .rst_n        (rst_n),
      .st_valid     (st_valid),
      .st_value     (st_value),
      .st_interleave(st_index[INTERLEAVE_W-1:0]),
      .st_start     (s1_start),
      .st_done      (st_done),
      .st_abort     (1'b0),
      .syn_valid    (syn_valid),
      .syn          (syn)
  );

  // COMPLETION
  // The syndromes and the pad are copied per slot one cycle after their
  // handoff. The rank lists took the last symbol by then.
  logic [SLOT_IDX_W-1:0] done_slot;

  always_ff @(posedge clk) begin
    if (st_done) begin
      done_slot <= st_slot;
      for (int u = 0; u < INTERLEAVES; u++) begin
        slot.cand_limit[st_slot][u] <= cand_count[u] < slot_cap[st_slot] ?
            cand_count[u] : slot_cap[st_slot];
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_copy
    always_ff @(posedge clk) begin
      if (syn_valid && done_slot == SLOT_IDX_W'(s)) begin
        slot.syn[s] <= syn;
        slot.pad[s] <= pad;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.complete <= 1'b0;
    end else begin
      slot.complete <= syn_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (syn_valid) begin
      slot.complete_slot <= done_slot;
    end
  end

endmodule
