// ============================================================================
// coverage.vlt
// Coverage scope of the coverage models
// ============================================================================

`verilator_config

// Testbench, model and checkers
// Only RTL figures are reported, and leaving these files out of the count
// roughly halves the generated model.
coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
