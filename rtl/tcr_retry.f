rtl/tcr_pkg.sv
rtl/tcr_rsdec_gf_pkg.sv
rtl/tcr_retry_pkg.sv
rtl/tcr_retry_cfg_if.sv
rtl/tcr_retry_rank_if.sv
rtl/tcr_retry_slot_if.sv
rtl/tcr_retry_wb_if.sv
rtl/tcr_retry_mem_if.sv
rtl/tcr_retry_evt_if.sv
rtl/tcr_ram_sp.sv
rtl/tcr_rsdec_fill.sv
rtl/tcr_rsdec_syn.sv
rtl/tcr_rsdec_kes.sv
rtl/tcr_rsdec_chien.sv
rtl/tcr_rsdec_crc.sv
rtl/tcr_retry_capture.sv
rtl/tcr_retry_rank.sv
rtl/tcr_retry_engine.sv
rtl/tcr_retry_suspect.sv
rtl/tcr_retry_sched.sv
rtl/tcr_slot_rmw.sv
rtl/tcr_retry_out.sv
rtl/tcr_retry_regs.sv
rtl/tcr_retry_top.sv
