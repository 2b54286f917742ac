// ============================================================================
// kay_stats_record.v
// Completion records and status requests
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_stats_record (
    input wire clk,
    input wire rst_n,

    // Registered events
    input wire                     dec_valid,
    input wire [              3:0] dec_opcode,
    input wire [`KAY_REASON_W-1:0] dec_outcome,
    input wire [ `KAY_GROUP_W-1:0] dec_group,
    input wire                     dec_ecc_flag,
    input wire                     gev_valid,
    input wire [ `KAY_GROUP_W-1:0] gev_group,
    input wire                     gev_completed,
    input wire                     gev_aborted,
    input wire                     gev_saturated,
    input wire                     gev_range,
    input wire                     gev_ecc,
    input wire                     gev_tree_error,
    input wire                     tog_valid,
    input wire [ `KAY_GROUP_W-1:0] tog_group,

    // Group life
    input wire                    load_valid,
    input wire [`KAY_GROUP_W-1:0] load_group,
    input wire                    freed_valid,
    input wire [`KAY_GROUP_W-1:0] freed_group,

    // Status requests
    output wire                    status_valid,
    output wire [`KAY_GROUP_W-1:0] status_group,
    output wire [             7:0] status_flags,
    input  wire [ `KAY_GROUPS-1:0] status_pending,
    input  wire [`KAY_GROUP_W-1:0] check_group,
    output wire                    check_status_busy,

    // Host read of the selected group, counts three cycles after rd_en
    input  wire                    rd_en,
    input  wire [`KAY_GROUP_W-1:0] sel_group,
    output wire [             4:0] sel_flags,
    output wire [            31:0] sel_done,
    output wire [            31:0] sel_aborted,
    output wire [            31:0] sel_toggles
);

  localparam GROUPS = `KAY_GROUPS;
  localparam REC_SAT = 0;
  localparam REC_ECC = 1;
  localparam REC_ABORTED = 2;
  localparam REC_TREE = 3;
  localparam REC_RANGE = 4;
  localparam REC_W = 5;
  localparam [REC_W-1:0] REC_DEC_ECC = 1 << REC_ECC;

  // Status request delay and the hold that covers the replicator's marking
  localparam STATUS_AT = 4;
  localparam HOLD_STAGES = 8;

  // ==========================================================================
  // Sticky flags
  // ==========================================================================

  reg [REC_W-1:0] flags_reg[0:GROUPS-1];

  wire       dec_ecc = dec_valid && dec_ecc_flag && (dec_outcome == `KAY_RSN_ACCEPTED) &&
      (dec_opcode == `KAY_OP_RESULT);

  wire [REC_W-1:0] gev_flags;
  assign gev_flags[REC_SAT]     = gev_completed && gev_saturated;
  assign gev_flags[REC_ECC]     = gev_ecc;
  assign gev_flags[REC_ABORTED] = gev_aborted;
  assign gev_flags[REC_TREE]    = gev_tree_error;
  assign gev_flags[REC_RANGE]   = gev_completed && gev_range;

  integer group;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        flags_reg[group] <= {REC_W{1'b0}};
      end
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (load_valid && (load_group == group[`KAY_GROUP_W-1:0])) begin
          flags_reg[group] <= {REC_W{1'b0}};
        end else begin
          flags_reg[group] <= flags_reg[group] |
              ((gev_valid && (gev_group == group[`KAY_GROUP_W-1:0])) ? gev_flags : {REC_W{1'b0}}) |
              ((dec_ecc && (dec_group == group[`KAY_GROUP_W-1:0])) ? REC_DEC_ECC : {REC_W{1'b0}});
        end
      end
    end
  end

  // ==========================================================================
  // Done and aborted counts
  // ==========================================================================

  // The load is delayed to meet the events it follows in the pipeline
  reg                    load_valid_reg;
  reg [`KAY_GROUP_W-1:0] load_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= load_valid;
    end
  end

  always @(posedge clk) begin
    load_group_reg <= load_group;
  end

  wire [63:0] sel_counts;

  kay_stats_rmw #(
      .COUNTERS(2)
  ) u_counts (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_all  (1'b0),
      .clear_one  (load_valid_reg),
      .clear_group(load_group_reg),
      .ev_valid   (gev_valid && (gev_completed || gev_aborted)),
      .ev_group   (gev_group),
      .ev_inc     ({gev_aborted, gev_completed}),
      .rd_en      (rd_en),
      .rd_group   (sel_group),
      .rd_data    (sel_counts)
  );

  // Uplink toggles, which LOAD clears as well
  wire [31:0] sel_toggle_count;

  kay_stats_rmw #(
      .COUNTERS(1)
  ) u_toggles (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_all  (1'b0),
      .clear_one  (load_valid_reg),
      .clear_group(load_group_reg),
      .ev_valid   (tog_valid),
      .ev_group   (tog_group),
      .ev_inc     (1'b1),
      .rd_en      (rd_en),
      .rd_group   (sel_group),
      .rd_data    (sel_toggle_count)
  );

  reg [REC_W-1:0] sel_flags_reg;
  reg [63:0] sel_counts_reg;
  reg [31:0] sel_toggles_reg;

  always @(posedge clk) begin
    sel_flags_reg   <= flags_reg[sel_group];
    sel_counts_reg  <= sel_counts;
    sel_toggles_reg <= sel_toggle_count;
  end

  assign sel_flags   = sel_flags_reg;
  assign sel_done    = sel_counts_reg[31:0];
  assign sel_aborted = sel_counts_reg[63:32];
  assign sel_toggles = sel_toggles_reg;

  // ==========================================================================
  // Status requests
  // ==========================================================================
  // A freed group waits STATUS_AT cycles, so that group events of its last
  // slots are in the flags, and stays in the hold line until the replicator
  // shows it in status_pending.

  reg [HOLD_STAGES-1:0] line_valid_reg;
  reg [`KAY_GROUP_W-1:0] line_group_reg[0:HOLD_STAGES-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {HOLD_STAGES{1'b0}};
    end else begin
      line_valid_reg <= {line_valid_reg[HOLD_STAGES-2:0], freed_valid};
    end
  end

  always @(posedge clk) begin
    line_group_reg[0] <= freed_group;
    for (stage = 1; stage < HOLD_STAGES; stage = stage + 1) begin
      line_group_reg[stage] <= line_group_reg[stage-1];
    end
  end

  wire [`KAY_GROUP_W-1:0] request_group = line_group_reg[STATUS_AT-1];
  wire [REC_W-1:0] request_flags = flags_reg[request_group];

  assign status_valid = line_valid_reg[STATUS_AT-1];
  assign status_group = request_group;
  assign status_flags = {
    2'd0,
    request_flags[REC_RANGE],
    request_flags[REC_TREE],
    request_flags[REC_ABORTED],
    1'b0,
    request_flags[REC_ECC],
    request_flags[REC_SAT]
  };

  // A LOAD waits for the status packets of the group's last drain
  reg line_hit;
  always @(*) begin
    line_hit = 1'b0;
    for (stage = 0; stage < HOLD_STAGES; stage = stage + 1) begin
      if (line_valid_reg[stage] && (line_group_reg[stage] == check_group)) begin
        line_hit = 1'b1;
      end
    end
  end

  assign check_status_busy = status_pending[check_group] || line_hit;

endmodule

`default_nettype wire
