`verilator_config

// Every module takes the full parameter set of pyr_top and includes the
// shared definitions, so most modules leave some of those unused.
lint_off -rule UNUSEDPARAM

// A load's own speculation slot lies in the slot group of its load port, so
// pyr_repair reads only that group of rd_spec_self.
lint_off -rule UNUSEDSIGNAL -file "*/pyr_repair.v" -match "*rd_spec_self*"

// pyr_sched brings out the guard state for checkers to observe, and pyr_top
// reads none of it.
lint_off -rule UNUSEDSIGNAL -file "*/pyr_top.v" -match "*guard_active*"
lint_off -rule UNUSEDSIGNAL -file "*/pyr_top.v" -match "*guard_watch_*"

// The commit ids of the rename engine are read by its protocol checker only,
// because the engine commits its oldest micro-ops in flight.
lint_off -rule UNUSEDSIGNAL -file "*/pyr_rename.v" -match "*s_cmt_rob*"
