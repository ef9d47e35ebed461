set clock_period 3125
set io_max [expr {$clock_period * 0.30}]
set io_min [expr {$clock_period * 0.05}]

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# PORT CLOCK
# The blocks around this one take the same clock through a tree like ours, so their registers
# switch about one insertion delay after the edge at i_clk. The port delays therefore count from a
# virtual clock with 200 ps of source latency. Counted from the edge at the port, every input
# reached its register one insertion delay early, and hold repair buffered each input path. The
# 200 ps stay below our insertion delay at both corners (about 270 ps at BC, 400 ps to 450 ps at
# WC), so that no input is checked for hold against a later edge than its register sees.
set insertion_delay 200
create_clock -name port_clock -period $clock_period
set_clock_latency -source $insertion_delay [get_clocks port_clock]

# Until clock tree synthesis our registers take the same delay as ideal latency, so that the port
# paths are timed before the tree as they will be behind it. The propagated tree replaces it.
set_clock_latency $insertion_delay [get_clocks core_clock]

# UNCERTAINTY
set_clock_uncertainty -setup 50 [all_clocks]

# Hold is checked against the same edge, so period jitter drops out, and behind the tree the skew
# is timed as built. The 20 ps cover the error of the extracted tree.
set_clock_uncertainty -hold 20 [all_clocks]

# The macros have one Liberty view, which BC times as well, so their hold there is not
# characterized. Their clock pins keep 50 ps for hold, because routing took 25 ps to 32 ps of hold
# from the register-file write data after repair.
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set_clock_uncertainty -hold 50 [get_pins -of_objects $macros -filter "direction == input && name =~ *clk"]

# PORT DELAYS
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock port_clock $inputs
set_input_delay -min $io_min -clock port_clock $inputs
set_output_delay -max $io_max -clock port_clock [all_outputs]
set_output_delay -min $io_min -clock port_clock [all_outputs]

set_load 2.0 [all_outputs]

# RESET
# The reset is left untimed in synthesis and up to placement, because it reaches every register
# unbuffered until placement builds its tree. The layout takes this exception back before clock
# tree synthesis (syn/reset_timing.tcl).
set_false_path -from [get_ports i_rst_n]
