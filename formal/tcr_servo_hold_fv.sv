// Formal harness of the servo registers' result reads, with a free APB master and free results.
module tcr_servo_hold_fv
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic          [          ZONE_W-1:0] zone_sel,
    // APB4
    input logic          [SERVO_APB_ADDR_W-1:0] paddr,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic          [      APB_DATA_W-1:0] pwdata,
    input logic          [                 3:0] pstrb,
    input logic          [                 2:0] pprot,
    // result unit
    input logic                                 result_valid,
    input servo_result_t                        result
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // RESET AT THE FIRST CYCLE
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // DESIGN
  // The sequencer's status inputs are tied off. The result is left free in
  // every clock, which covers a result in any clock between two reads.
  tcr_servo_cfg_if cfg_bus ();
  tcr_servo_res_if res_bus ();
  word_t           prdata;
  logic            pready;
  logic            pslverr;

  assign cfg_bus.timebase      = '0;
  assign cfg_bus.mode          = MODE_IDLE;
  assign cfg_bus.gate          = 1'b0;
  assign cfg_bus.misses        = '0;
  assign cfg_bus.expected_held = 1'b0;
  assign cfg_bus.expected      = '0;
  assign cfg_bus.period_est    = '0;
  assign cfg_bus.events        = '0;
  assign res_bus.result_valid  = result_valid;
  assign res_bus.result        = result;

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

  // RESULT WORDS
  function automatic word_t result_word(servo_result_t r, int unsigned index);
    word_t word;
    word = '0;
    case (index)
      0: begin
        word[7:0]   = {r.zero_den, r.wedge_mismatch, r.parity_err, r.restart, r.zone_change,
                       r.lost, r.coasted, r.found};
        word[9:8]   = r.mode;
        word[13:10] = r.zone;
        word[23:16] = r.rel_min;
      end
      1: word = {2'b00, r.wedge, r.track};
      2: word = {r.b, r.a};
      3: word = {r.d, r.c};
      4: word = {{(APB_DATA_W - DIFF_W) {r.n[DIFF_W-1]}}, r.n};
      5: word = {{(APB_DATA_W - DIFF_W) {r.q[DIFF_W-1]}}, r.q};
      6: word = {r.pes_q, r.pes_n};
      7: word = r.anchor;
      8: word = r.interval;
      default: word = '0;
    endcase
    return word;
  endfunction

  // HOLDING SET
  logic          read;
  logic          flags_read;
  servo_result_t copied;  // result set at the last RESULT0 read

  assign read       = rst_n && psel && penable && !pwrite;
  assign flags_read = read && paddr == SA_RESULT0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copied <= '0;
    end else if (flags_read) begin
      copied <= result;
    end
  end

  // PROPERTIES
  a_flags_read :
  assert property (@(posedge clk) !flags_read || (prdata == result_word(result, 0) && !pslverr));

  for (genvar w = 1; w < RESULT_WORDS; w++) begin : g_word
    a_held_read :
    assert property (@(posedge clk) !(read && paddr == SA_RESULT0 + SERVO_APB_ADDR_W'(4 * w))
        || (prdata == result_word(copied, w) && !pslverr));
  end

endmodule
