`verilator_config

// The memory-table helpers take a whole table entry and read only the fields
// they need.
lint_off -rule UNUSEDSIGNAL -file "*/shk_pkg.sv" -match "*function variable*"

// Every unit imports the whole package and uses only some of its constants.
lint_off -rule UNUSEDPARAM -file "*/shk_pkg.sv"
