// ============================================================================
// kay_stats_drop_formal.sv
// Proof harness for the drop holding queues
// ============================================================================

`include "kay_defs.vh"

module kay_stats_drop_formal #(
    parameter int PORTS = 2
) (
    input logic                          clk,
    input logic                          reset_again,
    input logic                          clear,
    input logic [             PORTS-1:0] drop_valid,
    input logic [PORTS*`KAY_GROUP_W-1:0] drop_group
);

  logic             rst_n = 1'b0;
  logic [PORTS-1:0] drop_ready;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_stats_group #(
      .PORTS(PORTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .drop_valid    (drop_valid),
      .drop_ready    (drop_ready),
      .drop_group    (drop_group),
      .dec_valid     (1'b0),
      .dec_outcome   ('0),
      .dec_group     ('0),
      .gev_valid     (1'b0),
      .gev_group     ('0),
      .gev_completed (1'b0),
      .gev_aborted   (1'b0),
      .gev_saturated (1'b0),
      .gev_tree_error(1'b0),
      .rd_en         (1'b0),
      .rd_group      ('0),
      .rd_index      ('0),
      .rd_data       ()
  );

  always_comb begin
    assume (u_dut.u_stats_drop_props.pick_port < PORTS);
  end

endmodule
