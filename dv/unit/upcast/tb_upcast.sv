// ============================================================================
// tb_upcast.sv
// Self-checking testbench for kay_upcast
// ============================================================================

`include "kay_defs.vh"

module tb_upcast;

  localparam int LANES = 128;
  localparam int WIDTH = LANES * 32;
  localparam int SIDE_W = LANES / 4;
  localparam int LATENCY = `KAY_UPCAST_LAT;
  localparam int MAX_REPORTS = 20;

  logic                         clk = 1'b0;
  logic        [     WIDTH-1:0] in_data = '0;
  logic        [`KAY_FMT_W-1:0] in_fmt = '0;
  logic signed [           6:0] in_scale = '0;
  logic        [           7:0] in_count = '0;
  logic        [    SIDE_W-1:0] in_scales = '0;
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

  typedef struct {
    bit [`KAY_FMT_W-1:0] fmt;
    bit [6:0] scale;
    bit [7:0] count;
    bit [SIDE_W-1:0] scales;
    bit [WIDTH-1:0] data;
    bit [WIDTH-1:0] expected;
    bit range;
  } vector_t;

  vector_t vectors[$];

  int errors = 0;
  int lanes_checked = 0;
  int range_rows = 0;
  int format_rows[8];

  task automatic load_file(input string path);
    int fd;
    vector_t vector;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h\n",
        vector.fmt,
        vector.scale,
        vector.count,
        vector.scales,
        vector.data,
        vector.expected,
        vector.range
    ) == 7) begin
      vectors.push_back(vector);
    end
    $fclose(fd);
  endtask

  task automatic report(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", text);
  endtask

  task automatic check_cycle(input int index);
    vector_t vector = vectors[index];
    bit [31:0] want;
    bit [31:0] seen;
    for (int lane = 0; lane < LANES; lane++) begin
      want = vector.expected[32*lane+:32];
      seen = out_data[32*lane+:32];
      lanes_checked++;
      if (seen !== want) begin
        report($sformatf(
               "cycle %0d lane %0d: fmt=%0d scale=%0d block scale=%02h count=%0d in=%08h expected %08h seen %08h",
               index, lane, vector.fmt, $signed(vector.scale), vector.scales[8*(lane/32)+:8],
               vector.count, vector.data[32*lane+:32], want, seen));
      end
    end
    if (out_range !== vector.range) begin
      report($sformatf("cycle %0d: fmt=%0d range expected %0d seen %0d", index, vector.fmt,
                       vector.range, out_range));
    end
    range_rows += vector.range;
    format_rows[vector.fmt]++;
  endtask

  initial begin : main
    string path;
    int total;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST FAILED: no +vectors=FILE given");
      $finish;
    end
    load_file(path);
    total = vectors.size();
    if (total == 0) begin
      $display("TEST FAILED: no vectors read from %s", path);
      $finish;
    end

    for (int cycle = 0; cycle < total + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) check_cycle(cycle - LATENCY);
      if (cycle < total) begin
        in_fmt    = vectors[cycle].fmt;
        in_scale  = vectors[cycle].scale;
        in_count  = vectors[cycle].count;
        in_scales = vectors[cycle].scales;
        in_data   = vectors[cycle].data;
      end
    end

    // Every input format must have been driven
    foreach (format_rows[fmt]) begin
      if (fmt != 7 && format_rows[fmt] == 0) report($sformatf("no vector of format %0d", fmt));
    end
    if (range_rows == 0) report("no vector sets the range flag");

    $display("%0d cycles, %0d lanes checked, %0d with the range flag, %0d mismatches", total,
             lanes_checked, range_rows, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
