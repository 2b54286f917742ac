// ============================================================================
// kay_lint.vlt
// Lint waivers for the RTL sources
// ============================================================================

`verilator_config

// Waivers
// Each waiver names its rule and file, with the reason on the line above.
