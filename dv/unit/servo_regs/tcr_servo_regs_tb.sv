// Unit testbench of the servo registers over APB.
module tcr_servo_regs_tb;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  localparam int unsigned UNDEFINED[8] = '{'h044, 'h07C, 'h0A4, 'h0FC, 'h180, 'h1FC, 'h200, 'h3FC};

  // DUT
  logic                        clk = 1'b0;
  logic                        rst_n;
  logic [          ZONE_W-1:0] zone_sel;
  logic [SERVO_APB_ADDR_W-1:0] paddr;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [      APB_DATA_W-1:0] pwdata;
  logic [                 3:0] pstrb;
  logic [                 2:0] pprot;
  logic [      APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;

  tcr_servo_cfg_if cfg_bus ();
  tcr_servo_res_if res_bus ();

  tcr_servo_regs dut (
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

  always #5 clk = ~clk;

  int   cycle = 0;
  int   errors = 0;
  int   passed = 0;
  int   failed = 0;
  logic control_seen[3];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cfg_bus.timebase <= cfg_bus.timebase + TB_W'(LANES);
  end

  always @(negedge clk) begin
    if (cfg_bus.enable_set) control_seen[0] = 1'b1;
    if (cfg_bus.enable_clear) control_seen[1] = 1'b1;
    if (cfg_bus.search_write) control_seen[2] = 1'b1;
  end

  task automatic check(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
    errors = 0;
  endtask

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    if (got !== want) begin
      if (errors < 10) $display("%s: 0x%0h, expected 0x%0h", what, got, want);
      errors++;
    end
  endfunction

  // APB
  // Setup phase in one clock, access phase in the next. The response is
  // sampled in the access clock, before its rising edge.
  task automatic apb(input logic [SERVO_APB_ADDR_W-1:0] addr, input bit write,
                     input logic [31:0] data, input logic [3:0] strobe, output logic [31:0] rdata,
                     output logic error);
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = strobe;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_eq("pready", pready, 1'b1);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [SERVO_APB_ADDR_W-1:0] addr, logic [31:0] data,
                           logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic        error;
    apb(addr, 1'b1, data, strobe, rdata, error);
    expect_eq($sformatf("pslverr of write 0x%0h", addr), error, 1'b0);
  endtask

  task automatic apb_read(logic [SERVO_APB_ADDR_W-1:0] addr, output logic [31:0] rdata);
    logic error;
    apb(addr, 1'b0, '0, '0, rdata, error);
    expect_eq($sformatf("pslverr of read 0x%0h", addr), error, 1'b0);
  endtask

  task automatic read_expect(logic [SERVO_APB_ADDR_W-1:0] addr, logic [31:0] want);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    expect_eq($sformatf("read 0x%0h", addr), rdata, want);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    expect_eq("pready in reset", pready, 1'b0);
    rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_reset_values();
    read_expect(SA_ID, SERVO_ID);
    read_expect(SA_CTRL, '0);
    read_expect(SA_STATUS, '0);
    read_expect(SA_PERIOD_EST, '0);
    read_expect(SA_FORMAT, SR_FORMAT);
    read_expect(SA_SAM, SR_SAM);
    read_expect(SA_QUAL, SR_QUAL);
    read_expect(SA_WINDOW, SR_WINDOW);
    read_expect(SA_GATE_LEAD, SR_GATE_LEAD);
    read_expect(SA_EVENTS, '0);
    read_expect(SA_TB_HI, '0);
    for (int c = 0; c < 5; c++) read_expect(SA_CNT_WEDGES + 10'(4 * c), '0);
    for (int w = 0; w < RESULT_WORDS; w++) read_expect(SA_RESULT0 + 10'(4 * w), '0);
    for (int z = 0; z < ZONES; z++) begin
      read_expect(SA_ZONE0 + 10'(8 * z), SR_ZONE_FREQ);
      read_expect(SA_ZONE0 + 10'(8 * z + 4), SR_ZONE_PERIOD);
    end
    check("reset_values");
  endtask

  task automatic test_strobes();
    apb_write(SA_FORMAT, 32'hFFAA_5533, 4'b0010);
    read_expect(SA_FORMAT, (SR_FORMAT & 32'hFFFF_00FF) | 32'h0000_5500);
    apb_write(SA_SAM, 32'hFFFF_FFFF);
    read_expect(SA_SAM, 32'h03FF_FFFF);
    apb_write(SA_QUAL, 32'hFFFF_FFFF, 4'b0100);
    read_expect(SA_QUAL, (SR_QUAL & 32'hFF00_FFFF) | 32'h003F_0000);
    apb_write(SA_WINDOW, 32'h1234_5678);
    read_expect(SA_WINDOW, 32'h1234_5678);
    apb_write(SA_GATE_LEAD, 32'hFFFF_FFFF, 4'b1100);
    read_expect(SA_GATE_LEAD, 32'h000F_0800);
    apb_write(SA_ZONE0 + 10'(8 * 3), 32'hFFFF_FFFF);
    apb_write(SA_ZONE0 + 10'(8 * 3 + 4), 32'hFFFF_FFFF, 4'b1000);
    read_expect(SA_ZONE0 + 10'(8 * 3), 32'h00FF_FFFF);
    read_expect(SA_ZONE0 + 10'(8 * 3 + 4), 32'h0F7D_0000);
    read_expect(SA_ZONE0 + 10'(8 * 2), SR_ZONE_FREQ);
    zone_sel = 4'd3;
    // the entry follows zone_sel of the clock before
    @(posedge clk);
    #1;
    expect_eq("live freq clamped", cfg_bus.live.freq, FREQ_MAX);
    expect_eq("live period", cfg_bus.live.period, 28'hF7D_0000);
    expect_eq("live zone", cfg_bus.live.zone, 4'd3);
    expect_eq("live burst", cfg_bus.live.burst, 8'h55);
    expect_eq("live sam_search", cfg_bus.live.sam_search, SR_QUAL[31:24]);
    expect_eq("live search_limit", cfg_bus.live.search_limit, 16'h1234);
    zone_sel = 4'd0;
    apb_write(SA_ID, '1);
    apb_write(SA_STATUS, '1);
    read_expect(SA_ID, SERVO_ID);
    check("strobes_and_fields");
  endtask

  task automatic test_errors();
    logic [                31:0] rdata;
    logic                        error;
    logic [                31:0] initial_value[$];
    logic [                31:0] final_value  [$];
    logic [SERVO_APB_ADDR_W-1:0] rw           [$];
    rw = '{SA_CTRL, SA_FORMAT, SA_SAM, SA_QUAL, SA_WINDOW, SA_GATE_LEAD, SA_TB_HI};
    for (int z = 0; z < 2 * ZONES; z++) rw.push_back(SA_ZONE0 + 10'(4 * z));
    foreach (rw[i]) begin
      apb_read(rw[i], rdata);
      initial_value.push_back(rdata);
    end
    foreach (UNDEFINED[i]) begin
      apb(10'(UNDEFINED[i]), 1'b1, '1, '1, rdata, error);
      expect_eq("pslverr undefined write", error, 1'b1);
      apb(10'(UNDEFINED[i]), 1'b0, '0, '0, rdata, error);
      expect_eq("pslverr undefined read", error, 1'b1);
      expect_eq("rdata undefined read", rdata, '0);
    end
    foreach (rw[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        apb(rw[i] + 10'(offset), 1'b1, '1, '1, rdata, error);
        expect_eq("pslverr unaligned write", error, 1'b1);
      end
    end
    apb(SA_TB_LO + 10'(2), 1'b0, '0, '0, rdata, error);
    expect_eq("pslverr unaligned TB_LO", error, 1'b1);
    apb(SA_RESULT0 + 10'(1), 1'b0, '0, '0, rdata, error);
    expect_eq("pslverr unaligned RESULT0", error, 1'b1);
    foreach (rw[i]) begin
      apb_read(rw[i], rdata);
      final_value.push_back(rdata);
      expect_eq($sformatf("0x%0h after the errors", rw[i]), final_value[i], initial_value[i]);
    end
    check("errors");
  endtask

  task automatic test_control();
    logic [31:0] rdata;
    control_seen = '{default: 1'b0};
    apb_write(SA_CTRL, 32'h2);
    expect_eq("search while disabled", control_seen[2], 1'b0);
    read_expect(SA_CTRL, 32'h0);
    apb_write(SA_CTRL, 32'h1, 4'h0);
    expect_eq("enable_set", control_seen[0], 1'b1);
    expect_eq("enable", cfg_bus.enable, 1'b1);
    read_expect(SA_CTRL, 32'h1);
    control_seen = '{default: 1'b0};
    apb_write(SA_CTRL, 32'h1);
    expect_eq("no enable_set again", control_seen[0], 1'b0);
    apb_write(SA_CTRL, 32'h3);
    expect_eq("search_write", control_seen[2], 1'b1);
    read_expect(SA_CTRL, 32'h1);
    apb_write(SA_CTRL, 32'h0);
    expect_eq("enable_clear", control_seen[1], 1'b1);
    expect_eq("enable cleared", cfg_bus.enable, 1'b0);
    cfg_bus.mode = MODE_TRACK;
    cfg_bus.gate = 1'b1;
    cfg_bus.misses = 4'd15;
    cfg_bus.expected_held = 1'b1;
    cfg_bus.expected = 10'h2A5;
    cfg_bus.period_est = 28'hABC_DEF1;
    read_expect(SA_STATUS, 32'h02A5_01F6);
    read_expect(SA_PERIOD_EST, 32'h0ABC_DEF1);
    check("control_and_status");
  endtask

  task automatic test_timebase();
    logic [31:0] rdata;
    logic [TB_W-1:0] seen;
    cfg_bus.timebase = 40'hA5_FFFF_FFF0;
    @(negedge clk);
    paddr = SA_TB_LO;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1 seen = cfg_bus.timebase;
    expect_eq("TB_LO", prdata, seen[31:0]);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (40) @(negedge clk);
    read_expect(SA_TB_HI, 32'(seen[TB_W-1:32]));
    check("timebase");
  endtask

  task automatic pulse_events(logic [EVENTS-1:0] events, logic parity_result);
    cfg_bus.events = events;
    res_bus.result_valid = parity_result;
    if (parity_result) begin
      res_bus.result.found = 1'b1;
      res_bus.result.parity_err = 1'b1;
    end
    @(negedge clk);
    cfg_bus.events = '0;
    res_bus.result_valid = 1'b0;
  endtask

  task automatic test_events_and_counters();
    logic [31:0] rdata;
    pulse_events(7'b111_1111, 1'b1);
    pulse_events(7'b000_0011, 1'b0);
    pulse_events(7'b000_1001, 1'b1);
    read_expect(SA_EVENTS, 32'h7F);
    read_expect(SA_CNT_WEDGES, 32'd2);
    read_expect(SA_CNT_SAMS, 32'd3);
    read_expect(SA_CNT_MISSES, 32'd1);
    read_expect(SA_CNT_PARITY, 32'd2);
    read_expect(SA_CNT_LOST, 32'd2);
    apb_write(SA_EVENTS, 32'h0F, 4'h0);
    read_expect(SA_EVENTS, 32'h70);
    apb_write(SA_CNT_SAMS, 32'h0, 4'h0);
    read_expect(SA_CNT_SAMS, 32'd0);
    read_expect(SA_CNT_WEDGES, 32'd2);
    // a W1C write and an event in one clock
    paddr = SA_EVENTS;
    pwrite = 1'b1;
    pwdata = 32'h7F;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    cfg_bus.events = 7'b000_0100;
    @(negedge clk);
    cfg_bus.events = '0;
    psel = 1'b0;
    penable = 1'b0;
    read_expect(SA_EVENTS, 32'h04);
    // a counter write and an increment in one clock
    paddr = SA_CNT_MISSES;
    pwrite = 1'b1;
    pwdata = 32'h0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    cfg_bus.events = 7'b000_0100;
    @(negedge clk);
    cfg_bus.events = '0;
    psel = 1'b0;
    penable = 1'b0;
    read_expect(SA_CNT_MISSES, 32'd0);
    // Saturation from a value forced during a reset clock, where the checker
    // does not look.
    rst_n = 1'b0;
    @(negedge clk);
    force dut.counter = {32'h0, 32'h0, 32'hFFFF_FFFE, 32'h0, 32'h0};
    @(negedge clk);
    rst_n = 1'b1;
    release dut.counter;
    pulse_events(7'b000_0100, 1'b0);
    pulse_events(7'b000_0100, 1'b0);
    pulse_events(7'b000_0100, 1'b0);
    read_expect(SA_CNT_MISSES, 32'hFFFF_FFFF);
    check("events_and_counters");
  endtask

  function automatic servo_result_t random_result();
    servo_result_t r;
    r = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return r;
  endfunction

  task automatic give_result(servo_result_t r);
    res_bus.result = r;
    res_bus.result_valid = 1'b1;
    @(negedge clk);
    res_bus.result_valid = 1'b0;
  endtask

  function automatic logic [31:0] word_of(servo_result_t r, int w);
    case (w)
      0:
      return {
        8'h0,
        r.rel_min,
        2'b0,
        r.zone,
        r.mode,
        r.zero_den,
        r.wedge_mismatch,
        r.parity_err,
        r.restart,
        r.zone_change,
        r.lost,
        r.coasted,
        r.found
      };
      1: return {2'b0, r.wedge, r.track};
      2: return {r.b, r.a};
      3: return {r.d, r.c};
      4: return 32'($signed(r.n));
      5: return 32'($signed(r.q));
      6: return {r.pes_q, r.pes_n};
      7: return r.anchor;
      default: return r.interval;
    endcase
  endfunction

  task automatic test_results();
    servo_result_t first;
    servo_result_t second;
    logic [31:0] rdata;
    first  = random_result();
    second = random_result();
    give_result(first);
    read_expect(SA_RESULT0, word_of(first, 0));
    give_result(second);
    for (int w = 1; w < RESULT_WORDS; w++) read_expect(SA_RESULT0 + 10'(4 * w), word_of(first, w));
    read_expect(SA_RESULT0, word_of(second, 0));
    for (int w = 1; w < RESULT_WORDS; w++) begin
      read_expect(SA_RESULT0 + 10'(4 * w), word_of(second, w));
    end
    // a result in the clock of a RESULT0 read
    first = random_result();
    paddr = SA_RESULT0;
    pwrite = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    res_bus.result = first;
    res_bus.result_valid = 1'b1;
    #1 expect_eq("RESULT0 in the result clock", prdata, word_of(first, 0));
    @(negedge clk);
    res_bus.result_valid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    for (int w = 1; w < RESULT_WORDS; w++) read_expect(SA_RESULT0 + 10'(4 * w), word_of(first, w));
    // a result in the clock of a RESULT3 read
    second = random_result();
    paddr  = SA_RESULT0 + 10'(12);
    psel   = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    res_bus.result = second;
    res_bus.result_valid = 1'b1;
    #1 expect_eq("RESULT3 in the result clock", prdata, word_of(first, 3));
    @(negedge clk);
    res_bus.result_valid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    apb_write(SA_RESULT0, '1);
    read_expect(SA_RESULT0 + 10'(8), word_of(first, 2));
    check("results");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    zone_sel = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cfg_bus.timebase = '0;
    cfg_bus.mode = MODE_IDLE;
    cfg_bus.gate = 1'b0;
    cfg_bus.misses = '0;
    cfg_bus.expected_held = 1'b0;
    cfg_bus.expected = '0;
    cfg_bus.period_est = '0;
    cfg_bus.events = '0;
    res_bus.result_valid = 1'b0;
    res_bus.result = '0;
    @(negedge clk);
    do_reset();

    test_reset_values();
    test_strobes();
    test_errors();
    test_control();
    test_timebase();
    test_events_and_counters();
    test_results();
    cfg_bus.mode = MODE_IDLE;
    cfg_bus.gate = 1'b0;
    cfg_bus.misses = '0;
    cfg_bus.expected_held = 1'b0;
    cfg_bus.expected = '0;
    cfg_bus.period_est = '0;
    res_bus.result = '0;
    do_reset();
    test_reset_values();

    $display("servo_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "servo_regs unit test failed");
    $finish;
  end

endmodule
