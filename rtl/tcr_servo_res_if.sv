// Wedge fields and delivery from the sequencer, results to the registers.
interface tcr_servo_res_if;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  logic          wedge_valid;  // pulse, wedge fields final, before deliver
  servo_wedge_t  wedge;
  logic          deliver;  // pulse, one clock before the result clock
  logic          drop;  // pulse, bursts and divisions in flight are dropped
  logic          result_valid;  // high in the result clock
  servo_result_t result;

  modport seq(output wedge_valid, wedge, deliver, drop);
  modport pes(input wedge_valid, wedge, deliver, drop, output result_valid, result);
  modport regs(input result_valid, result);
endinterface
