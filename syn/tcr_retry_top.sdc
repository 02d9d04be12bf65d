# CLOCK
create_clock -name clk -period 2590 [get_ports clk]

# INPUTS
# The retry decoder sits next to the read channel and the controller on the
# same die, so each side gets a fifth of the period, as for the channel.
set data_inputs [get_ports {s_sym_valid s_sym_value[*] s_sym_score[*] s_sym_cand s_sym_first \
                            s_sym_last s_sym_abort s_sym_seq[*] s_sym_cap[*] m_axis_tready \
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
set data_outputs [get_ports {m_axis_tdata[*] m_axis_tvalid m_axis_tlast \
                             sts_fail sts_corrected[*] sts_k_total[*] sts_iterations[*] sts_trials[*] \
                             sts_seq[*] sts_overrun_before evt_overrun evt_protocol \
                             prdata[*] pready pslverr}]
set_output_delay -max 518 -clock clk $data_outputs
set_output_delay -min -50 -clock clk $data_outputs
