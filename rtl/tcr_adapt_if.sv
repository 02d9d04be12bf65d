// Adapted loop values from the timing recovery and the equalizer to the register unit.
interface tcr_adapt_if;
  import tcr_pkg::*;

  logic [  OMEGA_W-1:0]                freq;  // step integrator, Q2.24 ADC samples per bit
  logic [  EQ_TAPS-1:0][EQ_COEF_W-1:0] tap;
  logic [EQ_GAIN_W-1:0]                gain;
  logic [  EQ_DC_W-1:0]                dc;

  modport itr(output freq);
  modport eq(output tap, gain, dc);
  modport regs(input freq, tap, gain, dc);
endinterface
