rtl/tcr_pkg.sv
rtl/tcr_servo_pkg.sv
rtl/tcr_servo_cfg_if.sv
rtl/tcr_servo_res_if.sv
rtl/tcr_servo_regs.sv
dv/checkers/tcr_servo_regs_chk.sv
dv/unit/servo_regs/tcr_servo_regs_tb.sv
