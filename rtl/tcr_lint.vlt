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

// Retry decoder constants give the whole specification, and the checkers and
// the model read some that no RTL module needs.
lint_off -rule UNUSEDPARAM -file "*rtl/tcr_retry_pkg.sv"

// The slot busy flags reach the output unit for its bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_retry_slot_if.sv" -match "*busy*"

// The retry registers ignore the protection attributes, and no register field
// lies in the upper two bytes. The counters read only fail, recovered and
// trials of the delivered status.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_retry_regs.sv" -match "*pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_retry_regs.sv" -match "*pstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_retry_evt_if.sv" -match "*delivered_status*"

// The servo sample path reads only the format, SAM and threshold fields of the
// wedge's configuration, and the rest of the struct is for the sequencer.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_servo_ctl_if.sv" -match "*cfg*"

// Servo constants give the whole register map and the contracts between the
// units, and the checkers, header and model read some that no RTL module needs.
// The servo registers ignore the protection attributes.
lint_off -rule UNUSEDPARAM -file "*rtl/tcr_servo_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tcr_servo_regs.sv" -match "*pprot*"
