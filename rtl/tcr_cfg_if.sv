// Global configuration from the register unit.
interface tcr_cfg_if;
  import tcr_pkg::*;

  logic [ SYNC_QUAL_W-1:0] qual_len;  // bits
  logic [SYNC_LIMIT_W-1:0] acq_limit;  // bits
  logic [SYNC_LIMIT_W-1:0] search_window;  // bits
  logic                    freeze_timing;
  logic                    freeze_gain;
  logic                    freeze_dc;
  logic                    freeze_lms;
  logic [       REL_W-1:0] erase_thr_edc;
  logic [       REL_W-1:0] erase_thr_low;
  logic [ ERASE_CNT_W-1:0] erase_cap;  // above ERASE_MAX acts as ERASE_MAX
  logic                    tap_enable;

  modport regs(
      output qual_len, acq_limit, search_window,
      output freeze_timing, freeze_gain, freeze_dc, freeze_lms,
      output erase_thr_edc, erase_thr_low, erase_cap, tap_enable
  );
  modport unit(
      input qual_len, acq_limit, search_window,
      input freeze_timing, freeze_gain, freeze_dc, freeze_lms,
      input erase_thr_edc, erase_thr_low, erase_cap, tap_enable
  );
endinterface
