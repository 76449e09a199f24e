`verilator_config

// The cover module takes the full parameter set of pyr_top and uses part of it
lint_off -rule UNUSEDPARAM -file "*dv/coverage/pyr_cover.sv"

// Each covergroup is expanded into a class whose own members (option,
// get_coverage locals) are never read, and whose sample arguments shadow them
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/pyr_cover.sv" -match "*__Vint*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/pyr_cover.sv" -match "*option*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/pyr_cover.sv" -match "*covered_bins*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/pyr_cover.sv" -match "*total_bins*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/pyr_cover.sv" -match "*: 'name'"
lint_off -rule VARHIDDEN -file "*dv/coverage/pyr_cover.sv"
