// Detector decisions with reliabilities, from the detector to sync and framing.
interface tcr_det_if;
  import tcr_pkg::*;

  logic                         valid;
  logic                         ready;  // threshold table expanded for this sector
  logic [LANES-1:0]             nrz;  // 1 is +1
  logic [LANES-1:0][ REL_W-1:0] rel;  // 0 is least reliable
  logic [LANES-1:0][TENT_W-1:0] tent;
  logic [LANES-1:0]             gate;
  logic                         read_start;
  logic                         sector_start;
  logic                         read_end;

  modport source(output valid, ready, nrz, rel, tent, gate, read_start, sector_start, read_end);
  modport sink(input valid, ready, nrz, rel, tent, gate, read_start, sector_start, read_end);
endinterface
