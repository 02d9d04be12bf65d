// Sample path bench at 3 samples per cell, where two bit windows end in some clocks.
module tcr_servo_path_fast_tb;

  // Below the zone table's range of 4 to 16, which only this bench drives,
  // so that the path's second decision slot is used.
  localparam int FAST_SPC = 3;

  tcr_servo_path_tb #(.SPC(FAST_SPC)) u_bench ();

endmodule
