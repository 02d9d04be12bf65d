+incdir+dv/servo
rtl/tcr_pkg.sv
rtl/tcr_servo_pkg.sv
dv/servo/tcr_servo_tb_if.sv
dv/servo/tcr_servo_tb_pkg.sv
dv/gl/tcr_servo_gl_chk.sv
dv/servo/tb_servo.sv
