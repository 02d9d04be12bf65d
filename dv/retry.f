+incdir+dv/retry
dv/retry/tcr_retry_tb_if.sv
dv/retry/tcr_retry_tb_pkg.sv
dv/retry/tb_retry.sv
