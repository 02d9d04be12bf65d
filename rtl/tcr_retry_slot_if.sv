// Per-slot sector state from capture to the scheduler and the output, and slot release back.
interface tcr_retry_slot_if;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  logic [SLOTS-1:0] busy;
  logic complete;  // lists, syndromes and pad final
  logic [SLOT_IDX_W-1:0] complete_slot;
  logic [SLOTS-1:0][SEQ_W-1:0] seq;
  logic [SLOTS-1:0] overrun;  // carries the overrun flag
  retry_cfg_t [SLOTS-1:0] cfg;
  logic [SLOTS-1:0][INTERLEAVES-1:0][CAND_CNT_W-1:0] cand_limit;  // c_u
  logic [SLOTS-1:0][INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] syn;  // S_1 at index 0
  logic [SLOTS-1:0][PAD_BITS-1:0] pad;  // CRC bit 31 first
  logic release_valid;  // tlast accepted
  logic [SLOT_IDX_W-1:0] release_slot;

  modport capture(
      output busy, complete, complete_slot, seq, overrun, cfg, cand_limit, syn, pad,
      input release_valid, release_slot
  );
  modport sched(input complete, complete_slot, cfg, cand_limit, syn);
  modport out(input busy, seq, overrun, pad, output release_valid, release_slot);
endinterface
