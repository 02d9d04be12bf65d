[options]
mode prove

[engines]
abc pdr

[script]
read_slang tcr_pkg.sv tcr_itr_gearbox.sv tcr_itr_gearbox_fv.sv --top tcr_itr_gearbox_fv
prep -top tcr_itr_gearbox_fv

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_itr_gearbox.sv
tcr_itr_gearbox_fv.sv
