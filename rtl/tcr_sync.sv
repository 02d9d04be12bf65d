// Preamble qualification, sync mark search and data field framing.
module tcr_sync
  import tcr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          tcr_snap_if.unit      snap,
          tcr_cfg_if.unit       cfg,
          tcr_det_if.sink       in,
          tcr_frame_if.source   out,
          tcr_syncpos_if.source syncpos,
          tcr_evt_if.sync       evt
);

  localparam int unsigned RUN_W = SYNC_QUAL_W;
  localparam int unsigned REMAINING_W = SYNC_LIMIT_W;  // also holds the field bits

  // A zone error seen this close to the end of a field, or this soon after a
  // back-to-back start, belongs to the back-to-back sector. Any other zone
  // error is for a read start, whose read emits no words, so it is ignored.
  localparam int unsigned ERROR_WINDOW_BITS = 512;
  localparam int unsigned ERROR_WINDOW_CYCLES = 32;
  localparam int unsigned ERROR_WAIT_W = $clog2(ERROR_WINDOW_CYCLES + 1);

  typedef logic [LANES-1:0] lanes_t;
  typedef logic [LANE_COUNT_W-1:0] pos_t;

  function automatic lanes_t from_lane(input pos_t start);
    return lanes_t'({LANES{1'b1}} << start);
  endfunction

  function automatic lanes_t below_lane(input pos_t count);
    return ~from_lane(count);
  endfunction

  // terms of a step that depend only on its start lane
  typedef struct packed {
    pos_t                             start;
    lanes_t                           open;
    logic [LANES-1:0][LANE_COUNT_W:0] span;   // lanes from the start up to lane i
    logic [REMAINING_W-1:0]           room;   // bits from the start to the end of the word
  } start_t;

  function automatic pos_t first_lane(input lanes_t lanes);
    pos_t lane;
    lane = pos_t'(LANES);
    for (int i = LANES - 1; i >= 0; i--) begin
      if (lanes[i]) lane = pos_t'(i);
    end
    return lane;
  endfunction

  // INPUT PIPELINE
  // Two stages line the word up with the correlator's distances.
  logic                              p1_valid;
  logic [LANES-1:0]                  p1_nrz;
  logic [LANES-1:0][      REL_W-1:0] p1_rel;
  logic [LANES-1:0]                  p1_gate;
  logic                              p1_ready;
  logic                              p1_read_start;
  logic                              p1_read_end;
  logic                              p2_valid;
  logic [LANES-1:0]                  p2_nrz;
  logic [LANES-1:0][      REL_W-1:0] p2_rel;
  logic [LANES-1:0]                  p2_gate;
  logic                              p2_ready;
  logic                              p2_read_start;
  logic                              p2_read_end;
  logic [LANES-1:0][SYNC_DIST_W-1:0] p2_dist;
  logic [LANES-1:0]                  p2_rule;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid      <= 1'b0;
      p1_gate       <= '0;
      p1_ready      <= 1'b0;
      p1_read_start <= 1'b0;
      p1_read_end   <= 1'b0;
      p2_valid      <= 1'b0;
      p2_gate       <= '0;
      p2_ready      <= 1'b0;
      p2_read_start <= 1'b0;
      p2_read_end   <= 1'b0;
    end else begin
      p1_valid      <= in.valid;
      p1_gate       <= in.gate;
      p1_ready      <= in.ready;
      p1_read_start <= in.read_start;
      p1_read_end   <= in.read_end;
      p2_valid      <= p1_valid;
      p2_gate       <= p1_gate;
      p2_ready      <= p1_ready;
      p2_read_start <= p1_read_start;
      p2_read_end   <= p1_read_end;
    end
  end

  always_ff @(posedge clk) begin
    p1_nrz <= in.nrz;
    p1_rel <= in.rel;
    p2_nrz <= p1_nrz;
    p2_rel <= p1_rel;
  end

  tcr_sync_corr u_corr (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in.valid),
      .in_read_start(in.read_start),
      .in_nrz       (in.nrz),
      .in_tent      (in.tent),
      .mark_dist    (p2_dist),
      .rule_ok      (p2_rule)
  );

  // STATE
  sync_state_e                    state_q;
  logic        [       RUN_W-1:0] run_q;
  logic        [ REMAINING_W-1:0] acq_remaining_q;
  logic        [ REMAINING_W-1:0] window_remaining_q;
  logic        [ REMAINING_W-1:0] field_remaining_q;
  logic                           first_pending_q;
  logic        [  WORD_IDX_W-1:0] next_word_q;
  logic                           zone_error_q;  // for the back-to-back sector
  logic        [ERROR_WAIT_W-1:0] error_wait_q;  // cycles left in the window
  logic                           field_full_q;  // field_remaining_q >= LANES
  logic                           field_ends_q;  // field_remaining_q <= LANES
  logic                           field_near_end_q;  // field_remaining_q <= ERROR_WINDOW_BITS
  start_t                         field_end_q;  // start_terms(field_remaining_q)

  sync_state_e                    state_d;
  logic        [       RUN_W-1:0] run_d;
  logic        [ REMAINING_W-1:0] acq_remaining_d;
  logic        [ REMAINING_W-1:0] window_remaining_d;
  logic        [ REMAINING_W-1:0] field_remaining_d;
  logic                           first_pending_d;
  logic        [  WORD_IDX_W-1:0] next_word_d;
  logic                           zone_error_d;
  logic        [ERROR_WAIT_W-1:0] error_wait_d;
  logic                           field_full_d;
  logic                           field_ends_d;
  logic                           field_near_end_d;
  start_t                         field_end_d;

  // word results
  lanes_t                         mask;
  logic                           field_first;
  logic                           field_last;
  logic                           field_abort;
  logic                           qualified;
  logic                           found;
  logic                           timeout;
  logic        [   BIT_IDX_W-1:0] first_bit;

  // ZONE ERROR ROUTING
  logic                           error_window_open;
  logic                           zone_error;

  assign error_window_open = (state_q == SYNC_DATA && field_near_end_q) ||
      (state_q == SYNC_ACQUIRE && error_wait_q != '0);
  assign zone_error = zone_error_q || (snap.error && error_window_open);

  // ACQUISITION AND SEARCH STEPS
  // Both steps are worked out for every start they can have in a word, from
  // registers and the word alone, and the word processing below only selects
  // among the results. Run in series, field end, qualification and mark
  // search do not fit in one cycle.
  typedef struct packed {
    logic                   qualified;
    logic                   timeout;
    lanes_t                 lane;       // qualification bit, one-hot
    logic [RUN_W-1:0]       run;
    logic [REMAINING_W-1:0] remaining;
  } acquire_t;

  typedef struct packed {
    logic                   found;
    logic                   timeout;
    pos_t                   lane;       // mark end bit
    logic [REMAINING_W-1:0] remaining;
  } search_t;

  function automatic start_t start_terms(input pos_t start);
    start_t terms;
    terms.start = start;
    terms.open  = from_lane(start);
    for (int i = 0; i < LANES; i++) begin
      terms.span[i] = (LANE_COUNT_W + 1)'(i + 1) - (LANE_COUNT_W + 1)'(start);
    end
    terms.room = REMAINING_W'(LANES) - REMAINING_W'(start);
    return terms;
  endfunction

  function automatic acquire_t acquire_step(input start_t from, input logic [RUN_W-1:0] run_in,
                                            input logic [REMAINING_W-1:0] remaining_in,
                                            input lanes_t rule, input logic ready,
                                            input logic [RUN_W-1:0] qual_len);
    lanes_t                    ok;
    lanes_t                    qual_lanes;
    logic     [       RUN_W:0] run_lane;
    logic     [LANE_COUNT_W:0] trail;
    logic                      all_ok;
    logic                      long_enough;
    logic                      short_enough;
    lanes_t                    needed;
    logic                      timeout_hit;
    pos_t                      timeout_lane;
    acquire_t                  result;

    ok         = rule & {LANES{ready}} & from.open;
    all_ok     = 1'b1;
    trail      = '0;
    run_lane   = '0;
    qual_lanes = '0;
    for (int i = 0; i < LANES; i++) begin
      all_ok = all_ok && (ok[i] || !from.open[i]);
      trail = ok[i] ? trail + 1'b1 : '0;
      run_lane = all_ok ? (RUN_W + 1)'(run_in) + (RUN_W + 1)'(from.span[i]) : (RUN_W + 1)'(trail);

      // Both run lengths are tested against qual_len without the trail count.
      // The carried run is compared with what the span leaves of qual_len, to
      // keep an adder off the path, and a trail in the word reaches qual_len
      // when the last qual_len lanes up to lane i are good.
      long_enough = (RUN_W + 1)'(from.span[i]) >= (RUN_W + 1)'(qual_len) ||
          run_in >= qual_len - RUN_W'(from.span[i]);
      for (int j = 0; j < LANES; j++) begin
        needed[j] = j <= i && RUN_W'(i - j) < qual_len;
      end
      short_enough  = qual_len <= RUN_W'(i + 1) && (ok | ~needed) == '1;
      qual_lanes[i] = from.open[i] && ready && (all_ok ? long_enough : short_enough);
    end
    timeout_hit  = remaining_in <= from.room;
    timeout_lane = from.start + pos_t'(remaining_in) - 1'b1;
    if (timeout_hit) begin
      qual_lanes = qual_lanes & below_lane(timeout_lane + 1'b1);
    end

    result = '{qualified: 1'b0, timeout: 1'b0, lane: '0, run: run_in, remaining: remaining_in};
    for (int i = LANES - 1; i >= 0; i--) begin
      if (qual_lanes[i]) result.lane = lanes_t'(1) << i;
    end
    if (qual_lanes != '0) begin
      result.qualified = 1'b1;
    end else if (timeout_hit) begin
      result.timeout = 1'b1;
    end else begin
      result.run = (run_lane > (RUN_W + 1)'({RUN_W{1'b1}})) ? '1 : run_lane[RUN_W-1:0];
      result.remaining = remaining_in - from.room;
    end
    return result;
  endfunction

  function automatic search_t search_step(
      input pos_t start, input logic [REMAINING_W-1:0] remaining_in,
      input logic [LANES-1:0][SYNC_DIST_W-1:0] mark_dist, input logic ready);
    lanes_t  allowed;
    lanes_t  hit;
    lanes_t  best;
    logic    timeout_hit;
    search_t result;

    timeout_hit = remaining_in <= REMAINING_W'(LANES) - REMAINING_W'(start);
    allowed = from_lane(start) & {LANES{ready}};
    if (timeout_hit) begin
      allowed = allowed & below_lane(start + pos_t'(remaining_in));
    end

    // smallest distance first, then the earliest lane
    best = '0;
    for (int d = SYNC_MAX_ERR; d >= 0; d--) begin
      for (int i = 0; i < LANES; i++) begin
        hit[i] = allowed[i] && mark_dist[i] == SYNC_DIST_W'(d);
      end
      if (hit != '0) best = hit;
    end

    result = '{found: 1'b0, timeout: 1'b0, lane: '0, remaining: remaining_in};
    if (best != '0) begin
      result.found = 1'b1;
      result.lane  = first_lane(best);
    end else if (timeout_hit) begin
      result.timeout = 1'b1;
    end else begin
      result.remaining = remaining_in - (REMAINING_W'(LANES) - REMAINING_W'(start));
    end
    return result;
  endfunction

  localparam start_t WORD_START = start_terms('0);

  logic     [REMAINING_W-1:0] acq_limit;
  acquire_t                   acq_word;  // from bit 0 of the word
  acquire_t                   acq_field_end;  // from the bit after the field
  search_t  [        LANES:0] search_from;  // entry s starts at bit s

  assign acq_limit = (cfg.acq_limit == '0) ? REMAINING_W'(1) : cfg.acq_limit;
  assign acq_word = acquire_step(
      WORD_START,
      p2_read_start ? '0 : run_q,
      p2_read_start ? acq_limit : acq_remaining_q,
      p2_rule,
      p2_ready,
      cfg.qual_len
  );
  // The word that ends a field carries that field's mask and flags, so the
  // lanes after the field are taken as not ready. No preamble qualifies and
  // no mark is found there, and only the acquisition limit counts down.
  assign acq_field_end = acquire_step(field_end_q, '0, acq_limit, p2_rule, 1'b0, cfg.qual_len);

  // Entry 0 goes on with the window left, the others begin after a
  // qualification in this word.
  assign search_from[0] = search_step('0, window_remaining_q, p2_dist, p2_ready);
  for (genvar s = 1; s <= LANES; s++) begin : g_search
    assign search_from[s] = search_step(pos_t'(s), cfg.search_window, p2_dist, p2_ready);
  end

  // WORD PROCESSING
  // A word can carry several steps (field end, qualification, mark), so the
  // phases below run in order on the lanes each one leaves.
  always_comb begin
    sync_state_e                  state;
    logic        [WORD_IDX_W-1:0] word;
    acquire_t                     acq;
    search_t                      search;
    sync_state_e                  after_qual;
    pos_t                         lane;

    state              = state_q;
    word               = next_word_q;
    acq                = acq_word;
    search             = search_from[0];
    run_d              = run_q;
    acq_remaining_d    = acq_remaining_q;
    window_remaining_d = window_remaining_q;
    field_remaining_d  = field_remaining_q;
    field_full_d       = field_full_q;
    field_ends_d       = field_ends_q;
    field_near_end_d   = field_near_end_q;
    first_pending_d    = first_pending_q;
    next_word_d        = next_word_q;
    zone_error_d       = zone_error;
    error_wait_d       = error_wait_q - ERROR_WAIT_W'(error_wait_q != '0);
    mask               = '0;
    field_first        = 1'b0;
    field_last         = 1'b0;
    field_abort        = 1'b0;
    qualified          = 1'b0;
    found              = 1'b0;
    timeout            = 1'b0;
    first_bit          = '0;
    lane               = '0;

    // zone error during acquisition
    if (state_q == SYNC_ACQUIRE && zone_error) begin
      state        = SYNC_WAIT_GATE_LOW;
      zone_error_d = 1'b0;
    end
    after_qual = state;

    if (p2_valid) begin
      // read start
      if (p2_read_start) begin
        word            = '0;
        zone_error_d    = 1'b0;
        error_wait_d    = '0;
        run_d           = '0;
        acq_remaining_d = acq_limit;
        state           = SYNC_ACQUIRE;
      end
      next_word_d = word + 1'b1;

      // data field
      if (state == SYNC_DATA) begin
        mask            = field_full_q ? '1 : ~field_end_q.open;
        field_first     = first_pending_q;
        first_pending_d = 1'b0;
        if ((mask & ~p2_gate) != '0) begin
          field_abort = 1'b1;
          state       = SYNC_WAIT_GATE_LOW;
        end else if (field_ends_q) begin
          field_last = 1'b1;
          if (zone_error) begin
            state        = SYNC_WAIT_GATE_LOW;
            zone_error_d = 1'b0;
          end else begin
            state        = SYNC_ACQUIRE;
            error_wait_d = ERROR_WAIT_W'(ERROR_WINDOW_CYCLES);
          end
        end else begin
          field_remaining_d = field_remaining_q - REMAINING_W'(LANES);
          field_full_d      = field_remaining_q >= REMAINING_W'(2 * LANES);
          field_ends_d      = field_remaining_q <= REMAINING_W'(2 * LANES);
          field_near_end_d  = field_remaining_q <= REMAINING_W'(ERROR_WINDOW_BITS + LANES);
        end
      end

      // preamble qualification
      if (state == SYNC_ACQUIRE) begin
        acq = field_last ? acq_field_end : acq_word;
        run_d = acq.run;
        acq_remaining_d = acq.remaining;
        if (acq.qualified) begin
          qualified          = 1'b1;
          window_remaining_d = cfg.search_window;
          state              = SYNC_SEARCH;
          search             = '0;
          for (int i = 0; i < LANES; i++) begin
            search = search | (search_from[i+1] & {$bits(search_t) {acq.lane[i]}});
          end
        end else if (acq.timeout) begin
          timeout = 1'b1;
          state   = SYNC_WAIT_GATE_LOW;
        end
      end
      after_qual = state;

      // mark search
      if (state == SYNC_SEARCH) begin
        window_remaining_d = search.remaining;
        if (search.found) begin
          lane  = search.lane;
          found = 1'b1;
          state = SYNC_DATA;
        end else if (search.timeout) begin
          timeout = 1'b1;
          state   = SYNC_WAIT_GATE_LOW;
        end
      end

      // field bits after the mark
      if (found) begin
        field_remaining_d = REMAINING_W'(FIELD_BITS + 1 - LANES) + REMAINING_W'(lane);
        field_full_d      = 1'b1;
        field_ends_d      = 1'b0;
        field_near_end_d  = 1'b0;
        if (lane == pos_t'(LANES - 1)) begin
          first_bit       = {next_word_d, LANE_W'(0)};
          first_pending_d = 1'b1;
        end else begin
          first_bit   = {word, lane[LANE_W-1:0] + 1'b1};
          mask        = from_lane(lane + 1'b1);
          field_first = 1'b1;
          // Gate flags never rise within a read, so a cleared flag after the mark shows in the
          // last lane. Testing that lane keeps the mark's lane off the path to the abort.
          if (!p2_gate[LANES-1]) begin
            field_abort = 1'b1;
            state       = SYNC_WAIT_GATE_LOW;
          end
        end
      end

      // read end
      // A field cut short by the read end is aborted so that its buffer slot is freed. A mark
      // in lane 7 of this word leaves its field start pending, which must not reach the next read.
      if (p2_read_end) begin
        if (state == SYNC_DATA) begin
          field_abort = 1'b1;
        end
        state           = SYNC_IDLE;
        zone_error_d    = 1'b0;
        first_pending_d = 1'b0;
      end
    end

    // The wait count stops when the word leaves ACQUIRE. After the qualification
    // step only the read end can still leave it, so the search stays off this path.
    state_d = state;
    if (after_qual != SYNC_ACQUIRE || (p2_valid && p2_read_end)) begin
      error_wait_d = '0;
    end
  end

  // The field-end step starts at the lane after the field. Its start terms are
  // registered from the next count because decoding them from field_remaining_q
  // in the same cycle as the qualification and search does not fit.
  assign field_end_d = start_terms(pos_t'(field_remaining_d));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q            <= SYNC_IDLE;
      run_q              <= '0;
      acq_remaining_q    <= '0;
      window_remaining_q <= '0;
      field_remaining_q  <= '0;
      first_pending_q    <= 1'b0;
      next_word_q        <= '0;
      zone_error_q       <= 1'b0;
      error_wait_q       <= '0;
      field_full_q       <= 1'b0;
      field_ends_q       <= 1'b1;
      field_near_end_q   <= 1'b1;
      field_end_q        <= start_terms('0);
    end else begin
      state_q            <= state_d;
      run_q              <= run_d;
      acq_remaining_q    <= acq_remaining_d;
      window_remaining_q <= window_remaining_d;
      field_remaining_q  <= field_remaining_d;
      first_pending_q    <= first_pending_d;
      next_word_q        <= next_word_d;
      zone_error_q       <= zone_error_d;
      error_wait_q       <= error_wait_d;
      field_full_q       <= field_full_d;
      field_ends_q       <= field_ends_d;
      field_near_end_q   <= field_near_end_d;
      field_end_q        <= field_end_d;
    end
  end

  // OUTPUT REGISTERS
  logic                              out_valid_q;
  logic   [    LANES-1:0]            out_nrz_q;
  logic   [    LANES-1:0][REL_W-1:0] out_rel_q;
  lanes_t                            out_mask_q;
  logic                              out_first_q;
  logic                              out_last_q;
  logic                              out_abort_q;
  logic                              qualified_q;
  logic                              found_q;
  logic                              timeout_q;
  logic   [BIT_IDX_W-1:0]            first_bit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_mask_q  <= '0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_abort_q <= 1'b0;
      qualified_q <= 1'b0;
      found_q     <= 1'b0;
      timeout_q   <= 1'b0;
      first_bit_q <= '0;
    end else begin
      out_valid_q <= p2_valid;
      out_mask_q  <= mask;
      out_first_q <= field_first;
      out_last_q  <= field_last;
      out_abort_q <= field_abort;
      qualified_q <= qualified;
      found_q     <= found;
      timeout_q   <= timeout;
      if (found) begin
        first_bit_q <= first_bit;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_nrz_q <= p2_nrz;
    out_rel_q <= p2_rel;
  end

  assign out.valid         = out_valid_q;
  assign out.nrz           = out_nrz_q;
  assign out.rel           = out_rel_q;
  assign out.data_mask     = out_mask_q;
  assign out.field_first   = out_first_q;
  assign out.field_last    = out_last_q;
  assign out.field_abort   = out_abort_q;

  assign syncpos.qualified = qualified_q;
  assign syncpos.found     = found_q;
  assign syncpos.first_bit = first_bit_q;

  assign evt.sync_found    = found_q;
  assign evt.sync_timeout  = timeout_q;
  assign evt.sector_end    = out_last_q;
  assign evt.abort         = out_abort_q;
  assign evt.sync_pos      = first_bit_q;
  assign evt.sync_state    = state_q;

endmodule
