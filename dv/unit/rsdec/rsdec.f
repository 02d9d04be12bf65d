rtl/tcr_pkg.sv
rtl/tcr_rsdec_gf_pkg.sv
rtl/tcr_syncpos_if.sv
rtl/tcr_lastref_if.sv
rtl/tcr_sym_if.sv
rtl/tcr_evt_if.sv
rtl/tcr_ram_sp.sv
rtl/sim/fakeram_256x128.sv
rtl/tcr_rsdec_ctrl.sv
rtl/tcr_rsdec_fill.sv
rtl/tcr_rsdec_syn.sv
rtl/tcr_rsdec_kes.sv
rtl/tcr_rsdec_chien.sv
rtl/tcr_slot_rmw.sv
rtl/tcr_rsdec_fix.sv
rtl/tcr_rsdec_corr.sv
rtl/tcr_rsdec_crc.sv
rtl/tcr_rsdec_out.sv
rtl/tcr_rsdec.sv
dv/checkers/tcr_rsdec_chk.sv
dv/unit/rsdec/tcr_rsdec_tb_pkg.sv
dv/unit/rsdec/tcr_rsdec_tb.sv
