// ============================================================================
// tb_exact_add.sv
// Self-checking testbench for kay_exact_add
// ============================================================================

`include "kay_defs.vh"

module tb_exact_add;

  localparam int LATENCY = `KAY_ADD_LAT;
  localparam int MAX_REPORTS = 20;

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

  bit [`KAY_EXACT_W-1:0] stim_a      [$];
  bit [`KAY_EXACT_W-1:0] stim_b      [$];
  bit [`KAY_EXACT_W-1:0] expect_sum  [$];
  bit                    expect_range[$];
  int                    directed = 0;
  int                    errors = 0;
  int                    ranges = 0;

  task automatic push(input bit [`KAY_EXACT_W-1:0] x, input bit [`KAY_EXACT_W-1:0] y,
                      input bit [`KAY_EXACT_W-1:0] z, input bit range);
    stim_a.push_back(x);
    stim_b.push_back(y);
    expect_sum.push_back(z);
    expect_range.push_back(range);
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
    directed = stim_a.size();
  endtask

  task automatic load_file(input string path);
    int fd;
    bit [`KAY_EXACT_W-1:0] x, y, z;
    bit range;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd, "%h %h %h %h\n", x, y, z, range
    ) == 4) begin
      push(x, y, z, range);
    end
    $fclose(fd);
  endtask

  initial begin : main
    string path;
    int total;
    int index;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED: no +vectors=FILE given");
      $finish;
    end
    load_directed();
    load_file(path);
    total = stim_a.size();
    if (total == directed) begin
      $display("TEST FAILED: no vectors read from %s", path);
      $finish;
    end

    // Drive on the falling edge, compare LATENCY cycles later
    for (int cycle = 0; cycle < total + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) begin
        index = cycle - LATENCY;
        if (sum !== expect_sum[index] || range !== expect_range[index]) begin
          errors++;
          if (errors <= MAX_REPORTS)
            $error(
                "vector %0d: a=%016h b=%016h expected %016h range %0b seen %016h range %0b",
                index,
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
        a = stim_a[cycle];
        b = stim_b[cycle];
      end
    end

    $display("%0d vectors checked (%0d directed, %0d with range), %0d mismatches", total, directed,
             ranges, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d results differ", errors, total);
    $finish;
  end

endmodule
