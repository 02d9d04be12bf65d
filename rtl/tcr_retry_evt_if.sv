// Events, counter increments and status from the retry units to the registers.
interface tcr_retry_evt_if;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  logic                      overrun;  // pulse, cycle of the dropped first symbol
  logic                      protocol;  // pulse, cycle of the offending symbol
  logic                      captured;  // pulse, cycle of a completing last symbol
  logic          [SLOTS-1:0] slot_busy;
  logic                      decode_busy;
  logic                      delivered;  // pulse, tlast accepted
  retry_status_t             delivered_status;

  modport capture(output overrun, protocol, captured, slot_busy);
  modport sched(output decode_busy);
  modport out(output delivered, delivered_status);
  modport regs(
      input overrun, protocol, captured, slot_busy, decode_busy, delivered, delivered_status
  );
endinterface
