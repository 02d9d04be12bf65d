// RS symbols and erasure lists from the modulation decoder to the RS decoder.
interface tcr_sym_if;
  import tcr_pkg::*;

  logic                                                  sym_valid;
  logic [      SYM_W-1:0]                                sym_value;
  logic [  SYM_IDX_W-1:0]                                sym_index;  // 0 to 3,439 in disk order
  logic [      REL_W-1:0]                                sym_score;
  logic                                                  sym_cand;
  logic                                                  sector_done;  // lists valid, one cycle
  logic                                                  sector_abort;  // one cycle
  logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               erase_count;
  logic [INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos;  // index within the interleave

  modport source(
      output sym_valid, sym_value, sym_index, sym_score, sym_cand, sector_done, sector_abort,
      output erase_count, erase_pos
  );
  modport sink(
      input sym_valid, sym_value, sym_index, sym_score, sym_cand, sector_done, sector_abort,
      input erase_count, erase_pos
  );
endinterface
