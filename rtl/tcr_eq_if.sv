// Equalized words and tentative decisions from the equalizer to the detector.
interface tcr_eq_if;
  import tcr_pkg::*;

  logic                         valid;
  logic [LANES-1:0][  EQ_W-1:0] z;
  logic [LANES-1:0][TENT_W-1:0] tent;
  logic [LANES-1:0]             gate;
  logic                         read_start;
  logic                         sector_start;
  logic                         read_end;

  modport source(output valid, z, tent, gate, read_start, sector_start, read_end);
  modport sink(input valid, z, tent, gate, read_start, sector_start, read_end);
endinterface
