-f rtl/tcr.f
rtl/sim/fakeram_256x128.sv
rtl/sim/fakeram7_64x256.sv
