// Register configuration from the retry registers to capture, which takes it per sector.
interface tcr_retry_cfg_if;
  import tcr_retry_pkg::*;

  retry_cfg_t cfg;

  modport regs(output cfg);
  modport capture(input cfg);
endinterface
