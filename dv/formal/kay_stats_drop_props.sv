// ============================================================================
// kay_stats_drop_props.sv
// Drop holding queue latency and clear properties
// ============================================================================

`include "kay_defs.vh"

module kay_stats_drop_props #(
    parameter int PORTS = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic [             PORTS-1:0] drop_valid,
    input logic [             PORTS-1:0] drop_ready,
    input logic [PORTS*`KAY_GROUP_W-1:0] drop_group,
    input logic [             PORTS-1:0] hold_pop,
    input logic [`KAY_GROUP_W-1:0]       pick_group,
    input logic                          pick_stale,
    input logic                          drop_ev_valid_reg,
    input logic [`KAY_GROUP_W-1:0]       drop_ev_group_reg
);

  localparam int GROUP_W = `KAY_GROUP_W;
  localparam int HOLD_DEPTH = 4;
  localparam int HELD_W = $clog2(HOLD_DEPTH + 1);
  localparam int PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // Cycles from the take of a drop to its pop. The queue is served at least
  // once every PORTS cycles, and a drop has at most three ahead of it.
  localparam int POP_LATENCY = HOLD_DEPTH * PORTS;
  localparam int AGE_W = $clog2(POP_LATENCY + 2);

  wire [PORTS-1:0] push = drop_valid & drop_ready;

  // ==========================================================================
  // Queue occupancy
  // ==========================================================================

  logic [PORTS*HELD_W-1:0] held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        held_reg[port*HELD_W+:HELD_W] <= held_reg[port*HELD_W+:HELD_W] +
            HELD_W'(push[port]) - HELD_W'(hold_pop[port]);
      end
    end
  end

  // ==========================================================================
  // Tracked drop
  // ==========================================================================
  // One taken drop of one port is followed with the number of drops ahead
  // of it in its queue. The proof picks the drop freely and starts the port
  // register at any value, the simulation picks both at random.

  // Left undriven in the proof, where it becomes a free input
  logic              pick;
  logic [PORT_W-1:0] pick_port;

`ifndef FORMAL
  always_ff @(posedge clk) begin
    pick <= ($urandom_range(3) == 0);
    if (!rst_n) begin
      pick_port <= PORT_W'($urandom_range(PORTS - 1));
    end
  end
`else
  always_ff @(posedge clk) begin
    pick_port <= pick_port;
  end
`endif

  logic               tracking_reg;
  logic [ PORT_W-1:0] port_reg;
  logic [GROUP_W-1:0] group_reg;
  logic [ HELD_W-1:0] ahead_reg;
  logic [  AGE_W-1:0] age_reg;
  logic               cleared_reg;
  logic               popped_reg;
  logic               popped_counts_reg;
  logic [GROUP_W-1:0] popped_group_reg;

  wire [HELD_W-1:0] tracked_held = held_reg[port_reg*HELD_W+:HELD_W];
  wire tracked_pop = tracking_reg && hold_pop[port_reg];
  wire tracked_leaves = tracked_pop && (ahead_reg == '0);
  wire start = (pick_port < PORTS) && push[pick_port] && pick && !tracking_reg;
  wire [HELD_W-1:0] start_ahead = held_reg[pick_port*HELD_W+:HELD_W] - HELD_W'(hold_pop[pick_port]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
      popped_reg   <= 1'b0;
    end else begin
      popped_reg <= tracked_leaves;
      if (start) begin
        tracking_reg <= 1'b1;
        port_reg     <= pick_port;
        group_reg    <= drop_group[pick_port*GROUP_W+:GROUP_W];
        ahead_reg    <= start_ahead;
        age_reg      <= '0;
        cleared_reg  <= 1'b0;
      end else if (tracking_reg) begin
        if (tracked_leaves) begin
          tracking_reg <= 1'b0;
        end else if (tracked_pop) begin
          ahead_reg <= ahead_reg - 1'b1;
        end
        age_reg     <= age_reg + 1'b1;
        cleared_reg <= cleared_reg || clear;
      end
    end
  end

  always_ff @(posedge clk) begin
    popped_counts_reg <= !cleared_reg && !clear;
    popped_group_reg  <= group_reg;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracking_reg || (ahead_reg < tracked_held))
  else $error("%m: tracked drop lost from the queue of port %0d", port_reg);

  a_drop_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracking_reg || (age_reg < AGE_W'(POP_LATENCY)))
  else $error("%m: drop on port %0d held for %0d cycles", port_reg, age_reg);

  a_drop_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_leaves || (pick_group == group_reg))
  else $error("%m: drop of group %0d left as group %0d", group_reg, pick_group);

  a_drop_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_leaves || (pick_stale == cleared_reg))
  else $error("%m: drop left with stale %0b, cleared %0b", pick_stale, cleared_reg);

  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !popped_reg || (drop_ev_valid_reg == popped_counts_reg) &&
      (!drop_ev_valid_reg || (drop_ev_group_reg == popped_group_reg)))
  else $error("%m: drop counted %0b, due %0b", drop_ev_valid_reg, popped_counts_reg);

endmodule

bind kay_stats_group kay_stats_drop_props #(.PORTS(PORTS)) u_stats_drop_props (.*);
