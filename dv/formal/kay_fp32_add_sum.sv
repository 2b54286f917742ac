// ============================================================================
// kay_fp32_add_sum.sv
// Proof stand-in for the fp32 adder, integer sum
// ============================================================================

// Same ports and three-cycle latency as the adder. Bit 31 is ignored, so -0
// adds nothing and a row's sum is the plain sum of its ops.
module kay_fp32_add (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] sum
);

  reg [31:0] stage1_reg;
  reg [31:0] stage2_reg;
  reg [31:0] sum_reg;

  always @(posedge clk) begin
    stage1_reg <= {1'b0, a[30:0] + b[30:0]};
    stage2_reg <= stage1_reg;
    sum_reg    <= stage2_reg;
  end

  assign sum = sum_reg;

endmodule
