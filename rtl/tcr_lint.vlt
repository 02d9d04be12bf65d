`verilator_config

// Package constants describe the whole sector format and zone layout, which the
// reference model shares, so some are read by no RTL module.
lint_off -rule UNUSEDPARAM -file "*rtl/tcr_pkg.sv"

// The event carries the specification's name.
lint_off -rule SYMRSVDWORD -file "*rtl/tcr_evt_if.sv" -match "*abort*"

// Sideband kept on every stage so that each word carries the same marks; the
// last consumers count field bits and read starts themselves.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_frame_if.sv" -match "*field_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_det_if.sv" -match "*sector_start*"
