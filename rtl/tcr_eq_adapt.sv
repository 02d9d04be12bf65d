// Error terms of the equalizer's gain, DC and LMS loops and of the tracking phase detector.
module tcr_eq_adapt
  import tcr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // equalizer input words
    input logic in_valid,
    input logic [LANES-1:0][SAMPLE_W-1:0] in_sample,
    input logic in_read_start,
    input logic in_sector_start,
    input logic in_read_end,
    input logic in_change,  // change-over word
    // equalizer output words
    input logic out_valid,
    input logic [LANES-1:0][EQ_W-1:0] out_z,
    input logic out_read_start,
    // fields in use
    input logic [RESP_TAPS-1:0][RESP_W-1:0] resp,
    input logic [TRACK_DELAY_W-1:0] track_delay,
    input logic freeze_gain,
    input logic freeze_dc,
    input logic freeze_lms,
    tcr_det_if.sink det,
    tcr_syncpos_if.sink syncpos,
    tcr_ted_if.eq ted,
    // update of the word entering the equalizer
    output logic apply_gain,
    output logic apply_dc,
    output logic apply_lms,
    output logic signed [EQ_LEVEL_SUM_W-1:0] gain_error,
    output logic signed [EQ_LEVEL_SUM_W-1:0] dc_error,
    output logic signed [EQ_SIGN_SUM_W-1:0] lms_error[EQ_TAPS]
);

  localparam int unsigned TRACK_DELAY_MIN = 24;  // qualification to tracking, words
  localparam int unsigned LOOP_START = 4;  // detection word to the first gain and DC word
  localparam int unsigned LMS_SKIP = 4;  // first data word to the first LMS word
  localparam int unsigned QUAL_LAG = 3;  // detector word to its qualification pulse
  localparam int unsigned SLOT_W = $clog2(EQ_WORD_SLOTS);
  localparam int unsigned PTR_W = $clog2(EQ_RESULT_DEPTH);
  localparam int unsigned FILL_W = PTR_W + 1;
  localparam int unsigned SPAN = RESP_TAPS - 1;  // earlier decisions in an expected sample
  localparam int unsigned HISTORY = LANES + SPAN;
  localparam int unsigned Y_SPAN = 2 * LANES + 1;  // signs of bits 8w - 9 to 8w + 7
  localparam int unsigned EXPECT_W = RESP_W + 3;
  localparam int unsigned ERROR_W = EXPECT_W + 1;
  localparam int unsigned PRODUCT_W = EQ_W + EXPECT_W;
  localparam int unsigned RESIDUAL_W = ERROR_W + $clog2(LANES);  // sum of eight error magnitudes

  typedef logic signed [EXPECT_W-1:0] expect_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [ERROR_W:0] gain_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [ERROR_W-2:0] magnitude_t;
  typedef logic signed [1:0] sign_t;  // -1, 0 or +1

  function automatic sign_t sign_of(input logic signed [SAMPLE_W-1:0] value);
    if (value > 0) return sign_t'(1);
    if (value < 0) return sign_t'(-1);
    return '0;
  endfunction

  // WORD INDICES
  logic [WORD_IDX_W-1:0] in_word_q;
  logic [WORD_IDX_W-1:0] out_word_q;
  logic [WORD_IDX_W-1:0] det_word_q;
  logic [WORD_IDX_W-1:0] in_index;
  logic [WORD_IDX_W-1:0] out_index;
  logic [WORD_IDX_W-1:0] det_index;

  assign in_index  = in_read_start ? '0 : in_word_q;
  assign out_index = out_read_start ? '0 : out_word_q;
  assign det_index = det.read_start ? '0 : det_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_word_q  <= '0;
      out_word_q <= '0;
      det_word_q <= '0;
    end else begin
      if (in_valid) begin
        in_word_q <= in_index + 1'b1;
      end
      if (out_valid) begin
        out_word_q <= out_index + 1'b1;
      end
      if (det.valid) begin
        det_word_q <= det_index + 1'b1;
      end
    end
  end

  // SAMPLE SIGNS AND EQUALIZED WORDS
  // Both wait here for the detector's decisions on their word.
  sign_t                  ysign_q[EQ_WORD_SLOTS][LANES];
  logic signed [EQ_W-1:0] z_q    [EQ_WORD_SLOTS][LANES];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int i = 0; i < LANES; i++) begin
        ysign_q[in_index[SLOT_W-1:0]][i] <= sign_of($signed(in_sample[i]));
      end
    end
    if (out_valid) begin
      for (int i = 0; i < LANES; i++) begin
        z_q[out_index[SLOT_W-1:0]][i] <= $signed(out_z[i]);
      end
    end
  end

  // SECTOR MARKS
  logic [WORD_IDX_W-1:0] sector_word_q;
  logic                  detected_q;
  logic [WORD_IDX_W-1:0] detect_word_q;
  logic [WORD_IDX_W-1:0] change_word_q;
  logic                  track_known_q;
  logic [WORD_IDX_W-1:0] track_word_q;
  logic                  track_closed_q;
  logic [WORD_IDX_W-1:0] track_end_q;
  logic                  field_known_q;
  logic [WORD_IDX_W-1:0] lms_first_q;
  logic [WORD_IDX_W-1:0] lms_last_q;
  logic [  QUAL_LAG-1:0] qual_valid_q;
  logic [WORD_IDX_W-1:0] qual_word_q    [QUAL_LAG];
  logic [WORD_IDX_W-1:0] track_start;
  logic                  qualified;

  // The qualification pulse comes a fixed QUAL_LAG cycles after the detector word holding the bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qual_valid_q <= '0;
      for (int s = 0; s < QUAL_LAG; s++) begin
        qual_word_q[s] <= '0;
      end
    end else begin
      qual_valid_q   <= {qual_valid_q[QUAL_LAG-2:0], det.valid};
      qual_word_q[0] <= det_index;
      for (int s = 1; s < QUAL_LAG; s++) begin
        qual_word_q[s] <= qual_word_q[s-1];
      end
    end
  end

  assign ted.track_word = track_word_q;
  assign qualified = syncpos.qualified && qual_valid_q[QUAL_LAG-1];
  assign track_start = qual_word_q[QUAL_LAG-1] + ((track_delay < TRACK_DELAY_W'(TRACK_DELAY_MIN)) ?
      WORD_IDX_W'(TRACK_DELAY_MIN) : WORD_IDX_W'(track_delay));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_word_q  <= '0;
      detected_q     <= 1'b0;
      detect_word_q  <= '0;
      change_word_q  <= '0;
      track_known_q  <= 1'b0;
      track_word_q   <= '0;
      track_closed_q <= 1'b0;
      track_end_q    <= '0;
      field_known_q  <= 1'b0;
      lms_first_q    <= '0;
      lms_last_q     <= '0;
      ted.track_set  <= 1'b0;
    end else begin
      ted.track_set <= qualified;

      // A detection in the previous sector's last word can arrive a cycle
      // after this sector's start word, so it is taken only if its word lies
      // in this sector.
      if (in_valid && in_sector_start) begin
        sector_word_q <= in_index;
        detected_q    <= 1'b0;
      end else if (ted.detect && ted.detect_word >= sector_word_q) begin
        detected_q    <= 1'b1;
        detect_word_q <= ted.detect_word;
      end
      if (in_valid && in_change) begin
        change_word_q <= in_index;
      end
      if (in_valid && in_read_start) begin
        track_known_q  <= 1'b0;
        track_closed_q <= 1'b0;
        field_known_q  <= 1'b0;
      end else begin
        if (qualified) begin
          track_known_q  <= 1'b1;
          track_word_q   <= track_start;
          track_closed_q <= 1'b0;
        end else if (in_valid && in_sector_start) begin
          track_closed_q <= 1'b1;
          track_end_q    <= in_index;
        end
        if (syncpos.found) begin
          field_known_q <= 1'b1;
          lms_first_q <= WORD_IDX_W'((syncpos.first_bit + BIT_IDX_W'(LANES - 1)) >> LANE_W)
              + WORD_IDX_W'(LMS_SKIP);
          lms_last_q <= WORD_IDX_W'((syncpos.first_bit + BIT_IDX_W'(FIELD_BITS)) >> LANE_W) - 1'b1;
        end
      end
    end
  end

  // EXPECTED SAMPLES
  // history[j] is the decision of bit 8w - SPAN + j.
  logic    [   SPAN-1:0] last_q;
  logic                  last_ready_q;
  logic    [HISTORY-1:0] history;
  expect_t               expected     [LANES];

  assign history = {det.nrz, det.read_start ? SPAN'(0) : last_q};

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      expected[i] = '0;
      for (int m = 0; m < RESP_TAPS; m++) begin
        if (history[i+SPAN-m]) begin
          expected[i] = expected[i] + expect_t'($signed(resp[m]));
        end else begin
          expected[i] = expected[i] - expect_t'($signed(resp[m]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q       <= '0;
      last_ready_q <= 1'b0;
    end else if (det.valid) begin
      last_q       <= det.nrz[LANES-1-:SPAN];
      last_ready_q <= det.ready;
    end
  end

  // STAGE A: WORD, EXPECTED SAMPLES AND FLAGS
  logic                        a_valid;
  logic        [TED_TAG_W-1:0] a_tag;
  logic                        a_ready;
  logic                        a_lms;
  logic                        a_track;
  logic signed [     EQ_W-1:0] a_z       [LANES+1];  // a_z[0] is the bit before the word
  expect_t                     a_expected[LANES+1];
  sign_t                       a_ysign   [ Y_SPAN];  // a_ysign[j] is bit 8w - 9 + j
  logic        [   SLOT_W-1:0] slot;

  assign slot = det_index[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_tag   <= '0;
      a_ready <= 1'b0;
      a_lms   <= 1'b0;
      a_track <= 1'b0;
      for (int i = 0; i <= LANES; i++) begin
        a_z[i]        <= '0;
        a_expected[i] <= '0;
      end
      for (int j = 0; j < Y_SPAN; j++) begin
        a_ysign[j] <= '0;
      end
    end else begin
      a_valid <= det.valid;
      if (det.valid) begin
        a_tag <= TED_TAG_W'(det_index);
        a_ready <= det.ready && last_ready_q && !det.read_start;
        a_lms <= field_known_q && det_index >= lms_first_q && det_index <= lms_last_q;
        a_track <= track_known_q && det_index >= track_word_q
            && !(track_closed_q && det_index >= track_end_q);
        a_z[0] <= det.read_start ? '0 : a_z[LANES];
        a_expected[0] <= det.read_start ? '0 : a_expected[LANES];
        for (int i = 0; i < LANES; i++) begin
          a_z[i+1]        <= z_q[slot][i];
          a_expected[i+1] <= expected[i];
        end
        a_ysign[0] <= ysign_q[slot-SLOT_W'(2)][LANES-1];
        for (int i = 0; i < LANES; i++) begin
          a_ysign[i+1]       <= ysign_q[slot-SLOT_W'(1)][i];
          a_ysign[i+1+LANES] <= ysign_q[slot][i];
        end
      end
    end
  end

  // STAGE B: ERRORS AND PHASE PRODUCTS
  error_t                     error   [ LANES];
  logic                       b_valid;
  logic       [TED_TAG_W-1:0] b_tag;
  logic                       b_ready;
  logic                       b_lms;
  logic                       b_track;
  error_t                     b_error [ LANES];
  sign_t                      b_sign  [ LANES];  // sign of each error
  magnitude_t                 b_size  [ LANES];  // magnitude of each error
  gain_t                      b_gain  [ LANES];  // error times the sign of its expected sample
  sign_t                      b_ysign [Y_SPAN];
  product_t                   b_late  [ LANES];  // z(k) times expected z(k-1)
  product_t                   b_early [ LANES];  // z(k-1) times expected z(k)

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      error[i] = error_t'(a_z[i+1]) - error_t'(a_expected[i+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_tag   <= '0;
      b_ready <= 1'b0;
      b_lms   <= 1'b0;
      b_track <= 1'b0;
      for (int i = 0; i < LANES; i++) begin
        b_error[i] <= '0;
        b_sign[i]  <= '0;
        b_size[i]  <= '0;
        b_gain[i]  <= '0;
        b_late[i]  <= '0;
        b_early[i] <= '0;
      end
      for (int j = 0; j < Y_SPAN; j++) begin
        b_ysign[j] <= '0;
      end
    end else begin
      b_valid <= a_valid;
      if (a_valid) begin
        b_tag   <= a_tag;
        b_ready <= a_ready;
        b_lms   <= a_lms;
        b_track <= a_track;
        for (int i = 0; i < LANES; i++) begin
          b_error[i] <= error[i];
          b_sign[i]  <= (error[i] > 0) ? sign_t'(1) : (error[i] < 0) ? sign_t'(-1) : '0;
          b_size[i]  <= magnitude_t'((error[i] < 0) ? -error[i] : error[i]);
          if (a_expected[i+1] > 0) begin
            b_gain[i] <= gain_t'(error[i]);
          end else if (a_expected[i+1] < 0) begin
            b_gain[i] <= -gain_t'(error[i]);
          end else begin
            b_gain[i] <= '0;
          end
          b_late[i]  <= product_t'(a_z[i+1]) * product_t'(a_expected[i]);
          b_early[i] <= product_t'(a_z[i]) * product_t'(a_expected[i+1]);
        end
        b_ysign <= a_ysign;
      end
    end
  end

  // STAGE C: SUMS OVER THE WORD
  typedef struct packed {
    logic [TED_TAG_W-1:0]                  tag;
    logic                                  ready;
    logic                                  lms;
    logic signed [EQ_LEVEL_SUM_W-1:0]      gain;
    logic signed [EQ_LEVEL_SUM_W-1:0]      dc;
    logic [EQ_TAPS-1:0][EQ_SIGN_SUM_W-1:0] lms_sum;
  } result_t;

  logic signed [TED_ERROR_W-1:0] track_sum;
  logic        [ RESIDUAL_W-1:0] residual;
  result_t                       result;
  logic                          c_valid;
  result_t                       c_result;

  always_comb begin
    logic signed [EQ_SIGN_SUM_W-1:0] lms_sum;
    track_sum    = '0;
    result.tag   = b_tag;
    result.ready = b_ready;
    result.lms   = b_lms;
    result.gain  = '0;
    result.dc    = '0;
    for (int i = 0; i < LANES; i++) begin
      track_sum = track_sum + TED_ERROR_W'(b_late[i]) - TED_ERROR_W'(b_early[i]);
      result.dc = result.dc + EQ_LEVEL_SUM_W'(b_error[i]);
    end
    for (int i = 0; i < LANES; i++) begin
      result.gain = result.gain + EQ_LEVEL_SUM_W'(b_gain[i]);
    end
    residual = '0;
    for (int i = 0; i < LANES; i++) begin
      residual = residual + RESIDUAL_W'(b_size[i]);
    end
    for (int t = 0; t < EQ_TAPS; t++) begin
      lms_sum = '0;
      for (int i = 0; i < LANES; i++) begin
        lms_sum = lms_sum + EQ_SIGN_SUM_W'(b_sign[i] * b_ysign[i+LANES+1-t]);
      end
      result.lms_sum[t] = lms_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid         <= 1'b0;
      c_result        <= '0;
      ted.error_valid <= 1'b0;
      ted.error       <= '0;
      ted.error_hold  <= 1'b0;
    end else begin
      c_valid         <= b_valid;
      c_result        <= result;
      ted.error_valid <= b_valid && b_track && b_ready;
      ted.error       <= track_sum;
      ted.error_hold  <= residual >= RESIDUAL_W'(TRACK_HOLD);
    end
  end

  assign ted.error_tag = c_result.tag;

  // RESULT QUEUE
  result_t                  queue_q  [EQ_RESULT_DEPTH];
  logic    [     PTR_W-1:0] head_q;
  logic    [     PTR_W-1:0] tail_q;
  logic    [    FILL_W-1:0] fill_q;
  logic                     push;
  logic                     pop;
  logic    [WORD_IDX_W-1:0] due_word;
  result_t                  head;
  logic                     ended_q;

  // Results of words after the read's last word minus the lag never fall due.
  assign push     = c_valid && !ended_q;
  assign due_word = in_index - WORD_IDX_W'(EQ_ADAPT_LAG);
  assign pop      = in_valid && !in_read_start && fill_q != '0 && head.tag == TED_TAG_W'(due_word);

  // Results of the previous read are dropped at word 0; its last detector words
  // have left the pipeline long before.
  always_ff @(posedge clk) begin
    if (!rst_n || (in_valid && in_read_start)) begin
      head_q  <= '0;
      tail_q  <= '0;
      fill_q  <= '0;
      ended_q <= 1'b0;
    end else begin
      if (in_valid && in_read_end) begin
        ended_q <= 1'b1;
      end
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      fill_q <= fill_q + FILL_W'(push) - FILL_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[tail_q] <= c_result;
    end
  end

  // The head entry has a register of its own, so the queue's read mux stays
  // out of the accumulator update. It is loaded from the next entry on a pop,
  // or from the pushed result when that becomes the head.
  always_ff @(posedge clk) begin
    if (push && (fill_q == '0 || (pop && fill_q == FILL_W'(1)))) begin
      head <= c_result;
    end else if (pop) begin
      head <= queue_q[head_q+1'b1];
    end
  end

  // UPDATE OF THE ENTERING WORD
  // Loops hold from each sector start until the preamble is detected, and take
  // only words of the change-over's own snapshot.
  logic running;

  assign running = pop && head.ready && detected_q && !in_sector_start
      && due_word >= detect_word_q + WORD_IDX_W'(LOOP_START) && due_word >= change_word_q;

  assign apply_gain = running && !freeze_gain;
  assign apply_dc = running && !freeze_dc;
  assign apply_lms = running && head.lms && !freeze_lms;
  assign gain_error = head.gain;
  assign dc_error = head.dc;

  always_comb begin
    for (int t = 0; t < EQ_TAPS; t++) begin
      lms_error[t] = $signed(head.lms_sum[t]);
    end
  end

endmodule
