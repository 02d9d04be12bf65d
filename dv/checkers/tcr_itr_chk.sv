// Assertions of the timing recovery, bound into tcr_itr.
module tcr_itr_chk
  import tcr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic read_gate,
    // read control
    input logic busy,
    input logic start,
    input logic gate_ok,
    input logic gate_now,
    input logic zone_error,
    // snapshot
    input logic snap_req,
    input logic snap_active,
    input logic snap_ready,
    input logic start_req,
    // NCO
    input logic nco_load,
    input logic [OMEGA_W-1:0] omega,
    input logic nco_advance,
    input logic [LANE_COUNT_W-1:0] nco_count,
    input logic signed [NCO_POS_W-1:0] nco_first,
    input logic signed [NCO_POS_W-1:0] nco_step,
    input logic signed [NCO_POS_W-1:0] nco_mult[LANES+1],
    input logic [OMEGA_W-1:0] nco_kick,
    // loop
    input logic freeze,
    input logic loop_freeze,
    input logic signed [LOOP_OFFSET_W-1:0] integ,  // integrator offset
    input logic acq_valid,
    input logic use_error,
    input logic signed [LOOP_OFFSET_W-1:0] offset_low,
    input logic signed [LOOP_OFFSET_W-1:0] offset_high,
    input logic signed [LOOP_OFFSET_W-1:0] delta,
    input logic track_valid,
    input logic detect,
    input logic [WORD_IDX_W-1:0] detect_word,
    input logic jump_valid,
    input logic [OMEGA_W-1:0] jump,
    input logic jump_taken,
    input logic jump_end,
    input logic acq_started,
    input logic [OMEGA_W-1:0] read_omega,
    // tracking error queue
    input logic track_clear,
    input logic track_push,
    input logic track_pop,
    input logic [$clog2(TRACK_QUEUE_DEPTH):0] track_fill,
    input logic [$clog2(TRACK_QUEUE_DEPTH)-1:0] track_head_index,
    input logic [$clog2(TRACK_QUEUE_DEPTH)-1:0] track_tail_index,
    input logic [TED_TAG_W-1:0] track_head,  // tag of the entry at the head
    input logic [TED_TAG_W-1:0] track_due,
    input logic track_set,
    input logic [WORD_IDX_W-1:0] track_word,
    input logic track_known,
    input logic [BIT_IDX_W-1:0] group_first,
    input logic boundary_pending,
    // sync result and last bit
    input logic found,
    input logic sector_pending,
    input logic [WORD_IDX_W-1:0] sector_word,
    input logic [BIT_IDX_W-1:0] first_bit,
    input logic found_take,
    input logic last_pending,
    input logic [BIT_IDX_W-1:0] last_bit,
    input logic last_ref,
    // output word
    input logic out_valid,
    input logic [LANES-1:0] out_gate,
    input logic out_read_start,
    input logic out_sector_start,
    input logic out_read_end
);

  // NCO cycle of a group to its output word
  localparam int unsigned OUT_LATENCY = 6;
  localparam logic [LANE_COUNT_W-1:0] FULL_COUNT = LANE_COUNT_W'(LANES);
  // The first word of a read holds the bits ahead of its sample 4.
  localparam logic [LANE_COUNT_W-1:0] FIRST_COUNT = LANE_COUNT_W'(LANES / 2);
  localparam logic signed [NCO_POS_W-1:0] FIRST_MIN = -(NCO_POS_W'(LANES / 2) <<< NCO_FRAC_W);
  localparam logic [OMEGA_W+2:0] OMEGA_ONE = (OMEGA_W + 3)'(1) << NCO_FRAC_W;
  localparam logic signed [NCO_POS_W-1:0] STEP_MIN = NCO_POS_W'(1) <<< NCO_FRAC_W;
  localparam logic signed [NCO_POS_W-1:0] STEP_MAX = NCO_POS_W'(LOOP_STEP_MAX);
  localparam int unsigned FREEZE_SETTLE = 3;  // cycles a freeze takes to hold the step
  localparam int unsigned TRACK_PTR_W = $clog2(TRACK_QUEUE_DEPTH);
  localparam logic [TED_TAG_W-1:0] TAG_HALF = TED_TAG_W'(1) << (TED_TAG_W - 1);
  localparam int unsigned SUM_W = LOOP_OFFSET_W + 2;
  localparam int unsigned AGE_W = $clog2(B2B_REQ_DELAY + 1);
  localparam int unsigned ACQ_START_CYCLES = 3;  // jump end to the first acquisition cycle

  typedef struct packed {
    logic                 group;
    logic                 first;
    logic [BIT_IDX_W-1:0] bits;   // bits of the read through the group
  } line_t;

  logic  [  OMEGA_W+2:0] omega_wide;
  logic  [BIT_IDX_W-1:0] bits_after;
  logic                  last_group;
  line_t                 at_out;
  logic  [BIT_IDX_W-1:0] words_before;
  logic  [BIT_IDX_W-1:0] words_out;
  logic  [BIT_IDX_W-1:0] packed_bits;

  // bits_in_q counts the read's bits ahead of the group in the NCO
  logic                  first_group_q;
  logic  [BIT_IDX_W-1:0] bits_in_q;
  line_t                 line_q         [OUT_LATENCY];
  logic  [BIT_IDX_W-1:0] words_out_q;
  logic                  out_open_q;
  logic                  gate_dropped_q;
  logic                  last_gate_q;
  logic  [    AGE_W-1:0] start_age_q;

  // MODEL
  assign omega_wide = (OMEGA_W + 3)'(omega);
  assign bits_after = bits_in_q + BIT_IDX_W'(nco_count);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      first_group_q <= 1'b1;
      bits_in_q     <= '0;
    end else if (nco_advance) begin
      first_group_q <= 1'b0;
      bits_in_q     <= bits_after;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < OUT_LATENCY; s++) begin
        line_q[s] <= '0;
      end
    end else begin
      line_q[0] <= '{group: nco_advance, first: first_group_q, bits: bits_after};
      for (int s = 1; s < OUT_LATENCY; s++) begin
        line_q[s] <= line_q[s-1];
      end
    end
  end

  assign at_out       = line_q[OUT_LATENCY-1];
  assign words_before = at_out.first ? '0 : words_out_q;
  assign words_out    = words_before + BIT_IDX_W'(out_valid);
  assign packed_bits  = words_out << LANE_W;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_out_q <= '0;
    end else if (at_out.group) begin
      words_out_q <= words_out;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open_q     <= 1'b0;
      gate_dropped_q <= 1'b0;
    end else if (out_valid) begin
      out_open_q     <= ~out_read_end;
      gate_dropped_q <= ~out_gate[LANES-1];
    end
  end

  assign last_group = last_pending & nco_advance & (bits_in_q <= last_bit) & (last_bit < bits_after);

  // gate flag of the latest field's last data bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_gate_q <= 1'b0;
    end else if (last_group) begin
      last_gate_q <= gate_now;
    end
  end

  // cycles since the latest read start, held at B2B_REQ_DELAY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_age_q <= AGE_W'(B2B_REQ_DELAY);
    end else if (start) begin
      start_age_q <= '0;
    end else if (start_age_q != AGE_W'(B2B_REQ_DELAY)) begin
      start_age_q <= start_age_q + 1'b1;
    end
  end

  // READ CONTROL
  a_read_ends_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && gate_ok && !read_gate |-> ##1 busy [* FLUSH_CYCLES] ##1 !busy);

  a_active_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> snap_active);

  a_request_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> snap_req && start_req);

  a_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snap_req |=> !snap_req);

  a_no_run_after_zone_error :
  assert property (@(posedge clk) disable iff (!rst_n) zone_error |-> !nco_advance);

  // NCO
  a_snapshot_ready_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) nco_load |-> snap_ready);

  a_omega_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_load |-> omega_wide > OMEGA_ONE && (omega_wide << 3) - omega_wide < (OMEGA_ONE << 3));

  a_bits_per_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_advance && !first_group_q |-> nco_count inside {FULL_COUNT - 1'b1, FULL_COUNT});

  a_bits_first_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_advance && first_group_q |-> nco_count inside {FIRST_COUNT - 1'b1, FIRST_COUNT});

  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_advance && !first_group_q |->
      nco_first >= FIRST_MIN && nco_first < FIRST_MIN + $past(
      nco_step
  ) + NCO_POS_W'($past(
      nco_kick
  )));

  // TIMING LOOP
  a_step_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_advance |-> nco_step >= STEP_MIN && nco_step + NCO_POS_W'(nco_kick) <= STEP_MAX)
  else $error("timing step outside [1, 8/7)");

  for (genvar j = 0; j <= LANES; j++) begin : g_mult
    a_step_multiple :
    assert property (@(posedge clk) disable iff (!rst_n)
        nco_advance |-> nco_mult[j] == nco_step * NCO_POS_W'(j))
    else $error("step multiple %0d inconsistent", j);
  end

  a_jump_below_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n) jump_valid |-> jump < read_omega)
  else $error("zero-phase jump of a bit or more");

  // The zero-phase start takes three cycles from the detection to the jump
  // size. A read start on the way clears it.
  a_jump_after_detection :
  assert property (@(posedge clk) disable iff (!rst_n) detect && !start ##1 !start [* 2] |=> jump_valid)
  else $error("zero-phase jump not three cycles after the 2T detection");

  // The loop takes a jump's detection word three cycles after the detection,
  // so the next detection must come later. The detections of two sectors lie
  // four words apart at least.
  a_detections_apart :
  assert property (@(posedge clk) disable iff (!rst_n) detect |=> !detect [* 3])
  else $error("2T detections closer than four cycles");

  // ACQUISITION START
  // An acquisition takes only groups of its jump's own sector, so it must
  // never start from a jump whose detection word lies before the first word
  // of the sector the NCO is in.
  logic [WORD_IDX_W-1:0] nco_sector_q;  // first word of the NCO's sector
  logic [WORD_IDX_W-1:0] jump_word_q;  // detection word of the jump in the loop
  logic [WORD_IDX_W-1:0] end_word_q;  // detection word of the latest jump end
  logic                  acq_was_q;
  logic                  acq_start;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      nco_sector_q <= '0;
      jump_word_q  <= '0;
      end_word_q   <= '0;
      acq_was_q    <= 1'b0;
    end else begin
      if (boundary_pending && group_first >= {sector_word, LANE_W'(0)}) begin
        nco_sector_q <= sector_word;
      end
      if (jump_taken) begin
        jump_word_q <= detect_word;
      end
      if (jump_end) begin
        end_word_q <= jump_word_q;
      end
      acq_was_q <= acq_started;
    end
  end

  assign acq_start = acq_started && !acq_was_q;

  a_acquisition_after_jump :
  assert property (@(posedge clk) disable iff (!rst_n) acq_start |-> $past(
      jump_end, ACQ_START_CYCLES
  ))
  else $error("acquisition started with no jump end three cycles before");

  a_acquisition_own_sector :
  assert property (@(posedge clk) disable iff (!rst_n) acq_start |-> end_word_q >= nco_sector_q)
  else $error("acquisition started from the jump of word %0d of an earlier sector", end_word_q);

  // The integrator's offset must be the clamp of its whole sum.
  logic signed [        SUM_W-1:0] whole_sum;
  logic signed [LOOP_OFFSET_W-1:0] clamped_q;

  assign whole_sum = SUM_W'(integ) + SUM_W'(delta);

  always_ff @(posedge clk) begin
    if (whole_sum < SUM_W'(offset_low)) begin
      clamped_q <= offset_low;
    end else if (whole_sum > SUM_W'(offset_high)) begin
      clamped_q <= offset_high;
    end else begin
      clamped_q <= LOOP_OFFSET_W'(whole_sum);
    end
  end

  a_integrator_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) use_error && !nco_load && !$past(
      nco_load
  ) |=> integ == clamped_q)
  else $error("integrator offset differs from the clamp of its whole sum");

  a_errors_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(acq_valid && track_valid))
  else $error("acquisition and tracking errors in one ADC word");

  a_loop_only_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) !nco_advance |-> loop_freeze)
  else $error("timing loop open outside the ADC words of a read");

  a_freeze_no_kick :
  assert property (@(posedge clk) disable iff (!rst_n) freeze && !nco_load |=> nco_kick == '0)
  else $error("kick while frozen");

  a_freeze_holds_integrator :
  assert property (@(posedge clk) disable iff (!rst_n) freeze && !nco_load && !$past(
      nco_load
  ) |=> $stable(
      integ
  ))
  else $error("integrator moved while frozen");

  a_freeze_holds_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (freeze && !nco_load) [* FREEZE_SETTLE] |=> (freeze -> $stable(
      nco_step
  )))
  else $error("step moved while frozen");

  // The queue's head must never be older than the word now due, or it would wait forever.
  a_track_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_read_start && track_fill != '0 |->
      TED_TAG_W'(track_head - track_due) < TAG_HALF)
  else $error("tracking error of word tag %0d missed its word", track_head);

  // A qualification reported before the read's first ready word belongs to the previous read.
  a_track_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      track_known
  ) |-> bits_in_q >= BIT_IDX_W'(DET_READY_READ * LANES))
  else $error("tracking word %0d taken from the previous read", track_word);

  // The first tracking word must be known before acquisition reaches it.
  a_track_word_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_set |-> group_first < {track_word, LANE_W'(0)})
  else $error("tracking word %0d known too late", track_word);

  // The acquisition boundary passes no later than the gearbox plans the sector's first word.
  a_boundary_before_sector :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_pending |-> sector_pending);

  // TRACKING ERROR QUEUE
  // A slot is held from its push to its pop. A pop frees its slot before a
  // push in the same cycle takes it, because a full queue pushes into the
  // slot it pops.
  logic [TRACK_QUEUE_DEPTH-1:0] track_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n || track_clear) begin
      track_held_q <= '0;
    end else begin
      if (track_pop) begin
        track_held_q[track_head_index] <= 1'b0;
      end
      if (track_push) begin
        track_held_q[track_tail_index] <= 1'b1;
      end
    end
  end

  a_track_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n) track_fill == $countones(track_held_q))
  else $error("tracking queue fill %0d differs from its held slots", track_fill);

  a_track_fill_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_fill <= (TRACK_PTR_W + 1)'(TRACK_QUEUE_DEPTH));

  a_track_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_push |-> track_fill < (TRACK_PTR_W + 1)'(TRACK_QUEUE_DEPTH) || track_pop)
  else $error("tracking error queue overflow");

  a_track_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_pop |-> track_fill != '0 && track_held_q[track_head_index])
  else $error("tracking error queue read while empty");

  a_track_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_tail_index == track_head_index + TRACK_PTR_W'(track_fill))
  else $error("tracking queue head, tail and fill disagree");

  a_track_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_fill != '0 |-> track_held_q[track_head_index]);

  // GEARBOX
  // Every interpolated bit sits in an emitted word or in fewer than eight leftover bits.
  a_bits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_out.group |-> packed_bits <= at_out.bits && at_out.bits < packed_bits + BIT_IDX_W'(LANES));

  a_read_start_on_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_out.group |-> out_read_start == (out_valid && words_before == '0));

  a_words_only_on_groups :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> at_out.group);

  a_words_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_open_q != out_read_start);

  a_flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_read_start || out_sector_start || out_read_end |-> out_valid);

  a_read_start_is_sector_start :
  assert property (@(posedge clk) disable iff (!rst_n) out_read_start |-> out_sector_start);

  a_no_sector_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_sector_start && !out_read_start |-> last_gate_q)
  else $error("sector start after an aborted field");

  a_gate_never_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> ((out_gate & (out_gate + LANES'(1))) == '0) &&
                    (!gate_dropped_q || out_read_start || out_gate == '0));

  // SECTOR END
  a_found_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> !last_pending);

  a_found_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      found_take |-> first_bit + BIT_IDX_W'(FIELD_BITS - 1) >= bits_after);

  a_last_ref_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_group |-> ##LAST_REF_DELAY last_ref == $past(
      gate_now, LAST_REF_DELAY
  ));

  a_last_ref_pending :
  assert property (@(posedge clk) disable iff (!rst_n) last_ref |-> $past(
      last_group && gate_now, LAST_REF_DELAY
  ));

  // A read start before the request cycle cancels the request.
  a_b2b_request_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_group ##1 !start [* B2B_REQ_DELAY] |-> snap_req == gate_now);

  a_b2b_request_only :
  assert property (@(posedge clk) disable iff (!rst_n) snap_req && !start_req |-> $past(
      last_group, B2B_REQ_DELAY
  ) && gate_now && start_age_q >= AGE_W'(B2B_REQ_DELAY - 1));

  // FORMAL PROPERTIES
  // Copies of the gearbox proof. A model queue takes the lane outputs of each
  // group when the gearbox packs it, and every output word must be the next
  // eight samples of the read. Dotted names are looked up in the bound
  // tcr_itr.
  localparam int unsigned FV_GROUPS = 8;  // groups between the group stage and the pack
  localparam int unsigned FV_QUEUE = 2 * LANES;
  localparam int unsigned FV_QUIET = 6;  // read start to its first group, at least

  typedef struct packed {
    logic [LANE_COUNT_W-1:0] count;
    logic                    first;
    logic                    final_group;
  } fv_group_t;

  localparam int unsigned FV_GROUP_PTR_W = $clog2(FV_GROUPS);
  localparam int unsigned FV_FILL_W = $clog2(FV_QUEUE + 1);

  fv_group_t                        fv_group_q                                       [FV_GROUPS];
  logic        [FV_GROUP_PTR_W-1:0] fv_group_wr_q;
  logic        [FV_GROUP_PTR_W-1:0] fv_group_rd_q;
  logic                             fv_fresh_q;  // no group yet since the read start
  logic        [      SAMPLE_W-1:0] fv_queue_q                                       [ FV_QUEUE];
  logic        [     FV_FILL_W-1:0] fv_fill_q;
  logic                             fv_emit_q;
  logic        [      SAMPLE_W-1:0] fv_word_q                                        [    LANES];
  logic                             fv_final_q;
  logic                             fv_words_q;
  logic                             fv_ended_q;
  logic                             fv_armed_q;
  int unsigned                      fv_since_clear_q;

  always_ff @(posedge clk) begin
    automatic fv_group_t                group;
    automatic logic      [SAMPLE_W-1:0] queue [FV_QUEUE];
    automatic int                       fill;
    if (!rst_n) begin
      fv_group_wr_q    <= '0;
      fv_group_rd_q    <= '0;
      fv_fresh_q       <= 1'b0;
      fv_armed_q       <= 1'b0;
      fv_since_clear_q <= 0;
      fv_fill_q        <= '0;
      fv_emit_q        <= 1'b0;
      fv_final_q       <= 1'b0;
      fv_words_q       <= 1'b0;
      fv_ended_q       <= 1'b0;
    end else begin
      if (u_gearbox.clear) begin
        fv_fresh_q <= 1'b1;
      end else if (u_gearbox.group_valid) begin
        fv_fresh_q <= 1'b0;
      end
      if (u_gearbox.clear) begin
        fv_armed_q       <= 1'b1;
        fv_since_clear_q <= 0;
      end else begin
        if (u_gearbox.next_valid) begin
          fv_armed_q <= 1'b0;
        end
        if (fv_since_clear_q < FV_QUIET) begin
          fv_since_clear_q <= fv_since_clear_q + 1;
        end
      end
      if (u_gearbox.group_valid) begin
        fv_group_q[fv_group_wr_q] <= '{
            count: u_gearbox.group_count,
            first: fv_fresh_q,
            final_group: u_gearbox.group_final
        };
        fv_group_wr_q <= fv_group_wr_q + 1'b1;
      end

      fv_emit_q  <= 1'b0;
      fv_final_q <= 1'b0;
      if (u_gearbox.out_valid) begin
        fv_words_q <= 1'b1;
        if (u_gearbox.out_read_end) begin
          fv_ended_q <= 1'b1;
        end
      end
      if (u_gearbox.pack.group) begin
        group = fv_group_q[fv_group_rd_q];
        fv_group_rd_q <= fv_group_rd_q + 1'b1;
        queue = fv_queue_q;
        fill  = group.first ? 0 : int'(fv_fill_q);
        if (group.first) begin
          fv_words_q <= 1'b0;
          fv_ended_q <= 1'b0;
        end
        for (int i = 0; i < LANES; i++) begin
          if (i < int'(group.count)) begin
            queue[fill+i] = u_gearbox.sample[i];
          end
        end
        fill += int'(group.count);
        if (fill >= LANES) begin
          fv_emit_q <= 1'b1;
          for (int i = 0; i < LANES; i++) begin
            fv_word_q[i] <= queue[i];
          end
          for (int i = 0; i < FV_QUEUE - LANES; i++) begin
            queue[i] = queue[i+LANES];
          end
          fill -= LANES;
        end
        fv_queue_q <= queue;
        fv_fill_q  <= FV_FILL_W'(fill);
        fv_final_q <= group.final_group;
      end
    end
  end

  a_fv_gearbox_words :
  assert property (@(posedge clk) disable iff (!rst_n) u_gearbox.out_valid == fv_emit_q)
  else $error("gearbox word count differs from the samples packed");

  for (genvar i = 0; i < LANES; i++) begin : g_fv_lane
    a_fv_gearbox_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        fv_emit_q |-> u_gearbox.out_sample[i] == fv_word_q[i])
    else $error("gearbox lane %0d out of order, lost or repeated", i);
  end

  a_fv_gearbox_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) fv_ended_q |-> !u_gearbox.out_valid)
  else $error("gearbox word after the read end");

  a_fv_gearbox_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      fv_final_q |-> !(fv_words_q || u_gearbox.out_valid) || fv_ended_q
      || (u_gearbox.out_valid && u_gearbox.out_read_end))
  else $error("read end not on the last word of the read");

  // inputs the proof assumes
  a_fv_gearbox_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_gearbox.group_valid |->
      u_gearbox.group_count inside {FIRST_COUNT - 1'b1, FIRST_COUNT, FULL_COUNT - 1'b1, FULL_COUNT})
  else $error("gearbox group of %0d bits", u_gearbox.group_count);

  a_fv_gearbox_start :
  assert property (@(posedge clk) disable iff (!rst_n) u_gearbox.clear |-> !u_gearbox.next_valid)
  else $error("read start with a group in the NCO");

  a_fv_gearbox_first_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_gearbox.next_valid && fv_armed_q |-> fv_since_clear_q >= FV_QUIET)
  else $error("first group %0d cycles after the read start", fv_since_clear_q);

