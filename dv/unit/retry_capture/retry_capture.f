rtl/tcr_pkg.sv
rtl/tcr_rsdec_gf_pkg.sv
rtl/tcr_retry_pkg.sv
rtl/tcr_retry_cfg_if.sv
rtl/tcr_retry_rank_if.sv
rtl/tcr_retry_slot_if.sv
rtl/tcr_retry_mem_if.sv
rtl/tcr_retry_evt_if.sv
rtl/tcr_rsdec_fill.sv
rtl/tcr_rsdec_syn.sv
rtl/tcr_retry_capture.sv
rtl/tcr_retry_rank.sv
dv/checkers/tcr_retry_capture_chk.sv
dv/checkers/tcr_retry_rank_chk.sv
dv/unit/retry_capture/tcr_retry_capture_tb.sv
