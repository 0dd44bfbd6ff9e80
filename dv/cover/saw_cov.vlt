// =============================================================================
// saw_cov.vlt : keep the testbenches out of code coverage
// =============================================================================
`verilator_config

coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/top/*"
