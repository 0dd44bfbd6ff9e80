// =============================================================================
// saw_cov.vlt : keep the testbenches out of code coverage
// =============================================================================
`verilator_config

coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/top/*"

// Each covergroup becomes a class whose members take the names of the sample
// arguments and options, so these warnings say nothing about the cover code
lint_off -rule VARHIDDEN -file "*dv/cover/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/cover/*"
