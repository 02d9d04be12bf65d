// Global configuration from the register unit.
interface tcr_cfg_if;
  logic [ 7:0] qual_len;  // bits
  logic [15:0] acq_limit;  // bits
  logic [15:0] search_window;  // bits

  modport regs(output qual_len, acq_limit, search_window);
  modport unit(input qual_len, acq_limit, search_window);
endinterface
