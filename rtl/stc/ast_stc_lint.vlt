// ============================================================================
// ast_stc_lint.vlt : self-test controller lint waivers
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Shared constant files
// ----------------------------------------------------------------------------
// Every unit includes the register map in its body and uses a few of its
// constants, and the top selects one row of the configuration file. The
// -match form is needed because a plain file waiver covers only the first
// module that includes the file.
lint_off -rule UNUSEDPARAM -file "*/ast_stc_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/ast_stc_cfg.vh" -match "*"

// The row limit check compares the sized reset settings with integer limits
// and yields a truth value. Only constants take part, so no logic is sized.
lint_off -rule WIDTHEXPAND -file "*/ast_stc_cfg.vh" -match "*"

// The row check reads the engines and timeout of an entry, not its flags.
lint_off -rule UNUSEDSIGNAL -file "*/ast_stc_cfg.vh" -match "*'entry'*"

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
// APB4 protection carries no meaning for this slave.
lint_off -rule UNUSEDSIGNAL -file "*/ast_stc_regs.v" -match "*'pprot'*"

// ----------------------------------------------------------------------------
// Top
// ----------------------------------------------------------------------------
// SEEN and the synchronized done of every engine port are kept as nets of
// the top for the bound checkers and the waveforms. No logic reads them.
lint_off -rule UNUSEDSIGNAL -file "*/ast_stc.v" -match "*'eng_seen'*"
lint_off -rule UNUSEDSIGNAL -file "*/ast_stc.v" -match "*'eng_done_seen'*"
