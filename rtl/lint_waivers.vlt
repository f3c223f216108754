`verilator_config

// The package holds constants and types for every unit and build, so a build
// or a unit linted alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/lbn_pkg.sv"
