// One CORDIC vector a clock, in or out.
interface tcr_servo_vec_if;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  logic                       valid;
  logic        [         2:0] tag;  // 0 to 3 bursts A to D, TAG_BLOCK a block pair
  logic signed [   VEC_W-1:0] x;  // input
  logic signed [   VEC_W-1:0] y;
  logic        [CORDIC_W-1:0] magnitude;  // output
  logic        [ ANGLE_W-1:0] phase;

  modport source(output valid, tag, x, y);
  modport sink(input valid, tag, x, y);
  modport result_source(output valid, tag, magnitude, phase);
  modport result_sink(input valid, tag, magnitude, phase);
endinterface
