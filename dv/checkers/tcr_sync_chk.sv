// Invariants of sync and framing, bound into tcr_sync.
module tcr_sync_chk
  import tcr_pkg::*;
#(
    parameter int unsigned ERROR_WINDOW_BITS   = 512,
    parameter int unsigned ERROR_WINDOW_CYCLES = 32,
    parameter int unsigned ERROR_WAIT_W        = 6
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            in_valid,
    input logic                                            word_valid,
    input logic                                            word_read_start,
    input logic                                            word_ready,
    input logic        [       LANES-1:0][SYNC_DIST_W-1:0] word_dist,
    input sync_state_e                                     state_q,
    input logic        [SYNC_LIMIT_W-1:0]                  field_remaining_q,
    input logic                                            field_full_q,
    input logic                                            field_ends_q,
    input logic                                            field_near_end_q,
    input logic                                            first_pending_q,
    input logic                                            zone_error,
    input logic                                            zone_error_q,
    input logic        [ERROR_WAIT_W-1:0]                  error_wait_q,
    input logic                                            found,
    input logic                                            qualified,
    input logic                                            out_valid,
    input logic        [       LANES-1:0]                  out_mask,
    input logic                                            out_first,
    input logic                                            out_last,
    input logic                                            out_abort,
    input logic                                            evt_found,
    input logic                                            evt_timeout,
    input logic                                            evt_sector_end,
    input logic                                            evt_abort,
    input logic        [   BIT_IDX_W-1:0]                  evt_sync_pos,
    input logic                                            pos_found,
    input logic        [   BIT_IDX_W-1:0]                  pos_first_bit
);

  localparam int unsigned WORD_LATENCY = 3;
  localparam int unsigned FIELD_COUNT_W = $clog2(FIELD_BITS + 1);

  // SECTOR TRACKING
  logic                     in_sector_q;
  logic                     in_field_q;
  logic [FIELD_COUNT_W-1:0] field_bits_q;
  logic [ LANE_COUNT_W-1:0] mask_bits;
  logic [FIELD_COUNT_W-1:0] field_bits;  // field bits up to this word

  assign mask_bits  = $countones(out_mask);
  assign field_bits = (out_first ? '0 : field_bits_q) + FIELD_COUNT_W'(mask_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_sector_q  <= 1'b0;
      in_field_q   <= 1'b0;
      field_bits_q <= '0;
    end else begin
      if (evt_found) begin
        in_sector_q <= !(evt_sector_end || evt_abort);
      end else if (evt_sector_end || evt_abort) begin
        in_sector_q <= 1'b0;
      end
      if (out_valid && out_first) begin
        in_field_q   <= !(out_last || out_abort);
        field_bits_q <= field_bits;
      end else if (out_valid && in_field_q) begin
        in_field_q   <= !(out_last || out_abort);
        field_bits_q <= field_bits;
      end
    end
  end

  // MARK DISTANCE
  function automatic logic any_match(input logic [LANES-1:0][SYNC_DIST_W-1:0] distance);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      hit = hit || distance[i] <= SYNC_DIST_W'(SYNC_MAX_ERR);
    end
    return hit;
  endfunction

  function automatic logic distance_in_range(input logic [LANES-1:0][SYNC_DIST_W-1:0] distance);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      ok = ok && distance[i] <= SYNC_DIST_W'(SYNC_MAX_ERR + 1);
    end
    return ok;
  endfunction

  a_distance_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> distance_in_range(word_dist))
  else $error("mark distance beyond its saturation value");

  a_found_within_errors :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> word_ready && any_match(word_dist))
  else $error("mark found with no lane within %0d errors", SYNC_MAX_ERR);

  // FOUND
  a_found_in_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      found |-> state_q == SYNC_SEARCH || qualified)
  else $error("mark found outside SEARCH");

  a_nothing_at_field_end :
  assert property (@(posedge clk) disable iff (!rst_n) qualified || found |-> state_q != SYNC_DATA)
  else $error("preamble qualified or mark found in the word that ends a field");

  a_one_field_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !(out_first && out_last))
  else $error("one word starts a field and ends another");

  a_one_found_per_sector :
  assert property (@(posedge clk) disable iff (!rst_n) evt_found |-> !in_sector_q)
  else $error("second mark found in one sector");

  a_sector_closed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_sector_end || evt_abort |-> in_sector_q || evt_found)
  else $error("sector end or abort without a found mark");

  a_found_pulses_agree :
  assert property (@(posedge clk) disable iff (!rst_n) pos_found == evt_found)
  else $error("syncpos.found and evt.sync_found differ");

  a_found_position_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) evt_found |-> pos_first_bit == evt_sync_pos)
  else $error("first_bit and sync_pos differ");

  // EVENTS
  a_end_or_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(evt_sector_end && evt_abort))
  else $error("sector end and abort together");

  a_found_or_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) !(evt_found && evt_timeout))
  else $error("found and timeout together");

  a_timeout_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_timeout |-> state_q inside {SYNC_WAIT_GATE_LOW, SYNC_IDLE})
  else $error("timeout did not wait for the read end");

  a_events_on_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_found || evt_timeout || evt_sector_end || evt_abort |-> out_valid)
  else $error("event without a framed word");

  // FRAMING
  a_words_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ##WORD_LATENCY out_valid == $past(
      in_valid, WORD_LATENCY
  ))
  else $error("framed word lost or added");

  a_marks_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_first || out_last || out_abort || out_mask != '0 |-> out_valid)
  else $error("framing mark on an empty cycle");

  a_last_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !(out_last && out_abort))
  else $error("field_last and field_abort together");

  a_mask_only_in_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_mask != '0 |-> out_first || in_field_q)
  else $error("data lanes outside a field");

  a_field_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_last |-> field_bits == FIELD_COUNT_W'(FIELD_BITS))
  else $error("field not %0d bits", FIELD_BITS);

  // STATE
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {SYNC_IDLE, SYNC_ACQUIRE, SYNC_SEARCH, SYNC_DATA, SYNC_WAIT_GATE_LOW})
  else $error("illegal sync state");

  a_field_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == SYNC_DATA |->
      field_remaining_q > '0 && field_remaining_q <= SYNC_LIMIT_W'(FIELD_BITS))
  else $error("field counter out of range");

  a_field_flags_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      field_full_q == (field_remaining_q >= SYNC_LIMIT_W'(LANES))
      && field_ends_q == (field_remaining_q <= SYNC_LIMIT_W'(LANES))
      && field_near_end_q == (field_remaining_q <= SYNC_LIMIT_W'(ERROR_WINDOW_BITS)))
  else $error("field flags do not match the field counter");

  // The field start of a mark in lane 7 waits for the next word, and a read end cancels it.
  a_first_pending_in_data :
  assert property (@(posedge clk) disable iff (!rst_n) first_pending_q |-> state_q == SYNC_DATA)
  else $error("field start pending outside DATA");

  a_read_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && word_read_start |-> state_q == SYNC_IDLE)
  else $error("read start before the previous read ended");

  // ZONE ERROR WINDOW
  logic [ERROR_WAIT_W-1:0] error_wait_last_q;
  logic                    zone_error_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_wait_last_q <= '0;
      zone_error_last_q <= 1'b0;
    end else begin
      error_wait_last_q <= error_wait_q;
      zone_error_last_q <= zone_error;
    end
  end

  a_error_wait_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_wait_q <= ERROR_WAIT_W'(ERROR_WINDOW_CYCLES))
  else $error("zone error wait count above %0d", ERROR_WINDOW_CYCLES);

  a_error_wait_in_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_wait_q != '0 |-> state_q == SYNC_ACQUIRE)
  else $error("zone error wait count running outside ACQUIRE");

  a_error_wait_counts_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_wait_last_q != '0 |-> error_wait_q == '0 || error_wait_q == error_wait_last_q - 1'b1)
  else $error("zone error wait count did not count down");

  a_error_wait_starts_at_sector_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      error_wait_last_q == '0 && error_wait_q != '0 |-> evt_sector_end
      && error_wait_q == ERROR_WAIT_W'(ERROR_WINDOW_CYCLES))
  else $error("zone error wait count started without a sector end");

  a_error_window_after_sector_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_sector_end |->
      (error_wait_q == ERROR_WAIT_W'(ERROR_WINDOW_CYCLES)) == (state_q == SYNC_ACQUIRE))
  else $error("back-to-back acquisition without its zone error window");

  a_zone_error_held_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      zone_error_q |-> state_q inside {SYNC_DATA, SYNC_WAIT_GATE_LOW})
  else $error("zone error held outside DATA and WAIT_GATE_LOW");

  a_zone_error_held_near_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      zone_error_q && state_q == SYNC_DATA |-> field_near_end_q)
  else $error("zone error held before the end of the field");

  a_zone_error_stops_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_sector_end && zone_error_last_q |-> state_q inside {SYNC_WAIT_GATE_LOW, SYNC_IDLE})
  else $error("sector after a zone error was searched");

