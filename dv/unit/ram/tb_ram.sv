// ============================================================================
// tb_ram.sv
// Random checks of the RAM wrapper in every tile shape
// ============================================================================

// ============================================================================
// One wrapper against an array model
// ============================================================================

module tb_ram_case #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int MAX_REPORTS = 10;

  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  wire  [ WIDTH-1:0] rd_data;

  kay_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model                 [DEPTH];
  bit               written               [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known = 1'b0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR at %0t: DEPTH=%0d WIDTH=%0d %s", $time, DEPTH, WIDTH, text);
    end
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at %0t", $time);
      $finish;
    end
  endtask

  // Stimulus
  // A quarter of the reads go to the address being written in the same
  // cycle, which must return the old word.
  initial begin
    errors = 0;
    done   = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      wr_en   = ($urandom_range(0, 2) != 0);
      wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      rd_en   = ($urandom_range(0, 3) != 0);
      rd_addr = ($urandom_range(0, 3) == 0) ? wr_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(negedge clk);
    done = 1'b1;
  end

  // Model and check
  // rd_data holds its word while rd_en is low.
  always @(posedge clk) begin
    if (expected_known && rd_data !== expected) begin
      fail($sformatf("read %h, expected %h", rd_data, expected));
    end
    if (rd_en) begin
      expected_known = written[rd_addr];
      expected       = model[rd_addr];
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end
  end

endmodule

// ============================================================================
// Shapes
// ============================================================================

module tb_ram;

  localparam int CASES = 8;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  wire [CASES-1:0] done;
  int errors[CASES];

  // Flops, one tile of each macro, padded columns, two and three banks
  tb_ram_case #(
      .DEPTH(16),
      .WIDTH(40)
  ) u_flops (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_ram_case #(
      .DEPTH(32),
      .WIDTH(100)
  ) u_32 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_ram_case #(
      .DEPTH(8),
      .WIDTH(600)
  ) u_shallow (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_ram_case #(
      .DEPTH(64),
      .WIDTH(130)
  ) u_64 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  tb_ram_case #(
      .DEPTH(128),
      .WIDTH(200)
  ) u_128 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  tb_ram_case #(
      .DEPTH(256),
      .WIDTH(24)
  ) u_two_banks (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  tb_ram_case #(
      .DEPTH(300),
      .WIDTH(64)
  ) u_three_banks (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );
  tb_ram_case #(
      .DEPTH(48),
      .WIDTH(96)
  ) u_partial (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
