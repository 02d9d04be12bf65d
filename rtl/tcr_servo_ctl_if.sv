// Sequencer controls to the sample path (phase, correlator and bit units).
interface tcr_servo_ctl_if;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  logic                          rise_next;  // the next clock is a rise clock
  logic       [      FREQ_W-1:0] freq_next;  // F taken for that rise, with rise_next
  logic       [      FREQ_W-1:0] freq_early;  // freq_next of the next clock
  servo_cfg_t                    cfg;  // values taken at the rise, from the rise clock on
  logic       [        TB_W-1:0] timebase;  // 8n in clock n
  logic                          run;  // samples of this clock belong to the wedge
  logic                          search;  // SEARCH rules for the SAM, else TRACK

  // grid
  logic                          grid_set;  // pulse, grid active for the samples of this clock on
  logic       [     DELTA_W-1:0] grid_delta;
  logic                          grid_drop;  // pulse, no bits from the samples of this clock on

  // SAM in TRACK
  logic       [        TB_W-1:0] pred_anchor;  // floor(P)
  logic                          sam_disarm;  // pulse, the window closed without a SAM

  // wedge phase and bursts
  logic       [        TB_W-1:0] coast_sample;  // P_s, valid while run
  logic                          ref_set;  // pulse, burst windows from the samples of this clock on
  logic       [CELL_PHASE_W-1:0] ref_phase;

  modport seq(
      output rise_next, freq_next, freq_early, cfg, timebase, run, search, grid_set, grid_delta, grid_drop,
      pred_anchor, sam_disarm, coast_sample, ref_set, ref_phase
  );
  modport path(
      input rise_next, freq_next, freq_early, cfg, timebase, run, search, grid_set, grid_delta, grid_drop,
      pred_anchor, sam_disarm, coast_sample, ref_set, ref_phase
  );
endinterface
