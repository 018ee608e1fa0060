// ============================================================================
// psn_cov.vlt : testbench files left out of line and branch coverage
// ============================================================================
`verilator_config

coverage_off -file "dv/psn/tb/*"
coverage_off -file "dv/psn/sys/*"
coverage_off -file "dv/psn/unit/*"
coverage_off -file "dv/psn/sva/*"
coverage_off -file "dv/sva/*"
