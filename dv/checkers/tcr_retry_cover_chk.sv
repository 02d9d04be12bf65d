// Cover points of the retry decoder test plan, bound into tcr_retry_top.
module tcr_retry_cover_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    localparam int unsigned DEG_W = $clog2(RS_PARITY + 1)
) (
    input logic clk,
    input logic rst_n,
    // ports
    input logic s_sym_valid,
    input logic s_sym_first,
    input logic s_sym_last,
    input logic s_sym_abort,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic evt_overrun,
    input logic evt_protocol,
    // unit connections
    input logic [SLOTS-1:0] slot_busy,
    input retry_cfg_t [SLOTS-1:0] slot_cfg,
    input logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0][RS_POS_W-1:0] rank_list,
    input logic decode_start,
    input logic [SLOT_IDX_W-1:0] decode_slot,
    input logic decode_end,
    input logic write_done,
    input logic crc_done,
    input logic crc_match,
    // trial engine
    input logic trial_start,
    input logic trial_done,
    input logic trial_fixed,
    input logic trial_accept,
    input logic trial_provisional,
    input logic [ERASE_CNT_W-1:0] trial_k,
    input logic [ERASE_MAX-1:0][RS_POS_W-1:0] trial_erase_pos,
    // suspect order
    input logic suspect_start,
    input logic suspect_done,
    input logic [INTERLEAVE_W-1:0] suspect_interleave,
    input logic [WINDOW_W-1:0] suspect_window,
    input logic [INTERLEAVES-1:0] suspect_source,
    input logic [INTERLEAVES-1:0][DEG_W-1:0] store_count,
    input logic [INTERLEAVES-1:0][CORR_MAX-1:0][RS_POS_W-1:0] store_index
);

  localparam int unsigned LAST_SYM = RS_N * INTERLEAVES - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // VERDICTS
  // Verdicts are held after done, so each trial and suspect order is taken
  // once, in the cycle that ends it.
  logic trial_running;
  logic suspect_running;
  logic trial_end;
  logic suspect_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trial_running   <= 1'b0;
      suspect_running <= 1'b0;
    end else begin
      if (trial_start) trial_running <= 1'b1;
      else if (trial_done) trial_running <= 1'b0;
      if (suspect_start) suspect_running <= 1'b1;
      else if (suspect_done) suspect_running <= 1'b0;
    end
  end

  assign trial_end   = trial_running && trial_done;
  assign suspect_end = suspect_running && suspect_done;

  // TRIAL KINDS
  // A table trial counts as plain when its erasures are the first k entries
  // of a rank list of the slot, and as a suspect trial otherwise, so a suspect
  // entry whose suspects change nothing is counted as plain.
  logic rank_prefix;

  always_comb begin
    rank_prefix = 1'b0;
    for (int u = 0; u < INTERLEAVES; u++) begin
      automatic logic same = 1'b1;
      for (int i = 0; i < ERASE_MAX; i++) begin
        if (i < int'(trial_k) && trial_erase_pos[i] != rank_list[decode_slot][u][i]) same = 1'b0;
      end
      if (same) rank_prefix = 1'b1;
    end
  end

  c_accept_trial0 :
  cover property (trial_end && trial_accept && trial_fixed);
  c_accept_plain :
  cover property (trial_end && trial_accept && !trial_fixed && rank_prefix);
  c_accept_suspect :
  cover property (trial_end && trial_accept && !trial_fixed && !rank_prefix);

  // REOPEN
  logic decoding;
  logic provisional_seen;
  logic first_mismatch;
  logic reopened;

  always_ff @(posedge clk) begin
    if (!rst_n || decode_start) begin
      decoding         <= decode_start;
      provisional_seen <= 1'b0;
      first_mismatch   <= 1'b0;
      reopened         <= 1'b0;
    end else begin
      if (decode_end) decoding <= 1'b0;
      if (trial_end && trial_accept && trial_provisional) provisional_seen <= 1'b1;
      if (crc_done && !crc_match && !reopened) first_mismatch <= 1'b1;
      if (first_mismatch && provisional_seen && write_done) reopened <= 1'b1;
    end
  end

  // The corrections of a reopened interleave leave the slot in a write job
  // of their own, which is the first write after the mismatch.
  c_provisional_reopened :
  cover property (decoding && first_mismatch && provisional_seen && write_done && !reopened);
  c_crc_fail_after_reopen :
  cover property (decoding && reopened && crc_done && !crc_match);

  // WINDOW
  logic [WINDOW_W-1:0] window;

  assign window = slot_cfg[decode_slot].window;

  c_window_0 :
  cover property (decode_start && window == 2'd0);
  c_window_1 :
  cover property (decode_start && window == 2'd1);
  c_window_2 :
  cover property (decode_start && window == 2'd2);
  c_window_3 :
  cover property (decode_start && window == 2'd3);

  // SUSPECT CAP
  // Suspects are counted from the stored corrections by the rule of the
  // specification, because the order holds at most 40 and hides the excess.
  logic suspects_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      suspects_full <= 1'b0;
    end else if (suspect_start) begin
      automatic logic [RS_N-1:0] hit = '0;
      automatic int count = 0;
      for (int v = 0; v < INTERLEAVES; v++) begin
        if (v != int'(suspect_interleave) && suspect_source[v]) begin
          for (int c = 0; c < CORR_MAX; c++) begin
            if (c < int'(store_count[v])) begin
              for (int d = -3; d <= 3; d++) begin
                automatic int p = 4 * int'(store_index[v][c]) + v + d;
                if (d >= -int'(suspect_window) && d <= int'(suspect_window) && p >= 0 &&
                    p <= LAST_SYM && p % 4 == int'(suspect_interleave)) begin
                  hit[p/4] = 1'b1;
                end
              end
            end
          end
        end
      end
      for (int j = 0; j < RS_N; j++) count += int'(hit[j]);
      suspects_full <= count >= SUSPECT_MAX;
    end
  end

  c_suspects_at_cap :
  cover property (suspect_end && suspects_full);

  // PROTOCOL ERRORS
  // A first symbol with last is left out, because it can be either error.
  c_protocol_last_early :
  cover property (evt_protocol && s_sym_valid && s_sym_last && !s_sym_first);
  c_protocol_last_missing :
  cover property (evt_protocol && s_sym_valid && !s_sym_last && !s_sym_first);
  c_protocol_first_in_sector :
  cover property (evt_protocol && s_sym_valid && s_sym_first && !s_sym_last);

  // OUTPUT
  c_overrun :
  cover property (evt_overrun);
  c_backpressure_slots_busy :
  cover property (m_axis_tvalid && !m_axis_tready && slot_busy == '1);

  // RESET IN EACH PHASE
  // The phase is that of the cycle before the first reset cycle.
  logic in_sector;
  logic rst_n_q;
  logic capture_q;
  logic decode_q;
  logic output_q;

  always_ff @(posedge clk) begin
    if (!rst_n || s_sym_abort) in_sector <= 1'b0;
    else if (s_sym_valid && s_sym_first) in_sector <= !s_sym_last;
    else if (s_sym_valid && s_sym_last) in_sector <= 1'b0;
    else if (evt_protocol) in_sector <= 1'b0;
  end

  always_ff @(posedge clk) begin
    rst_n_q   <= rst_n;
    capture_q <= in_sector;
    decode_q  <= decoding;
    output_q  <= m_axis_tvalid;
  end

  c_reset_in_capture :
  cover property (disable iff (1'b0) !rst_n && rst_n_q && capture_q);
  c_reset_in_decode :
  cover property (disable iff (1'b0) !rst_n && rst_n_q && decode_q);
  c_reset_in_output :
  cover property (disable iff (1'b0) !rst_n && rst_n_q && output_q);

endmodule

bind tcr_retry_top tcr_retry_cover_chk u_retry_cover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_sym_valid       (s_sym_valid),
    .s_sym_first       (s_sym_first),
    .s_sym_last        (s_sym_last),
    .s_sym_abort       (s_sym_abort),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .evt_overrun       (evt_overrun),
    .evt_protocol      (evt_protocol),
    .slot_busy         (slot_bus.busy),
    .slot_cfg          (slot_bus.cfg),
    .rank_list         (rank_bus.list),
    .decode_start      (wb_bus.decode_start),
    .decode_slot       (wb_bus.decode_slot),
    .decode_end        (wb_bus.decode_end),
    .write_done        (wb_bus.write_done),
    .crc_done          (wb_bus.crc_done),
    .crc_match         (wb_bus.crc_match),
    .trial_start       (u_sched.u_engine.start),
    .trial_done        (u_sched.u_engine.done),
    .trial_fixed       (u_sched.u_engine.fixed),
    .trial_accept      (u_sched.u_engine.accept),
    .trial_provisional (u_sched.u_engine.provisional),
    .trial_k           (u_sched.u_engine.erase_count),
    .trial_erase_pos   (u_sched.u_engine.erase_pos),
    .suspect_start     (u_sched.u_suspect.start),
    .suspect_done      (u_sched.u_suspect.done),
    .suspect_interleave(u_sched.u_suspect.interleave),
    .suspect_window    (u_sched.u_suspect.window),
    .suspect_source    (u_sched.u_suspect.source),
    .store_count       (u_sched.u_suspect.store_count),
    .store_index       (u_sched.u_suspect.store_index)
);
