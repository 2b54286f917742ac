// ============================================================================
// kay_exact_grid.v
// fp32 operand to exact grid word
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_exact_grid (
    input  wire                     clk,
    input  wire [             31:0] in_data,
    input  wire [`KAY_SCALE_W-1:0]  in_scale,
    output wire [`KAY_EXACT_W-1:0]  out_word,
    output wire                     out_range
);

  assign out_word  = {`KAY_EXACT_W{1'b0}};
  assign out_range = 1'b0;

endmodule

`default_nettype wire
