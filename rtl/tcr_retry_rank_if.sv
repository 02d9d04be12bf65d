// Ranked symbols from capture to the rank lists, and the lists to the scheduler.
interface tcr_retry_rank_if;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  logic valid;
  logic [SLOT_IDX_W-1:0] slot;
  logic [INTERLEAVE_W-1:0] interleave;
  logic [RS_POS_W-1:0] index;  // j = p div 4
  logic [RANK_KEY_W-1:0] key;
  logic clear;  // before a symbol in the same cycle
  logic [SLOT_IDX_W-1:0] clear_slot;
  logic [SLOTS-1:0][INTERLEAVES-1:0][RANK_LEN-1:0][RS_POS_W-1:0] list;  // index, rank order

  modport capture(output valid, slot, interleave, index, key, clear, clear_slot);
  modport rank(input valid, slot, interleave, index, key, clear, clear_slot, output list);
  modport sched(input list);
endinterface
