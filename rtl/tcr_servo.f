rtl/tcr_pkg.sv
rtl/tcr_servo_pkg.sv
rtl/tcr_servo_cfg_if.sv
rtl/tcr_servo_ctl_if.sv
rtl/tcr_servo_det_if.sv
rtl/tcr_servo_lane_if.sv
rtl/tcr_servo_vec_if.sv
rtl/tcr_servo_res_if.sv
rtl/tcr_servo_phase.sv
rtl/tcr_servo_corr.sv
rtl/tcr_servo_bits.sv
rtl/tcr_servo_cordic.sv
rtl/tcr_servo_seq.sv
rtl/tcr_servo_pes.sv
rtl/tcr_servo_regs.sv
rtl/tcr_servo_top.sv
