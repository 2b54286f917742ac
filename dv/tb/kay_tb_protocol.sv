// ============================================================================
// kay_tb_protocol.sv
// Handshake and reset assertions at the top-level ports
// ============================================================================

module kay_tb_protocol #(
    parameter int PORTS = 8,
    parameter int LANES = 128
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [PORTS*LANES*8-1:0] m_axis_tdata,
    input logic [  PORTS*LANES-1:0] m_axis_tkeep,
    input logic [        PORTS-1:0] m_axis_tlast,
    input logic [        PORTS-1:0] m_axis_tuser,
    input logic [        PORTS-1:0] m_axis_tvalid,
    input logic [        PORTS-1:0] m_axis_tready,
    input logic [        PORTS-1:0] s_axis_tready,
    input logic                     awready,
    input logic                     wready,
    input logic                     arready,
    input logic                     bvalid,
    input logic                     bready,
    input logic [              1:0] bresp,
    input logic                     rvalid,
    input logic                     rready,
    input logic [             31:0] rdata,
    input logic [              1:0] rresp,
    input logic                     irq
);

  localparam int DATA_W = LANES * 8;

  // The first edge only samples the power-up state
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // --------------------------------------------------------------------------
  // Outputs held low in reset
  // --------------------------------------------------------------------------

  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |-> s_axis_tready == '0 && m_axis_tvalid == '0 && !awready &&
                   !wready && !arready && !bvalid && !rvalid && !irq)
  else
    $error(
        "output active in reset: tready %b tvalid %b awready %b wready %b arready %b bvalid %b rvalid %b irq %b",
        $sampled(s_axis_tready),
        $sampled(m_axis_tvalid),
        $sampled(awready),
        $sampled(wready),
        $sampled(arready),
        $sampled(bvalid),
        $sampled(rvalid),
        $sampled(irq)
    );

  a_no_unknown :
  assert property (@(posedge clk) rst_n |-> !$isunknown({s_axis_tready, m_axis_tvalid, awready, wready,
                                                         arready, bvalid, rvalid, irq}))
  else $error("a handshake output is unknown");

  // --------------------------------------------------------------------------
  // Egress streams hold while stalled
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    wire [DATA_W-1:0] data = m_axis_tdata[port*DATA_W+:DATA_W];
    wire [ LANES-1:0] keep = m_axis_tkeep[port*LANES+:LANES];

    // The port's slices are taken from the module ports here rather than from
    // data and keep, because Verilator 5.052 gives $past and $stable of a net
    // declared in a generate block the history of the first iteration's net.
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axis_tvalid[port] && !m_axis_tready[port] |=> m_axis_tvalid[port] &&
                     $stable(m_axis_tdata[port*DATA_W+:DATA_W]) && $stable(m_axis_tkeep[port*LANES+:LANES]) &&
                     $stable(m_axis_tlast[port]) && $stable(m_axis_tuser[port]))
    else $error("egress port %0d changed a stalled beat", port);

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axis_tvalid[port] |-> !$isunknown({data, keep, m_axis_tlast[port], m_axis_tuser[port]}))
    else $error("egress port %0d sends unknown bits", port);

    // Header beat of the packet at the port
    logic header_next;
    always @(posedge clk) begin
      if (!rst_n) header_next <= 1'b1;
      else if (m_axis_tvalid[port] && m_axis_tready[port]) header_next <= m_axis_tlast[port];
    end

    c_status_behind_held :
    cover property (@(posedge clk) disable iff (!rst_n)
                    header_next && m_axis_tvalid[port] && !m_axis_tready[port] &&
                    m_axis_tdata[port*DATA_W+:4] == 4'd6);
  end

  // --------------------------------------------------------------------------
  // Control port responses hold while stalled
  // --------------------------------------------------------------------------

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("write response changed while stalled");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else $error("read response changed while stalled");

endmodule
