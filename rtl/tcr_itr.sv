// Interpolated timing recovery with zero-phase start and a second-order timing loop.
module tcr_itr
  import tcr_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                 [LANES*ADC_W-1:0] adc_data,
    input logic                                   read_gate,
          tcr_snap_if.requester                   snap,
          tcr_syncpos_if.sink                     syncpos,
          tcr_cfg_if.unit                         cfg,
          tcr_ted_if.itr                          ted,
          tcr_sample_if.source                    out,
          tcr_lastref_if.source                   lastref,
          tcr_adapt_if.itr                        adapt
);

  localparam int unsigned START_W = $clog2(ITR_START_DELAY + 1);
  localparam int unsigned FALL_W = $clog2(FLUSH_CYCLES + 1);
  localparam int unsigned STEPS = LANES + 1;

  // The snapshot is read one cycle after its latest ready cycle, and the NCO
  // needs one more cycle for the omega multiples before the first ADC word.
  localparam int unsigned LOAD_CYCLE = RISE_REQ_DELAY + SNAP_LAT + 1;
  localparam int unsigned RUN_CYCLE = ITR_START_DELAY;

  // PIPELINE
  localparam int unsigned LANE_LATENCY = 5;  // NCO cycle to lane output
  localparam int unsigned HIT_LAG = 2;  // last-tap cycle to the last-bit check
  localparam int unsigned REF_STAGES = LAST_REF_DELAY - HIT_LAG;
  localparam int unsigned B2B_STAGES = B2B_REQ_DELAY - HIT_LAG;
  localparam int unsigned ACQ_START_LAG = 2;  // jump's last kick to the first acquisition word

  typedef enum logic [1:0] {
    ITR_IDLE,
    ITR_SNAP,       // waiting for the zone snapshot and the first ADC word
    ITR_RUN,
    ITR_ZONE_ERROR
  } itr_state_e;

  itr_state_e                                      state_q;
  logic                                            busy;
  logic                                            start;
  logic        [        START_W-1:0]               since_start_q;
  logic        [         FALL_W-1:0]               since_fall_q;
  logic                                            gate_ok;
  logic                                            gate_now;
  logic                                            last_cycle;
  logic                                            start_req_q;

  logic                                            nco_load;
  logic                                            nco_advance;
  logic        [   LANE_COUNT_W-1:0]               nco_count;
  logic        [          LANES-1:0][  LANE_W-1:0] nco_tap_base;
  logic        [          LANES-1:0][ PHASE_W-1:0] nco_phase;
  logic                                            nco_final;

  logic                                            group_valid_q;
  logic        [   LANE_COUNT_W-1:0]               group_count_q;
  logic                                            group_gate_q;
  logic                                            group_final_q;

  logic        [    LANES*ADC_W-1:0]               adc_q;
  logic        [    LANES*ADC_W-1:0]               adc_prev_q;
  logic        [        2*LANES-1:0][   ADC_W-1:0] window;
  logic        [          LANES-1:0][SAMPLE_W-1:0] lane_sample;

  logic signed [      NCO_POS_W-1:0]               step_mult          [STEPS];
  logic        [        OMEGA_W-1:0]               kick;
  logic        [        OMEGA_W-1:0]               freq;
  logic        [        OMEGA_W-1:0]               omega_q;
  logic                                            loop_on_q;
  logic        [   LOOP_SHIFT_W-1:0]               kp_acq_q;
  logic        [   LOOP_SHIFT_W-1:0]               ki_acq_q;
  logic        [   LOOP_SHIFT_W-1:0]               kp_track_q;
  logic        [   LOOP_SHIFT_W-1:0]               ki_track_q;
  logic        [      BIT_IDX_W-1:0]               group_first_q;
  logic                                            boundary_pending_q;
  logic                                            boundary_pass;
  logic                                            track_known_q;
  logic        [     WORD_IDX_W-1:0]               track_word_q;
  logic                                            track_pass;
  logic        [     WORD_IDX_W-1:0]               sector_first_q;
  logic                                            jump_owned_q;
  logic        [  ACQ_START_LAG-1:0]               end_line_q;
  logic                                            acq_started_q;
  logic                                            first_sector_q;
  logic        [   LOOP_SHIFT_W-1:0]               acq_ki;
  logic                                            acq_enable;
  logic                                            acq_valid;
  logic                                            acq_stop;
  logic signed [    LOOP_PROP_W-1:0]               acq_prop;
  logic signed [   LOOP_DELTA_W-1:0]               acq_delta;
  logic        [     WORD_IDX_W-1:0]               out_word_q;
  logic        [     WORD_IDX_W-1:0]               out_index;
  logic                                            detect;
  logic        [     WORD_IDX_W-1:0]               detect_word;
  logic                                            jump_valid;
  logic        [        OMEGA_W-1:0]               jump;
  logic                                            jump_taken;
  logic                                            jump_end;
  logic        [PATTERN_PHASE_W-1:0]               pattern;

  logic        [     WORD_IDX_W-1:0]               word_index;
  logic                                            word_planned;
  logic                                            sector_mark;

  logic                                            results_open;
  logic                                            found_open;
  logic                                            found_take;
  logic                                            track_take;
  logic                                            field_dropped;
  logic                                            last_pending_q;
  logic        [      BIT_IDX_W-1:0]               last_bit_q;
  logic                                            sector_pending_q;
  logic        [     WORD_IDX_W-1:0]               sector_word_q;
  logic        [      BIT_IDX_W-1:0]               bit_count_q;
  logic                                            counted_q;
  logic                                            counted_gate_q;
  logic                                            hit;
  logic        [     REF_STAGES-1:0]               ref_line_q;
  logic        [     B2B_STAGES-1:0]               b2b_line_q;

  logic                                            out_valid;
  logic        [          LANES-1:0][SAMPLE_W-1:0] out_sample;
  logic        [          LANES-1:0]               out_gate;
  logic                                            out_read_start;
  logic                                            out_sector_start;
  logic                                            out_read_end;
  logic                                            snap_req;
  logic                                            snap_active;

  // READ CONTROL
  assign busy       = state_q != ITR_IDLE;
  assign start      = ~busy & read_gate;
  assign gate_ok    = busy & (since_fall_q == '0);
  assign gate_now   = gate_ok & read_gate;
  assign last_cycle = since_fall_q == FALL_W'(FLUSH_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ITR_IDLE;
      since_start_q <= '0;
      since_fall_q  <= '0;
    end else if (start) begin
      state_q       <= ITR_SNAP;
      since_start_q <= START_W'(1);
      since_fall_q  <= '0;
    end else if (busy) begin
      if (last_cycle) begin
        state_q      <= ITR_IDLE;
        since_fall_q <= '0;
      end else begin
        if (!gate_now) begin
          since_fall_q <= since_fall_q + FALL_W'(1);
        end
        if (state_q == ITR_SNAP) begin
          since_start_q <= since_start_q + START_W'(1);
          if (snap.error) begin
            state_q <= ITR_ZONE_ERROR;
          end else if (since_start_q == START_W'(RUN_CYCLE - 1)) begin
            state_q <= ITR_RUN;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_req_q <= 1'b0;
    end else begin
      start_req_q <= start;
    end
  end

  // SNAPSHOT PORT
  // The back-to-back request needs the gate of its own cycle, so it is not registered.
  assign snap_req = start_req_q | (b2b_line_q[B2B_STAGES-1] & gate_now);
  assign snap_active = rst_n & (busy | read_gate);

  assign snap.req = snap_req;
  assign snap.active = snap_active;

  // NCO
  assign nco_load = (state_q == ITR_SNAP) & (since_start_q == START_W'(LOAD_CYCLE)) & ~snap.error;
  assign nco_advance = state_q == ITR_RUN;
  assign nco_final = nco_advance & last_cycle;

  tcr_itr_nco u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (nco_load),
      .start_phase(snap.data[F_START_PHASE+:NCO_FRAC_W]),
      .advance    (nco_advance),
      .step_mult  (step_mult),
      .kick       (kick),
      .count      (nco_count),
      .tap_base   (nco_tap_base),
      .phase      (nco_phase)
  );

  // LOOP FIELDS
  // The rate and the loop gains stay with the read, whatever zone a back-to-back
  // sector selects. A zone with kp_acq at zero reads with the loop off, as frozen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_on_q  <= 1'b0;
      omega_q    <= '0;
      kp_acq_q   <= '0;
      ki_acq_q   <= '0;
      kp_track_q <= '0;
      ki_track_q <= '0;
    end else if (nco_load) begin
      loop_on_q  <= snap.data[F_KP_ACQ+:LOOP_SHIFT_W] != '0;
      omega_q    <= snap.data[F_OMEGA+:OMEGA_W];
      kp_acq_q   <= snap.data[F_KP_ACQ+:LOOP_SHIFT_W];
      ki_acq_q   <= snap.data[F_KI_ACQ+:LOOP_SHIFT_W];
      kp_track_q <= snap.data[F_KP_TRK+:LOOP_SHIFT_W];
      ki_track_q <= snap.data[F_KI_TRK+:LOOP_SHIFT_W];
    end
  end

  // ACQUISITION WINDOW
  // Groups count from the first bit planned in them. Acquisition runs from the
  // second ADC word after the jump's last kick until the 2T pattern breaks, the
  // first tracking word or the next sector start, whichever comes first.
  // The sector boundary is noted from the registered group start, one cycle
  // after the NCO passes it, to keep the NCO's count off this path. The
  // acquisition window already closes on the same test in that cycle. The
  // boundary passes a group or two before the gearbox plans the sector's first
  // word, so it keeps a pending flag apart from sector_pending_q.
  //
  // A jump detected in the previous sector's last words can end after the
  // boundary, and must then start no acquisition. Its flag is set from its
  // own detection word when the loop takes it, three cycles after the
  // detection and before the next one, and a boundary clears the flag and
  // the end line.
  assign boundary_pass = boundary_pending_q && group_first_q >= {sector_word_q, LANE_W'(0)};
  assign track_pass = track_known_q && group_first_q >= {track_word_q, LANE_W'(0)};
  assign acq_enable = acq_started_q && !track_pass && !boundary_pass;

  // The group start adds the NCO's count to its three low bits only. The word
  // part steps by at most one, and its successor is kept in a register of its
  // own, so the count drives a mux and no carry chain.
  localparam int unsigned GROUP_WORD_W = BIT_IDX_W - LANE_W;

  logic [GROUP_WORD_W-1:0] group_word_plus_q;  // word part of group_first_q plus one
  logic [LANE_W:0] group_low_sum;

  assign group_low_sum = (LANE_W + 1)'(group_first_q[LANE_W-1:0]) + (LANE_W + 1)'(nco_count);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      group_first_q     <= '0;
      group_word_plus_q <= GROUP_WORD_W'(1);
    end else if (nco_advance) begin
      group_first_q[LANE_W-1:0] <= group_low_sum[LANE_W-1:0];
      if (group_low_sum[LANE_W]) begin
        group_first_q[BIT_IDX_W-1:LANE_W] <= group_word_plus_q;
        group_word_plus_q <= group_word_plus_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      boundary_pending_q <= 1'b0;
      track_known_q      <= 1'b0;
      track_word_q       <= '0;
      sector_first_q     <= '0;
      jump_owned_q       <= 1'b0;
      end_line_q         <= '0;
      acq_started_q      <= 1'b0;
      first_sector_q     <= 1'b1;
    end else begin
      if (boundary_pass) begin
        sector_first_q <= sector_word_q;
        jump_owned_q   <= 1'b0;
        end_line_q     <= '0;
      end else begin
        if (jump_taken) begin
          jump_owned_q <= detect_word >= sector_first_q;
        end
        end_line_q <= {end_line_q[ACQ_START_LAG-2:0], jump_end && jump_owned_q};
      end

      if (found_take) begin
        boundary_pending_q <= 1'b1;
      end else if (boundary_pass || field_dropped) begin
        boundary_pending_q <= 1'b0;
      end
      if (boundary_pass) begin
        track_known_q  <= 1'b0;
        acq_started_q  <= 1'b0;
        first_sector_q <= 1'b0;
      end else begin
        if (acq_stop) begin
          acq_started_q <= 1'b0;
        end
        if (track_take) begin
          track_known_q <= 1'b1;
          track_word_q  <= ted.track_word;
        end
        if (end_line_q[ACQ_START_LAG-1]) begin
          acq_started_q <= 1'b1;
        end
      end
    end
  end

  // ACQUISITION PHASE DETECTOR
  // Back-to-back sectors keep the frequency that tracking refined, so their
  // acquisition corrects the phase alone.
  assign acq_ki = first_sector_q ? ki_acq_q : '0;

  tcr_itr_acq u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .group_valid (nco_advance),
      .group_count (nco_count),
      .group_first (group_first_q[PATTERN_PHASE_W-1:0]),
      .group_enable(acq_enable),
      .tap_base    (nco_tap_base),
      .phase       (nco_phase),
      .window      (window),
      .pattern     (pattern),
      .kp          (kp_acq_q),
      .ki          (acq_ki),
      .acq_stop    (acq_stop),
      .acq_valid   (acq_valid),
      .acq_prop    (acq_prop),
      .acq_delta   (acq_delta)
  );

  // LOOP FILTER
  // The loop works one cycle ahead of the NCO, so in the flush's last cycle it
  // would serve an ADC word past the read. That word is frozen, and the errors
  // due in it are dropped.
  tcr_itr_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (nco_load),
      .omega       (snap.data[F_OMEGA+:OMEGA_W]),
      .freeze      (cfg.freeze_timing || !loop_on_q || state_q != ITR_RUN || last_cycle),
      .kp_track    (kp_track_q),
      .ki_track    (ki_track_q),
      .acq_valid   (acq_valid),
      .acq_prop    (acq_prop),
      .acq_delta   (acq_delta),
      .clear       (out_valid && out_read_start),
      .out_valid   (out_valid),
      .out_last    (out_read_end),
      .out_sector  (out_sector_start),
      .out_word    (out_index),
      .error_valid (ted.error_valid),
      .error_tag   (ted.error_tag),
      .error       (ted.error),
      .error_hold  (ted.error_hold),
      .count_before(group_count_q),
      .jump_valid  (jump_valid),
      .jump        (jump),
      .jump_taken  (jump_taken),
      .jump_end    (jump_end),
      .step_mult   (step_mult),
      .kick        (kick),
      .freq        (freq)
  );

  assign adapt.freq = freq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_count_q <= '0;
      group_gate_q  <= 1'b0;
      group_final_q <= 1'b0;
    end else begin
      group_valid_q <= nco_advance;
      group_count_q <= nco_count;
      group_gate_q  <= gate_now;
      group_final_q <= nco_final;
    end
  end

  // ADC WINDOW
  always_ff @(posedge clk) begin
    adc_q      <= adc_data;
    adc_prev_q <= adc_q;
  end

  assign window = {adc_q, adc_prev_q};

  // INTERPOLATOR LANES
  for (genvar j = 0; j < LANES; j++) begin : g_lane
    tcr_itr_lane u_lane (
        .clk     (clk),
        .tap_base(nco_tap_base[j]),
        .phase   (nco_phase[j]),
        .window  (window),
        .sample  (lane_sample[j])
    );
  end

  // GEARBOX
  tcr_itr_gearbox #(
      .PLAN_DELAY(LANE_LATENCY - 1)
  ) u_gearbox (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (start),
      .group_valid     (group_valid_q),
      .group_count     (group_count_q),
      .group_gate      (group_gate_q),
      .group_final     (group_final_q),
      .next_valid      (nco_advance),
      .next_count      (nco_count),
      .next_final      (nco_final),
      .sector_mark     (sector_mark),
      .word_index      (word_index),
      .word_planned    (word_planned),
      .sample          (lane_sample),
      .out_valid       (out_valid),
      .out_sample      (out_sample),
      .out_gate        (out_gate),
      .out_read_start  (out_read_start),
      .out_sector_start(out_sector_start),
      .out_read_end    (out_read_end)
  );

  // OUTPUT WORD INDEX
  assign out_index = out_read_start ? '0 : out_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_word_q <= '0;
    end else if (out_valid) begin
      out_word_q <= out_index + 1'b1;
    end
  end

  // 2T DETECTION AND ZERO-PHASE START
  tcr_itr_detect u_detect (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (start),
      .omega            (omega_q),
      .word_valid       (out_valid),
      .word_sample      (out_sample),
      .word_read_start  (out_read_start),
      .word_sector_start(out_sector_start),
      .word_index       (out_index),
      .detect           (detect),
      .detect_word      (detect_word),
      .jump_valid       (jump_valid),
      .jump             (jump),
      .pattern          (pattern)
  );

  assign ted.detect       = detect;
  assign ted.detect_word  = detect_word;

  assign out.valid        = out_valid;
  assign out.sample       = out_sample;
  assign out.gate         = out_gate;
  assign out.read_start   = out_read_start;
  assign out.sector_start = out_sector_start;
  assign out.read_end     = out_read_end;

  // SYNC RESULT
  // A mark or a qualification reported before this read planned
  // DET_READY_READ words belongs to the previous read, whose last words may
  // still be in the later units.
  assign results_open     = busy & (word_index >= WORD_IDX_W'(DET_READY_READ));
  assign found_open       = results_open & ~last_pending_q;
  assign found_take       = syncpos.found & found_open;
  assign track_take       = ted.track_set & results_open;

  // A field bit with its gate flag at 0 aborts the sector, and no sector
  // starts after it. The flag shows in the last bit's check at the latest,
  // which can be the cycle that plans the next sector's first word, so it
  // also masks that word's mark.
  assign field_dropped    = last_pending_q & counted_q & ~counted_gate_q;
  assign sector_mark      = sector_pending_q & ~field_dropped & (word_index == sector_word_q);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sector_pending_q <= 1'b0;
      sector_word_q    <= '0;
    end else if (found_take) begin
      sector_pending_q <= 1'b1;
      sector_word_q <= WORD_IDX_W'((syncpos.first_bit + BIT_IDX_W'(FIELD_BITS + LANES - 1)) >> LANE_W);
    end else if (field_dropped || (word_planned && sector_mark)) begin
      sector_pending_q <= 1'b0;
    end
  end

  // LAST DATA BIT
  // The bit count passes the last data bit one cycle after that bit's group
  // is planned, HIT_LAG cycles after its last-tap cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      bit_count_q <= '0;
    end else if (group_valid_q) begin
      bit_count_q <= bit_count_q + BIT_IDX_W'(group_count_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counted_q      <= 1'b0;
      counted_gate_q <= 1'b0;
    end else begin
      counted_q      <= group_valid_q;
      counted_gate_q <= group_gate_q;
    end
  end

  assign hit = last_pending_q & counted_q & (bit_count_q > last_bit_q);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      last_pending_q <= 1'b0;
      last_bit_q     <= '0;
    end else if (found_take) begin
      last_pending_q <= 1'b1;
      last_bit_q     <= syncpos.first_bit + BIT_IDX_W'(FIELD_BITS - 1);
    end else if (hit) begin
      last_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_line_q <= '0;
    end else begin
      ref_line_q <= {ref_line_q[REF_STAGES-2:0], hit & counted_gate_q};
    end
  end

  // The last bit of an aborted sector is still counted in the flush, and the
  // gate may be high again when its request would fall due, so a read start
  // clears the line.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      b2b_line_q <= '0;
    end else begin
      b2b_line_q <= {b2b_line_q[B2B_STAGES-2:0], hit};
    end
  end

  assign lastref.last_ref = ref_line_q[REF_STAGES-1];

endmodule
