// Bound checker of the servo registers: APB handshake, control pulses, counters and result sets.
module tcr_servo_regs_chk
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
#(
    parameter int unsigned COUNTERS = 5,
    parameter int unsigned HELD_W   = 1,
    parameter int unsigned CONFIG_W = 1
) (
    input logic                                           clk,
    input logic                                           rst_n,
    // APB4
    input logic          [SERVO_APB_ADDR_W-1:0]           paddr,
    input logic                                           psel,
    input logic                                           penable,
    input logic                                           pwrite,
    input logic          [APB_DATA_W-1:0]                 prdata,
    input logic                                           pready,
    input logic                                           pslverr,
    // control
    input logic                                           write,
    input logic                                           enable,
    input logic                                           enable_set,
    input logic                                           enable_clear,
    input logic                                           search_write,
    input logic          [  CONFIG_W-1:0]                 config_state,
    // events and counters
    input logic          [    EVENTS-1:0]                 events,
    input logic          [    EVENTS-1:0]                 sticky,
    input logic          [  COUNTERS-1:0]                 bump,
    input logic          [  COUNTERS-1:0]                 clear,
    input logic          [  COUNTERS-1:0][APB_DATA_W-1:0] counter,
    // results
    input logic                                           result_valid,
    input servo_result_t                                  result,
    input logic                                           copy,
    input logic          [    HELD_W-1:0]                 held
);

  default clocking cb @(posedge clk);
  endclocking

  // APB
  a_pready_access :
  assert property (pready |-> rst_n && psel && penable)
  else $error("pready outside an access phase");

  a_no_wait :
  assert property (disable iff (!rst_n) psel && penable |-> pready)
  else $error("access phase with a wait state");

  a_pslverr_access :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  a_error_no_write :
  assert property (pslverr |-> !write && !copy)
  else $error("an erroneous access acted on a register");

  a_error_no_change :
  assert property (rst_n && pslverr |=> $stable(config_state) && $stable(held))
  else $error("an erroneous access changed a register");

  a_rdata_idle :
  assert property (!(pready && !pwrite) |-> prdata == '0)
  else $error("prdata driven outside a read access");

  a_reset_quiet :
  assert property (!rst_n |-> !pready && !pslverr && prdata == '0)
  else $error("APB outputs active in reset");

  // CONTROL PULSES
  a_enable_set :
  assert property (disable iff (!rst_n) enable_set |-> !enable ##1 enable)
  else $error("enable_set without enable going from 0 to 1");

  a_enable_clear :
  assert property (disable iff (!rst_n) enable_clear |-> enable ##1 !enable)
  else $error("enable_clear without enable going from 1 to 0");

  a_enable_change :
  assert property (disable iff (!rst_n) !enable_set && !enable_clear |=> $stable(enable))
  else $error("enable changed without its pulse");

  a_search_enabled :
  assert property (disable iff (!rst_n) search_write |=> enable)
  else $error("search request with enable 0 after the write");

  // STICKY BITS
  a_sticky_set :
  assert property (rst_n && events != '0 |=> (sticky & $past(events)) == $past(events))
  else $error("event lost by the sticky bits");

  // COUNTERS
  // A counter steps by one, holds at all ones and reads 0 after a write.
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    a_clear :
    assert property (rst_n && clear[c] |=> counter[c] == '0)
    else $error("counter %0d not cleared by its write", c);

    a_no_wrap :
    assert property (rst_n && !clear[c] && counter[c] == '1 |=> counter[c] == '1)
    else $error("counter %0d wrapped", c);

    a_step :
    assert property (rst_n && !clear[c] && bump[c] && counter[c] != '1 |=> counter[c] == $past(
        counter[c]
    ) + 1)
    else $error("counter %0d missed an increment", c);

    a_hold :
    assert property (rst_n && !clear[c] && !bump[c] |=> $stable(counter[c]))
    else $error("counter %0d changed without an event or a write", c);
  end

  // RESULT SETS
  // The last-result set is the result unit's own register, which changes only
  // in a result clock. The holding set changes only on a RESULT0 read.
  a_last_hold :
  assert property (rst_n && !result_valid ##1 rst_n && !result_valid |-> $stable(result))
  else $error("last result changed outside a result clock");

  a_held_copy :
  assert property (rst_n && !copy |=> $stable(held))
  else $error("holding set changed without a RESULT0 read");

  // RESULT READS
  // RESULT1 to RESULT8 are compared with a copy of the result taken at the
  // last RESULT0 read, so a result between the reads must not show.
  typedef logic [APB_DATA_W-1:0] word_t;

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

  logic          read;
  logic          flags_read;
  servo_result_t copied;

  assign read       = rst_n && psel && penable && !pwrite;
  assign flags_read = read && paddr == SA_RESULT0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copied <= '0;
    end else if (flags_read) begin
      copied <= result;
    end
  end

  a_flags_read :
  assert property (flags_read |-> prdata == result_word(result, 0) && !pslverr)
  else $error("RESULT0 read %08h, last result gives %08h", prdata, result_word(result, 0));

  for (genvar w = 1; w < RESULT_WORDS; w++) begin : g_result_word
    a_held_read :
    assert property (read && paddr == SA_RESULT0 + SERVO_APB_ADDR_W'(4 * w)
        |-> prdata == result_word(copied, w) && !pslverr)
    else $error("RESULT%0d read %08h, holding set gives %08h", w, prdata, result_word(copied, w));
  end

endmodule

bind tcr_servo_regs tcr_servo_regs_chk #(
    .COUNTERS($bits(bump)),
    .HELD_W($bits(held)),
    .CONFIG_W($bits(
        {
          enable,
          format_word,
          sam_word,
          qual_word,
          window_word,
          lead_word,
          zone_freq,
          zone_period_value,
          tb_hi
        }
    ))
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .write(write),
    .enable(enable),
    .enable_set(cfg.enable_set),
    .enable_clear(cfg.enable_clear),
    .search_write(cfg.search_write),
    .config_state({
      enable,
      format_word,
      sam_word,
      qual_word,
      window_word,
      lead_word,
      zone_freq,
      zone_period_value,
      tb_hi
    }),
    .events(cfg.events),
    .sticky(sticky),
    .bump(bump),
    .clear(clear),
    .counter(counter),
    .result_valid(res.result_valid),
    .result(res.result),
    .copy(copy),
    .held(held)
);
