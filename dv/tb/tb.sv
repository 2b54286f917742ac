// ============================================================================
// tb.sv
// Top-level testbench of kay_inr
// ============================================================================

module tb;

  import kay_model_pkg::*;
  import kay_tb_pkg::*;

  parameter int PORTS = 8;
  parameter int LANES = 128;
  parameter int SLOTS = 64;
  parameter int MAX_MEMBERS = 64;

  localparam int DATA_W = LANES * 8;

  // --------------------------------------------------------------------------
  // Clock, reset and cycle count
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  always #1 clk = ~clk;

  always @(negedge clk) kay_model_pkg::now++;

  kay_axil_if axil (.clk(clk));
  kay_axis_if ingress[PORTS] (
      .clk  (clk),
      .rst_n(axil.rst_n)
  );
  kay_axis_if egress[PORTS] (
      .clk  (clk),
      .rst_n(axil.rst_n)
  );

  // --------------------------------------------------------------------------
  // Flattened ports
  // --------------------------------------------------------------------------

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
    assign s_axis_tkeep[port*LANES+:LANES]   = ingress[port].tkeep[LANES-1:0];
    assign s_axis_tlast[port]                = ingress[port].tlast;
    assign s_axis_tuser[port]                = ingress[port].tuser;
    assign s_axis_tvalid[port]               = ingress[port].tvalid;
    assign ingress[port].tready              = s_axis_tready[port];

    assign egress[port].tdata                = {{(1024 - DATA_W) {1'b0}}, m_axis_tdata[port*DATA_W+:DATA_W]};
    assign egress[port].tkeep                = {{(128 - LANES) {1'b0}}, m_axis_tkeep[port*LANES+:LANES]};
    assign egress[port].tlast                = m_axis_tlast[port];
    assign egress[port].tuser                = m_axis_tuser[port];
    assign egress[port].tvalid               = m_axis_tvalid[port];
    assign m_axis_tready[port]               = egress[port].tready;

    initial begin
      kay_tb_pkg::ingress_ports[port] = ingress[port];
      kay_tb_pkg::egress_ports[port]  = egress[port];
    end
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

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

  // The taps below reach into the RTL hierarchy, which a synthesized netlist
  // does not have, so the gate-level run defines KAY_NETLIST to leave them out.
`ifndef KAY_NETLIST

  // --------------------------------------------------------------------------
  // Memory faults
  // --------------------------------------------------------------------------
  // The write address is taken at the clock edge that writes the word, and the
  // bits are flipped half a cycle later, so the next read sees the fault. An
  // accumulator fault goes to the even or odd half of the array, whichever
  // flip_acc_half names.

  for (genvar bank = 0; bank < PORTS; bank++) begin : g_flip
    int acc_address = -1;
    int result_address = -1;
    bit acc_odd = 0;

    always @(posedge clk) begin
      if (kay_tb_pkg::flip_acc_bank == bank) begin
        acc_odd = kay_tb_pkg::flip_acc_half == 1;
        if (!acc_odd && dut.g_bank[bank].u_acc_bank.u_even_ram.wr_en)
          acc_address = dut.g_bank[bank].u_acc_bank.u_even_ram.wr_addr;
        if (acc_odd && dut.g_bank[bank].u_acc_bank.u_odd_ram.wr_en)
          acc_address = dut.g_bank[bank].u_acc_bank.u_odd_ram.wr_addr;
      end
      if (kay_tb_pkg::flip_result_bank == bank && dut.g_bank[bank].u_acc_bank.u_result_ram.wr_en)
        result_address = dut.g_bank[bank].u_acc_bank.u_result_ram.wr_addr;
    end

    always @(negedge clk) begin
      if (acc_address >= 0) begin
        if (acc_odd) begin
          dut.g_bank[bank].u_acc_bank.u_odd_ram.g_flops.mem[acc_address][3] ^= 1'b1;
          if (kay_tb_pkg::flip_acc_bits > 1) dut.g_bank[bank].u_acc_bank.u_odd_ram.g_flops.mem[acc_address][20] ^= 1'b1;
        end else begin
          dut.g_bank[bank].u_acc_bank.u_even_ram.g_flops.mem[acc_address][3] ^= 1'b1;
          if (kay_tb_pkg::flip_acc_bits > 1) dut.g_bank[bank].u_acc_bank.u_even_ram.g_flops.mem[acc_address][20] ^= 1'b1;
        end
        $display("fault: %0d bits flipped in bank %0d accumulator %s half word %0d at cycle %0d",
                 kay_tb_pkg::flip_acc_bits, bank, acc_odd ? "odd" : "even", acc_address, kay_model_pkg::now);
        kay_tb_pkg::flip_acc_bank = -1;
        kay_tb_pkg::flips_done++;
        acc_address = -1;
      end
      if (result_address >= 0) begin
        dut.g_bank[bank].u_acc_bank.u_result_ram.g_flops.mem[result_address][3] ^= 1'b1;
        if (kay_tb_pkg::flip_result_bits > 1)
          dut.g_bank[bank].u_acc_bank.u_result_ram.g_flops.mem[result_address][20] ^= 1'b1;
        $display("fault: %0d bits flipped in bank %0d result word %0d at cycle %0d", kay_tb_pkg::flip_result_bits,
                 bank, result_address, kay_model_pkg::now);
        kay_tb_pkg::flip_result_bank = -1;
        kay_tb_pkg::flips_done++;
        result_address = -1;
      end
    end
  end

`endif

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    kay_env env;
    kay_test test;
    string name;
    string folder;

    axil.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "basic";
    if (!$value$plusargs("DIR=%s", folder)) folder = ".";

    // Interface handles are set by the port blocks at time zero
    @(negedge clk);
    env  = new(PORTS, LANES, SLOTS, MAX_MEMBERS, axil, folder);
    test = kay_test_create(name, env);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $finish;
    end
    test.main();
    $finish;
  end

`ifndef KAY_NETLIST

  // --------------------------------------------------------------------------
  // Egress queue fill
  // --------------------------------------------------------------------------
  // The highest fill of each port's result queue (in beats) and reply queue
  // (in entries), read from the queues' own level signals.

  int result_fill_peak[PORTS];
  int reply_fill_peak[PORTS];

  for (genvar port = 0; port < PORTS; port++) begin : g_fill
    initial begin
      result_fill_peak[port] = 0;
      reply_fill_peak[port] = 0;
    end

    // Levels are sampled out of reset only, because the design starts from a
    // random state
    always @(posedge clk) begin
      if (axil.rst_n) begin
        if (4 * int'(dut.g_port[port].u_egress.u_copy.quads_used) > result_fill_peak[port])
          result_fill_peak[port] = 4 * int'(dut.g_port[port].u_egress.u_copy.quads_used);
        if (int'(dut.g_port[port].u_egress.nack_level) > reply_fill_peak[port])
          reply_fill_peak[port] = int'(dut.g_port[port].u_egress.nack_level);
      end
    end
  end

  final begin
    int fill;
    if ($value$plusargs("QUEUE_FILL=%d", fill) && fill > 0)
      for (int port = 0; port < PORTS; port++)
        $display("queue fill (level signals): port %0d result queue peak %0d of 128 beats, reply queue peak %0d of 8 entries",
                 port, result_fill_peak[port], reply_fill_peak[port]);
  end

`endif

endmodule
