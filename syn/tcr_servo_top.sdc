# CLOCK
create_clock -name clk -period 2590 [get_ports clk]

# INPUTS
# The ADC samples arrive from the same flops that feed the read channel, and
# the controller sits on the same die, so each side gets a fifth of the
# period, as for the other blocks.
set data_inputs [get_ports {adc_data[*] zone_sel[*] \
                            paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]}]
set_input_delay -max 518 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs

# The reset is synchronous and timed as a data input. Its tree is built by
# the repair after global placement, so its paths are cut until then, as in
# the channel's constraints.
set_input_delay -max 518 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# OUTPUTS
set data_outputs [get_ports {servo_gate srv_* evt_* prdata[*] pready pslverr}]
set_output_delay -max 518 -clock clk $data_outputs
set_output_delay -min -50 -clock clk $data_outputs
