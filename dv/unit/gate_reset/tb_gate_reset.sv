// ============================================================================
// tb_gate_reset.sv
// Netlist reset from unknown state, control outputs checked
// ============================================================================

// The netlist has no parameters, so the widths come from this bench's own.
// Every register starts unknown, every input but the clock and reset is
// unknown during reset, and the inputs are idle afterwards.

`timescale 1ns / 1ps

module tb_gate_reset;

  parameter int PORTS = 2;
  parameter int LANES = 32;
  parameter int SLOTS = 8;
  parameter int MAX_MEMBERS = 8;

  localparam int DATA_W = LANES * 8;
  localparam int ADDR_W = 16;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 64;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                    rst_n;
  logic [PORTS*DATA_W-1:0] s_axis_tdata;
  logic [ PORTS*LANES-1:0] s_axis_tkeep;
  logic [       PORTS-1:0] s_axis_tlast;
  logic [       PORTS-1:0] s_axis_tuser;
  logic [       PORTS-1:0] s_axis_tvalid;
  wire  [       PORTS-1:0] s_axis_tready;
  wire  [PORTS*DATA_W-1:0] m_axis_tdata;
  wire  [ PORTS*LANES-1:0] m_axis_tkeep;
  wire  [       PORTS-1:0] m_axis_tlast;
  wire  [       PORTS-1:0] m_axis_tuser;
  wire  [       PORTS-1:0] m_axis_tvalid;
  logic [       PORTS-1:0] m_axis_tready;
  logic [      ADDR_W-1:0] s_axil_awaddr;
  logic                    s_axil_awvalid;
  wire                     s_axil_awready;
  logic [            31:0] s_axil_wdata;
  logic [             3:0] s_axil_wstrb;
  logic                    s_axil_wvalid;
  wire                     s_axil_wready;
  wire  [             1:0] s_axil_bresp;
  wire                     s_axil_bvalid;
  logic                    s_axil_bready;
  logic [      ADDR_W-1:0] s_axil_araddr;
  logic                    s_axil_arvalid;
  wire                     s_axil_arready;
  wire  [            31:0] s_axil_rdata;
  wire  [             1:0] s_axil_rresp;
  wire                     s_axil_rvalid;
  logic                    s_axil_rready;
  wire                     irq;

  kay_inr dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  // Control outputs
  wire [2*PORTS+5:0] controls = {
    s_axis_tready,
    m_axis_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  int errors = 0;

  task automatic check(input string phase, input bit must_be_low);
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 10) $display("ERROR at %0t: %s, control outputs %b", $time, phase, controls);
    end else if (must_be_low && controls != '0) begin
      errors++;
      if (errors <= 10) $display("ERROR at %0t: %s, control outputs %b", $time, phase, controls);
    end
  endtask

  initial begin
    rst_n          = 1'b0;
    s_axis_tdata   = 'x;
    s_axis_tkeep   = 'x;
    s_axis_tlast   = 'x;
    s_axis_tuser   = 'x;
    s_axis_tvalid  = 'x;
    m_axis_tready  = 'x;
    s_axil_awaddr  = 'x;
    s_axil_awvalid = 1'bx;
    s_axil_wdata   = 'x;
    s_axil_wstrb   = 'x;
    s_axil_wvalid  = 1'bx;
    s_axil_bready  = 1'bx;
    s_axil_araddr  = 'x;
    s_axil_arvalid = 1'bx;
    s_axil_rready  = 1'bx;

    // Reset
    // Outputs are judged from the second edge, once the reset has reached
    // every register.
    repeat (2) @(posedge clk);
    for (int cycle = 2; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check("in reset", 1'b1);
    end

    // Idle after reset
    @(negedge clk);
    rst_n          = 1'b1;
    s_axis_tdata   = '0;
    s_axis_tkeep   = '0;
    s_axis_tlast   = '0;
    s_axis_tuser   = '0;
    s_axis_tvalid  = '0;
    m_axis_tready  = '1;
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check("after reset", 1'b0);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
