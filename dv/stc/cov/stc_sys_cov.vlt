// ============================================================================
// stc_sys_cov.vlt : other blocks left out of the system build's coverage
// ============================================================================
`verilator_config

// The system test also compiles the memory BIST, scan network and logic BIST.
// Their points are not counted here, and leaving them out cuts the build to a
// third.
coverage_off -file "rtl/*"
coverage_off -file "dv/*"
coverage_on -file "rtl/stc/*"
