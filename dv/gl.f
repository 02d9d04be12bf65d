+incdir+dv/tb
+define+TCR_GATE_LEVEL
rtl/tcr_pkg.sv
rtl/sim/fakeram_256x128.sv
rtl/sim/fakeram7_64x256.sv
dv/tb/tcr_tb_pkg.sv
dv/checkers/tcr_top_chk.sv
dv/gl/tcr_gl_chk.sv
dv/tb/tb.sv
