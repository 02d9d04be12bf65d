[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --unroll-limit=1000000 tcr_pkg.sv tcr_retry_pkg.sv tcr_retry_rank_if.sv tcr_retry_slot_if.sv tcr_retry_wb_if.sv tcr_retry_evt_if.sv tcr_retry_sched.sv tcr_retry_free_fv.sv tcr_retry_progress_fv.sv --top tcr_retry_progress_fv
prep -top tcr_retry_progress_fv
flatten
cutpoint w:u_sched.store_index w:u_sched.store_value w:u_sched.u_engine.corr_index w:u_sched.u_engine.corr_value

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_retry_pkg.sv
../rtl/tcr_retry_rank_if.sv
../rtl/tcr_retry_slot_if.sv
../rtl/tcr_retry_wb_if.sv
../rtl/tcr_retry_evt_if.sv
../rtl/tcr_retry_sched.sv
tcr_retry_free_fv.sv
tcr_retry_progress_fv.sv
