+incdir+dv/tb
dv/tb/tcr_tb_pkg.sv
dv/checkers/tcr_det_chk.sv
dv/checkers/tcr_eq_chk.sv
dv/checkers/tcr_itr_chk.sv
dv/checkers/tcr_moddec_chk.sv
dv/checkers/tcr_regs_chk.sv
dv/checkers/tcr_rsdec_chk.sv
dv/checkers/tcr_sync_chk.sv
dv/checkers/tcr_top_chk.sv
dv/checkers/tcr_tap_chk.sv
dv/checkers/tcr_cover_chk.sv
dv/tb/tb.sv
