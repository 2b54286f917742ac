// ============================================================================
// kay_fp32_add_sum.sv
// Proof stand-in for the fp32 lane, integer operators
// ============================================================================

`include "kay_defs.vh"

// Same ports and three-cycle latency as the lane. Bit 31 is ignored, so -0
// adds nothing and a row's sum is the plain sum of its ops. A minimum with
// -0 gives 0, which makes a first arrival that is not passed through show.
// The range output is left undriven, so the solver sets it freely.
module kay_fp32_add (
    input  wire                     clk,
    input  wire [`KAY_REDUCE_W-1:0] reduce,
    input  wire [             31:0] a,
    input  wire [             31:0] b,
    output wire [             31:0] sum,
    output wire                     range
);

  wire [30:0] a_value = a[30:0];
  wire [30:0] b_value = b[30:0];
  wire [30:0] smaller = (a_value < b_value) ? a_value : b_value;
  wire [30:0] larger = (a_value < b_value) ? b_value : a_value;

  reg  [31:0] stage1_reg;
  reg  [31:0] stage2_reg;
  reg  [31:0] sum_reg;

  always @(posedge clk) begin
    case (reduce)
      `KAY_REDUCE_MIN: stage1_reg <= {1'b0, smaller};
      `KAY_REDUCE_MAX: stage1_reg <= {1'b0, larger};
      default:         stage1_reg <= {1'b0, a_value + b_value};
    endcase
    stage2_reg <= stage1_reg;
    sum_reg    <= stage2_reg;
  end

  assign sum = sum_reg;

endmodule
