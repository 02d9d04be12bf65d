module tb_retry;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
  import tcr_retry_tb_pkg::*;

  logic clk = 1'b0;
  tcr_retry_tb_if bus (.clk(clk));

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

  // READY
  // With hold_last set the sink refuses a tlast beat, so a test can place
  // its acceptance in a chosen cycle.
  logic ready_q = 1'b1;
  logic hold_last = 1'b0;
  assign bus.m_axis_tready = ready_q && !(hold_last && bus.m_axis_tvalid === 1'b1 &&
                                          bus.m_axis_tlast === 1'b1);

  tcr_retry_top u_dut (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .s_sym_valid       (bus.s_sym_valid),
      .s_sym_value       (bus.s_sym_value),
      .s_sym_score       (bus.s_sym_score),
      .s_sym_cand        (bus.s_sym_cand),
      .s_sym_first       (bus.s_sym_first),
      .s_sym_last        (bus.s_sym_last),
      .s_sym_abort       (bus.s_sym_abort),
      .s_sym_seq         (bus.s_sym_seq),
      .s_sym_cap         (bus.s_sym_cap),
      .m_axis_tdata      (bus.m_axis_tdata),
      .m_axis_tvalid     (bus.m_axis_tvalid),
      .m_axis_tready     (bus.m_axis_tready),
      .m_axis_tlast      (bus.m_axis_tlast),
      .sts_fail          (bus.sts_fail),
      .sts_corrected     (bus.sts_corrected),
      .sts_k_total       (bus.sts_k_total),
      .sts_iterations    (bus.sts_iterations),
      .sts_trials        (bus.sts_trials),
      .sts_seq           (bus.sts_seq),
      .sts_overrun_before(bus.sts_overrun_before),
      .evt_overrun       (bus.evt_overrun),
      .evt_protocol      (bus.evt_protocol),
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
  longint max_cycles = 400_000;
  tcr_retry_rng rng;
  tcr_retry_driver driver;
  tcr_retry_apb apb;
  tcr_retry_sink sink;
  tcr_retry_monitor monitor;
  tcr_retry_scoreboard scoreboard;
  int next_seq;

  always @(posedge clk) if (sink != null) ready_q <= sink.ready(bus.cycle);

  always @(negedge clk) if (scoreboard != null) scoreboard.step(monitor.sample());

  // WATCHDOG
  always @(negedge clk)
    if (bus.cycle > max_cycles)
      $fatal(1, "TEST %s SEED %0d hung: cycle limit %0d reached, %0d sectors pending", test_name,
             seed, max_cycles, scoreboard.pending.size());

  // OUTPUT PROTOCOL
  property p_hold;
    @(posedge clk) disable iff (bus.rst_n !== 1'b1)
    bus.m_axis_tvalid && !bus.m_axis_tready |=> bus.m_axis_tvalid &&
        $stable(bus.m_axis_tdata) && $stable(bus.m_axis_tlast) && $stable(bus.sts_fail) &&
        $stable(bus.sts_corrected) && $stable(bus.sts_k_total) && $stable(bus.sts_iterations) &&
        $stable(bus.sts_trials) && $stable(bus.sts_seq) && $stable(bus.sts_overrun_before);
  endproperty
  a_hold :
  assert property (p_hold)
  else fail("AXI4-Stream beat not held until accepted");

  a_reset_quiet :
  assert property (@(posedge clk) !bus.rst_n |-> !bus.m_axis_tvalid && !bus.pready &&
                   !bus.evt_overrun && !bus.evt_protocol)
  else fail("tvalid, pready or an event high in reset");

  `include "tcr_retry_tb_tests.svh"

  initial begin
    bus.rst_n = 1'b0;
    bus.s_sym_valid = 1'b0;
    bus.s_sym_value = '0;
    bus.s_sym_score = '0;
    bus.s_sym_cand = 1'b0;
    bus.s_sym_first = 1'b0;
    bus.s_sym_last = 1'b0;
    bus.s_sym_abort = 1'b0;
    bus.s_sym_seq = '0;
    bus.s_sym_cap = '0;
    bus.source = -1;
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
    apb = new(bus, seed);
    sink = new(seed);
    monitor = new(bus);
    scoreboard = new();
    fork
      driver.run();
    join_none
    repeat (4) @(posedge clk);
    bus.rst_n <= 1'b1;
    run_test();
    finish_test();
  end

endmodule
