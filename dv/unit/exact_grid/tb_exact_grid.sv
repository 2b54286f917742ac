// ============================================================================
// tb_exact_grid.sv
// Self-checking testbench for kay_exact_grid
// ============================================================================

`include "kay_defs.vh"

module tb_exact_grid;

  localparam int LATENCY = 2;

  typedef struct packed {
    bit [31:0]             data;
    bit [`KAY_SCALE_W-1:0] scale;
    bit [`KAY_EXACT_W-1:0] word;
    bit                    range;
  } vector_t;

  logic                    clk = 1'b0;
  logic [            31:0] in_data = '0;
  logic [`KAY_SCALE_W-1:0] in_scale = '0;
  wire  [`KAY_EXACT_W-1:0] out_word;
  wire                     out_range;

  always #5 clk = ~clk;

  kay_exact_grid dut (
      .clk      (clk),
      .in_data  (in_data),
      .in_scale (in_scale),
      .out_word (out_word),
      .out_range(out_range)
  );

`include "exact_vectors.svh"

  task automatic push(input bit [31:0] data, input bit [`KAY_SCALE_W-1:0] scale,
                      input bit [`KAY_EXACT_W-1:0] word, input bit range);
    vectors.push_back('{data, scale, word, range});
  endtask

  // Directed cases, worked by hand at in_scale 0 (u = 2^-16) unless given
  task automatic load_directed();
    push(32'h3F80_0000, 7'd0, 64'h0000_0000_0001_0000, 1'b0);
    push(32'hBF80_0000, 7'd0, 64'h3FFF_FFFF_FFFF_0000, 1'b0);
    push(32'h3780_0000, 7'd0, 64'h0000_0000_0000_0001, 1'b0);
    push(32'h3780_0000, 7'd1, 64'h0000_0000_0000_0000, 1'b1);
    push(32'h3700_0000, 7'd0, 64'h0000_0000_0000_0000, 1'b1);
    push(32'h37C0_0000, 7'd0, 64'h0000_0000_0000_0002, 1'b1);
    push(32'h3820_0000, 7'd0, 64'h0000_0000_0000_0002, 1'b1);
    push(32'hB7C0_0000, 7'd0, 64'h3FFF_FFFF_FFFF_FFFE, 1'b1);
    push(32'h3740_0000, 7'd0, 64'h0000_0000_0000_0001, 1'b1);
    push(32'h5600_0000, 7'd0, 64'h1FFF_FFFF_FFFF_FFFF, 1'b1);
    push(32'hD600_0000, 7'd0, 64'h2000_0000_0000_0001, 1'b1);
    push(32'h55FF_FFFF, 7'd0, 64'h1FFF_FFE0_0000_0000, 1'b0);
    push(32'h0000_0000, 7'd0, 64'h0000_0000_0000_0000, 1'b0);
    push(32'h8000_0000, 7'd0, 64'h0000_0000_0000_0000, 1'b0);
    push(32'h007F_FFFF, 7'h40, 64'h0000_0000_0000_0000, 1'b0);
    push(32'h7F80_0000, 7'd0, 64'h4000_0000_0000_0000, 1'b0);
    push(32'hFF80_0000, 7'd0, 64'h8000_0000_0000_0000, 1'b0);
    push(32'h7FC0_0000, 7'd0, 64'hC000_0000_0000_0000, 1'b0);
    push(32'hFFFF_FFFF, 7'h3F, 64'hC000_0000_0000_0000, 1'b0);
    push(32'h1780_0000, 7'h40, 64'h0000_0000_0000_0001, 1'b0);
    push(32'h7F7F_FFFF, 7'h3F, 64'h1FFF_FFFF_FFFF_FFFF, 1'b1);
    push(32'h0080_0000, 7'h3F, 64'h0000_0000_0000_0000, 1'b1);
  endtask

  task automatic apply(input vector_t vector);
    in_data  = vector.data;
    in_scale = vector.scale;
  endtask

  function automatic bit outputs_match(input vector_t vector);
    return out_word === vector.word && out_range === vector.range;
  endfunction

  function automatic string show(input vector_t vector);
    return $sformatf("data=%08h scale=%02h expected %016h range %0b seen %016h range %0b",
                     vector.data, vector.scale, vector.word, vector.range, out_word, out_range);
  endfunction

endmodule
