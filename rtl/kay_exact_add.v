// ============================================================================
// kay_exact_add.v
// Exact grid adder with state
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_exact_add (
    input  wire                    clk,
    input  wire [`KAY_EXACT_W-1:0] a,
    input  wire [`KAY_EXACT_W-1:0] b,
    output wire [`KAY_EXACT_W-1:0] sum,
    output wire                    range
);

  assign sum   = {`KAY_EXACT_W{1'b0}};
  assign range = 1'b0;

endmodule

`default_nettype wire
