// ============================================================================
// tb_exact_round.sv
// Self-checking testbench for kay_exact_round
// ============================================================================

`include "kay_defs.vh"

module tb_exact_round;

  localparam int LATENCY = `KAY_CONV_LAT;

  typedef struct packed {
    bit                    exact;
    bit                    odd;
    bit [`KAY_SCALE_W-1:0] scale;
    bit [`KAY_EXACT_W-1:0] word;
    bit [31:0]             data;
    bit [31:0]             result;
  } vector_t;

  logic                    clk = 1'b0;
  logic                    in_exact = 1'b0;
  logic                    in_odd = 1'b0;
  logic [`KAY_SCALE_W-1:0] in_scale = '0;
  logic [`KAY_EXACT_W-1:0] in_word = '0;
  logic [            31:0] in_data = '0;
  wire  [            31:0] out_data;

  always #5 clk = ~clk;

  kay_exact_round dut (
      .clk     (clk),
      .in_exact(in_exact),
      .in_odd  (in_odd),
      .in_scale(in_scale),
      .in_word (in_word),
      .in_data (in_data),
      .out_data(out_data)
  );

`include "exact_vectors.svh"

  task automatic push(input bit exact, input bit odd, input bit [`KAY_SCALE_W-1:0] scale,
                      input bit [`KAY_EXACT_W-1:0] word, input bit [31:0] data,
                      input bit [31:0] result);
    vectors.push_back('{exact, odd, scale, word, data, result});
  endtask

  // Directed cases worked by hand; in_scale 16 makes u = 1
  task automatic load_directed();
    push(1'b0, 1'b0, 7'd0, 64'hC000_0000_0000_0000, 32'h1234_5678, 32'h1234_5678);
    push(1'b0, 1'b1, 7'd16, 64'h0000_0000_0000_0001, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    push(1'b1, 1'b0, 7'd0, 64'hC000_0000_0000_0000, 32'h1234_5678, 32'h7FC0_0000);
    push(1'b1, 1'b1, 7'd0, 64'h4000_0000_0000_0000, 32'h0000_0000, 32'h7F80_0000);
    push(1'b1, 1'b0, 7'd0, 64'h8000_0000_0000_0000, 32'h0000_0000, 32'hFF80_0000);
    push(1'b1, 1'b0, 7'd0, 64'h0000_0000_0000_0000, 32'h8000_0000, 32'h0000_0000);
    push(1'b1, 1'b0, 7'd0, 64'h0000_0000_0001_0000, 32'h0000_0000, 32'h3F80_0000);
    push(1'b1, 1'b0, 7'd0, 64'h3FFF_FFFF_FFFF_0000, 32'h0000_0000, 32'hBF80_0000);
    push(1'b1, 1'b0, 7'd16, 64'h0000_0000_0100_0001, 32'h0000_0000, 32'h4B80_0000);
    push(1'b1, 1'b1, 7'd16, 64'h0000_0000_0100_0001, 32'h0000_0000, 32'h4B80_0001);
    push(1'b1, 1'b0, 7'd16, 64'h0000_0000_0100_0003, 32'h0000_0000, 32'h4B80_0002);
    push(1'b1, 1'b1, 7'd16, 64'h0000_0000_0100_0002, 32'h0000_0000, 32'h4B80_0001);
    push(1'b1, 1'b0, 7'd16, 64'h0000_0000_01FF_FFFF, 32'h0000_0000, 32'h4C00_0000);
    push(1'b1, 1'b1, 7'd16, 64'h0000_0000_01FF_FFFF, 32'h0000_0000, 32'h4BFF_FFFF);
    push(1'b1, 1'b0, 7'd16, 64'h3FFF_FFFF_FE00_0001, 32'h0000_0000, 32'hCC00_0000);
    push(1'b1, 1'b0, 7'h40, 64'h0000_0000_0000_0001, 32'h0000_0000, 32'h1780_0000);
    push(1'b1, 1'b0, 7'h3F, 64'h1FFF_FFFF_FFFF_FFFF, 32'h0000_0000, 32'h7580_0000);
    push(1'b1, 1'b1, 7'h3F, 64'h1FFF_FFFF_FFFF_FFFF, 32'h0000_0000, 32'h757F_FFFF);
    push(1'b1, 1'b1, 7'h3F, 64'h2000_0000_0000_0001, 32'h0000_0000, 32'hF57F_FFFF);
  endtask

  task automatic apply(input vector_t vector);
    in_exact = vector.exact;
    in_odd   = vector.odd;
    in_scale = vector.scale;
    in_word  = vector.word;
    in_data  = vector.data;
  endtask

  function automatic bit outputs_match(input vector_t vector);
    return out_data === vector.result;
  endfunction

  function automatic string show(input vector_t vector);
    return $sformatf("exact=%0b odd=%0b scale=%02h word=%016h data=%08h expected %08h seen %08h",
                     vector.exact, vector.odd, vector.scale, vector.word, vector.data,
                     vector.result, out_data);
  endfunction

endmodule
