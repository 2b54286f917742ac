// ============================================================================
// kay_formal_groups16.svh
// Group space cut to one search block for mark proofs
// ============================================================================

`include "kay_defs.vh"

`undef KAY_GROUPS
`define KAY_GROUPS 16