endmodule

bind tcr_sync tcr_sync_chk #(
    .ERROR_WINDOW_BITS  (ERROR_WINDOW_BITS),
    .ERROR_WINDOW_CYCLES(ERROR_WINDOW_CYCLES),
    .ERROR_WAIT_W       (ERROR_WAIT_W)
) u_sync_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in.valid),
    .word_valid       (p2_valid),
    .word_read_start  (p2_read_start),
    .word_ready       (p2_ready),
    .word_dist        (p2_dist),
    .state_q          (state_q),
    .field_remaining_q(field_remaining_q),
    .field_full_q     (field_full_q),
    .field_ends_q     (field_ends_q),
    .field_near_end_q (field_near_end_q),
    .first_pending_q  (first_pending_q),
    .zone_error       (zone_error),
    .zone_error_q     (zone_error_q),
    .error_wait_q     (error_wait_q),
    .found            (found),
    .qualified        (qualified),
    .out_valid        (out.valid),
    .out_mask         (out.data_mask),
    .out_first        (out.field_first),
    .out_last         (out.field_last),
    .out_abort        (out.field_abort),
    .evt_found        (evt.sync_found),
    .evt_timeout      (evt.sync_timeout),
    .evt_sector_end   (evt.sector_end),
    .evt_abort        (evt.abort),
    .evt_sync_pos     (evt.sync_pos),
    .pos_found        (syncpos.found),
    .pos_first_bit    (syncpos.first_bit)
);