endmodule

bind tcr_itr tcr_itr_chk u_itr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .read_gate       (read_gate),
    .busy            (busy),
    .start           (start),
    .gate_ok         (gate_ok),
    .gate_now        (gate_now),
    .zone_error      (state_q == ITR_ZONE_ERROR),
    .snap_req        (snap_req),
    .snap_active     (snap_active),
    .snap_ready      (snap.ready),
    .start_req       (start_req_q),
    .nco_load        (nco_load),
    .omega           (snap.data[tcr_pkg::F_OMEGA+:tcr_pkg::OMEGA_W]),
    .nco_advance     (nco_advance),
    .nco_count       (nco_count),
    .nco_first       (u_nco.first_q),
    .nco_step        (u_nco.step_mult[1]),
    .nco_mult        (u_nco.step_mult),
    .nco_kick        (u_nco.kick),
    .freeze          (cfg.freeze_timing),
    .loop_freeze     (u_loop.freeze),
    .integ           (u_loop.offset_q),
    .acq_valid       (acq_valid),
    .use_error       (u_loop.use_error),
    .offset_low      (u_loop.offset_low_q),
    .offset_high     (u_loop.offset_high_q),
    .delta           (u_loop.delta_in),
    .track_valid     (u_loop.track_valid_q),
    .detect          (detect),
    .detect_word     (detect_word),
    .jump_valid      (jump_valid),
    .jump            (jump),
    .jump_taken      (u_loop.jump_first),
    .jump_end        (jump_end),
    .acq_started     (acq_started_q),
    .read_omega      (omega_q),
    .track_clear     (u_loop.clear),
    .track_push      (u_loop.push),
    .track_pop       (u_loop.pop),
    .track_fill      (u_loop.fill_q),
    .track_head_index(u_loop.head_q),
    .track_tail_index(u_loop.tail_q),
    .track_head      (u_loop.fifo_q[u_loop.head_q].tag),
    .track_due       (u_loop.due_tag),
    .track_set       (ted.track_set),
    .track_word      (ted.track_word),
    .track_known     (track_known_q),
    .group_first     (group_first_q),
    .boundary_pending(boundary_pending_q),
    .found           (syncpos.found),
    .sector_pending  (sector_pending_q),
    .sector_word     (sector_word_q),
    .first_bit       (syncpos.first_bit),
    .found_take      (found_take),
    .last_pending    (last_pending_q),
    .last_bit        (last_bit_q),
    .last_ref        (lastref.last_ref),
    .out_valid       (out_valid),
    .out_gate        (out_gate),
    .out_read_start  (out_read_start),
    .out_sector_start(out_sector_start),
    .out_read_end    (out_read_end)
);
