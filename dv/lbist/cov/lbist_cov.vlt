// ============================================================================
// lbist_cov.vlt : testbench files left out of line and branch coverage
// ============================================================================
`verilator_config

coverage_off -file "dv/lbist/tb/*"
coverage_off -file "dv/lbist/unit/*"
coverage_off -file "dv/lbist/sva/*"
