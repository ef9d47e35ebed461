set clock_period 3125
set io_max [expr {$clock_period * 0.30}]
set io_min [expr {$clock_period * 0.05}]

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# PORT DELAYS
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

set_load 2.0 [all_outputs]

# RESET
# The reset is left untimed in synthesis and up to placement, because it reaches every register
# unbuffered until placement builds its tree. The layout takes this exception back before clock
# tree synthesis (syn/reset_timing.tcl).
set_false_path -from [get_ports i_rst_n]
