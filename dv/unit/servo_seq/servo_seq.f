rtl/tcr_pkg.sv
rtl/tcr_servo_pkg.sv
rtl/tcr_servo_cfg_if.sv
rtl/tcr_servo_ctl_if.sv
rtl/tcr_servo_det_if.sv
rtl/tcr_servo_vec_if.sv
rtl/tcr_servo_res_if.sv
rtl/tcr_servo_seq.sv
dv/checkers/tcr_servo_seq_chk.sv
dv/unit/servo_seq/tcr_servo_seq_tb.sv
