// Servo demodulator: SAM, Gray field, bursts and PES from the ADC samples, with the servo gate.
module tcr_servo_top
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // samples
    input  logic [     LANES*ADC_W-1:0] adc_data,
    input  logic [          ZONE_W-1:0] zone_sel,
    // gate
    output logic                        servo_gate,
    // result
    output logic                        srv_valid,
    output logic                        srv_found,
    output logic                        srv_coasted,
    output logic                        srv_lost,
    output logic                        srv_zone_change,
    output logic                        srv_restart,
    output logic                        srv_parity_err,
    output logic                        srv_wedge_mismatch,
    output logic                        srv_zero_den,
    output logic [                 1:0] srv_mode,
    output logic [          ZONE_W-1:0] srv_zone,
    output logic [         TRACK_W-1:0] srv_track,
    output logic [         WEDGE_W-1:0] srv_wedge,
    output logic [       SRV_REL_W-1:0] srv_rel_min,
    output logic [           AMP_W-1:0] srv_a,
    output logic [           AMP_W-1:0] srv_b,
    output logic [           AMP_W-1:0] srv_c,
    output logic [           AMP_W-1:0] srv_d,
    output logic [          DIFF_W-1:0] srv_n,
    output logic [          DIFF_W-1:0] srv_q,
    output logic [           PES_W-1:0] srv_pes_n,
    output logic [           PES_W-1:0] srv_pes_q,
    output logic [                31:0] srv_anchor,
    output logic [                31:0] srv_interval,
    // events
    output logic                        evt_sam_found,
    output logic                        evt_result,
    output logic                        evt_miss,
    output logic                        evt_lost,
    output logic                        evt_search_timeout,
    output logic                        evt_late_gate,
    output logic                        evt_zone_change,
    // APB4
    input  logic [SERVO_APB_ADDR_W-1:0] paddr,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [      APB_DATA_W-1:0] pwdata,
    input  logic [                 3:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [      APB_DATA_W-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr
);

  tcr_servo_cfg_if cfg_bus ();
  tcr_servo_ctl_if ctl_bus ();
  tcr_servo_det_if det_bus ();
  tcr_servo_lane_if lane_bus ();
  tcr_servo_vec_if block_vec ();
  tcr_servo_vec_if burst_vec ();
  tcr_servo_vec_if cordic_out ();
  tcr_servo_res_if res_bus ();

  logic gate;

  // SAMPLE PATH
  tcr_servo_phase u_phase (
      .clk     (clk),
      .rst_n   (rst_n),
      .adc_data(adc_data),
      .ctl     (ctl_bus.path),
      .lanes   (lane_bus.phase),
      .det     (det_bus.phase)
  );

  tcr_servo_corr u_corr (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.path),
      .lanes(lane_bus.corr),
      .det  (det_bus.corr),
      .burst(burst_vec.source)
  );

  tcr_servo_bits u_bits (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.path),
      .lanes(lane_bus.bits),
      .det  (det_bus.bits)
  );

  tcr_servo_cordic u_cordic (
      .clk   (clk),
      .rst_n (rst_n),
      .block (block_vec.sink),
      .burst (burst_vec.sink),
      .result(cordic_out.result_source)
  );

  // TIMING AND MODES
  tcr_servo_seq u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .zone_sel  (zone_sel),
      .cfg       (cfg_bus.seq),
      .ctl       (ctl_bus.seq),
      .det       (det_bus.seq),
      .block     (block_vec.source),
      .cordic    (cordic_out.result_sink),
      .res       (res_bus.seq),
      .servo_gate(gate)
  );

  // PES AND RESULT
  tcr_servo_pes u_pes (
      .clk   (clk),
      .rst_n (rst_n),
      .cordic(cordic_out.result_sink),
      .res   (res_bus.pes)
  );

  // REGISTERS
  tcr_servo_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .zone_sel(zone_sel),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .cfg     (cfg_bus.regs),
      .res     (res_bus.regs)
  );

  // OUTPUTS
  // The registered pulses and the gate are held low in every reset clock, the
  // first one included.
  assign servo_gate         = gate && rst_n;
  assign srv_valid          = res_bus.result_valid && rst_n;
  assign srv_found          = res_bus.result.found;
  assign srv_coasted        = res_bus.result.coasted;
  assign srv_lost           = res_bus.result.lost;
  assign srv_zone_change    = res_bus.result.zone_change;
  assign srv_restart        = res_bus.result.restart;
  assign srv_parity_err     = res_bus.result.parity_err;
  assign srv_wedge_mismatch = res_bus.result.wedge_mismatch;
  assign srv_zero_den       = res_bus.result.zero_den;
  assign srv_mode           = res_bus.result.mode;
  assign srv_zone           = res_bus.result.zone;
  assign srv_track          = res_bus.result.track;
  assign srv_wedge          = res_bus.result.wedge;
  assign srv_rel_min        = res_bus.result.rel_min;
  assign srv_a              = res_bus.result.a;
  assign srv_b              = res_bus.result.b;
  assign srv_c              = res_bus.result.c;
  assign srv_d              = res_bus.result.d;
  assign srv_n              = res_bus.result.n;
  assign srv_q              = res_bus.result.q;
  assign srv_pes_n          = res_bus.result.pes_n;
  assign srv_pes_q          = res_bus.result.pes_q;
  assign srv_anchor         = res_bus.result.anchor;
  assign srv_interval       = res_bus.result.interval;

  assign evt_sam_found      = cfg_bus.events[EV_SAM_FOUND] && rst_n;
  assign evt_result         = cfg_bus.events[EV_RESULT] && rst_n;
  assign evt_miss           = cfg_bus.events[EV_MISS] && rst_n;
  assign evt_lost           = cfg_bus.events[EV_LOST] && rst_n;
  assign evt_search_timeout = cfg_bus.events[EV_SEARCH_TIMEOUT] && rst_n;
  assign evt_late_gate      = cfg_bus.events[EV_LATE_GATE] && rst_n;
  assign evt_zone_change    = cfg_bus.events[EV_ZONE_CHANGE] && rst_n;

endmodule
