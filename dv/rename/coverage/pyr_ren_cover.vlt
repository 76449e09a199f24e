`verilator_config

// The cover module takes the full parameter set of pyr_rename and uses part of it
lint_off -rule UNUSEDPARAM -file "*dv/rename/coverage/pyr_ren_cover.sv"

// Only slot 0 of the offered and shown groups is watched
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*Bits of signal are not used: 's_ren_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*Bits of signal are not used: 'm_disp_thread'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*Bits of signal are not used: 'm_disp_rob'*"

// Each covergroup is expanded into a class whose own members (option,
// get_coverage locals) are never read, and whose sample arguments shadow them
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*__Vint*"
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*option*"
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*covered_bins*"
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*total_bins*"
lint_off -rule UNUSEDSIGNAL -file "*dv/rename/coverage/pyr_ren_cover.sv" -match "*: 'name'"
lint_off -rule VARHIDDEN -file "*dv/rename/coverage/pyr_ren_cover.sv"
