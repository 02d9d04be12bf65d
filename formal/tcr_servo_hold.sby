[options]
mode prove

[engines]
abc pdr

[script]
read_slang tcr_pkg.sv tcr_servo_pkg.sv tcr_servo_cfg_if.sv tcr_servo_res_if.sv tcr_servo_regs.sv tcr_servo_hold_fv.sv --top tcr_servo_hold_fv
prep -top tcr_servo_hold_fv
flatten

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_servo_pkg.sv
../rtl/tcr_servo_cfg_if.sv
../rtl/tcr_servo_res_if.sv
../rtl/tcr_servo_regs.sv
tcr_servo_hold_fv.sv
