[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang tcr_pkg.sv tcr_moddec_erase.sv tcr_moddec_erase_fv.sv --top tcr_moddec_erase_fv
prep -top tcr_moddec_erase_fv

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_moddec_erase.sv
tcr_moddec_erase_fv.sv
