// Sync results from sync and framing to the timing recovery and the RS decoder.
interface tcr_syncpos_if;
  import tcr_pkg::*;

  logic                 qualified;  // one cycle, preamble qualified
  logic                 found;  // one cycle, with evt_sync_found
  logic [BIT_IDX_W-1:0] first_bit;  // bit index of the first data bit, valid with found

  modport source(output qualified, found, first_bit);
  modport sink(input qualified, found, first_bit);
endinterface
