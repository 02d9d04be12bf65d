// Per-lane phase, windows and samples from the phase unit to the correlator and bit units.
interface tcr_servo_lane_if;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  logic placeholder;

  modport phase(output placeholder);
  modport corr(input placeholder);
  modport bits(input placeholder);
endinterface
