[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang tcr_pkg.sv tcr_retry_pkg.sv tcr_retry_slot_if.sv tcr_retry_wb_if.sv tcr_retry_mem_if.sv tcr_retry_evt_if.sv tcr_slot_rmw.sv tcr_retry_out.sv tcr_retry_free_fv.sv tcr_retry_release_fv.sv --top tcr_retry_release_fv
prep -top tcr_retry_release_fv

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_retry_pkg.sv
../rtl/tcr_retry_slot_if.sv
../rtl/tcr_retry_wb_if.sv
../rtl/tcr_retry_mem_if.sv
../rtl/tcr_retry_evt_if.sv
../rtl/tcr_slot_rmw.sv
../rtl/tcr_retry_out.sv
tcr_retry_free_fv.sv
tcr_retry_release_fv.sv
