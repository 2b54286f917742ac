// ============================================================================
// tb_exact_round.sv
// Self-checking testbench for kay_exact_round
// ============================================================================

`include "kay_defs.vh"

module tb_exact_round;

  localparam int LATENCY = `KAY_CONV_LAT;
  localparam int MAX_REPORTS = 20;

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

  bit                    stim_exact[$];
  bit                    stim_odd  [$];
  bit [`KAY_SCALE_W-1:0] stim_scale[$];
  bit [`KAY_EXACT_W-1:0] stim_word [$];
  bit [            31:0] stim_data [$];
  bit [            31:0] expect_out[$];
  int                    directed = 0;
  int                    errors = 0;
  int                    exact_count = 0;

  task automatic push(input bit exact, input bit odd, input bit [`KAY_SCALE_W-1:0] scale,
                      input bit [`KAY_EXACT_W-1:0] word, input bit [31:0] data,
                      input bit [31:0] expected);
    stim_exact.push_back(exact);
    stim_odd.push_back(odd);
    stim_scale.push_back(scale);
    stim_word.push_back(word);
    stim_data.push_back(data);
    expect_out.push_back(expected);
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
    directed = stim_exact.size();
  endtask

  task automatic load_file(input string path);
    int fd;
    bit exact, odd;
    bit [`KAY_SCALE_W-1:0] scale;
    bit [`KAY_EXACT_W-1:0] word;
    bit [31:0] data, expected;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd, "%h %h %h %h %h %h\n", exact, odd, scale, word, data, expected
    ) == 6) begin
      push(exact, odd, scale, word, data, expected);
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
    total = stim_exact.size();
    if (total == directed) begin
      $display("TEST FAILED: no vectors read from %s", path);
      $finish;
    end

    // Drive on the falling edge, compare LATENCY cycles later
    for (int cycle = 0; cycle < total + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) begin
        index = cycle - LATENCY;
        if (out_data !== expect_out[index]) begin
          errors++;
          if (errors <= MAX_REPORTS)
            $error(
                "vector %0d: exact=%0b odd=%0b scale=%02h word=%016h data=%08h expected %08h seen %08h",
                index,
                stim_exact[index],
                stim_odd[index],
                stim_scale[index],
                stim_word[index],
                stim_data[index],
                expect_out[index],
                out_data
            );
        end
        if (stim_exact[index]) exact_count++;
      end
      if (cycle < total) begin
        in_exact = stim_exact[cycle];
        in_odd   = stim_odd[cycle];
        in_scale = stim_scale[cycle];
        in_word  = stim_word[cycle];
        in_data  = stim_data[cycle];
      end
    end

    $display("%0d vectors checked (%0d directed, %0d exact), %0d mismatches", total, directed,
             exact_count, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d results differ", errors, total);
    $finish;
  end

endmodule
