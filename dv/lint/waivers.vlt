`verilator_config

// Drop the padding bits of the last macro column, which the RAM wrappers read back but never use
lint_off -rule UNUSEDSIGNAL -file "*rtl/tct_ram_1*.sv" -match "*selected_rdata*"

// Allow unused package constants, because the package serves every build and unit and no build
// uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/tct_pkg.sv"

// Allow record packers to ignore fields that the record layout does not carry
lint_off -rule UNUSEDSIGNAL -file "*rtl/tct_pkg.sv" -match "*cluster*"
