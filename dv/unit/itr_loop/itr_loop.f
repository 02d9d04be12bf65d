rtl/tcr_pkg.sv
rtl/tcr_itr_loop.sv
dv/unit/itr_loop/tcr_itr_loop_tb.sv
