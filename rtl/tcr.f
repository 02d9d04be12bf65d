rtl/tcr_pkg.sv
rtl/tcr_rsdec_gf_pkg.sv
rtl/tcr_interp_pkg.sv
rtl/tcr_sample_if.sv
rtl/tcr_eq_if.sv
rtl/tcr_det_if.sv
rtl/tcr_frame_if.sv
rtl/tcr_sym_if.sv
rtl/tcr_syncpos_if.sv
rtl/tcr_lastref_if.sv
rtl/tcr_snap_if.sv
rtl/tcr_cfg_if.sv
rtl/tcr_evt_if.sv
rtl/tcr_ted_if.sv
rtl/tcr_adapt_if.sv
rtl/tcr_ram_sp.sv
rtl/tcr_itr_nco.sv
rtl/tcr_itr_lane.sv
rtl/tcr_itr_gearbox.sv
rtl/tcr_itr_acq.sv
rtl/tcr_itr_detect.sv
rtl/tcr_itr_loop.sv
rtl/tcr_itr.sv
rtl/tcr_eq_adapt.sv
rtl/tcr_eq.sv
rtl/tcr_det_table.sv
rtl/tcr_det_rel.sv
rtl/tcr_det.sv
rtl/tcr_sync_corr.sv
rtl/tcr_sync.sv
rtl/tcr_moddec_erase.sv
rtl/tcr_moddec.sv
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
rtl/tcr_regs_counter.sv
rtl/tcr_regs_apb.sv
rtl/tcr_regs_zone.sv
rtl/tcr_regs.sv
rtl/tcr_tap.sv
rtl/tcr_top.sv
