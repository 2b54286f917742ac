// ============================================================================
// kay_stats_group.v
// Per-group counters and the ingress drop holding queues
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_stats_group #(
    parameter PORTS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Ingress drops
    input  wire [             PORTS-1:0] drop_valid,
    output wire [             PORTS-1:0] drop_ready,
    input  wire [PORTS*`KAY_GROUP_W-1:0] drop_group,

    // Registered decision and group events
    input wire                     dec_valid,
    input wire [`KAY_REASON_W-1:0] dec_outcome,
    input wire [ `KAY_GROUP_W-1:0] dec_group,
    input wire                     gev_valid,
    input wire [ `KAY_GROUP_W-1:0] gev_group,
    input wire                     gev_completed,
    input wire                     gev_aborted,
    input wire                     gev_saturated,
    input wire                     gev_tree_error,

    // Host read, data three cycles after rd_en
    input  wire                    rd_en,
    input  wire [`KAY_GROUP_W-1:0] rd_group,
    input  wire [             2:0] rd_index,
    output wire [            31:0] rd_data
);

  localparam COUNT_W = 32;
  localparam HOLD_DEPTH = 4;
  localparam HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);

  // ==========================================================================
  // Drop holding queues
  // ==========================================================================

  wire [             PORTS-1:0] hold_ready;
  wire [             PORTS-1:0] hold_valid;
  wire [             PORTS-1:0] hold_pop;
  wire [PORTS*`KAY_GROUP_W-1:0] hold_group;
  wire [             PORTS-1:0] grant;

  // Drops still queued when the counters are cleared are discarded
  reg  [PORTS*HOLD_COUNT_W-1:0] stale_reg;
  wire [             PORTS-1:0] pop_stale;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_hold
      wire [HOLD_COUNT_W-1:0] count;
      wire [HOLD_COUNT_W-1:0] stale = stale_reg[port*HOLD_COUNT_W+:HOLD_COUNT_W];
      wire [HOLD_COUNT_W-1:0] pop_one = {{(HOLD_COUNT_W - 1) {1'b0}}, hold_pop[port]};

      kay_fifo #(
          .WIDTH(`KAY_GROUP_W),
          .DEPTH(HOLD_DEPTH)
      ) u_hold (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (drop_valid[port]),
          .in_ready (hold_ready[port]),
          .in_data  (drop_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .out_valid(hold_valid[port]),
          .out_ready(grant[port]),
          .out_data (hold_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .count    (count)
      );

      // Nothing is taken while the unit is in reset
      assign drop_ready[port] = hold_ready[port] && rst_n;
      assign hold_pop[port]   = hold_valid[port] && grant[port];
      assign pop_stale[port]  = |stale;

      always @(posedge clk) begin
        if (!rst_n) begin
          stale_reg[port*HOLD_COUNT_W+:HOLD_COUNT_W] <= {HOLD_COUNT_W{1'b0}};
        end else if (clear) begin
          stale_reg[port*HOLD_COUNT_W+:HOLD_COUNT_W] <= count - pop_one;
        end else if (hold_pop[port] && (|stale)) begin
          stale_reg[port*HOLD_COUNT_W+:HOLD_COUNT_W] <= stale - pop_one;
        end
      end
    end
  endgenerate

  kay_rr_arb #(
      .N(PORTS)
  ) u_drop_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(hold_valid),
      .advance(1'b1),
      .grant  (grant)
  );

  reg     [`KAY_GROUP_W-1:0] pick_group;
  reg                        pick_stale;
  integer                    pick_port;

  always @(*) begin
    pick_group = {`KAY_GROUP_W{1'b0}};
    pick_stale = 1'b0;
    for (pick_port = 0; pick_port < PORTS; pick_port = pick_port + 1) begin
      if (grant[pick_port]) begin
        pick_group = pick_group | hold_group[pick_port*`KAY_GROUP_W+:`KAY_GROUP_W];
        pick_stale = pick_stale | pop_stale[pick_port];
      end
    end
  end

  reg                    drop_ev_valid_reg;
  reg [`KAY_GROUP_W-1:0] drop_ev_group_reg;
  reg                    drop_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_ev_valid_reg <= 1'b0;
      drop_clear_reg    <= 1'b0;
    end else begin
      drop_ev_valid_reg <= (|hold_pop) && !pick_stale && !clear;
      drop_clear_reg    <= clear;
    end
  end

  always @(posedge clk) begin
    drop_ev_group_reg <= pick_group;
  end

  // ==========================================================================
  // Counter pipelines
  // ==========================================================================
  // The fault counter is kept in two parts, ingress drops and tracker drops,
  // whose saturating sum is the counter.

  reg clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= clear;
    end
  end

  wire [3:0] dec_inc;
  assign dec_inc[0] = (dec_outcome == `KAY_RSN_ACCEPTED);
  assign dec_inc[1] = (dec_outcome == `KAY_RSN_ERRORED) || (dec_outcome == `KAY_RSN_LENGTH) ||
      (dec_outcome == `KAY_RSN_KEEP) || (dec_outcome == `KAY_RSN_PROTOCOL) ||
      (dec_outcome == `KAY_RSN_UNKNOWN);
  assign dec_inc[2] = (dec_outcome == `KAY_RSN_DUPLICATE) || (dec_outcome == `KAY_RSN_LATE) ||
      (dec_outcome == `KAY_RSN_REPLAY) || (dec_outcome == `KAY_RSN_REACK);
  assign dec_inc[3] = (dec_outcome == `KAY_RSN_BUSY) || (dec_outcome == `KAY_RSN_DRAINING);

  wire [3:0] gev_inc = {gev_tree_error, gev_completed && gev_saturated, gev_aborted, gev_completed};

  wire [COUNT_W-1:0] drop_part;
  wire [4*COUNT_W-1:0] dec_part;
  wire [4*COUNT_W-1:0] gev_part;

  kay_stats_rmw #(
      .COUNTERS(1)
  ) u_drop_counts (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_all  (drop_clear_reg),
      .clear_one  (1'b0),
      .clear_group({`KAY_GROUP_W{1'b0}}),
      .ev_valid   (drop_ev_valid_reg),
      .ev_group   (drop_ev_group_reg),
      .ev_inc     (1'b1),
      .rd_en      (rd_en),
      .rd_group   (rd_group),
      .rd_data    (drop_part)
  );

  kay_stats_rmw #(
      .COUNTERS(4)
  ) u_dec_counts (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_all  (clear_reg),
      .clear_one  (1'b0),
      .clear_group({`KAY_GROUP_W{1'b0}}),
      .ev_valid   (dec_valid && (|dec_inc)),
      .ev_group   (dec_group),
      .ev_inc     (dec_inc),
      .rd_en      (rd_en),
      .rd_group   (rd_group),
      .rd_data    (dec_part)
  );

  kay_stats_rmw #(
      .COUNTERS(4)
  ) u_gev_counts (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_all  (clear_reg),
      .clear_one  (1'b0),
      .clear_group({`KAY_GROUP_W{1'b0}}),
      .ev_valid   (gev_valid && (|gev_inc)),
      .ev_group   (gev_group),
      .ev_inc     (gev_inc),
      .rd_en      (rd_en),
      .rd_group   (rd_group),
      .rd_data    (gev_part)
  );

  // ==========================================================================
  // Host read
  // ==========================================================================

  reg [2:0] index_d1_reg;
  reg [2:0] index_d2_reg;
  reg [COUNT_W-1:0] rd_data_reg;

  always @(posedge clk) begin
    index_d1_reg <= rd_index;
    index_d2_reg <= index_d1_reg;
  end

  wire [  COUNT_W:0] fault_sum = {1'b0, drop_part} + {1'b0, dec_part[COUNT_W+:COUNT_W]};
  wire [COUNT_W-1:0] fault_total = fault_sum[COUNT_W] ? {COUNT_W{1'b1}} : fault_sum[COUNT_W-1:0];

  always @(posedge clk) begin
    case (index_d2_reg)
      `KAY_GCNT_ACCEPTED:  rd_data_reg <= dec_part[0+:COUNT_W];
      `KAY_GCNT_FAULT:     rd_data_reg <= fault_total;
      `KAY_GCNT_REDUNDANT: rd_data_reg <= dec_part[2*COUNT_W+:COUNT_W];
      `KAY_GCNT_NACKED:    rd_data_reg <= dec_part[3*COUNT_W+:COUNT_W];
      `KAY_GCNT_COMPLETED: rd_data_reg <= gev_part[0+:COUNT_W];
      `KAY_GCNT_ABORTED:   rd_data_reg <= gev_part[COUNT_W+:COUNT_W];
      `KAY_GCNT_SATURATED: rd_data_reg <= gev_part[2*COUNT_W+:COUNT_W];
      default:             rd_data_reg <= gev_part[3*COUNT_W+:COUNT_W];
    endcase
  end

  assign rd_data = rd_data_reg;

endmodule

`default_nettype wire
