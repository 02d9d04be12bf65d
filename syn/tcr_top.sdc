# CLOCK
create_clock -name clk -period 2590 [get_ports clk]

# INPUTS
# Every port is synchronous to clk and meets logic on the same die, so the
# outside gets a fifth of the period on each side of the block. The -min values
# are for the hold checks after clock tree synthesis.
set data_inputs [get_ports {adc_data[*] read_gate zone_sel[*] m_axis_tready \
                            paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]}]
set_input_delay -max 518 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs

# The reset is synchronous and reaches the flops through their data logic, so
# it is timed as a data input. Its fan-out tree is left to layout.
set_input_delay -max 518 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]

# The reset reaches about 33,000 flops, and its tree is built only by the
# repair after global placement, so its paths are cut until then. Layout
# takes this exception back before clock tree synthesis (syn/reset_timing.tcl)
# and times the reset from there to sign-off.
set_false_path -from [get_ports rst_n]

# OUTPUTS
set data_outputs [get_ports {m_axis_tdata[*] m_axis_tvalid m_axis_tlast \
                             sts_fail sts_corrected[*] sts_erasures[*] sts_seq[*] sts_overrun_before \
                             evt_sync_found evt_sync_timeout evt_sector_end evt_abort evt_overrun evt_zone_error \
                             tap_valid tap_value[*] tap_score[*] tap_cand tap_first tap_last tap_abort \
                             tap_seq[*] tap_cap[*] \
                             prdata[*] pready pslverr}]
set_output_delay -max 518 -clock clk $data_outputs
set_output_delay -min -50 -clock clk $data_outputs
