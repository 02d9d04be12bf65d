// Assertions on the equalizer, bound into every tcr_eq.
module tcr_eq_chk
  import tcr_pkg::*;
#(
    localparam int unsigned PTR_W = $clog2(EQ_RESULT_DEPTH)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic [      LANES-1:0]                in_gate,
    input logic                                  in_read_start,
    input logic                                  in_sector_start,
    input logic                                  in_read_end,
    input logic                                  out_valid,
    input logic [      LANES-1:0][     EQ_W-1:0] out_z,
    input logic [      LANES-1:0][   TENT_W-1:0] out_tent,
    input logic [      LANES-1:0]                out_gate,
    input logic                                  out_read_start,
    input logic                                  out_sector_start,
    input logic                                  out_read_end,
    input logic                                  load_fields,
    // adaptation
    input logic                                  freeze_gain,
    input logic                                  freeze_dc,
    input logic                                  freeze_lms,
    input logic [    EQ_TAPS-1:0][EQ_COEF_W-1:0] taps,
    input logic [  EQ_GAIN_W-1:0]                gain,
    input logic [    EQ_DC_W-1:0]                dc,
    input logic [ WORD_IDX_W-1:0]                in_index,
    input logic [ WORD_IDX_W-1:0]                out_index,
    input logic                                  det_valid,
    input logic [ WORD_IDX_W-1:0]                det_index,
    // 2T detection
    input logic                                  detect,
    input logic [ WORD_IDX_W-1:0]                detect_word,
    input logic                                  detected,
    input logic [ WORD_IDX_W-1:0]                detected_word,
    // result queue
    input logic                                  push,
    input logic [  TED_TAG_W-1:0]                push_tag,
    input logic                                  pop,
    input logic [      PTR_W-1:0]                head,
    input logic [      PTR_W-1:0]                tail,
    input logic [        PTR_W:0]                fill,
    input logic [  TED_TAG_W-1:0]                head_tag,
    input logic                                  head_matches_entry,
    // tracking
    input logic                                  qualified,
    input logic                                  qual_word_valid,
    input logic                                  track_set,
    input logic [ WORD_IDX_W-1:0]                track_word,
    input logic                                  error_valid,
    input logic [  TED_TAG_W-1:0]                error_tag,
    input logic [TED_ERROR_W-1:0]                error,
    input logic                                  error_hold
);

  localparam int unsigned LATENCY = 4;  // clocks from a word in to the same word out
  localparam int unsigned COUNT_W = 32;

  // WORD COUNTS
  logic [COUNT_W-1:0] words_in;
  logic [COUNT_W-1:0] words_out;
  logic [COUNT_W-1:0] words_in_at_end;  // words in up to and including the last read_end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_in        <= '0;
      words_out       <= '0;
      words_in_at_end <= '0;
    end else begin
      if (in_valid) begin
        words_in <= words_in + 1'b1;
      end
      if (in_valid && in_read_end) begin
        words_in_at_end <= words_in + 1'b1;
      end
      if (out_valid) begin
        words_out <= words_out + 1'b1;
      end
    end
  end

  // STREAM
  a_latency_in :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("equalizer word lost");

  a_latency_out :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY))
  else $error("equalizer word out of nothing");

  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      {out_gate, out_read_start, out_sector_start, out_read_end}
      == $past(
      {in_gate, in_read_start, in_sector_start, in_read_end}, LATENCY
  ))
  else $error("equalizer sideband out of order");

  a_read_words :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_read_end |->
      words_out + 1'b1 == words_in_at_end)
  else $error("equalizer words out differ from words in at the read end");

  // OUTPUT VALUES
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_z, out_tent, out_gate, out_read_start, out_sector_start, out_read_end}
  ))
  else $error("equalizer output unknown");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_tent_code :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
        out_tent[lane] inside {TENT_ZERO, TENT_POS, TENT_NEG})
    else $error("equalizer tentative code illegal on lane %0d", lane);

    a_tent_sign :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
        (out_tent[lane] != TENT_POS || !out_z[lane][EQ_W-1] && out_z[lane] != '0)
        && (out_tent[lane] != TENT_NEG || out_z[lane][EQ_W-1]))
    else $error("equalizer tentative decision against the sign on lane %0d", lane);
  end

  // WORD SLOTS
  localparam int unsigned SLOT_W = $clog2(EQ_WORD_SLOTS);

  logic [WORD_IDX_W-1:0] sign_word[EQ_WORD_SLOTS];  // word whose input signs a slot holds
  logic [WORD_IDX_W-1:0] z_word[EQ_WORD_SLOTS];  // word whose equalized samples a slot holds
  logic [EQ_WORD_SLOTS-1:0] sign_written;
  logic [EQ_WORD_SLOTS-1:0] z_written;
  logic [SLOT_W-1:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sign_written <= '0;
      z_written    <= '0;
    end else begin
      if (in_valid) begin
        sign_written[in_index[SLOT_W-1:0]] <= 1'b1;
        sign_word[in_index[SLOT_W-1:0]]    <= in_index;
      end
      if (out_valid) begin
        z_written[out_index[SLOT_W-1:0]] <= 1'b1;
        z_word[out_index[SLOT_W-1:0]]    <= out_index;
      end
    end
  end

  assign slot = det_index[SLOT_W-1:0];

  // A detector word reads the equalized samples of its own word and the input
  // signs of its own word and the two before.
  a_z_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |->
      z_written[slot] && z_word[slot] == det_index)
  else $error("equalized samples of word %0d overwritten or not yet written", det_index);

  a_sign_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |->
      sign_written[slot] && sign_word[slot] == det_index
      && (det_index == '0 || sign_word[slot-SLOT_W'(1)] == det_index - 1'b1)
      && (det_index < WORD_IDX_W'(2) || sign_word[slot-SLOT_W'(2)] == det_index - WORD_IDX_W'(2)))
  else $error("input signs of word %0d or the two before overwritten", det_index);

  // RESULT QUEUE
  logic [TED_TAG_W-1:0] next_tag;  // tag of the next result of the read

  always_ff @(posedge clk) begin
    if (!rst_n || (in_valid && in_read_start)) begin
      next_tag <= '0;
    end else if (push) begin
      next_tag <= next_tag + 1'b1;
    end
  end

  a_result_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill <= (PTR_W + 1)'(EQ_RESULT_DEPTH) && PTR_W'(fill) == tail - head)
  else $error("equalizer result queue fill %0d against head %0d and tail %0d", fill, head, tail);

  a_result_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> fill < (PTR_W + 1)'(EQ_RESULT_DEPTH))
  else $error("equalizer result pushed into a full queue");

  a_result_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> fill != '0)
  else $error("equalizer result popped from an empty queue");

  a_result_head :
  assert property (@(posedge clk) disable iff (!rst_n) fill != '0 |-> head_matches_entry)
  else $error("equalizer result head register differs from the queue entry");

  // Results of the previous read must not reach the queue after a read start.
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !(in_valid && in_read_start) |-> push_tag == next_tag)
  else $error("equalizer result %0d pushed out of order, %0d expected", push_tag, next_tag);

  // Every word from word 20 of a read on finds the result of its word minus 20 waiting.
  a_result_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_read_start && in_index >= WORD_IDX_W'(EQ_ADAPT_LAG) |->
      fill != '0 && head_tag == TED_TAG_W'(in_index - WORD_IDX_W'(EQ_ADAPT_LAG)))
  else $error("equalizer loop result of word %0d late", in_index - WORD_IDX_W'(EQ_ADAPT_LAG));

  // ADAPTATION
  a_freeze_taps :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_lms && !load_fields |=> $stable(taps))
  else $error("taps moved with LMS frozen");

  a_freeze_gain :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_gain && !load_fields |=> $stable(
      gain
  ))
  else $error("gain moved while frozen");

  a_freeze_dc :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_dc && !load_fields |=> $stable(dc))
  else $error("DC offset moved while frozen");

  // 2T DETECTION
  logic [WORD_IDX_W-1:0] sector_word_q;  // start word of the entering word's sector

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_word_q <= '0;
    end else if (in_valid && in_sector_start) begin
      sector_word_q <= in_index;
    end
  end

  a_detection_in_sector :
  assert property (@(posedge clk) disable iff (!rst_n) detected |-> detected_word >= sector_word_q)
  else $error("equalizer holds detection word %0d of an earlier sector", detected_word);

  a_detection_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect && detect_word >= sector_word_q && !(in_valid && in_sector_start) |=>
      detected && detected_word == $past(
      detect_word
  ))
  else $error("equalizer missed the detection at word %0d", $past(detect_word));

  // TRACKING
  a_qualification_word :
  assert property (@(posedge clk) disable iff (!rst_n) qualified |-> qual_word_valid)
  else $error("qualification with no detector word three cycles before");

  a_track_known :
  assert property (@(posedge clk) disable iff (!rst_n) track_set |-> !$isunknown(track_word))
  else $error("tracking start word unknown");

  a_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> !$isunknown(
      {error_tag, error, error_hold}
  ))
  else $error("tracking error unknown");

  // FIELDS
  a_change_over_apart :
  assert property (@(posedge clk) disable iff (!rst_n) load_fields |=> !load_fields [* 2])
  else $error("equalizer change-over words too close");

