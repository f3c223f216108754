`verilator_config

// The package holds constants and types for every unit and build, so a build
// or a unit linted alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/lbn_pkg.sv"

// The timing set and controller settings are broadcast whole to every unit,
// and each unit reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'grp_chn_timing'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'grp_chn_cfg'*"
