// ============================================================================
// tb_fp32_add.sv
// Self-checking testbench for kay_fp32_add
// ============================================================================

`include "kay_defs.vh"

module tb_fp32_add;

  localparam int LATENCY = 3;
  localparam int MAX_REPORTS = 20;

  logic                     clk = 1'b0;
  logic [`KAY_REDUCE_W-1:0] reduce = `KAY_REDUCE_SUM;
  logic [             31:0] a = '0;
  logic [             31:0] b = '0;
  wire  [             31:0] sum;
  wire                      range;

  always #5 clk = ~clk;

  kay_fp32_add dut (
      .clk   (clk),
      .reduce(reduce),
      .a     (a),
      .b     (b),
      .sum   (sum),
      .range (range)
  );

  bit [`KAY_REDUCE_W-1:0] stim_reduce [$];
  bit [             31:0] stim_a      [$];
  bit [             31:0] stim_b      [$];
  bit [             31:0] expect_sum  [$];
  bit                     expect_range[$];
  bit                     from_file   [$];
  int        errors = 0;
  int        checked = 0;
  int        ranges = 0;

  // Directed cases with hand-computed results
  task automatic op_case(input bit [1:0] r, input bit [31:0] x, input bit [31:0] y,
                         input bit [31:0] z, input bit g);
    stim_reduce.push_back(r);
    stim_a.push_back(x);
    stim_b.push_back(y);
    expect_sum.push_back(z);
    expect_range.push_back(g);
    from_file.push_back(1'b0);
  endtask

  task automatic add_case(input bit [31:0] x, input bit [31:0] y, input bit [31:0] z);
    op_case(`KAY_REDUCE_SUM, x, y, z, 1'b0);
  endtask

  // Sums clamped or flushed, which set range
  task automatic range_case(input bit [31:0] x, input bit [31:0] y, input bit [31:0] z);
    op_case(`KAY_REDUCE_SUM, x, y, z, 1'b1);
  endtask

  task automatic min_case(input bit [31:0] x, input bit [31:0] y, input bit [31:0] z);
    op_case(`KAY_REDUCE_MIN, x, y, z, 1'b0);
  endtask

  task automatic max_case(input bit [31:0] x, input bit [31:0] y, input bit [31:0] z);
    op_case(`KAY_REDUCE_MAX, x, y, z, 1'b0);
  endtask

  task automatic load_directed();
    add_case(32'h0000_0000, 32'h8000_0000, 32'h0000_0000);
    add_case(32'h8000_0000, 32'h0000_0000, 32'h0000_0000);
    add_case(32'h8000_0000, 32'h8000_0000, 32'h8000_0000);
    add_case(32'h0000_0000, 32'h0000_0000, 32'h0000_0000);
    add_case(32'h3F80_0000, 32'hBF80_0000, 32'h0000_0000);
    add_case(32'hC2F6_E979, 32'h42F6_E979, 32'h0000_0000);
    add_case(32'h7F7F_FFFF, 32'hFF7F_FFFF, 32'h0000_0000);
    add_case(32'h0080_0000, 32'h8080_0000, 32'h0000_0000);
    add_case(32'h3F80_0000, 32'h8000_0000, 32'h3F80_0000);
    add_case(32'hBF80_0000, 32'h8000_0000, 32'hBF80_0000);
    add_case(32'h7F7F_FFFF, 32'h8000_0000, 32'h7F7F_FFFF);
    add_case(32'h0080_0000, 32'h8000_0000, 32'h0080_0000);
    add_case(32'h7F80_0000, 32'h8000_0000, 32'h7F80_0000);
    add_case(32'h8000_0001, 32'h8000_0000, 32'h8000_0000);
    add_case(32'h0040_0000, 32'h8000_0000, 32'h0000_0000);
    add_case(32'h8040_0000, 32'h0040_0000, 32'h0000_0000);
    add_case(32'h3F80_0000, 32'h3F80_0000, 32'h4000_0000);
    add_case(32'h3F80_0000, 32'h3380_0000, 32'h3F80_0000);
    add_case(32'h3F80_0001, 32'h3380_0000, 32'h3F80_0002);
    add_case(32'h3F80_0000, 32'h3380_0001, 32'h3F80_0001);
    range_case(32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'h7F7F_FFFF);
    range_case(32'hFF7F_FFFF, 32'hFF7F_FFFF, 32'hFF7F_FFFF);
    range_case(32'hFF7F_FFFF, 32'hF380_0000, 32'hFF7F_FFFF);
    add_case(32'h7F7F_FFFF, 32'h72FF_FFFF, 32'h7F7F_FFFF);
    range_case(32'h7F7F_FFFF, 32'h7300_0000, 32'h7F7F_FFFF);
    add_case(32'h7F7F_FFFE, 32'h7300_0000, 32'h7F7F_FFFE);
    add_case(32'h7F7F_FFFE, 32'h7300_0001, 32'h7F7F_FFFF);
    range_case(32'h7F00_0000, 32'h7F00_0000, 32'h7F7F_FFFF);
    range_case(32'hFF00_0000, 32'hFF00_0000, 32'hFF7F_FFFF);
    add_case(32'h7F80_0000, 32'h7F7F_FFFF, 32'h7F80_0000);
    add_case(32'hFF80_0000, 32'hFF7F_FFFF, 32'hFF80_0000);
    add_case(32'h7F7F_FFFF, 32'hFF7F_FFFF, 32'h0000_0000);
    add_case(32'hFF7F_FFFF, 32'h7F7F_FFFF, 32'h0000_0000);
    add_case(32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000);
    add_case(32'hFF80_0000, 32'hFF80_0000, 32'hFF80_0000);
    add_case(32'hFF80_0000, 32'h7F7F_FFFF, 32'hFF80_0000);
    add_case(32'h7FC0_0001, 32'h3F80_0000, 32'h7FC0_0000);
    add_case(32'h3F80_0000, 32'hFF80_0001, 32'h7FC0_0000);
    range_case(32'h0080_0001, 32'h8080_0000, 32'h0000_0000);
    range_case(32'h8080_0001, 32'h0080_0000, 32'h8000_0000);
    range_case(32'h0100_0000, 32'h8080_0001, 32'h0000_0000);
    add_case(32'h0100_0001, 32'h8080_0000, 32'h0080_0002);

    // Minimum and maximum
    min_case(32'h4000_0000, 32'h4040_0000, 32'h4000_0000);
    min_case(32'h4040_0000, 32'h4000_0000, 32'h4000_0000);
    max_case(32'hC000_0000, 32'hC040_0000, 32'hC000_0000);
    max_case(32'hC040_0000, 32'hC000_0000, 32'hC000_0000);
    min_case(32'h0000_0000, 32'h8000_0000, 32'h8000_0000);
    min_case(32'h8000_0000, 32'h0000_0000, 32'h8000_0000);
    max_case(32'h0000_0000, 32'h8000_0000, 32'h0000_0000);
    max_case(32'h8000_0000, 32'h0000_0000, 32'h0000_0000);
    min_case(32'h7FC0_0001, 32'h3F80_0000, 32'h7FC0_0000);
    max_case(32'h3F80_0000, 32'hFFFF_FFFF, 32'h7FC0_0000);
    min_case(32'hFF80_0000, 32'hFF7F_FFFF, 32'hFF80_0000);
    max_case(32'hFF80_0000, 32'hFF7F_FFFF, 32'hFF7F_FFFF);
    min_case(32'h7F80_0000, 32'h7F7F_FFFF, 32'h7F7F_FFFF);
    max_case(32'h7F80_0000, 32'h7F7F_FFFF, 32'h7F80_0000);
    min_case(32'h0000_0001, 32'h8000_0000, 32'h8000_0000);
    max_case(32'h8000_0001, 32'h0000_0000, 32'h0000_0000);
    min_case(32'h807F_FFFF, 32'h0080_0000, 32'h8000_0000);
    max_case(32'h007F_FFFF, 32'h8080_0000, 32'h0000_0000);
    min_case(32'h3F80_0000, 32'h3F80_0000, 32'h3F80_0000);
    max_case(32'hBF80_0000, 32'h3F80_0000, 32'h3F80_0000);
    max_case(32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'h7F7F_FFFF);
    min_case(32'h0080_0001, 32'h8080_0000, 32'h8080_0000);
  endtask

  task automatic load_file(input string path);
    int fd;
    int count;
    bit [ 1:0] r;
    bit [31:0] x, y, z;
    bit g;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd, "%h %h %h %h %h\n", r, x, y, z, g
    ) == 5) begin
      stim_reduce.push_back(r);
      stim_a.push_back(x);
      stim_b.push_back(y);
      expect_sum.push_back(z);
      expect_range.push_back(g);
      from_file.push_back(1'b1);
    end
    $fclose(fd);
  endtask

  initial begin : main
    string path;
    int total;
    int file_vectors;
    int index;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED: no +vectors=FILE given");
      $finish;
    end
    load_directed();
    load_file(path);
    total = stim_a.size();
    file_vectors = 0;
    foreach (from_file[i]) file_vectors += from_file[i];
    if (file_vectors == 0) begin
      $display("TEST FAILED: no vectors read from %s", path);
      $finish;
    end

    // Drive on the falling edge, compare LATENCY cycles later
    for (int cycle = 0; cycle < total + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) begin
        index = cycle - LATENCY;
        checked++;
        if (sum !== expect_sum[index] || range !== expect_range[index]) begin
          errors++;
          if (errors <= MAX_REPORTS)
            $error(
                "vector %0d: op=%0d a=%08h b=%08h expected %08h range %0b seen %08h range %0b",
                index,
                stim_reduce[index],
                stim_a[index],
                stim_b[index],
                expect_sum[index],
                expect_range[index],
                sum,
                range
            );
        end
        if (expect_range[index]) ranges++;
      end
      if (cycle < total) begin
        reduce = stim_reduce[cycle];
        a = stim_a[cycle];
        b = stim_b[cycle];
      end
    end

    $display("%0d vectors checked (%0d directed, %0d with range), %0d mismatches", checked,
             total - file_vectors, ranges, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d results differ", errors, checked);
    $finish;
  end

endmodule
