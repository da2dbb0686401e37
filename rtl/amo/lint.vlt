`verilator_config

// The package lists every size of the unit, also those only the testbench and documents use
lint_off -rule UNUSEDPARAM -file "*/bzm_amo_pkg.sv"

// Field extractors take a whole address and return a part of it by design
lint_off -rule UNUSEDSIGNAL -file "*/bzm_amo_pkg.sv" -match "*function variable*"
