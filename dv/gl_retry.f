+incdir+dv/retry
rtl/tcr_pkg.sv
rtl/tcr_retry_pkg.sv
rtl/sim/fakeram_256x128.sv
dv/retry/tcr_retry_tb_if.sv
dv/retry/tcr_retry_tb_pkg.sv
dv/gl/tcr_retry_gl_chk.sv
dv/retry/tb_retry.sv
