# RESET
# Placement has built the reset tree by now, so the reset is timed from here on like a data input.
unset_path_exceptions -from [get_ports i_rst_n]
