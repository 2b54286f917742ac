// ============================================================================
// coverage.vlt
// Coverage exclusions of the coverage models
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// Testbench, model and checkers
// ----------------------------------------------------------------------------
// Only RTL line and branch figures are reported, and leaving these files out
// roughly halves the generated model. Verilator keeps the cover properties and
// covergroup bins of the files, which the cover point report reads.

coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// ----------------------------------------------------------------------------
// RTL
// ----------------------------------------------------------------------------

// SECDED mask functions, called only for localparams at elaboration
coverage_off -file "*rtl/kay_secded_enc.v" -lines 24-50
coverage_off -file "*rtl/kay_secded_dec.v" -lines 20-45
