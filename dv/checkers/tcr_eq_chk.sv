// Assertions on the equalizer, bound into every tcr_eq.
module tcr_eq_chk
  import tcr_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic [     LANES-1:0]                in_gate,
    input logic                                 in_read_start,
    input logic                                 in_sector_start,
    input logic                                 in_read_end,
    input logic                                 out_valid,
    input logic [     LANES-1:0][     EQ_W-1:0] out_z,
    input logic [     LANES-1:0][   TENT_W-1:0] out_tent,
    input logic [     LANES-1:0]                out_gate,
    input logic                                 out_read_start,
    input logic                                 out_sector_start,
    input logic                                 out_read_end,
    input logic                                 load_fields,
    // adaptation
    input logic                                 freeze_gain,
    input logic                                 freeze_dc,
    input logic                                 freeze_lms,
    input logic [   EQ_TAPS-1:0][EQ_COEF_W-1:0] taps,
    input logic [ EQ_GAIN_W-1:0]                gain,
    input logic [   EQ_DC_W-1:0]                dc,
    input logic                                 push,
    input logic                                 pop,
    input logic [           4:0]                fill,
    input logic [           7:0]                head_tag,
    input logic [WORD_IDX_W-1:0]                in_index,
    input logic                                 track_set,
    input logic                                 qual_word_valid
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

  // ADAPTATION
  localparam int unsigned ADAPT_LAG = 20;
  localparam int unsigned RESULT_DEPTH = 16;

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fill < 5'(RESULT_DEPTH) || pop)
  else $error("equalizer result queue overflow");

  // Every word from word 20 of a read on finds the result of its word minus 20 waiting.
  a_result_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_read_start && in_index >= WORD_IDX_W'(ADAPT_LAG) |->
      fill != '0 && head_tag == 8'(in_index - WORD_IDX_W'(ADAPT_LAG)))
  else $error("equalizer loop result of word %0d late", in_index - WORD_IDX_W'(ADAPT_LAG));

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

  a_qualification_word :
  assert property (@(posedge clk) disable iff (!rst_n) track_set |-> $past(qual_word_valid))
  else $error("qualification with no detector word three cycles before");

  // FIELDS
  a_change_over_apart :
  assert property (@(posedge clk) disable iff (!rst_n) load_fields |=> !load_fields [* 2])
  else $error("equalizer change-over words too close");

endmodule

bind tcr_eq tcr_eq_chk u_eq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in.valid),
    .in_gate         (in.gate),
    .in_read_start   (in.read_start),
    .in_sector_start (in.sector_start),
    .in_read_end     (in.read_end),
    .out_valid       (out.valid),
    .out_z           (out.z),
    .out_tent        (out.tent),
    .out_gate        (out.gate),
    .out_read_start  (out.read_start),
    .out_sector_start(out.sector_start),
    .out_read_end    (out.read_end),
    .load_fields     (load_fields),
    .freeze_gain     (freeze.gain),
    .freeze_dc       (freeze.dc),
    .freeze_lms      (freeze.lms),
    .taps            (adapt.tap),
    .gain            (adapt.gain),
    .dc              (adapt.dc),
    .push            (u_adapt.push),
    .pop             (u_adapt.pop),
    .fill            (u_adapt.fill_q),
    .head_tag        (u_adapt.head.tag),
    .in_index        (u_adapt.in_index),
    .track_set       (ted.track_set),
    .qual_word_valid (u_adapt.qual_valid_q[2])
);
