rtl/tcr_pkg.sv
rtl/tcr_servo_pkg.sv
rtl/tcr_servo_ctl_if.sv
rtl/tcr_servo_det_if.sv
rtl/tcr_servo_lane_if.sv
rtl/tcr_servo_vec_if.sv
rtl/tcr_servo_phase.sv
rtl/tcr_servo_corr.sv
rtl/tcr_servo_bits.sv
dv/checkers/tcr_servo_phase_chk.sv
dv/checkers/tcr_servo_bits_chk.sv
dv/unit/servo_path/tcr_servo_path_tb.sv
dv/unit/servo_path_fast/tcr_servo_path_fast_tb.sv
