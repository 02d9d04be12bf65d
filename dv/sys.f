+define+TCR_SYSTEM
rtl/tcr_retry_pkg.sv
rtl/tcr_retry_cfg_if.sv
rtl/tcr_retry_rank_if.sv
rtl/tcr_retry_slot_if.sv
rtl/tcr_retry_wb_if.sv
rtl/tcr_retry_mem_if.sv
rtl/tcr_retry_evt_if.sv
rtl/tcr_retry_capture.sv
rtl/tcr_retry_rank.sv
rtl/tcr_retry_engine.sv
rtl/tcr_retry_suspect.sv
rtl/tcr_retry_sched.sv
rtl/tcr_slot_rmw.sv
rtl/tcr_retry_out.sv
rtl/tcr_retry_regs.sv
rtl/tcr_retry_top.sv
dv/checkers/tcr_retry_capture_chk.sv
dv/checkers/tcr_retry_rank_chk.sv
dv/checkers/tcr_retry_sched_chk.sv
dv/checkers/tcr_retry_out_chk.sv
dv/checkers/tcr_retry_regs_chk.sv
dv/checkers/tcr_retry_top_chk.sv
dv/checkers/tcr_retry_cover_chk.sv
dv/tb/tcr_tb_sys_pkg.sv
-f dv/tb.f
