// ============================================================================
// kay_work_marks_formal.sv
// Proof harness for the group marks
// ============================================================================

`include "kay_defs.vh"

module kay_work_marks_formal #(
    parameter int PORTS          = 2,
    parameter int CLEAR_ON_SERVE = 1
) (
    input logic                          clk,
    input logic                          reset_again,
    input logic [             PORTS-1:0] set_valid,
    input logic [      `KAY_GROUP_W-1:0] set_group,
    input logic                          clear_valid,
    input logic [      `KAY_GROUP_W-1:0] clear_group,
    input logic [             PORTS-1:0] serve,
    input logic [             PORTS-1:0] release_valid
);

  localparam int GROUPS = `KAY_GROUPS;
  localparam int GROUP_W = `KAY_GROUP_W;

  logic                         rst_n = 1'b0;
  logic [PORTS*GROUPS-1:0]      marks;
  logic [       PORTS-1:0]      cand_ready;
  logic [ PORTS*GROUP_W-1:0]    cand_group;
  logic [       PORTS-1:0]      lock_reg;
  logic [ PORTS*GROUP_W-1:0]    lock_group_reg;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_work_marks #(
      .PORTS         (PORTS),
      .CLEAR_ON_SERVE(CLEAR_ON_SERVE)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_valid    (set_valid),
      .set_group    (set_group),
      .clear_valid  (clear_valid),
      .clear_group  (clear_group),
      .serve        (serve),
      .release_valid(release_valid),
      .release_group(lock_group_reg),
      .marks        (marks),
      .cand_ready   (cand_ready),
      .cand_group   (cand_group)
  );

  // ==========================================================================
  // Serving port
  // ==========================================================================
  // Only a ready candidate is served. In release mode a port holds one
  // served group until its release, as the status lock does.

  always_ff @(posedge clk) begin
    if (!rst_n || (CLEAR_ON_SERVE != 0)) begin
      lock_reg <= '0;
    end else begin
      lock_reg <= (lock_reg | serve) & ~release_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (serve[port]) begin
        lock_group_reg[port*GROUP_W+:GROUP_W] <= cand_group[port*GROUP_W+:GROUP_W];
      end
    end
  end

  always_comb begin
    assume (set_group < GROUPS);
    assume (clear_group < GROUPS);
    assume (u_dut.u_work_marks_props.group_reg < GROUPS);
    assume (u_dut.u_work_marks_props.port_reg < PORTS);
    assume ((serve & ~cand_ready) == '0);
    if (CLEAR_ON_SERVE != 0) begin
      assume (release_valid == '0);
    end else begin
      assume (!clear_valid);
      assume ((serve & lock_reg) == '0);
      assume ((release_valid & ~lock_reg) == '0);
    end
  end

endmodule
