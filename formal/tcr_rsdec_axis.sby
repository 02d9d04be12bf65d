[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFV_AXIS tcr_pkg.sv tcr_rsdec_ctrl.sv tcr_rsdec_fill.sv tcr_rsdec_out.sv tcr_rsdec_slot_fv.sv --top tcr_rsdec_slot_fv
prep -top tcr_rsdec_slot_fv

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_rsdec_ctrl.sv
../rtl/tcr_rsdec_fill.sv
../rtl/tcr_rsdec_out.sv
tcr_rsdec_slot_fv.sv
