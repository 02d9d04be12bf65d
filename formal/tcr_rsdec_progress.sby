[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --unroll-limit=1000000 tcr_pkg.sv tcr_rsdec_gf_pkg.sv tcr_rsdec_ctrl.sv tcr_rsdec_syn.sv tcr_rsdec_kes.sv tcr_rsdec_chien.sv tcr_slot_rmw.sv tcr_rsdec_fix.sv tcr_rsdec_corr.sv tcr_rsdec_crc.sv tcr_rsdec_progress_fv.sv --top tcr_rsdec_progress_fv
prep -top tcr_rsdec_progress_fv

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_rsdec_gf_pkg.sv
../rtl/tcr_rsdec_ctrl.sv
../rtl/tcr_rsdec_syn.sv
../rtl/tcr_rsdec_kes.sv
../rtl/tcr_rsdec_chien.sv
../rtl/tcr_slot_rmw.sv
../rtl/tcr_rsdec_fix.sv
../rtl/tcr_rsdec_corr.sv
../rtl/tcr_rsdec_crc.sv
tcr_rsdec_progress_fv.sv
