// Framed detector words from sync and framing to the modulation decoder.
interface tcr_frame_if;
  import tcr_pkg::*;

  logic                        valid;
  logic [LANES-1:0]            nrz;
  logic [LANES-1:0][REL_W-1:0] rel;
  logic [LANES-1:0]            data_mask;  // lanes inside the data field
  logic                        field_first;  // word holds the first data bit
  logic                        field_last;  // word holds the last data bit
  logic                        field_abort;  // sector aborted at this word

  modport source(output valid, nrz, rel, data_mask, field_first, field_last, field_abort);
  modport sink(input valid, nrz, rel, data_mask, field_first, field_last, field_abort);
endinterface
