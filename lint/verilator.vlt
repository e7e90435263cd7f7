`verilator_config
// Every waiver names its reason.

// The package holds constants for every unit, and a build of some units
// only, such as a unit testbench, does not use all of them.
lint_off -rule UNUSEDPARAM -file "*rl_pkg.sv"

// The register block ignores PPROT.
lint_off -rule UNUSEDSIGNAL -file "*rl_top.sv" -match "*'i_apb_pprot'*"
