module tb_servo;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
  import tcr_servo_tb_pkg::*;

  logic clk = 1'b0;
  tcr_servo_tb_if bus (.clk(clk));

  // CLOCK
  // The cycle number changes just before the rising edge that starts the
  // cycle, so processes woken by that edge see it.
  initial bus.cycle = -1;
  always begin
    #5;
    bus.cycle = bus.cycle + 1;
    clk = 1'b1;
    #5 clk = 1'b0;
  end

  tcr_servo_top u_dut (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .adc_data          (bus.adc_data),
      .zone_sel          (bus.zone_sel),
      .servo_gate        (bus.servo_gate),
      .srv_valid         (bus.srv_valid),
      .srv_found         (bus.srv_found),
      .srv_coasted       (bus.srv_coasted),
      .srv_lost          (bus.srv_lost),
      .srv_zone_change   (bus.srv_zone_change),
      .srv_restart       (bus.srv_restart),
      .srv_parity_err    (bus.srv_parity_err),
      .srv_wedge_mismatch(bus.srv_wedge_mismatch),
      .srv_zero_den      (bus.srv_zero_den),
      .srv_mode          (bus.srv_mode),
      .srv_zone          (bus.srv_zone),
      .srv_track         (bus.srv_track),
      .srv_wedge         (bus.srv_wedge),
      .srv_rel_min       (bus.srv_rel_min),
      .srv_a             (bus.srv_a),
      .srv_b             (bus.srv_b),
      .srv_c             (bus.srv_c),
      .srv_d             (bus.srv_d),
      .srv_n             (bus.srv_n),
      .srv_q             (bus.srv_q),
      .srv_pes_n         (bus.srv_pes_n),
      .srv_pes_q         (bus.srv_pes_q),
      .srv_anchor        (bus.srv_anchor),
      .srv_interval      (bus.srv_interval),
      .evt_sam_found     (bus.evt_sam_found),
      .evt_result        (bus.evt_result),
      .evt_miss          (bus.evt_miss),
      .evt_lost          (bus.evt_lost),
      .evt_search_timeout(bus.evt_search_timeout),
      .evt_late_gate     (bus.evt_late_gate),
      .evt_zone_change   (bus.evt_zone_change),
      .paddr             (bus.paddr),
      .psel              (bus.psel),
      .penable           (bus.penable),
      .pwrite            (bus.pwrite),
      .pwdata            (bus.pwdata),
      .pstrb             (bus.pstrb),
      .pprot             (bus.pprot),
      .prdata            (bus.prdata),
      .pready            (bus.pready),
      .pslverr           (bus.pslverr)
  );

  // BENCH OBJECTS
  string test_name = "registers";
  int seed = 1;
  longint max_cycles = 200_000;
  tcr_servo_rng rng;
  tcr_servo_driver driver;
  tcr_servo_scoreboard sb;

  // DRIVE AND CHECK
  // Inputs change one time unit after the rising edge, after the tests have
  // placed their requests at that edge. Outputs are sampled and compared at
  // the falling edge.
  always @(posedge clk) begin
    #1;
    if (driver != null) driver.drive();
  end

  always @(negedge clk) begin
    if (sb != null) begin
      automatic tcr_servo_sample_t s = sample();
      sb.step(s);
      if (bus.rst_n === 1'b1 && bus.psel === 1'b1 && bus.penable === 1'b1)
        driver.complete(bus.prdata, bus.pslverr, sb.clock);
    end
  end

  function automatic tcr_servo_sample_t sample();
    tcr_servo_sample_t s;
    s.rst_n = bus.rst_n === 1'b1;
    s.adc = 64'(bus.adc_data);
    s.zone_sel = int'(bus.zone_sel);
    s.psel = bus.psel;
    s.penable = bus.penable;
    s.pwrite = bus.pwrite;
    s.paddr = bus.paddr;
    s.pwdata = bus.pwdata;
    s.pstrb = bus.pstrb;
    s.pready = bus.pready === 1'b1;
    s.dut[F_GATE] = 32'(bus.servo_gate);
    s.dut[F_VALID] = 32'(bus.srv_valid);
    s.dut[F_FOUND] = 32'(bus.srv_found);
    s.dut[F_COASTED] = 32'(bus.srv_coasted);
    s.dut[F_LOST] = 32'(bus.srv_lost);
    s.dut[F_ZONE_CHANGE] = 32'(bus.srv_zone_change);
    s.dut[F_RESTART] = 32'(bus.srv_restart);
    s.dut[F_PARITY_ERR] = 32'(bus.srv_parity_err);
    s.dut[F_WEDGE_MISMATCH] = 32'(bus.srv_wedge_mismatch);
    s.dut[F_ZERO_DEN] = 32'(bus.srv_zero_den);
    s.dut[F_MODE] = 32'(bus.srv_mode);
    s.dut[F_ZONE] = 32'(bus.srv_zone);
    s.dut[F_TRACK] = 32'(bus.srv_track);
    s.dut[F_WEDGE] = 32'(bus.srv_wedge);
    s.dut[F_REL_MIN] = 32'(bus.srv_rel_min);
    s.dut[F_A] = 32'(bus.srv_a);
    s.dut[F_B] = 32'(bus.srv_b);
    s.dut[F_C] = 32'(bus.srv_c);
    s.dut[F_D] = 32'(bus.srv_d);
    s.dut[F_N] = 32'(bus.srv_n);
    s.dut[F_Q] = 32'(bus.srv_q);
    s.dut[F_PES_N] = 32'(bus.srv_pes_n);
    s.dut[F_PES_Q] = 32'(bus.srv_pes_q);
    s.dut[F_ANCHOR] = 32'(bus.srv_anchor);
    s.dut[F_INTERVAL] = 32'(bus.srv_interval);
    s.dut[F_EVT_SAM_FOUND] = 32'(bus.evt_sam_found);
    s.dut[F_EVT_RESULT] = 32'(bus.evt_result);
    s.dut[F_EVT_MISS] = 32'(bus.evt_miss);
    s.dut[F_EVT_LOST] = 32'(bus.evt_lost);
    s.dut[F_EVT_SEARCH_TIMEOUT] = 32'(bus.evt_search_timeout);
    s.dut[F_EVT_LATE_GATE] = 32'(bus.evt_late_gate);
    s.dut[F_EVT_ZONE_CHANGE] = 32'(bus.evt_zone_change);
    s.dut[F_PRDATA] = 32'(bus.prdata);
    s.dut[F_PSLVERR] = 32'(bus.pslverr);
    for (int i = F_STATE_MODE; i < FIELDS; i++) s.dut[i] = 0;
    s.unknown_control = $isunknown(
        {bus.servo_gate, bus.srv_valid, bus.evt_sam_found, bus.evt_result, bus.evt_miss,
         bus.evt_lost, bus.evt_search_timeout, bus.evt_late_gate, bus.evt_zone_change});
    s.unknown_result = $isunknown(
        {bus.srv_found, bus.srv_coasted, bus.srv_lost, bus.srv_zone_change, bus.srv_restart,
         bus.srv_parity_err, bus.srv_wedge_mismatch, bus.srv_zero_den, bus.srv_mode, bus.srv_zone,
         bus.srv_track, bus.srv_wedge, bus.srv_rel_min, bus.srv_a, bus.srv_b, bus.srv_c,
         bus.srv_d, bus.srv_n, bus.srv_q, bus.srv_pes_n, bus.srv_pes_q, bus.srv_anchor,
         bus.srv_interval});
    s.unknown_apb = $isunknown({bus.pready, bus.pslverr}) ||
        (!bus.pwrite && $isunknown(bus.prdata));
    return s;
  endfunction

  // WATCHDOG
  always @(negedge clk)
    if (bus.cycle > max_cycles)
      $fatal(1, "TEST %s SEED %0d hung: cycle limit %0d reached", test_name, seed, max_cycles);

  `include "tcr_servo_tb_tests.svh"

  initial begin
    bus.rst_n = 1'b0;
    bus.adc_data = '0;
    bus.zone_sel = '0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = '0;
    bus.pwdata = '0;
    bus.pstrb = '0;
    bus.pprot = '0;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    rng = new(seed);
    driver = new(bus, seed);
    driver.reset_left = 4;
    sb = new();
    run_test();
    finish_test();
  end

endmodule
