// Decode scheduler of the retry decoder, one sector at a time.
module tcr_retry_sched
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          tcr_retry_rank_if.sched rank,
          tcr_retry_slot_if.sched slot,
          tcr_retry_wb_if.sched   wb,
          tcr_retry_evt_if.sched  evt
);

  localparam int unsigned DEG_W = $clog2(RS_PARITY + 1);
  localparam int unsigned ENTRY_W = $clog2(TABLE_ENTRIES + 1);
  localparam int unsigned QUEUE_W = $clog2(SLOTS + 1);

  typedef enum logic [4:0] {
    SCH_IDLE,
    SCH_BEGIN,
    SCH_ITERATION,
    SCH_TURN,
    SCH_ENTRY,
    SCH_SUSPECT,
    SCH_LAUNCH,
    SCH_TRIAL,
    SCH_NEXT,
    SCH_ITERATION_END,
    SCH_PASS_END,
    SCH_WRITE,
    SCH_CHECK,
    SCH_CRC,
    SCH_REMOVE,
    SCH_STATUS,
    SCH_END
  } sched_state_e;

  typedef enum logic [1:0] {
    IL_OPEN,
    IL_ACCEPTED,
    IL_PROVISIONAL
  } interleave_state_e;

  sched_state_e                               state;

  // COMPLETE SECTORS
  // Two slots, so at most two sectors wait, and they decode in completion order.
  logic         [  SLOTS-1:0][SLOT_IDX_W-1:0] queue;
  logic         [QUEUE_W-1:0]                 queued;
  logic                                       pop;

  assign pop = state == SCH_END;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= queued + QUEUE_W'(slot.complete) - QUEUE_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue[0] <= queue[1];
    end
    if (slot.complete) begin
      queue[SLOT_IDX_W'(queued-QUEUE_W'(pop))] <= slot.complete_slot;
    end
  end

  // SECTOR CONFIGURATION
  logic [   SLOT_IDX_W-1:0]                 decode_slot;
  logic [  ERASE_CNT_W-1:0]                 slack;  // 40 - M
  logic [      ENTRY_W-1:0]                 entries;
  logic [     WINDOW_W-1:0]                 window;
  logic [TABLE_ENTRIES-1:0][ TRIAL_K_W-1:0] table_k;
  logic [TABLE_ENTRIES-1:0]                 table_suspect;
  logic [  INTERLEAVES-1:0][CAND_CNT_W-1:0] cand_limit;
  logic [     MARGIN_W-1:0]                 margin;
  logic [      ENTRY_W-1:0]                 count;

  assign margin = slot.cfg[decode_slot].margin < MARGIN_W'(MARGIN_MIN) ? MARGIN_W'(MARGIN_MIN)
      : slot.cfg[decode_slot].margin;
  assign count = slot.cfg[decode_slot].count > TABLE_COUNT_W'(TABLE_ENTRIES) ? ENTRY_W'(TABLE_ENTRIES)
      : ENTRY_W'(slot.cfg[decode_slot].count);

  // The queue head is popped only at the decode end, so it names the slot in
  // decode throughout.
  assign decode_slot = queue[0];

  always_ff @(posedge clk) begin
    if (state == SCH_BEGIN) begin
      slack         <= ERASE_CNT_W'(RS_PARITY) - ERASE_CNT_W'(margin);
      entries       <= count;
      window        <= slot.cfg[decode_slot].window;
      table_k       <= slot.cfg[decode_slot].k;
      table_suspect <= slot.cfg[decode_slot].suspect;
      cand_limit    <= slot.cand_limit[decode_slot];
    end
  end

  // INTERLEAVE STATE
  interleave_state_e [INTERLEAVES-1:0] il_state;
  logic [INTERLEAVES-1:0] open;
  logic [INTERLEAVES-1:0] kept;  // accepted or provisional
  logic [INTERLEAVES-1:0] provisional;

  always_comb begin
    for (int u = 0; u < INTERLEAVES; u++) begin
      open[u]        = il_state[u] == IL_OPEN;
      kept[u]        = !open[u];
      provisional[u] = il_state[u] == IL_PROVISIONAL;
    end
  end

  // TURN
  logic [INTERLEAVE_W-1:0] turn;
  logic [     ENTRY_W-1:0] entry;
  logic                    first_pass;
  logic                    first_iteration;
  logic                    fixed_due;  // trial 0 of the turn not yet run
  logic                    order_ready;  // suspect order of the turn formed
  logic                    accepted_any;  // in this iteration

  // ENTRY DECODE
  logic [   TRIAL_K_W-1:0] entry_field;
  logic                    entry_suspect;
  logic [ ERASE_CNT_W-1:0] entry_k;
  logic                    entry_skip;
  logic                    entries_done;

  assign entry_field = table_k[entry[ENTRY_W-2:0]];
  assign entry_suspect = table_suspect[entry[ENTRY_W-2:0]];
  assign entry_k = entry_field == TRIAL_K_CAND ? ERASE_CNT_W'(cand_limit[turn]) : entry_field;
  assign entry_skip = entry_k > slack || (!entry_suspect && !first_iteration);
  assign entries_done = entry == entries;

  // TRIAL
  logic                                                   trial_start;
  logic [ ERASE_CNT_W-1:0]                                trial_k;
  logic                                                   trial_suspect;
  logic                                                   trial_fixed;
  logic [   ERASE_MAX-1:0][   RS_POS_W-1:0]               erase_pos;
  logic [STS_TRIALS_W-1:0]                                trials;
  logic [  STS_ITER_W-1:0]                                iterations;

  logic                                                   engine_done;
  logic                                                   engine_accept;
  logic                                                   engine_provisional;
  logic [       DEG_W-1:0]                                engine_count;
  logic [    CORR_MAX-1:0][   RS_POS_W-1:0]               engine_index;
  logic [    CORR_MAX-1:0][      SYM_W-1:0]               engine_value;

  // SUSPECT ORDER
  logic                                                   suspect_start;
  logic                                                   suspect_done;
  logic [    RANK_LEN-1:0][   RS_POS_W-1:0]               suspect_order;

  // ACCEPTED STORE
  logic [ INTERLEAVES-1:0][      DEG_W-1:0]               store_count;
  logic [ INTERLEAVES-1:0][   CORR_MAX-1:0][RS_POS_W-1:0] store_index;
  logic [ INTERLEAVES-1:0][   CORR_MAX-1:0][   SYM_W-1:0] store_value;
  logic [ INTERLEAVES-1:0][ERASE_CNT_W-1:0]               store_k;
  logic [ INTERLEAVES-1:0]                                by_table;
  logic [ INTERLEAVES-1:0]                                written;

  // WRITE JOBS
  logic                                                   job_start;
  logic [ INTERLEAVES-1:0]                                job_mask;
  logic                                                   job_busy;

  // VERDICT
  logic                                                   fail;

  // MAIN SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= SCH_IDLE;
      il_state        <= {INTERLEAVES{IL_OPEN}};
      turn            <= '0;
      entry           <= '0;
      first_pass      <= 1'b1;
      first_iteration <= 1'b1;
      fixed_due       <= 1'b0;
      order_ready     <= 1'b0;
      accepted_any    <= 1'b0;
      trial_start     <= 1'b0;
      suspect_start   <= 1'b0;
      job_start       <= 1'b0;
      trials          <= '0;
      iterations      <= '0;
      by_table        <= '0;
      written         <= '0;
      fail            <= 1'b0;
    end else begin
      trial_start   <= 1'b0;
      suspect_start <= 1'b0;
      job_start     <= 1'b0;
      case (state)
        SCH_IDLE: begin
          if (queued != '0) begin
            state <= SCH_BEGIN;
          end
        end

        SCH_BEGIN: begin
          il_state        <= {INTERLEAVES{IL_OPEN}};
          first_pass      <= 1'b1;
          first_iteration <= 1'b1;
          trials          <= '0;
          iterations      <= '0;
          by_table        <= '0;
          written         <= '0;
          fail            <= 1'b0;
          state           <= SCH_ITERATION;
        end

        SCH_ITERATION: begin
          iterations   <= iterations + STS_ITER_W'(1);
          turn         <= '0;
          accepted_any <= 1'b0;
          state        <= SCH_TURN;
        end

        SCH_TURN: begin
          entry       <= '0;
          fixed_due   <= first_pass && first_iteration;
          order_ready <= 1'b0;
          state       <= open[turn] ? SCH_ENTRY : SCH_NEXT;
        end

        SCH_ENTRY: begin
          if (fixed_due) begin
            trial_k       <= ERASE_CNT_W'(cand_limit[turn]);
            trial_suspect <= 1'b0;
            trial_fixed   <= 1'b1;
            state         <= SCH_LAUNCH;
          end else if (entries_done) begin
            state <= SCH_NEXT;
          end else if (entry_skip) begin
            entry <= entry + ENTRY_W'(1);
          end else if (entry_suspect && !order_ready) begin
            suspect_start <= 1'b1;
            state         <= SCH_SUSPECT;
          end else begin
            trial_k       <= entry_k;
            trial_suspect <= entry_suspect;
            trial_fixed   <= 1'b0;
            state         <= SCH_LAUNCH;
          end
        end

        SCH_SUSPECT: begin
          if (suspect_done) begin
            order_ready <= 1'b1;
            state       <= SCH_ENTRY;
          end
        end

        SCH_LAUNCH: begin
          trial_start <= 1'b1;
          trials      <= trials + STS_TRIALS_W'(1);
          state       <= SCH_TRIAL;
        end

        SCH_TRIAL: begin
          if (engine_done) begin
            if (engine_accept) begin
              il_state[turn] <= engine_provisional ? IL_PROVISIONAL : IL_ACCEPTED;
              by_table[turn] <= !trial_fixed;
              accepted_any   <= 1'b1;
              state          <= SCH_NEXT;
            end else begin
              state <= SCH_ENTRY;
              if (trial_fixed) begin
                fixed_due <= 1'b0;
              end else begin
                entry <= entry + ENTRY_W'(1);
              end
            end
          end
        end

        SCH_NEXT: begin
          turn  <= turn + INTERLEAVE_W'(1);
          state <= turn == INTERLEAVE_W'(INTERLEAVES - 1) ? SCH_ITERATION_END : SCH_TURN;
        end

        SCH_ITERATION_END: begin
          first_iteration <= 1'b0;
          state           <= open != '0 && accepted_any ? SCH_ITERATION : SCH_PASS_END;
        end

        // The corrections not yet in the slot are written, whether the pass
        // left an interleave open or not.
        SCH_PASS_END: begin
          job_start <= 1'b1;
          job_mask  <= kept & ~written;
          written   <= kept;
          state     <= SCH_WRITE;
        end

        SCH_WRITE: begin
          if (wb.write_done) begin
            if (open != '0) begin
              fail  <= 1'b1;
              state <= SCH_STATUS;
            end else begin
              state <= SCH_CHECK;
            end
          end
        end

        SCH_CHECK: begin
          state <= SCH_CRC;
        end

        SCH_CRC: begin
          if (wb.crc_done) begin
            if (wb.crc_match) begin
              state <= SCH_STATUS;
            end else if (first_pass && provisional != '0) begin
              job_start <= 1'b1;
              job_mask  <= provisional;
              written   <= written & ~provisional;
              state     <= SCH_REMOVE;
            end else begin
              fail  <= 1'b1;
              state <= SCH_STATUS;
            end
          end
        end

        SCH_REMOVE: begin
          if (wb.write_done) begin
            for (int u = 0; u < INTERLEAVES; u++) begin
              if (provisional[u]) begin
                il_state[u] <= IL_OPEN;
              end
            end
            first_pass      <= 1'b0;
            first_iteration <= 1'b1;
            state           <= SCH_ITERATION;
          end
        end

        SCH_STATUS: begin
          state <= SCH_END;
        end

        default: begin
          state <= SCH_IDLE;
        end
      endcase
    end
  end

  // ERASURE SET
  always_ff @(posedge clk) begin
    if (state == SCH_LAUNCH) begin
      erase_pos <= trial_suspect ? suspect_order : rank.list[decode_slot][turn];
    end
  end

  // ENGINE
  tcr_retry_engine #(
      .DEG_W(DEG_W)
  ) u_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (trial_start),
      .syn        (slot.syn[decode_slot][turn]),
      .erase_count(trial_k),
      .erase_pos  (erase_pos),
      .fixed      (trial_fixed),
      .slack      (slack),
      .done       (engine_done),
      .accept     (engine_accept),
      .provisional(engine_provisional),
      .corr_count (engine_count),
      .corr_index (engine_index),
      .corr_value (engine_value)
  );

  // SUSPECTS
  tcr_retry_suspect #(
      .DEG_W(DEG_W)
  ) u_suspect (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (suspect_start),
      .interleave (turn),
      .window     (window),
      .source     (kept),
      .store_count(store_count),
      .store_index(store_index),
      .rank       (rank.list[decode_slot][turn]),
      .done       (suspect_done),
      .order      (suspect_order)
  );

  // STORE UPDATE
  // A reopened interleave keeps its stale entries, which are ignored while it is open.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_count <= '0;
    end else if (state == SCH_TRIAL && engine_done && engine_accept) begin
      store_count[turn] <= engine_count;
    end
  end

  always_ff @(posedge clk) begin
    if (state == SCH_TRIAL && engine_done && engine_accept) begin
      store_index[turn] <= engine_index;
      store_value[turn] <= engine_value;
      store_k[turn]     <= trial_k;
    end
  end

  // CORRECTION STREAM
  // The output register takes the entry at the pointer whenever it is empty
  // or its entry is being taken, so the store read does not reach the port.
  logic [ INTERLEAVES-1:0] job_left;  // interleaves with entries still to load
  logic [INTERLEAVE_W-1:0] job_interleave;
  logic [       DEG_W-1:0] job_entry;
  logic                    job_empty;
  logic                    job_last_entry;
  logic                    job_last;
  logic                    job_load;
  logic [ INTERLEAVES-1:0] job_later;
  logic [ INTERLEAVES-1:0] job_filled;
  logic [ INTERLEAVES-1:0] job_rest;
  logic [    RS_POS_W-1:0] job_index;
  logic [       SYM_W-1:0] job_value;

  function automatic logic [INTERLEAVE_W-1:0] lowest_of(input logic [INTERLEAVES-1:0] mask);
    lowest_of = '0;
    for (int u = INTERLEAVES - 1; u >= 0; u--) begin
      if (mask[u]) begin
        lowest_of = INTERLEAVE_W'(u);
      end
    end
  endfunction

  always_comb begin
    for (int u = 0; u < INTERLEAVES; u++) begin
      job_filled[u] = job_mask[u] && store_count[u] != '0;
      job_later[u]  = job_left[u] && INTERLEAVE_W'(u) > job_interleave;
    end
  end

  always_comb begin
    job_index = '0;
    job_value = '0;
    for (int k = 0; k < CORR_MAX; k++) begin
      if (job_entry == DEG_W'(k)) begin
        job_index = store_index[job_interleave][k];
        job_value = store_value[job_interleave][k];
      end
    end
  end

  assign job_rest = job_left & ~(INTERLEAVES'(1) << job_interleave);
  assign job_last_entry = job_entry + DEG_W'(1) == store_count[job_interleave];
  assign job_last = job_empty || (job_last_entry && job_later == '0);
  assign job_load = job_busy && (!wb.corr_valid || wb.corr_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_busy      <= 1'b0;
      wb.corr_valid <= 1'b0;
    end else begin
      if (job_start) begin
        job_busy <= 1'b1;
      end else if (job_load && job_last) begin
        job_busy <= 1'b0;
      end
      if (job_load) begin
        wb.corr_valid <= 1'b1;
      end else if (wb.corr_ready) begin
        wb.corr_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      wb.corr_interleave <= job_interleave;
      wb.corr_index      <= job_empty ? '0 : job_index;
      wb.corr_value      <= job_empty ? '0 : job_value;
    end
  end

  // corr_end is low whenever corr_valid is, so a receiver that looks at it
  // alone does not see a job end twice.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb.corr_end <= 1'b0;
    end else if (job_load) begin
      wb.corr_end <= job_last;
    end else if (wb.corr_ready) begin
      wb.corr_end <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      job_left       <= job_filled;
      job_interleave <= lowest_of(job_filled);
      job_entry      <= '0;
      job_empty      <= job_filled == '0;
    end else if (job_load) begin
      if (job_last_entry) begin
        job_left       <= job_rest;
        job_interleave <= lowest_of(job_rest);
        job_entry      <= '0;
      end else begin
        job_entry <= job_entry + DEG_W'(1);
      end
    end
  end

  // STATUS
  logic [STS_COUNT_W-1:0] corrected;
  logic [    STS_K_W-1:0] k_total;

  always_comb begin
    corrected = '0;
    k_total   = '0;
    for (int u = 0; u < INTERLEAVES; u++) begin
      if (kept[u]) begin
        corrected = corrected + STS_COUNT_W'(store_count[u]);
        k_total   = k_total + STS_K_W'(store_k[u]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb.status <= '0;
    end else if (state == SCH_STATUS) begin
      wb.status.fail       <= fail;
      wb.status.recovered  <= !fail && (by_table & kept) != '0;
      wb.status.corrected  <= corrected;
      wb.status.k_total    <= k_total;
      wb.status.iterations <= iterations;
      wb.status.trials     <= trials;
    end
  end

  // DECODE HANDSHAKE
  assign wb.decode_start = state == SCH_BEGIN;
  assign wb.decode_slot  = decode_slot;
  assign wb.decode_end   = state == SCH_END;
  assign wb.crc_start    = state == SCH_CHECK;
  assign evt.decode_busy = state != SCH_IDLE;

endmodule
