+incdir+dv/servo
dv/servo/tcr_servo_tb_if.sv
dv/servo/tcr_servo_tb_pkg.sv
dv/checkers/tcr_servo_phase_chk.sv
dv/checkers/tcr_servo_corr_chk.sv
dv/checkers/tcr_servo_bits_chk.sv
dv/checkers/tcr_servo_cordic_chk.sv
dv/checkers/tcr_servo_seq_chk.sv
dv/checkers/tcr_servo_pes_chk.sv
dv/checkers/tcr_servo_regs_chk.sv
dv/checkers/tcr_servo_cover_chk.sv
dv/servo/tb_servo.sv
