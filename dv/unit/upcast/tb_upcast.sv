// ============================================================================
// tb_upcast.sv
// Self-checking testbench for kay_upcast
// ============================================================================

`include "kay_defs.vh"

module tb_upcast;

  localparam int LANES = 128;
  localparam int WIDTH = LANES * 32;
  localparam int LATENCY = 1;
  localparam int MAX_REPORTS = 20;

  logic                         clk = 1'b0;
  logic        [     WIDTH-1:0] in_data = '0;
  logic        [`KAY_FMT_W-1:0] in_fmt = '0;
  logic signed [           6:0] in_scale = '0;
  logic        [           7:0] in_count = '0;
  logic        [   LANES/4-1:0] in_scales = '0;
  wire         [     WIDTH-1:0] out_data;
  wire                          out_range;

  always #5 clk = ~clk;

  kay_upcast #(
      .LANES(LANES)
  ) dut (
      .clk      (clk),
      .in_data  (in_data),
      .in_fmt   (in_fmt),
      .in_scale (in_scale),
      .in_count (in_count),
      .in_scales(in_scales),
      .out_data (out_data),
      .out_range(out_range)
  );

  bit [`KAY_FMT_W-1:0] stim_fmt[$];
  bit [6:0] stim_scale[$];
  bit [7:0] stim_count[$];
  bit [WIDTH-1:0] stim_data[$];
  bit [WIDTH-1:0] expect_data[$];

  int errors = 0;
  int lanes_checked = 0;

  task automatic load_file(input string path);
    int fd;
    bit [`KAY_FMT_W-1:0] fmt;
    bit [6:0] scale;
    bit [7:0] count;
    bit [WIDTH-1:0] data;
    bit [WIDTH-1:0] expected;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd, "%h %h %h %h %h\n", fmt, scale, count, data, expected
    ) == 5) begin
      stim_fmt.push_back(fmt);
      stim_scale.push_back(scale);
      stim_count.push_back(count);
      stim_data.push_back(data);
      expect_data.push_back(expected);
    end
    $fclose(fd);
  endtask

  task automatic check_cycle(input int index);
    bit [31:0] want;
    bit [31:0] seen;
    for (int lane = 0; lane < LANES; lane++) begin
      want = expect_data[index][32*lane+:32];
      seen = out_data[32*lane+:32];
      lanes_checked++;
      if (seen !== want) begin
        errors++;
        if (errors <= MAX_REPORTS)
          $error(
              "cycle %0d lane %0d: fmt=%0d scale=%0d count=%0d in=%08h expected %08h seen %08h",
              index,
              lane,
              stim_fmt[index],
              $signed(
                  stim_scale[index]
              ),
              stim_count[index],
              stim_data[index][32*lane+:32],
              want,
              seen
          );
      end
    end
  endtask

  initial begin : main
    string path;
    int total;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED: no +vectors=FILE given");
      $finish;
    end
    load_file(path);
    total = stim_data.size();
    if (total == 0) begin
      $display("TEST FAILED: no vectors read from %s", path);
      $finish;
    end

    for (int cycle = 0; cycle < total + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) check_cycle(cycle - LATENCY);
      if (cycle < total) begin
        in_fmt   = stim_fmt[cycle];
        in_scale = stim_scale[cycle];
        in_count = stim_count[cycle];
        in_data  = stim_data[cycle];
      end
    end

    $display("%0d cycles, %0d lanes checked, %0d mismatches", total, lanes_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d lanes differ", errors, lanes_checked);
    $finish;
  end

endmodule
