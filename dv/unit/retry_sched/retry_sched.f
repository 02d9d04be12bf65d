rtl/tcr_pkg.sv
rtl/tcr_rsdec_gf_pkg.sv
rtl/tcr_retry_pkg.sv
rtl/tcr_retry_rank_if.sv
rtl/tcr_retry_slot_if.sv
rtl/tcr_retry_wb_if.sv
rtl/tcr_retry_evt_if.sv
rtl/tcr_rsdec_kes.sv
rtl/tcr_rsdec_chien.sv
rtl/tcr_retry_engine.sv
rtl/tcr_retry_suspect.sv
rtl/tcr_retry_sched.sv
dv/checkers/tcr_retry_sched_chk.sv
dv/unit/retry_sched/tcr_retry_sched_tb.sv
