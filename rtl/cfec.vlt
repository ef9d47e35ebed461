`verilator_config

// The package holds constants shared by every unit and by the testbench,
// so a unit that uses a subset leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*/cfec_pkg.sv"

// FIFO fill counts and other unused status outputs are left open by name.
lint_off -rule PINCONNECTEMPTY
