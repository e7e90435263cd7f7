`verilator_config
// Every waiver names its reason.

// The package holds constants for every unit, and a lint run of one unit
// (or of a build without the later units) does not use all of them.
lint_off -rule UNUSEDPARAM -file "*rl_pkg.sv"

// The host port inputs, the APB inputs and the error events feed the
// system-scope and register units, which are not part of this build.
lint_off -rule UNUSEDSIGNAL -file "*rl_top.sv" -match "*'i_host_*"
lint_off -rule UNUSEDSIGNAL -file "*rl_top.sv" -match "*'i_apb_*"
lint_off -rule UNUSEDSIGNAL -file "*rl_top.sv" -match "*'tile_err*"
lint_off -rule UNUSEDSIGNAL -file "*rl_top.sv" -match "*'bank_err*"
