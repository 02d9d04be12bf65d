// Detections of the sample path to the sequencer.
interface tcr_servo_det_if;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  // blocks, BLOCK_LAT after the block end clock
  logic                           block_done;
  logic                           block_qualified;
  logic signed [       VEC_W-1:0] block_vec_i;  // blocks b-1 and b, scaled and saturated
  logic signed [       VEC_W-1:0] block_vec_q;

  // SAM, SAM_DET_LAT after the window end clock
  logic                           sam_found;
  logic        [        TB_W-1:0] sam_anchor;
  logic        [CELL_PHASE_W-1:0] sam_phase;  // p_g
  logic                           search_end;  // SEARCH, last tested bit without a match

  // Gray field, before burst A's window
  logic                           gray_done;
  logic        [     TRACK_W-1:0] gray_track;  // binary
  logic        [     WEDGE_W-1:0] gray_wedge;
  logic                           gray_parity_ok;
  logic        [   SRV_REL_W-1:0] gray_rel_min;

  // coasting phase p(coast_sample), valid once that sample has passed
  logic        [CELL_PHASE_W-1:0] coast_phase;

  // high in clock W, the clock that holds the last sample of burst D's window
  logic                           field_end;

  modport phase(output coast_phase, field_end);
  modport corr(output block_done, block_qualified, block_vec_i, block_vec_q);
  modport bits(
      output sam_found, sam_anchor, sam_phase, search_end, gray_done, gray_track, gray_wedge,
      gray_parity_ok, gray_rel_min
  );
  modport seq(
      input block_done, block_qualified, block_vec_i, block_vec_q, sam_found, sam_anchor,
      sam_phase, search_end, gray_done, gray_track, gray_wedge, gray_parity_ok, gray_rel_min,
      coast_phase, field_end
  );
endinterface
