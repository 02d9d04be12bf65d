rtl/tcr_pkg.sv
rtl/tcr_servo_pkg.sv
rtl/tcr_servo_vec_if.sv
rtl/tcr_servo_res_if.sv
rtl/tcr_servo_cordic.sv
rtl/tcr_servo_pes.sv
dv/checkers/tcr_servo_cordic_chk.sv
dv/checkers/tcr_servo_pes_chk.sv
dv/unit/servo_cordic/tcr_servo_cordic_tb.sv
