// ============================================================================
// ast_lbist_lint.vlt : logic BIST lint waivers
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Shared constant files
// ----------------------------------------------------------------------------
// Every unit includes the register map in its body and uses a few of its
// constants, and the top selects one row of the configuration file. The
// -match form is needed because a plain file waiver covers only the first
// module that includes the file.
lint_off -rule UNUSEDPARAM -file "*/ast_lbist_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/ast_lbist_cfg.vh" -match "*"

// The row limit check compares the sized reset settings with integer limits
// and yields a truth value. Only constants take part, so no logic is sized.
lint_off -rule WIDTHEXPAND -file "*/ast_lbist_cfg.vh" -match "*"

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
// APB4 protection carries no meaning for this slave.
lint_off -rule UNUSEDSIGNAL -file "*/ast_lbist_regs.v" -match "*'pprot'*"
