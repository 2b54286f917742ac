// ============================================================================
// tb_downcast.sv
// Self-checking testbench for kay_downcast and kay_sat_check
// ============================================================================

`include "kay_defs.vh"

module tb_downcast;

  localparam int LANES = 128;
  localparam int WIDTH = LANES * 32;
  localparam int DOWNCAST_LATENCY = 2;
  localparam int SAT_CHECK_LATENCY = 1;
  localparam int MAX_REPORTS = 20;

  logic                         clk = 1'b0;
  logic        [     WIDTH-1:0] in_data = '0;
  logic        [`KAY_FMT_W-1:0] out_fmt = '0;
  logic signed [           6:0] out_scale = '0;
  logic                         sat_policy = 1'b0;
  wire         [     WIDTH-1:0] out_data;
  wire                          out_overflow;
  wire                          saturated;

  always #5 clk = ~clk;

  kay_downcast #(
      .LANES(LANES)
  ) dut (
      .clk         (clk),
      .in_data     (in_data),
      .out_fmt     (out_fmt),
      .out_scale   (out_scale),
      .sat_policy  (sat_policy),
      .out_data    (out_data),
      .out_overflow(out_overflow)
  );

  kay_sat_check #(
      .LANES(LANES)
  ) sat_check (
      .clk      (clk),
      .in_data  (in_data),
      .out_fmt  (out_fmt),
      .out_scale(out_scale),
      .saturated(saturated)
  );

  bit [`KAY_FMT_W-1:0] stim_fmt[$];
  bit [6:0] stim_scale[$];
  bit stim_policy[$];
  bit [WIDTH-1:0] stim_data[$];
  bit [WIDTH-1:0] expect_data[$];
  bit expect_overflow[$];

  int errors = 0;
  int elements_checked = 0;
  int flags_checked = 0;

  function automatic int element_bits(input bit [`KAY_FMT_W-1:0] fmt);
    case (fmt)
      `KAY_FMT_E4M3, `KAY_FMT_E5M2: return 8;
      `KAY_FMT_BF16, `KAY_FMT_FP16: return 16;
      default: return 32;
    endcase
  endfunction

  task automatic report(input int index, input string what);
    errors++;
    if (errors <= MAX_REPORTS)
      $error(
          "cycle %0d: fmt=%0d scale=%0d policy=%0d %s",
          index,
          stim_fmt[index],
          $signed(
              stim_scale[index]
          ),
          stim_policy[index],
          what
      );
  endtask

  task automatic load_file(input string path);
    int fd;
    bit [`KAY_FMT_W-1:0] fmt;
    bit [6:0] scale;
    bit policy;
    bit [WIDTH-1:0] data;
    bit [WIDTH-1:0] expected;
    bit overflow;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd, "%h %h %h %h %h %h\n", fmt, scale, policy, data, expected, overflow
    ) == 6) begin
      stim_fmt.push_back(fmt);
      stim_scale.push_back(scale);
      stim_policy.push_back(policy);
      stim_data.push_back(data);
      expect_data.push_back(expected);
      expect_overflow.push_back(overflow);
    end
    $fclose(fd);
  endtask

  // Element by element, then the unused upper bits
  task automatic check_downcast(input int index);
    int bits;
    bit [31:0] mask;
    bit [31:0] want;
    bit [31:0] seen;
    bits = element_bits(stim_fmt[index]);
    mask = (bits == 32) ? 32'hFFFF_FFFF : (32'd1 << bits) - 32'd1;
    for (int lane = 0; lane < LANES; lane++) begin
      want = (expect_data[index] >> (bits * lane)) & mask;
      seen = (out_data >> (bits * lane)) & mask;
      elements_checked++;
      if (seen !== want)
        report(index, $sformatf(
               "lane %0d: in=%08h expected %0h seen %0h",
               lane,
               stim_data[index][32*lane+:32],
               want,
               seen
               ));
    end
    if ((out_data >> (bits * LANES)) !== '0)
      report(index, "unused upper bits of out_data are not zero");
    flags_checked++;
    if (out_overflow !== expect_overflow[index])
      report(index, $sformatf(
             "out_overflow expected %0b seen %0b", expect_overflow[index], out_overflow));
  endtask

  task automatic check_sat(input int index);
    if (saturated !== expect_overflow[index])
      report(index, $sformatf("saturated expected %0b seen %0b", expect_overflow[index], saturated
             ));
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

    for (int cycle = 0; cycle < total + DOWNCAST_LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= DOWNCAST_LATENCY) check_downcast(cycle - DOWNCAST_LATENCY);
      if (cycle >= SAT_CHECK_LATENCY && cycle < total + SAT_CHECK_LATENCY)
        check_sat(cycle - SAT_CHECK_LATENCY);
      if (cycle < total) begin
        out_fmt    = stim_fmt[cycle];
        out_scale  = stim_scale[cycle];
        sat_policy = stim_policy[cycle];
        in_data    = stim_data[cycle];
      end
    end

    $display("%0d cycles, %0d elements and %0d overflow flags checked, %0d mismatches", total,
             elements_checked, flags_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