endmodule

bind tcr_eq tcr_eq_chk u_eq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in.valid),
    .in_gate           (in.gate),
    .in_read_start     (in.read_start),
    .in_sector_start   (in.sector_start),
    .in_read_end       (in.read_end),
    .out_valid         (out.valid),
    .out_z             (out.z),
    .out_tent          (out.tent),
    .out_gate          (out.gate),
    .out_read_start    (out.read_start),
    .out_sector_start  (out.sector_start),
    .out_read_end      (out.read_end),
    .load_fields       (load_fields),
    .freeze_gain       (freeze.gain),
    .freeze_dc         (freeze.dc),
    .freeze_lms        (freeze.lms),
    .taps              (adapt.tap),
    .gain              (adapt.gain),
    .dc                (adapt.dc),
    .in_index          (u_adapt.in_index),
    .out_index         (u_adapt.out_index),
    .det_valid         (det.valid),
    .det_index         (u_adapt.det_index),
    .detect            (ted.detect),
    .detect_word       (ted.detect_word),
    .detected          (u_adapt.detected_q),
    .detected_word     (u_adapt.detect_word_q),
    .push              (u_adapt.push),
    .push_tag          (u_adapt.c_result.tag),
    .pop               (u_adapt.pop),
    .head              (u_adapt.head_q),
    .tail              (u_adapt.tail_q),
    .fill              (u_adapt.fill_q),
    .head_tag          (u_adapt.head.tag),
    // Results of a read's first words carry unknown input signs, hence the ===.
    .head_matches_entry(u_adapt.head === u_adapt.queue_q[u_adapt.head_q]),
    .qualified         (syncpos.qualified),
    .qual_word_valid   (u_adapt.qual_valid_q[u_adapt.QUAL_LAG-1]),
    .track_set         (ted.track_set),
    .track_word        (ted.track_word),
    .error_valid       (ted.error_valid),
    .error_tag         (ted.error_tag),
    .error             (ted.error),
    .error_hold        (ted.error_hold)
);
