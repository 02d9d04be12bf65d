// Bound checker of the servo sequencer.
module tcr_servo_seq_chk
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    // mode and gate
    input servo_mode_e                    mode,
    input servo_mode_e                    wedge_mode,
    input logic                           gate,
    input logic                           rise_next,
    input logic                           clear,
    input logic                           restart,
    input logic        [        TB_W-1:0] timebase,
    input logic        [        TB_W-1:0] pred_sample,
    input logic        [ GATE_LEAD_W-1:0] gate_lead,
    // grid
    input logic                           block_done,
    input logic                           block_qualified,
    input logic                           grid_request,
    input logic                           grid_set,
    input logic                           block_valid,
    // SAM and misses
    input logic                           sam_found,
    input logic                           miss,
    input logic                           lost,
    input logic        [MISS_LIMIT_W-1:0] miss_limit,
    // wedge end and result
    input logic                           wedge_end,
    input logic                           wedge_valid,
    input logic                           deliver,
    input logic        [      EVENTS-1:0] events
);

  localparam int unsigned GRID_WAIT = GRID_LATENCY - BLOCK_LAT;
  localparam int unsigned SAM_WAIT = SAM_LATENCY - SAM_DET_LAT;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned COUNT_W = MISS_LIMIT_W + 1;
  localparam logic [TB_W-1:0] LOW_SAMPLES = TB_W'(LANES * RESTART_LOW);

  // Every property is a plain Boolean expression over registered history, so
  // a formal front end without sequence support takes it as it is.

  // HISTORY
  logic                       gate_q;
  servo_mode_e                mode_q;
  logic                       clear_q;
  logic                       restart_q;
  logic                       rise_next_q;
  logic                       grid_request_q;
  logic                       deliver_q;
  logic                       miss_q;
  logic                       lost_q;
  logic        [SAM_WAIT-1:0] sam_found_q;
  logic        [   AGE_W-1:0] low_clocks;  // consecutive low gate clocks before this one
  logic        [   AGE_W-1:0] grid_age;  // clocks since the grid request
  logic                       grid_waiting;
  logic        [   AGE_W-1:0] result_age;  // clocks since the wedge's field end
  logic                       result_waiting;
  logic        [ COUNT_W-1:0] miss_run;
  logic        [ COUNT_W-1:0] miss_limit_eff;
  logic                       search_entry;
  logic                       wedge_end_q;
  logic                       fall;
  logic                       track_wait;
  logic        [    TB_W-1:0] rise_target;  // R of the next TRACK rise
  logic        [    TB_W-1:0] late_diff;
  logic        [    TB_W-1:0] track_rise;  // clock of the next TRACK rise, in samples
  logic        [   AGE_W-1:0] low_age;  // clocks since a restart or a fall into SEARCH
  logic        [   AGE_W-1:0] low_age_q;

  assign miss_limit_eff = miss_limit == '0 ? COUNT_W'(1) : COUNT_W'(miss_limit);
  assign search_entry   = mode == MODE_SEARCH && mode_q != MODE_SEARCH;
  assign fall           = gate_q && !gate;
  assign rise_target    = pred_sample - TB_W'(gate_lead);
  assign late_diff      = rise_target - (timebase + LOW_SAMPLES);

  // A fall into SEARCH counts as a restart in the clock before it.
  always_comb begin
    low_age = '0;
    if (clear_q) begin
      low_age = '0;
    end else if (restart_q || (fall && mode == MODE_SEARCH)) begin
      low_age = AGE_W'(1);
    end else if (low_age_q != '0 && low_age_q <= AGE_W'(RESTART_LOW)) begin
      low_age = low_age_q + AGE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_q         <= 1'b0;
      mode_q         <= MODE_IDLE;
      clear_q        <= 1'b0;
      restart_q      <= 1'b0;
      rise_next_q    <= 1'b0;
      grid_request_q <= 1'b0;
      deliver_q      <= 1'b0;
      miss_q         <= 1'b0;
      lost_q         <= 1'b0;
      sam_found_q    <= '0;
      low_clocks     <= AGE_W'(RESTART_LOW);
      grid_age       <= '0;
      grid_waiting   <= 1'b0;
      result_age     <= '0;
      result_waiting <= 1'b0;
      miss_run       <= '0;
      wedge_end_q    <= 1'b0;
      track_wait     <= 1'b0;
      track_rise     <= '0;
      low_age_q      <= '0;
    end else begin
      gate_q         <= gate;
      mode_q         <= mode;
      clear_q        <= clear;
      restart_q      <= restart;
      rise_next_q    <= rise_next;
      grid_request_q <= grid_request;
      deliver_q      <= deliver && !clear;
      miss_q         <= miss;
      lost_q         <= miss && lost;
      sam_found_q    <= {sam_found_q[SAM_WAIT-2:0], sam_found};
      wedge_end_q    <= wedge_end;
      track_wait     <= !gate && mode == MODE_TRACK && (track_wait || fall);
      if (fall) begin
        track_rise <= late_diff[TB_W-1] ? timebase + LOW_SAMPLES
            : {rise_target[TB_W-1:LANE_W], LANE_W'(0)};
      end
      low_age_q      <= low_age;
      if (gate) begin
        low_clocks <= '0;
      end else if (low_clocks != '1) begin
        low_clocks <= low_clocks + AGE_W'(1);
      end
      if (grid_request) begin
        grid_waiting <= 1'b1;
        grid_age     <= AGE_W'(1);
      end else if (grid_set || restart || clear || rise_next) begin
        grid_waiting <= 1'b0;
      end else if (grid_waiting) begin
        grid_age <= grid_age + AGE_W'(1);
      end
      if (wedge_end) begin
        result_waiting <= 1'b1;
        result_age     <= AGE_W'(1);
      end else if (deliver || clear) begin
        result_waiting <= 1'b0;
      end else if (result_waiting) begin
        result_age <= result_age + AGE_W'(1);
      end
      if (events[EV_SAM_FOUND] || search_entry) begin
        miss_run <= '0;
      end else if (events[EV_MISS] && miss_run != '1) begin
        miss_run <= miss_run + COUNT_W'(1);
      end
    end
  end

  // GATE
  a_gate_low_before_rise :
  assert property (@(posedge clk) !rst_n || !(gate && !gate_q) || low_clocks >= AGE_W'(RESTART_LOW))
  else $error("gate rose %0d clocks after a fall", low_clocks);

  a_no_rise_idle :
  assert property (@(posedge clk) !rst_n || !rise_next || (mode != MODE_IDLE && !gate))
  else $error("rise requested while IDLE or with the gate high");

  a_gate_idle :
  assert property (@(posedge clk) !rst_n || mode != MODE_IDLE || !gate)
  else $error("gate high while IDLE");

  a_rise_follows_request :
  assert property (@(posedge clk) !rst_n || !(gate && !gate_q) || rise_next_q)
  else $error("gate rose without rise_next");

  a_fall_after_field_end :
  assert property (@(posedge clk) !rst_n || !wedge_end_q || !gate)
  else $error("gate still high after burst D's window end");

  // R is taken from P at the fall, with the GATE_LEAD of the wedge that fell.
  a_track_rise_time :
  assert property (@(posedge clk) !rst_n || !(gate && !gate_q && mode == MODE_TRACK)
      || (track_wait && timebase == track_rise))
  else $error("TRACK rise at sample %0h, due at %0h", timebase, track_rise);

  a_track_rise_due :
  assert property (@(posedge clk) !rst_n
      || !(track_wait && mode == MODE_TRACK && timebase == track_rise) || gate)
  else $error("TRACK rise missing at sample %0h", track_rise);

  a_restart_low :
  assert property (@(posedge clk) !rst_n || low_age == '0 || low_age > AGE_W'(RESTART_LOW)
      || !gate)
  else $error("gate high %0d clocks after a restart", low_age);

  a_restart_rise :
  assert property (@(posedge clk) !rst_n || low_age != AGE_W'(RESTART_LOW + 1)
      || (gate && mode == MODE_SEARCH))
  else $error("no SEARCH rise %0d clocks after a restart", RESTART_LOW + 1);

  a_clear_drops_gate :
  assert property (@(posedge clk) !rst_n || !clear_q || (!gate && mode == MODE_IDLE))
  else $error("gate or mode left after enable clear");

  // MODE
  a_track_held :
  assert property (@(posedge clk) !rst_n || !(mode_q == MODE_TRACK && gate_q && gate)
      || mode == MODE_TRACK)
  else $error("mode left TRACK while the gate was high");

  a_track_not_cut :
  assert property (@(posedge clk) !rst_n || !(gate_q && mode_q == MODE_TRACK)
      || gate || wedge_end_q || clear_q)
  else $error("TRACK wedge cut short");

  a_track_from_sam :
  assert property (@(posedge clk) !rst_n || !(mode == MODE_TRACK && mode_q != MODE_TRACK)
      || events[EV_SAM_FOUND])
  else $error("TRACK entered without evt_sam_found");

  // GRID
  a_grid_request_qualified :
  assert property (@(posedge clk) !rst_n || !grid_request || (block_done && block_qualified))
  else $error("grid requested without a qualified block");

  a_grid_cordic :
  assert property (@(posedge clk) !rst_n || block_valid == grid_request)
  else $error("block vector not in the clock of its grid request");

  a_grid_set_time :
  assert property (@(posedge clk) !rst_n || !grid_set
      || (grid_waiting && grid_age == AGE_W'(GRID_WAIT)))
  else $error("grid_set %0d clocks after its block_done", grid_age);

  a_grid_set_due :
  assert property (@(posedge clk) !rst_n
      || !(grid_waiting && grid_age == AGE_W'(GRID_WAIT) && !restart && !clear && !rise_next)
      || grid_set)
  else $error("grid_set missing %0d clocks after its block_done", GRID_WAIT);

  // RESULTS
  a_result_track :
  assert property (@(posedge clk) !rst_n || !wedge_end || mode == MODE_TRACK)
  else $error("result for a wedge outside TRACK");

  a_result_alone :
  assert property (@(posedge clk) !rst_n || !wedge_end || !result_waiting)
  else $error("wedge ended with a result in flight");

  a_result_time :
  assert property (@(posedge clk) !rst_n || !deliver
      || (result_waiting && result_age == AGE_W'(RESULT_LATENCY - 1)))
  else $error("result delivered %0d clocks after the field end", result_age);

  a_result_due :
  assert property (@(posedge clk) !rst_n
      || !(result_waiting && result_age == AGE_W'(RESULT_LATENCY - 1) && !clear) || deliver)
  else $error("result missing at RESULT_LATENCY");

  a_result_event :
  assert property (@(posedge clk) !rst_n || events[EV_RESULT] == deliver_q)
  else $error("evt_result not one clock after deliver");

  a_wedge_fields :
  assert property (@(posedge clk) !rst_n
      || wedge_valid == (gate_q && !gate && !clear_q && !restart_q))
  else $error("wedge fields not handed over at the fall");

  a_track_wedge_ends :
  assert property (@(posedge clk) !rst_n || !(gate_q && !gate && wedge_mode == MODE_TRACK)
      || wedge_valid || clear_q)
  else $error("TRACK wedge closed without a result");

  a_no_events_after_clear :
  assert property (@(posedge clk) !rst_n || !clear_q || (events == '0 && !deliver))
  else $error("event or result after enable clear");

  // MISSES
  a_lost_with_miss :
  assert property (@(posedge clk) !rst_n || !events[EV_LOST] || events[EV_MISS])
  else $error("evt_lost without evt_miss");

  a_lost_at_limit :
  assert property (@(posedge clk) !rst_n || !events[EV_MISS]
      || events[EV_LOST] == (miss_run + COUNT_W'(1) >= miss_limit_eff))
  else $error("lost flag %0b after %0d consecutive misses", events[EV_LOST], miss_run + 1);

  a_miss_source :
  assert property (@(posedge clk) !rst_n
      || (events[EV_MISS] == miss_q && events[EV_LOST] == lost_q))
  else $error("miss events not from the commit");

  a_sam_source :
  assert property (@(posedge clk) !rst_n || !events[EV_SAM_FOUND] || sam_found_q[SAM_WAIT-1])
  else $error("evt_sam_found without a SAM detection");

endmodule


bind tcr_servo_seq tcr_servo_seq_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mode           (mode),
    .wedge_mode     (wedge_mode),
    .gate           (gate),
    .rise_next      (rise_next),
    .clear          (clear),
    .restart        (restart),
    .timebase       (timebase),
    .pred_sample    (pred_sample),
    .gate_lead      (wedge_cfg.gate_lead),
    .block_done     (det.block_done),
    .block_qualified(det.block_qualified),
    .grid_request   (grid_request),
    .grid_set       (grid_set),
    .block_valid    (block.valid),
    .sam_found      (det.sam_found),
    .miss           (commit_miss),
    .lost           (miss_lost),
    .miss_limit     (wedge_cfg.miss_limit),
    .wedge_end      (take_field_end),
    .wedge_valid    (wedge_valid),
    .deliver        (deliver),
    .events         (events)
);
