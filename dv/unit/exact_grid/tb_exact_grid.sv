// ============================================================================
// tb_exact_grid.sv
// Self-checking testbench for kay_exact_grid
// ============================================================================

`include "kay_defs.vh"

module tb_exact_grid;

  localparam int LATENCY = 2;
  localparam int MAX_REPORTS = 20;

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

  bit [            31:0] stim_data   [$];
  bit [`KAY_SCALE_W-1:0] stim_scale  [$];
  bit [`KAY_EXACT_W-1:0] expect_word [$];
  bit                    expect_range[$];
  int                    directed = 0;
  int                    errors = 0;
  int                    ranges = 0;

  task automatic push(input bit [31:0] data, input bit [`KAY_SCALE_W-1:0] scale,
                      input bit [`KAY_EXACT_W-1:0] word, input bit range);
    stim_data.push_back(data);
    stim_scale.push_back(scale);
    expect_word.push_back(word);
    expect_range.push_back(range);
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
    directed = stim_data.size();
  endtask

  task automatic load_file(input string path);
    int fd;
    bit [31:0] data;
    bit [`KAY_SCALE_W-1:0] scale;
    bit [`KAY_EXACT_W-1:0] word;
    bit range;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd, "%h %h %h %h\n", data, scale, word, range
    ) == 4) begin
      push(data, scale, word, range);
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
    total = stim_data.size();
    if (total == directed) begin
      $display("TEST FAILED: no vectors read from %s", path);
      $finish;
    end

    // Drive on the falling edge, compare LATENCY cycles later
    for (int cycle = 0; cycle < total + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) begin
        index = cycle - LATENCY;
        if (out_word !== expect_word[index] || out_range !== expect_range[index]) begin
          errors++;
          if (errors <= MAX_REPORTS)
            $error(
                "vector %0d: data=%08h scale=%02h expected %016h range %0b seen %016h range %0b",
                index,
                stim_data[index],
                stim_scale[index],
                expect_word[index],
                expect_range[index],
                out_word,
                out_range
            );
        end
        if (expect_range[index]) ranges++;
      end
      if (cycle < total) begin
        in_data  = stim_data[cycle];
        in_scale = stim_scale[cycle];
      end
    end

    $display("%0d vectors checked (%0d directed, %0d with range), %0d mismatches", total, directed,
             ranges, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d results differ", errors, total);
    $finish;
  end

endmodule
