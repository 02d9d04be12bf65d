-f rtl/tcr_retry.f
rtl/sim/fakeram_256x128.sv
