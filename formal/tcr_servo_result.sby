[options]
mode prove

[engines]
abc pdr

[script]
read_slang tcr_pkg.sv tcr_servo_pkg.sv tcr_servo_cfg_if.sv tcr_servo_ctl_if.sv tcr_servo_det_if.sv tcr_servo_vec_if.sv tcr_servo_res_if.sv tcr_servo_seq.sv tcr_servo_seq_fv.sv --top tcr_servo_seq_fv -G CHECK_GATE=0 -G CHECK_MODE=0
prep -top tcr_servo_seq_fv
flatten

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_servo_pkg.sv
../rtl/tcr_servo_cfg_if.sv
../rtl/tcr_servo_ctl_if.sv
../rtl/tcr_servo_det_if.sv
../rtl/tcr_servo_vec_if.sv
../rtl/tcr_servo_res_if.sv
../rtl/tcr_servo_seq.sv
tcr_servo_seq_fv.sv
