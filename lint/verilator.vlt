`verilator_config
// Every waiver names its reason.

// The package holds constants for every unit, and a lint run of one unit
// (or of a build without the later units) does not use all of them.
lint_off -rule UNUSEDPARAM -file "*rl_pkg.sv"

// The register block ignores PPROT.
lint_off -rule UNUSEDSIGNAL -file "*rl_top.sv" -match "*'i_apb_pprot'*"
