rtl/tcr_pkg.sv
rtl/tcr_interp_pkg.sv
rtl/tcr_snap_if.sv
rtl/tcr_syncpos_if.sv
rtl/tcr_sample_if.sv
rtl/tcr_lastref_if.sv
rtl/tcr_cfg_if.sv
rtl/tcr_ted_if.sv
rtl/tcr_adapt_if.sv
rtl/tcr_itr_nco.sv
rtl/tcr_itr_lane.sv
rtl/tcr_itr_gearbox.sv
rtl/tcr_itr_acq.sv
rtl/tcr_itr_detect.sv
rtl/tcr_itr_loop.sv
rtl/tcr_itr.sv
dv/checkers/tcr_itr_chk.sv
dv/unit/itr/tcr_itr_tb.sv
