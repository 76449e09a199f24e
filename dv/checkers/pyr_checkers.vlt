`verilator_config

// Every checker takes the full parameter set of pyr_top, so most leave some
// of it unused.
lint_off -rule UNUSEDPARAM -file "*dv/checkers/*"

// The reset history of a checker starts clear by its declaration. Checkers
// are never synthesized, so the initial value is safe.
lint_off -rule PROCASSINIT -file "*dv/checkers/*" -match "*rst_q*"

// The fill checker looks only at the fill lane of the write and completion
// vectors.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/pyr_fill_chk.sv" -match "*wr_tag*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/pyr_fill_chk.sv" -match "*wr_data*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/pyr_fill_chk.sv" -match "*m_cmpl_*"

// The write checker follows loads only, so it reads the issue ports that
// carry them.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/pyr_write_chk.sv" -match "*m_issue_*"

// The destination flag is the fill checker's own note, so comparing a claim
// with a held fill leaves it out.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/pyr_fill_chk.sv" -match "*function variable*"
