// ============================================================================
// kay_work_marks_props.sv
// Group mark set, serve and clear properties
// ============================================================================

`include "kay_defs.vh"

module kay_work_marks_props #(
    parameter int PORTS          = 8,
    parameter int CLEAR_ON_SERVE = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [             PORTS-1:0] set_valid,
    input logic [      `KAY_GROUP_W-1:0] set_group,
    input logic                          clear_valid,
    input logic [      `KAY_GROUP_W-1:0] clear_group,
    input logic [             PORTS-1:0] serve,
    input logic [             PORTS-1:0] release_valid,
    input logic [PORTS*`KAY_GROUP_W-1:0] release_group,
    input logic [ PORTS*`KAY_GROUPS-1:0] marks,
    input logic [             PORTS-1:0] cand_ready,
    input logic [PORTS*`KAY_GROUP_W-1:0] cand_group
);

  localparam int GROUPS = `KAY_GROUPS;
  localparam int GROUP_W = `KAY_GROUP_W;
  localparam int PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // ==========================================================================
  // Offered candidates
  // ==========================================================================

  logic [PORTS-1:0] offered_marked;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      offered_marked[port] = marks[port*GROUPS+cand_group[port*GROUP_W+:GROUP_W]];
    end
  end

  a_cand_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (cand_ready & ~offered_marked) == '0)
  else $error("%m: candidate offered without its mark, ready %b", cand_ready);

  // ==========================================================================
  // Tracked mark
  // ==========================================================================
  // One port and group are followed. owed_reg is set by a request and
  // cleared by the serve, or by the release in release mode, and a LOAD
  // clears it. A request in the cycle of the serve or release stays owed.
  // The proof starts the registers at any value, the simulation picks them
  // at random in reset.

  logic [ PORT_W-1:0] port_reg;
  logic [GROUP_W-1:0] group_reg;

  always_ff @(posedge clk) begin
`ifndef FORMAL
    if (!rst_n) begin
      port_reg  <= PORT_W'($urandom_range(PORTS - 1));
      group_reg <= GROUP_W'($urandom_range(3) == 0 ? 0 : $urandom_range(GROUPS - 1));
    end
`else
    port_reg  <= port_reg;
    group_reg <= group_reg;
`endif
  end

  wire tracked_set = set_valid[port_reg] && (set_group == group_reg);
  wire tracked_clear = clear_valid && (clear_group == group_reg);
  wire tracked_serve = serve[port_reg] && (cand_group[port_reg*GROUP_W+:GROUP_W] == group_reg);
  wire tracked_release = release_valid[port_reg] &&
      (release_group[port_reg*GROUP_W+:GROUP_W] == group_reg);
  wire tracked_done = (CLEAR_ON_SERVE != 0) ? tracked_serve : tracked_release;

  logic owed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= 1'b0;
    end else if (tracked_clear) begin
      owed_reg <= 1'b0;
    end else if (tracked_set) begin
      owed_reg <= 1'b1;
    end else if (tracked_done) begin
      owed_reg <= 1'b0;
    end
  end

  a_mark_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      marks[port_reg*GROUPS+group_reg] == owed_reg)
  else $error("%m: mark of group %0d on port %0d is %0b, owed %0b", group_reg, port_reg,
      marks[port_reg*GROUPS+group_reg], owed_reg);

  a_serve_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !tracked_serve || owed_reg)
  else $error("%m: group %0d served on port %0d without a mark", group_reg, port_reg);

endmodule

bind kay_work_marks kay_work_marks_props #(
    .PORTS         (PORTS),
    .CLEAR_ON_SERVE(CLEAR_ON_SERVE)
) u_work_marks_props (.*);
