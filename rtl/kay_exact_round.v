// ============================================================================
// kay_exact_round.v
// Exact grid word to fp32, or fp32 passed through
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_exact_round (
    input  wire                    clk,
    input  wire                    in_exact,
    input  wire                    in_odd,
    input  wire [  `KAY_SCALE_W-1:0] in_scale,
    input  wire [`KAY_EXACT_W-1:0] in_word,
    input  wire [            31:0] in_data,
    output wire [            31:0] out_data
);

  assign out_data = 32'd0;

endmodule

`default_nettype wire
