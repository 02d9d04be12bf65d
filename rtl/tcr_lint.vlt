`verilator_config

// Package constants describe the whole sector format and zone layout, which the
// reference model shares; some belong to features that are not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/tcr_pkg.sv"

// The event and its package field carry the specification's name.
lint_off -rule SYMRSVDWORD -file "*rtl/tcr_evt_if.sv" -match "*abort*"
lint_off -rule SYMRSVDWORD -file "*rtl/tcr_pkg.sv" -match "*abort*"

// Interface members driven for units that do not read them yet: erasure scores,
// candidates and lists (correction engine), qualification (timing loop), frame
// reliabilities (erasure marker).
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_sym_if.sv" -match "*sym_score*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_sym_if.sv" -match "*sym_cand*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_sym_if.sv" -match "*erase_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_sym_if.sv" -match "*erase_pos*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_syncpos_if.sv" -match "*qualified*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_frame_if.sv" -match "*rel*"

// Sideband kept on every stage so that each word carries the same marks; the
// last consumers count field bits and read starts themselves.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_frame_if.sv" -match "*field_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_det_if.sv" -match "*sector_start*"

// The snapshot's zone number is visible for debug only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_snap_if.sv" -match "*zone*"
