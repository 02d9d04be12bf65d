[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang --unroll-limit=1000000 tcr_pkg.sv tcr_retry_pkg.sv tcr_retry_rank_if.sv tcr_retry_rank.sv tcr_retry_rank_fv.sv --top tcr_retry_rank_fv
prep -top tcr_retry_rank_fv

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_retry_pkg.sv
../rtl/tcr_retry_rank_if.sv
../rtl/tcr_retry_rank.sv
tcr_retry_rank_fv.sv
