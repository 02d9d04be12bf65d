+incdir+dv/retry
dv/retry/tcr_retry_tb_if.sv
dv/retry/tcr_retry_tb_pkg.sv
dv/checkers/tcr_retry_capture_chk.sv
dv/checkers/tcr_retry_rank_chk.sv
dv/checkers/tcr_retry_sched_chk.sv
dv/checkers/tcr_retry_out_chk.sv
dv/checkers/tcr_retry_regs_chk.sv
dv/checkers/tcr_retry_top_chk.sv
dv/checkers/tcr_retry_cover_chk.sv
dv/retry/tb_retry.sv
