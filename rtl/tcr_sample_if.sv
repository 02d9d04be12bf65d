// Interpolated bit-rate words from the timing recovery to the equalizer.
interface tcr_sample_if;
  import tcr_pkg::*;

  logic                           valid;
  logic [LANES-1:0][SAMPLE_W-1:0] sample;  // lane 0 is the earliest bit
  logic [LANES-1:0]               gate;  // read gate at each bit's last-tap cycle
  logic                           read_start;  // word 0 of a read
  logic                           sector_start;
  logic                           read_end;  // last word of a read

  modport source(output valid, sample, gate, read_start, sector_start, read_end);
  modport sink(input valid, sample, gate, read_start, sector_start, read_end);
endinterface
