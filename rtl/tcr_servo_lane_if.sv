// Per-lane phase, windows and samples from the phase unit to the correlator and bit units.
interface tcr_servo_lane_if;
  import tcr_pkg::LANES;
  import tcr_pkg::ADC_W;
  import tcr_pkg::LANE_W;
  import tcr_servo_pkg::*;

  localparam int unsigned GRID_INDEX_W = CELL_PHASE_W - PHASE_FRAC_W - 1;  // grid points, 2 cells apart

  // SAMPLES, in their own clock
  logic                                     run;  // ctl.run of the clock
  logic                                     rise;  // first clock of a wedge
  logic [      LANES-1:0][       ADC_W-1:0] sample;
  logic [      LANES-1:0][ SINE_ADDR_W-1:0] addr;  // p[25:20]
  logic [      LANES-1:0]                   block_last;  // last sample of a 16-cell block

  // BIT WINDOWS, one clock after their samples
  logic                                     bit_run;
  logic                                     bit_rise;
  logic                                     bit_grid_new;  // grid set for this clock's samples
  logic [      LANES-1:0][       ADC_W-1:0] bit_sample;
  logic                                     bit_win_prev;  // sample before lane 0 in a window
  logic [      LANES-1:0]                   bit_win;  // r < 2^24
  logic [      LANES-1:0]                   bit_last;  // last sample of any window
  logic [      LANES-1:0]                   bit_strobe;  // last sample of a window that gives a bit
  logic [      LANES-1:0]                   bit_anchor;  // first sample with r >= 2^23
  logic [      LANES-1:0][GRID_INDEX_W-1:0] bit_grid;  // (p - delta + 2^23) >> 25
  logic [    DELTA_W-1:0]                   bit_delta;
  logic [TB_W-LANE_W-1:0]                   bit_clock;  // sample time of lane 0 over LANES

  // BURST WINDOWS, two clocks after their samples
  logic                                     burst_clear;  // new wedge reference or rise
  logic [      LANES-1:0]                   burst_win;
  logic                                     burst_end;  // window's last sample in this clock
  logic [            1:0]                   burst_index;  // 0 to 3 for A to D

  modport phase(
      output run, rise, sample, addr, block_last, bit_run, bit_rise, bit_grid_new, bit_sample,
      bit_win_prev, bit_win, bit_last, bit_strobe, bit_anchor, bit_grid, bit_delta, bit_clock,
      burst_clear, burst_win, burst_end, burst_index
  );
  modport corr(
      input run, rise, sample, addr, block_last, burst_clear, burst_win, burst_end, burst_index
  );
  modport bits(
      input bit_run, bit_rise, bit_grid_new, bit_sample, bit_win_prev, bit_win, bit_last,
      bit_strobe, bit_anchor, bit_grid, bit_delta, bit_clock
  );
endinterface
