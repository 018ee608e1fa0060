// ============================================================================
// stc_cov.vlt : testbench files left out of line and branch coverage
// ============================================================================
`verilator_config

coverage_off -file "dv/stc/tb/*"
coverage_off -file "dv/stc/unit/*"
coverage_off -file "dv/stc/sys/*"
coverage_off -file "dv/stc/sva/*"
