[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFV_REFUSE tcr_pkg.sv fakeram7_64x256.sv tcr_snap_if.sv tcr_cfg_if.sv tcr_evt_if.sv tcr_adapt_if.sv tcr_ram_sp.sv tcr_regs_counter.sv tcr_regs_apb.sv tcr_regs_zone.sv tcr_regs.sv tcr_regs_fv.sv --top tcr_regs_fv
blackbox fakeram7_64x256
prep -top tcr_regs_fv
cutpoint -blackbox
flatten

[files]
../rtl/tcr_pkg.sv
../rtl/tcr_snap_if.sv
../rtl/tcr_cfg_if.sv
../rtl/tcr_evt_if.sv
../rtl/tcr_adapt_if.sv
../rtl/tcr_ram_sp.sv
../rtl/tcr_regs_counter.sv
../rtl/tcr_regs_apb.sv
../rtl/tcr_regs_zone.sv
../rtl/tcr_regs.sv
../rtl/sim/fakeram7_64x256.sv
tcr_regs_fv.sv
