// ============================================================================
// tb_tree.sv
// Reduction tree of kay_inr engines
// ============================================================================

module tb_tree;

  import kay_tree_pkg::*;

  parameter int PORTS = 2;
  parameter int LANES = 32;
  parameter int SLOTS = 8;
  parameter int MAX_MEMBERS = 8;
  parameter int ENGINES = 3;

  localparam int DATA_W = LANES * 8;

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  always #1 clk = ~clk;

  always @(negedge clk) kay_tree_pkg::cycle++;

  // --------------------------------------------------------------------------
  // Engines
  // --------------------------------------------------------------------------

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    kay_axil_if axil (.clk(clk));
    kay_axis_if ingress[PORTS] (
        .clk  (clk),
        .rst_n(axil.rst_n)
    );
    kay_axis_if egress[PORTS] (
        .clk  (clk),
        .rst_n(axil.rst_n)
    );

    wire [PORTS*DATA_W-1:0] s_axis_tdata;
    wire [ PORTS*LANES-1:0] s_axis_tkeep;
    wire [       PORTS-1:0] s_axis_tlast;
    wire [       PORTS-1:0] s_axis_tuser;
    wire [       PORTS-1:0] s_axis_tvalid;
    wire [       PORTS-1:0] s_axis_tready;
    wire [PORTS*DATA_W-1:0] m_axis_tdata;
    wire [ PORTS*LANES-1:0] m_axis_tkeep;
    wire [       PORTS-1:0] m_axis_tlast;
    wire [       PORTS-1:0] m_axis_tuser;
    wire [       PORTS-1:0] m_axis_tvalid;
    wire [       PORTS-1:0] m_axis_tready;

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign s_axis_tdata[port*DATA_W+:DATA_W] = ingress[port].tdata[DATA_W-1:0];
      assign s_axis_tkeep[port*LANES+:LANES] = ingress[port].tkeep[LANES-1:0];
      assign s_axis_tlast[port] = ingress[port].tlast;
      assign s_axis_tuser[port] = ingress[port].tuser;
      assign s_axis_tvalid[port] = ingress[port].tvalid;
      assign ingress[port].tready = s_axis_tready[port];

      assign egress[port].tdata = {{(1024 - DATA_W) {1'b0}}, m_axis_tdata[port*DATA_W+:DATA_W]};
      assign egress[port].tkeep = {{(128 - LANES) {1'b0}}, m_axis_tkeep[port*LANES+:LANES]};
      assign egress[port].tlast = m_axis_tlast[port];
      assign egress[port].tuser = m_axis_tuser[port];
      assign egress[port].tvalid = m_axis_tvalid[port];
      assign m_axis_tready[port] = egress[port].tready;

      initial begin
        kay_tree_pkg::ingress_ports[engine][port] = ingress[port];
        kay_tree_pkg::egress_ports[engine][port]  = egress[port];
      end
    end

    initial begin
      axil.rst_n = 1'b0;
      kay_tree_pkg::control_ports[engine] = axil;
    end

    kay_inr #(
        .PORTS      (PORTS),
        .LANES      (LANES),
        .SLOTS      (SLOTS),
        .MAX_MEMBERS(MAX_MEMBERS)
    ) dut (
        .clk           (clk),
        .rst_n         (axil.rst_n),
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
        .s_axil_awaddr (axil.awaddr),
        .s_axil_awvalid(axil.awvalid),
        .s_axil_awready(axil.awready),
        .s_axil_wdata  (axil.wdata),
        .s_axil_wstrb  (axil.wstrb),
        .s_axil_wvalid (axil.wvalid),
        .s_axil_wready (axil.wready),
        .s_axil_bresp  (axil.bresp),
        .s_axil_bvalid (axil.bvalid),
        .s_axil_bready (axil.bready),
        .s_axil_araddr (axil.araddr),
        .s_axil_arvalid(axil.arvalid),
        .s_axil_arready(axil.arready),
        .s_axil_rdata  (axil.rdata),
        .s_axil_rresp  (axil.rresp),
        .s_axil_rvalid (axil.rvalid),
        .s_axil_rready (axil.rready),
        .irq           (axil.irq)
    );

    kay_tb_protocol #(
        .PORTS(PORTS),
        .LANES(LANES)
    ) protocol (
        .clk          (clk),
        .rst_n        (axil.rst_n),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .s_axis_tready(s_axis_tready),
        .awready      (axil.awready),
        .wready       (axil.wready),
        .arready      (axil.arready),
        .bvalid       (axil.bvalid),
        .bready       (axil.bready),
        .bresp        (axil.bresp),
        .rvalid       (axil.rvalid),
        .rready       (axil.rready),
        .rdata        (axil.rdata),
        .rresp        (axil.rresp),
        .irq          (axil.irq)
    );
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

// The C++ that Verilator 5.052 writes for the tree top with these tests does
// not build, so its models leave them out and the coverage run skips them.
`ifndef VERILATOR
`include "kay_tree_tests_links.svh"
`endif

  initial begin
    tree_env env;
    string   name;
    string   folder;

    if (!$value$plusargs("TEST=%s", name)) name = "tree_pair";
    if (!$value$plusargs("DIR=%s", folder)) folder = ".";

    // Interface handles are set by the port blocks at time zero
    @(negedge clk);
    env = new(ENGINES, PORTS, LANES, SLOTS, MAX_MEMBERS, folder);
`ifndef VERILATOR
    if (tree_links_named(name)) tree_links_run(name, env);
    else
`endif
    kay_tree_run(name, env);
    $finish;
  end

endmodule
