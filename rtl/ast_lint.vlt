// ============================================================================
// ast_lint.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Shared constant files
// ----------------------------------------------------------------------------
// Every module includes the shared localparam files in its body and uses a
// few of their constants, so unused parameters are waived in these files
// alone. The -match form is needed because a plain file waiver covers only
// the first module that includes the file.
lint_off -rule UNUSEDPARAM -file "*/ast_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/ast_cluster_cfg.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/ast_ca_rules.vh" -match "*"

// The tck-side copy of the clk domain's reset is also read as data, in the
// take of a command, NOT_READY and CORE_RESET. It falls at any time and then
// stays low for at least one tck cycle. The take is decided by the one flop
// issue_q, and each captured bit is one flop, so a flop that samples the fall
// holds its old value or the new one and the next edge sees it low.
lint_off -rule SYNCASYNCNET -file "*/ast_reset_sync.v" -match "*u_tdr.u_core_reset.sync_q*"
