// ============================================================================
// kay_exact_sum.sv
// Proof stand-ins for the exact lanes, integer words
// ============================================================================

`include "kay_defs.vh"

// Same ports and latencies as the exact grid, adder and rounding. The grid
// word of x is x in its upper half and 2x in its lower half, so a row's
// word holds its sum twice over, and a swap of the halves shows. Range
// outputs are left undriven, so the solver sets them freely.
module kay_exact_grid (
    input  wire                    clk,
    input  wire [            31:0] in_data,
    input  wire [`KAY_SCALE_W-1:0] in_scale,
    output wire [`KAY_EXACT_W-1:0] out_word,
    output wire                    out_range
);

  reg [`KAY_EXACT_W-1:0] stage1_reg;
  reg [`KAY_EXACT_W-1:0] word_reg;

  always @(posedge clk) begin
    stage1_reg <= {in_data, in_data[30:0], 1'b0};
    word_reg   <= stage1_reg;
  end

  assign out_word = word_reg;

endmodule

module kay_exact_add (
    input  wire                    clk,
    input  wire [`KAY_EXACT_W-1:0] a,
    input  wire [`KAY_EXACT_W-1:0] b,
    output wire [`KAY_EXACT_W-1:0] sum,
    output wire                    range
);

  reg [`KAY_EXACT_W-1:0] stage1_reg;
  reg [`KAY_EXACT_W-1:0] stage2_reg;
  reg [`KAY_EXACT_W-1:0] sum_reg;

  always @(posedge clk) begin
    stage1_reg <= a + b;
    stage2_reg <= stage1_reg;
    sum_reg    <= stage2_reg;
  end

  assign sum = sum_reg;

endmodule

module kay_exact_round (
    input  wire                    clk,
    input  wire                    in_exact,
    input  wire                    in_odd,
    input  wire [`KAY_SCALE_W-1:0] in_scale,
    input  wire [`KAY_EXACT_W-1:0] in_word,
    input  wire [            31:0] in_data,
    output wire [            31:0] out_data
);

  reg [31:0] stage1_reg;
  reg [31:0] stage2_reg;
  reg [31:0] data_reg;

  always @(posedge clk) begin
    stage1_reg <= in_exact ? in_word[63:32] : in_data;
    stage2_reg <= stage1_reg;
    data_reg   <= stage2_reg;
  end

  assign out_data = data_reg;

endmodule
