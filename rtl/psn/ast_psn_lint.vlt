// ============================================================================
// ast_psn_lint.vlt : scan network lint waivers
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Shared constant files
// ----------------------------------------------------------------------------
// Every module includes the shared localparam files in its body and uses a
// few of their constants, so unused parameters are waived in these files
// alone. The -match form is needed because a plain file waiver covers only
// the first module that includes the file.
lint_off -rule UNUSEDPARAM -file "*/ast_psn_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/ast_psn_cfg_fn.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/ast_psn_cfg.vh" -match "*"

// The descriptor builders take integer arguments and keep the low bits of
// each field, and the field readers take the whole descriptor.
lint_off -rule UNUSEDSIGNAL -file "*/ast_psn_cfg_fn.vh" -match "*"

// ----------------------------------------------------------------------------
// Top
// ----------------------------------------------------------------------------
// The egress register keeps only the word, so the last node's sideband ends
// there.
lint_off -rule UNUSEDSIGNAL -file "*/ast_psn.v" -match "*chain_sb*"

// Every node has the pins of both host kinds and drives the other kind's
// outputs low. The top routes only its own kind's pins to the pads.
lint_off -rule UNUSEDSIGNAL -file "*/ast_psn.v" -match "*node_scan_*"
lint_off -rule UNUSEDSIGNAL -file "*/ast_psn.v" -match "*node_capture_en*"
lint_off -rule UNUSEDSIGNAL -file "*/ast_psn.v" -match "*node_rep_*"

// A row without hosts of one kind keeps one pin of each of that kind's
// inputs, and nothing reads them.
lint_off -rule UNUSEDSIGNAL -file "*/ast_psn.v" -match "*: 'fail_*"
lint_off -rule UNUSEDSIGNAL -file "*/ast_psn.v" -match "*: 'scan_out'*"
