// =============================================================================
// coverage.vlt : coverage points in the design alone
// =============================================================================

`verilator_config

// Testbenches, reference model, checkers and macro models
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/check/*"
coverage_off -file "*/syn/models/*"
