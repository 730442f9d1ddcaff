`verilator_config

// Drop the padding bits of the last macro column, which the RAM wrappers read back but never use
lint_off -rule UNUSEDSIGNAL -file "*rtl/tct_ram_1*.sv" -match "*selected_rdata*"

// Drop the row bits of the registered write address of a macro array of several rows, whose write
// row is decoded from the address ahead of that register
lint_off -rule UNUSEDSIGNAL -file "*rtl/tct_ram_1r1w.sv" -match "*req_waddr_r*"

// Allow unused package constants, because the package serves every build and unit and no build
// uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/tct_pkg.sv"

// Allow record packers to ignore fields that the record layout does not carry
lint_off -rule UNUSEDSIGNAL -file "*rtl/tct_pkg.sv" -match "*cluster*"

// Let the reset synchronizer and tree start in reset in simulation. Their flops have no reset of
// their own, and without a start value every unit would run from unknown state until the pin
// reaches it. Synthesis reads the declarations without start values.
lint_off -rule PROCASSINIT -file "*rtl/tct_reset_sync.sv"
lint_off -rule PROCASSINIT -file "*rtl/tct_reset_tree.sv"
