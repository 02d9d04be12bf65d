// Cover points of the servo demodulator test plan, bound into tcr_servo_top.
module tcr_servo_cover_chk
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
#(
    localparam int unsigned BIT_SLOTS = 2,
    localparam int unsigned ERROR_W = $clog2(SAM_BITS + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    // ports
    input logic                        servo_gate,
    input logic                        srv_valid,
    input logic                        srv_coasted,
    input logic                        srv_lost,
    input logic                        srv_zero_den,
    input logic                        evt_lost,
    input logic                        evt_late_gate,
    input logic [SERVO_APB_ADDR_W-1:0] paddr,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic                        enable_value,  // pwdata[0]
    // requests
    input logic                        enable_set,
    input logic                        enable_clear,
    input logic                        search_write,
    // sequencer
    input servo_mode_e                 mode,
    input logic                        zone_change,
    input logic                        timeout,
    input logic                        restart,
    input logic                        take_sam,
    // bit windows and decisions
    input logic                        bit_run,
    input logic [           LANES-1:0] bit_last,
    input logic [       BIT_SLOTS-1:0] slot,
    input logic [       BIT_SLOTS-1:0] value,
    input logic                        sam_found_now,
    input logic                        sam_pick,
    input logic [        SAM_BITS-1:0] sam_pattern
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // MODES
  servo_mode_e mode_q;

  always_ff @(posedge clk) begin
    if (!rst_n) mode_q <= MODE_IDLE;
    else mode_q <= mode;
  end

  c_mode_idle :
  cover property (mode == MODE_IDLE && mode_q != MODE_IDLE);
  c_mode_search :
  cover property (mode == MODE_SEARCH);
  c_mode_track :
  cover property (mode == MODE_TRACK);

  // MODE CHANGES
  // A request counts in the mode and gate state of its own clock. A clear of
  // CTRL.enable wins over every other request, so those are taken without one.
  logic ctrl_write;
  logic search_request;

  assign ctrl_write = psel && penable && pwrite && paddr == SA_CTRL;
  assign search_request = search_write && mode != MODE_IDLE && !enable_clear;

  c_search_to_track :
  cover property (mode_q == MODE_SEARCH && mode == MODE_TRACK);
  c_track_lost :
  cover property (evt_lost);

  c_track_zone_gate_high :
  cover property (mode == MODE_TRACK && servo_gate && zone_change && !enable_clear);
  c_track_zone_gate_low :
  cover property (mode == MODE_TRACK && !servo_gate && zone_change && !enable_clear);
  c_track_search_gate_high :
  cover property (mode == MODE_TRACK && servo_gate && search_request);
  c_track_search_gate_low :
  cover property (mode == MODE_TRACK && !servo_gate && search_request);

  c_search_zone_gate_high :
  cover property (mode == MODE_SEARCH && servo_gate && zone_change && !enable_clear);
  c_search_zone_gate_low :
  cover property (mode == MODE_SEARCH && !servo_gate && zone_change && !enable_clear);
  c_search_search_gate_high :
  cover property (mode == MODE_SEARCH && servo_gate && search_request);
  c_search_search_gate_low :
  cover property (mode == MODE_SEARCH && !servo_gate && search_request);
  c_search_timeout :
  cover property (timeout && !enable_clear);

  // The enable bit is already 0 in IDLE, so a write of 0 there clears nothing.
  c_clear_idle :
  cover property (ctrl_write && !enable_value && mode == MODE_IDLE);
  c_clear_search_gate_high :
  cover property (enable_clear && mode == MODE_SEARCH && servo_gate);
  c_clear_search_gate_low :
  cover property (enable_clear && mode == MODE_SEARCH && !servo_gate);
  c_clear_track_gate_high :
  cover property (enable_clear && mode == MODE_TRACK && servo_gate);
  c_clear_track_gate_low :
  cover property (enable_clear && mode == MODE_TRACK && !servo_gate);

  // SEARCH RESTARTS
  c_restart_enable :
  cover property (restart && enable_set);
  c_restart_zone :
  cover property (restart && zone_change);
  c_restart_search :
  cover property (restart && search_write && !enable_set);
  c_restart_timeout :
  cover property (restart && timeout);

  // WEDGE OUTCOMES
  c_coast :
  cover property (srv_valid && srv_coasted && !srv_lost);
  c_lost :
  cover property (srv_valid && srv_lost);
  c_late_gate :
  cover property (evt_late_gate);
  c_zero_den :
  cover property (srv_valid && srv_zero_den);

  // SAM ERRORS
  // The checker keeps its own copy of the decided bits. The errors of each
  // slot line up with the bits unit's match flags, and those of the slot that
  // gives the SAM are held for the sequencer's take one clock later.
  logic [SAM_BITS-1:0] decided_bits;
  logic [ ERROR_W-1:0] slot_errors  [BIT_SLOTS];
  logic [ ERROR_W-1:0] sam_errors;

  always_ff @(posedge clk) begin
    automatic logic [SAM_BITS-1:0] window = decided_bits;
    for (int s = 0; s < BIT_SLOTS; s++) begin
      if (slot[s]) window = {window[SAM_BITS-2:0], value[s]};
      slot_errors[s] <= ERROR_W'($countones(window ^ sam_pattern));
    end
    decided_bits <= window;
    if (sam_found_now) sam_errors <= slot_errors[sam_pick];
  end

  c_sam_errors_0 :
  cover property (take_sam && sam_errors == 0);
  c_sam_errors_1 :
  cover property (take_sam && sam_errors == 1);
  c_sam_errors_2 :
  cover property (take_sam && sam_errors == 2);

  // TWO WINDOW ENDS IN ONE CLOCK
  // Window ends lie 2 cells apart, at least 8 samples with F clamped to
  // 4 samples per cell, so this point is not reached. It stays to show that.
  c_two_strobes :
  cover property (bit_run && $countones(bit_last) > 1);

  // REGISTERS
  c_result0_read_at_valid :
  cover property (psel && penable && !pwrite && paddr == SA_RESULT0 && srv_valid);

endmodule

bind tcr_servo_top tcr_servo_cover_chk u_servo_cover_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .servo_gate   (servo_gate),
    .srv_valid    (srv_valid),
    .srv_coasted  (srv_coasted),
    .srv_lost     (srv_lost),
    .srv_zero_den (srv_zero_den),
    .evt_lost     (evt_lost),
    .evt_late_gate(evt_late_gate),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .enable_value (pwdata[0]),
    .enable_set   (cfg_bus.enable_set),
    .enable_clear (cfg_bus.enable_clear),
    .search_write (cfg_bus.search_write),
    .mode         (u_seq.mode),
    .zone_change  (u_seq.zone_change),
    .timeout      (u_seq.timeout),
    .restart      (u_seq.restart),
    .take_sam     (u_seq.take_sam),
    .bit_run      (lane_bus.bit_run),
    .bit_last     (lane_bus.bit_last),
    .slot         (u_bits.slot),
    .value        (u_bits.value),
    .sam_found_now(u_bits.found_now),
    .sam_pick     (u_bits.pick),
    .sam_pattern  (ctl_bus.cfg.sam_pattern)
);
