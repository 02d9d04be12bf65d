rtl/tcr_pkg.sv
rtl/tcr_retry_pkg.sv
rtl/tcr_retry_rank_if.sv
rtl/tcr_retry_rank.sv
dv/checkers/tcr_retry_rank_chk.sv
dv/unit/retry_rank/tcr_retry_rank_tb.sv
