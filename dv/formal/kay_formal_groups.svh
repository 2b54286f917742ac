// ============================================================================
// kay_formal_groups.svh
// Group memory cut to two entries for tracker proofs
// ============================================================================

`include "kay_defs.vh"

`undef KAY_GROUPS
`define KAY_GROUPS 2
`define KAY_PROPS_GROUPS 2
