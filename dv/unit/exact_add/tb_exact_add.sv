// ============================================================================
// tb_exact_add.sv
// Self-checking testbench for kay_exact_add
// ============================================================================

`include "kay_defs.vh"

module tb_exact_add;

  localparam int LATENCY = `KAY_ADD_LAT;

  typedef struct packed {
    bit [`KAY_EXACT_W-1:0] a;
    bit [`KAY_EXACT_W-1:0] b;
    bit [`KAY_EXACT_W-1:0] sum;
    bit                    range;
  } vector_t;

  logic                    clk = 1'b0;
  logic [`KAY_EXACT_W-1:0] a = '0;
  logic [`KAY_EXACT_W-1:0] b = '0;
  wire  [`KAY_EXACT_W-1:0] sum;
  wire                     range;

  always #5 clk = ~clk;

  kay_exact_add dut (
      .clk  (clk),
      .a    (a),
      .b    (b),
      .sum  (sum),
      .range(range)
  );

`include "exact_vectors.svh"

  task automatic push(input bit [`KAY_EXACT_W-1:0] x, input bit [`KAY_EXACT_W-1:0] y,
                      input bit [`KAY_EXACT_W-1:0] z, input bit flag);
    vectors.push_back('{x, y, z, flag});
  endtask

  // Directed cases worked by hand
  task automatic load_directed();
    push(64'h0000_0000_0000_0001, 64'h0000_0000_0000_0000, 64'h0000_0000_0000_0001, 1'b0);
    push(64'h0000_0000_0000_0001, 64'h3FFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0000, 1'b0);
    push(64'h0000_0000_001F_FFFF, 64'h0000_0000_0000_0001, 64'h0000_0000_0020_0000, 1'b0);
    push(64'h0000_03FF_FFFF_FFFF, 64'h0000_0000_0000_0001, 64'h0000_0400_0000_0000, 1'b0);
    push(64'h1FFF_FFFF_FFFF_FFFE, 64'h0000_0000_0000_0001, 64'h1FFF_FFFF_FFFF_FFFF, 1'b0);
    push(64'h1FFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0001, 64'h1FFF_FFFF_FFFF_FFFF, 1'b1);
    push(64'h1FFF_FFFF_FFFF_FFFF, 64'h1FFF_FFFF_FFFF_FFFF, 64'h1FFF_FFFF_FFFF_FFFF, 1'b1);
    push(64'h2000_0000_0000_0001, 64'h0000_0000_0000_0000, 64'h2000_0000_0000_0001, 1'b0);
    push(64'h2000_0000_0000_0001, 64'h3FFF_FFFF_FFFF_FFFF, 64'h2000_0000_0000_0001, 1'b1);
    push(64'h2000_0000_0000_0001, 64'h2000_0000_0000_0001, 64'h2000_0000_0000_0001, 1'b1);
    push(64'h2000_0000_0000_0002, 64'h3FFF_FFFF_FFFF_FFFF, 64'h2000_0000_0000_0001, 1'b0);
    push(64'h1FFF_FFFF_FFFF_FFFF, 64'h2000_0000_0000_0001, 64'h0000_0000_0000_0000, 1'b0);
    push(64'h4000_0000_0000_0000, 64'h0000_0000_0000_0005, 64'h4000_0000_0000_0000, 1'b0);
    push(64'h1FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 1'b0);
    push(64'h4000_0000_0000_0000, 64'h4000_0000_0000_0000, 64'h4000_0000_0000_0000, 1'b0);
    push(64'h4000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'hC000_0000_0000_0000, 1'b0);
    push(64'h8000_0000_0000_0000, 64'h4000_0000_0000_0000, 64'hC000_0000_0000_0000, 1'b0);
    push(64'hC000_0000_0000_0000, 64'h4000_0000_0000_0000, 64'hC000_0000_0000_0000, 1'b0);
    push(64'h0000_0000_0000_0003, 64'hC000_0000_0000_0000, 64'hC000_0000_0000_0000, 1'b0);
  endtask

  task automatic apply(input vector_t vector);
    a = vector.a;
    b = vector.b;
  endtask

  function automatic bit outputs_match(input vector_t vector);
    return sum === vector.sum && range === vector.range;
  endfunction

  function automatic string show(input vector_t vector);
    return $sformatf("a=%016h b=%016h expected %016h range %0b seen %016h range %0b", vector.a,
                     vector.b, vector.sum, vector.range, sum, range);
  endfunction

endmodule
