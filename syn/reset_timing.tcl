# RESET TIMING
# The reset tree is built by now, so the false path that the SDC puts on the
# reset for synthesis and placement is taken back.
unset_path_exceptions -from [get_ports rst_n]
