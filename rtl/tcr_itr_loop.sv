// Second-order loop filter of the timing recovery, with the zero-phase jump.
module tcr_itr_loop
  import tcr_pkg::*;
#(
    localparam int unsigned STEPS = LANES + 1
) (
    input logic clk,
    input logic rst_n,
    input logic load,  // read start
    input logic [OMEGA_W-1:0] omega,
    input logic freeze,
    input logic [LOOP_SHIFT_W-1:0] kp_track,
    input logic [LOOP_SHIFT_W-1:0] ki_track,
    // acquisition error, two ADC words ahead of the word it steers
    input logic acq_valid,
    input logic signed [LOOP_PROP_W-1:0] acq_prop,
    input logic signed [LOOP_DELTA_W-1:0] acq_delta,
    // tracking errors, applied TRACK_LAG words after their own
    input logic clear,  // word 0 of a read
    input logic out_valid,
    input logic out_last,  // last word of a read
    input logic out_sector,  // first word of a sector
    input logic [WORD_IDX_W-1:0] out_word,
    input logic error_valid,
    input logic [TED_TAG_W-1:0] error_tag,
    input logic signed [TED_ERROR_W-1:0] error,
    input logic error_hold,  // leave the integrator alone, a quarter of P
    // zero-phase jump
    input logic [LANE_COUNT_W-1:0] count_before,  // bits of the NCO's last group
    input logic jump_valid,
    input logic [OMEGA_W-1:0] jump,
    output logic jump_taken,  // the jump on the port starts
    output logic jump_end,  // the next ADC word takes the last kick
    // NCO
    output logic signed [NCO_POS_W-1:0] step_mult[STEPS],
    output logic [OMEGA_W-1:0] kick,
    output logic [OMEGA_W-1:0] freq
);

  localparam int unsigned TRACK_LAG = 20;  // words from a tracking error's word to its use
  localparam int unsigned PTR_W = $clog2(TRACK_QUEUE_DEPTH);
  localparam int unsigned INT_W = LOOP_INT_FRAC + 2;
  localparam int unsigned LOW_BITS = LOOP_INT_FRAC - NCO_FRAC_W;  // integrator bits below the step
  localparam int unsigned BOUND_W = OMEGA_W + 1;
  localparam int unsigned PROP_SHIFT = 12;
  localparam int unsigned DELTA_SHIFT = 20;
  localparam int unsigned DELTA_WIDE = TED_ERROR_W + DELTA_SHIFT + 2;  // holds the limit as well

  typedef logic signed [NCO_POS_W-1:0] pos_t;
  typedef logic signed [BOUND_W-1:0] bound_t;
  typedef logic signed [BOUND_W+1:0] excess_t;

  localparam logic [OMEGA_W-1:0] STEP_MIN = OMEGA_W'(1) << NCO_FRAC_W;
  localparam logic [OMEGA_W-1:0] STEP_MAX = LOOP_STEP_MAX;
  localparam logic [INT_W-1:0] INT_MIN = INT_W'(STEP_MIN) << LOW_BITS;
  localparam logic [INT_W-1:0] INT_MAX = ((INT_W'(STEP_MAX) + 1'b1) << LOW_BITS) - 1'b1;
  localparam logic signed [LOOP_PROP_W-1:0] PROP_LIMIT = LOOP_PROP_W'(1) <<< (NCO_FRAC_W - 2);
  localparam logic signed [LOOP_DELTA_W-1:0] DELTA_LIMIT = LOOP_DELTA_W'(1) <<< (LOOP_INT_FRAC + 1);

  // Saturation at a quarter sample (proportional) or two samples (integrator)
  // never changes a result, because the step and the integrator are clamped to
  // a range narrower than that.
  function automatic logic signed [LOOP_PROP_W-1:0] to_prop(
      input logic signed [TED_ERROR_W-1:0] value, input logic [LOOP_SHIFT_W-1:0] shift,
      input logic held);
    logic signed [TED_ERROR_W+PROP_SHIFT-1:0] shifted;
    if (shift == '0) return '0;
    shifted = ((TED_ERROR_W + PROP_SHIFT)'(value) <<< PROP_SHIFT) >>> shift;
    if (held) shifted = shifted >>> TRACK_HOLD_SHIFT;
    if (shifted > (TED_ERROR_W + PROP_SHIFT)'(PROP_LIMIT)) return PROP_LIMIT;
    if (shifted < -(TED_ERROR_W + PROP_SHIFT)'(PROP_LIMIT)) return -PROP_LIMIT;
    return LOOP_PROP_W'(shifted);
  endfunction

  function automatic logic signed [LOOP_DELTA_W-1:0] to_delta(
      input logic signed [TED_ERROR_W-1:0] value, input logic [LOOP_SHIFT_W-1:0] shift);
    logic signed [DELTA_WIDE-1:0] shifted;
    if (shift == '0) return '0;
    shifted = (DELTA_WIDE'(value) <<< DELTA_SHIFT) >>> shift;
    if (shifted > DELTA_WIDE'(DELTA_LIMIT)) return DELTA_LIMIT;
    if (shifted < -DELTA_WIDE'(DELTA_LIMIT)) return -DELTA_LIMIT;
    return LOOP_DELTA_W'(shifted);
  endfunction

  // TRACKING ERRORS
  typedef struct packed {
    logic [TED_TAG_W-1:0]          tag;
    logic                          hold;
    logic signed [TED_ERROR_W-1:0] error;
  } entry_t;

  entry_t                         fifo_q        [TRACK_QUEUE_DEPTH];
  entry_t                         head;
  logic        [       PTR_W-1:0] head_q;
  logic        [       PTR_W-1:0] tail_q;
  logic        [         PTR_W:0] fill_q;
  logic        [   TED_TAG_W-1:0] due_tag;
  logic                           ended_q;
  logic                           push;
  logic                           pop;
  logic                           stale;
  logic        [  WORD_IDX_W-1:0] due_word;
  logic        [  WORD_IDX_W-1:0] sector_word_q;
  logic        [  WORD_IDX_W-1:0] sector_word;
  logic                           track_valid_q;
  logic signed [ LOOP_PROP_W-1:0] track_prop_q;
  logic signed [LOOP_DELTA_W-1:0] track_delta_q;

  assign head = fifo_q[head_q];
  assign due_word = out_word - WORD_IDX_W'(TRACK_LAG);
  assign due_tag = TED_TAG_W'(due_word);
  assign pop = out_valid && !clear && fill_q != '0 && head.tag == due_tag;

  // An error whose word lies before the latest sector start is dropped, so the
  // loop holds from every sector start.
  assign sector_word = (out_valid && out_sector) ? out_word : sector_word_q;
  assign stale = due_word < sector_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_word_q <= '0;
    end else begin
      sector_word_q <= sector_word;
    end
  end

  // Errors that arrive after the read's last word never fall due and are dropped.
  assign push = error_valid && !ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_q  <= '0;
      tail_q  <= '0;
      fill_q  <= '0;
      ended_q <= 1'b0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      fill_q <= fill_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
      if (out_valid && out_last) begin
        ended_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_q[tail_q] <= '{tag: error_tag, hold: error_hold, error: error};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid_q <= 1'b0;
      track_prop_q  <= '0;
      track_delta_q <= '0;
    end else begin
      track_valid_q <= pop && !stale;
      track_prop_q  <= (pop && !stale) ? to_prop(head.error, kp_track, head.hold) : '0;
      track_delta_q <= (pop && !stale && !head.hold) ? to_delta(head.error, ki_track) : '0;
    end
  end

  // ERROR OF THIS ADC WORD
  // The error is registered once more ahead of its ADC word, so the selection
  // between the two detectors stays out of the integrator and step sums. The
  // increment is saturated at 2^CUT, beyond the integrator's window, so the cut
  // never changes the clamped result.
  localparam int unsigned OFFSET_W = LOOP_OFFSET_W;
  localparam int unsigned CUT = OFFSET_W - 2;

  typedef logic signed [OFFSET_W-1:0] offset_t;

  logic signed [LOOP_DELTA_W-1:0] delta_pick;
  logic                           error_in;
  logic signed [ LOOP_PROP_W-1:0] prop_in;
  offset_t                        delta_in;

  assign delta_pick = acq_valid ? acq_delta : track_delta_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_in <= 1'b0;
      prop_in  <= '0;
      delta_in <= '0;
    end else begin
      error_in <= acq_valid || track_valid_q;
      prop_in  <= acq_valid ? acq_prop : track_prop_q;
      if (delta_pick[LOOP_DELTA_W-1:CUT] == '0 || delta_pick[LOOP_DELTA_W-1:CUT] == '1) begin
        delta_in <= offset_t'(delta_pick);
      end else if (delta_pick[LOOP_DELTA_W-1]) begin
        delta_in <= -(offset_t'(1) <<< CUT);
      end else begin
        delta_in <= (offset_t'(1) <<< CUT) - 1'b1;
      end
    end
  end

  // INTEGRATOR
  // I is kept as an offset from a base B, which is the window's low end with
  // its 16 bits below the step cleared, so I / 2^16 is B / 2^16 plus the
  // offset's upper bits with no carry from below. The window is narrower than
  // 2^CUT, so the clamp tests are OFFSET_W-bit sums instead of full-width ones.
  // Multiples and bounds of the step are one ADC word behind the integrator.
  logic [INT_W-1:0] integ_low_q;  // read's omega less 1/256 of it, within the step range
  logic [INT_W-1:0] integ_high_q;  // read's omega plus 1/256 of it
  logic [INT_W-1:0] omega_low;
  logic [INT_W-1:0] omega_high;
  logic [INT_W-1:0] window_base;
  logic [INT_W-1:0] omega_wide;
  logic [OMEGA_W-1:0] read_omega_q;
  logic load_q;  // cycle after the read start's load
  offset_t offset_q;  // I less B
  offset_t offset_low_q;
  offset_t offset_high_q;
  logic [OMEGA_W-1:0] base_step_q;  // B / 2^16
  pos_t base_mult_q[STEPS];
  logic [OFFSET_W-LOW_BITS-1:0] step_offset;
  logic [OMEGA_W-1:0] integ_step;
  pos_t integ_mult_q[STEPS];
  bound_t low_q;  // step minimum less the integrator
  bound_t high_q;  // step maximum less the integrator
  logic clamp_low;
  logic clamp_high;

  logic [OMEGA_W-1:0] remaining;
  logic jump_active;
  excess_t excess;
  logic use_error;
  logic [OMEGA_W-1:0] jump_q;  // remainder still to kick
  logic [OMEGA_W-1:0] jump_next;
  logic [OMEGA_W-1:0] kick_next;

  assign step_offset = offset_q[OFFSET_W-1:LOW_BITS];
  assign integ_step  = base_step_q + OMEGA_W'(step_offset);

  // The bounds are tested on sums of their own rather than on the new offset,
  // so the tests and the sum take one carry chain each side by side, and only
  // the offset register waits on them.
  offset_t offset_next;

  assign offset_next = offset_q + delta_in;
  assign clamp_low = offset_q + delta_in - offset_low_q < 0;
  assign clamp_high = offset_high_q - offset_q - delta_in < 0;

  // The integrator's window covers twice the rate offsets it must track, so
  // errors of a false 2T detection cannot run it off.
  assign omega_low  = (INT_W'(omega) << LOW_BITS) - (INT_W'(omega) << (LOW_BITS - LOOP_WINDOW_SHIFT));
  assign omega_high = (INT_W'(omega) << LOW_BITS) + (INT_W'(omega) << (LOW_BITS - LOOP_WINDOW_SHIFT));
  assign window_base = {integ_low_q[INT_W-1:LOW_BITS], LOW_BITS'(0)};
  assign omega_wide = INT_W'(read_omega_q) << LOW_BITS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integ_low_q  <= INT_MIN;
      integ_high_q <= INT_MAX;
      read_omega_q <= STEP_MIN;
      load_q       <= 1'b0;
    end else begin
      load_q <= load;
      if (load) begin
        integ_low_q  <= (omega_low < INT_MIN) ? INT_MIN : omega_low;
        integ_high_q <= (omega_high > INT_MAX) ? INT_MAX : omega_high;
        read_omega_q <= omega;
      end
    end
  end

  // The offsets are set up in the cycle after the load, from the window's
  // registered ends. In that cycle the base alone holds omega, so the step
  // values keep it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q      <= '0;
      offset_low_q  <= '0;
      offset_high_q <= '0;
      base_step_q   <= STEP_MIN;
      for (int j = 0; j < STEPS; j++) begin
        base_mult_q[j] <= pos_t'(STEP_MIN) * pos_t'(j);
      end
    end else if (load) begin
      offset_q    <= '0;
      base_step_q <= omega;
      for (int j = 0; j < STEPS; j++) begin
        base_mult_q[j] <= pos_t'(omega) * pos_t'(j);
      end
    end else if (load_q) begin
      offset_q      <= offset_t'(omega_wide - window_base);
      offset_low_q  <= offset_t'(integ_low_q - window_base);
      offset_high_q <= offset_t'(integ_high_q - window_base);
      base_step_q   <= integ_low_q[LOW_BITS+:OMEGA_W];
      for (int j = 0; j < STEPS; j++) begin
        base_mult_q[j] <= pos_t'(integ_low_q[LOW_BITS+:OMEGA_W]) * pos_t'(j);
      end
    end else if (use_error) begin
      if (clamp_low) begin
        offset_q <= offset_low_q;
      end else if (clamp_high) begin
        offset_q <= offset_high_q;
      end else begin
        offset_q <= offset_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q  <= '0;
      high_q <= '0;
      freq   <= STEP_MIN;
      for (int j = 0; j < STEPS; j++) begin
        integ_mult_q[j] <= pos_t'(STEP_MIN) * pos_t'(j);
      end
    end else if (load) begin
      low_q  <= bound_t'(STEP_MIN) - bound_t'(omega);
      high_q <= bound_t'(STEP_MAX) - bound_t'(omega);
      freq   <= omega;
      for (int j = 0; j < STEPS; j++) begin
        integ_mult_q[j] <= pos_t'(omega) * pos_t'(j);
      end
    end else begin
      low_q  <= bound_t'(STEP_MIN) - bound_t'(integ_step);
      high_q <= bound_t'(STEP_MAX) - bound_t'(integ_step);
      freq   <= integ_step;
      for (int j = 0; j < STEPS; j++) begin
        integ_mult_q[j] <= base_mult_q[j] + pos_t'(step_offset) * pos_t'(j);
      end
    end
  end

  // ZERO-PHASE JUMP
  // An eighth of the jump goes on every step of one ADC word's group. What that
  // group's bit count leaves follows as kicks on the last step of the groups
  // two and more words later. Every addition stays within the room below the
  // step maximum, which is high_q because the proportional term is then zero.
  typedef enum logic [1:0] {
    JUMP_IDLE,
    JUMP_WAIT,   // the first group's bit count is not known yet
    JUMP_FIRST,  // remainder after the first group
    JUMP_REST
  } jump_state_e;

  jump_state_e               jump_state_q;
  logic                      jump_start;
  logic                      jump_first;  // first ADC word of a jump
  logic        [OMEGA_W-1:0] jump_eighth;
  logic                      jump_cut;  // the eighth exceeds the room below the step maximum
  logic        [OMEGA_W-1:0] rest_seven_q;
  logic        [OMEGA_W-1:0] rest_eight_q;

  assign jump_start = jump_valid && !freeze;
  assign jump_first = jump_start && jump_state_q == JUMP_IDLE;
  assign jump_taken = jump_first;
  assign jump_eighth = jump >> LANE_W;
  assign jump_cut = bound_t'(jump_eighth) > high_q;
  assign remaining   = (jump_state_q == JUMP_FIRST) ?
      ((count_before == LANE_COUNT_W'(LANES)) ? rest_eight_q : rest_seven_q) : jump_q;
  assign jump_active = jump_start || jump_state_q != JUMP_IDLE;
  assign excess = excess_t'(remaining) - excess_t'(high_q);
  assign use_error = error_in && !jump_active && !freeze;

  always_comb begin
    kick_next = '0;
    jump_next = remaining;
    jump_end  = 1'b0;
    if ((jump_state_q == JUMP_FIRST || jump_state_q == JUMP_REST) && !freeze) begin
      if (excess > 0) begin
        kick_next = OMEGA_W'(high_q);
        jump_next = OMEGA_W'(excess);
      end else begin
        kick_next = remaining;
        jump_next = '0;
        jump_end  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      jump_state_q <= JUMP_IDLE;
      jump_q       <= '0;
      rest_seven_q <= '0;
      rest_eight_q <= '0;
      kick         <= '0;
    end else begin
      kick <= kick_next;
      case (jump_state_q)
        JUMP_IDLE: begin
          if (jump_start) begin
            jump_state_q <= JUMP_WAIT;
            // An eighth that is not cut leaves the jump's three low bits after
            // eight steps, and one eighth more after seven.
            if (jump_cut) begin
              rest_seven_q <= jump - OMEGA_W'(LANES - 1) * OMEGA_W'(high_q);
              rest_eight_q <= jump - OMEGA_W'(LANES) * OMEGA_W'(high_q);
            end else begin
              rest_seven_q <= jump_eighth + OMEGA_W'(jump[LANE_W-1:0]);
              rest_eight_q <= OMEGA_W'(jump[LANE_W-1:0]);
            end
          end
        end
        JUMP_WAIT: jump_state_q <= JUMP_FIRST;
        default: begin
          jump_q <= jump_next;
          if (jump_end) begin
            jump_state_q <= JUMP_IDLE;
          end else begin
            jump_state_q <= JUMP_REST;
          end
        end
      endcase
    end
  end

  // STEP MULTIPLES
  // j times the clamped step is the clamp of j times the sum, so no multiple
  // waits for the clamp. The jump's eighth lies between the bounds, and one
  // cut to high_q gives the step maximum, so neither needs the clamp. Each
  // case has its own sums and the last mux picks one.
  function automatic pos_t step_multiple(input logic signed [LOOP_PROP_W-1:0] term,
                                         input pos_t times, input pos_t base, input bound_t low,
                                         input bound_t high);
    if (bound_t'(term) < low) return pos_t'(STEP_MIN) * times;
    if (bound_t'(term) > high) return pos_t'(STEP_MAX) * times;
    return base + pos_t'(term) * times;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < STEPS; j++) begin
        step_mult[j] <= pos_t'(STEP_MIN) * pos_t'(j);
      end
    end else if (load) begin
      for (int j = 0; j < STEPS; j++) begin
        step_mult[j] <= pos_t'(omega) * pos_t'(j);
      end
    end else begin
      for (int j = 0; j < STEPS; j++) begin
        if (jump_first && jump_cut) begin
          step_mult[j] <= pos_t'(STEP_MAX) * pos_t'(j);
        end else if (jump_first) begin
          step_mult[j] <= integ_mult_q[j] + pos_t'(jump_eighth) * pos_t'(j);
        end else if (use_error) begin
          step_mult[j] <= step_multiple(prop_in, pos_t'(j), integ_mult_q[j], low_q, high_q);
        end else begin
          step_mult[j] <= integ_mult_q[j];
        end
      end
    end
  end

endmodule
