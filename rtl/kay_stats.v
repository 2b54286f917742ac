// ============================================================================
// kay_stats.v
// Event counters, completion records and first-error capture
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_stats #(
    parameter PORTS       = 8,
    parameter ECC_SOURCES = 2 * PORTS
) (
    input wire clk,
    input wire rst_n,

    // Ingress drops
    input  wire [              PORTS-1:0] drop_valid,
    output wire [              PORTS-1:0] drop_ready,
    input  wire [PORTS*`KAY_REASON_W-1:0] drop_reason,
    input  wire [ PORTS*`KAY_GROUP_W-1:0] drop_group,
    input  wire [ PORTS*`KAY_CHUNK_W-1:0] drop_chunk,
    input  wire [            PORTS*8-1:0] drop_rank,

    // Decisions
    input wire                     dec_valid,
    input wire [  `KAY_PORT_W-1:0] dec_port,
    input wire [`KAY_REASON_W-1:0] dec_outcome,
    input wire [              3:0] dec_opcode,
    input wire [ `KAY_GROUP_W-1:0] dec_group,
    input wire [ `KAY_GROUP_W-1:0] dec_wire_group,
    input wire [ `KAY_CHUNK_W-1:0] dec_chunk,
    input wire [  `KAY_RANK_W-1:0] dec_rank,
    input wire                     dec_ecc_flag,

    // Group events
    input wire                    gev_valid,
    input wire [`KAY_GROUP_W-1:0] gev_group,
    input wire [`KAY_CHUNK_W-1:0] gev_chunk,
    input wire                    gev_completed,
    input wire                    gev_aborted,
    input wire                    gev_saturated,
    input wire                    gev_range,
    input wire                    gev_ecc,
    input wire                    gev_tree_error,

    // Uplink toggles
    input wire                    tog_valid,
    input wire [`KAY_GROUP_W-1:0] tog_group,
    input wire [ `KAY_PORT_W-1:0] tog_port,

    // Egress and ECC events
    input wire [      PORTS-1:0] ev_abort_sent,
    input wire [      PORTS-1:0] ev_result_sent,
    input wire [      PORTS-1:0] ev_nack_sent,
    input wire [      PORTS-1:0] ev_ecc_flagged,
    input wire [      PORTS-1:0] ev_partial_sent,
    input wire [      PORTS-1:0] ev_ack_sent,
    input wire [      PORTS-1:0] ev_status_sent,
    input wire [      PORTS-1:0] ev_replay_sent,
    input wire [ECC_SOURCES-1:0] ecc_corr,
    input wire [ECC_SOURCES-1:0] ecc_uncorr,

    // Group life and status requests
    input  wire                    load_valid,
    input  wire [`KAY_GROUP_W-1:0] load_group,
    input  wire                    freed_valid,
    input  wire [`KAY_GROUP_W-1:0] freed_group,
    output wire                    status_valid,
    output wire [`KAY_GROUP_W-1:0] status_group,
    output wire [             7:0] status_flags,
    input  wire [ `KAY_GROUPS-1:0] status_pending,
    input  wire [`KAY_GROUP_W-1:0] check_group,
    output wire                    check_status_busy,

    // Host side
    input  wire                     clear,
    input  wire                     err_clear,
    input  wire                     rd_set,
    input  wire [  `KAY_PORT_W-1:0] rd_port,
    input  wire [`KAY_REASON_W-1:0] rd_index,
    output wire [             31:0] rd_data,
    input  wire                     group_rd_en,
    input  wire [ `KAY_GROUP_W-1:0] group_rd_group,
    input  wire [              2:0] group_rd_index,
    output wire [             31:0] group_rd_data,
    input  wire [ `KAY_GROUP_W-1:0] sel_group,
    output wire [              4:0] sel_flags,
    output wire [             31:0] sel_done,
    output wire [             31:0] sel_aborted,
    output wire [             31:0] sel_toggles,
    output wire [             31:0] err_info,
    output wire [             15:0] err_chunk,
    output wire [             31:0] ecc_corr_count,
    output wire [             31:0] ecc_uncorr_count,
    output wire                     ecc_corr_seen,
    output wire                     ecc_uncorr_seen,
    output wire                     first_error_seen,
    output wire                     tree_error_seen,
    output wire                     toggle_seen
);

  localparam COUNT_W = 32;
  localparam ONES_W = $clog2(ECC_SOURCES + 1);

  // ==========================================================================
  // Input registers
  // ==========================================================================

  wire [              PORTS-1:0] drop_take = drop_valid & drop_ready;

  reg  [              PORTS-1:0] drop_valid_reg;
  reg  [PORTS*`KAY_REASON_W-1:0] drop_reason_reg;
  reg  [ PORTS*`KAY_GROUP_W-1:0] drop_group_reg;
  reg  [ PORTS*`KAY_CHUNK_W-1:0] drop_chunk_reg;
  reg  [            PORTS*8-1:0] drop_rank_reg;
  reg                            dec_valid_reg;
  reg  [        `KAY_PORT_W-1:0] dec_port_reg;
  reg  [      `KAY_REASON_W-1:0] dec_outcome_reg;
  reg  [                    3:0] dec_opcode_reg;
  reg  [       `KAY_GROUP_W-1:0] dec_group_reg;
  reg  [       `KAY_GROUP_W-1:0] dec_wire_group_reg;
  reg  [       `KAY_CHUNK_W-1:0] dec_chunk_reg;
  reg  [        `KAY_RANK_W-1:0] dec_rank_reg;
  reg                            dec_ecc_flag_reg;
  reg                            gev_valid_reg;
  reg  [       `KAY_GROUP_W-1:0] gev_group_reg;
  reg  [       `KAY_CHUNK_W-1:0] gev_chunk_reg;
  reg                            gev_completed_reg;
  reg                            gev_aborted_reg;
  reg                            gev_saturated_reg;
  reg                            gev_range_reg;
  reg                            gev_ecc_reg;
  reg                            gev_tree_error_reg;
  reg  [              PORTS-1:0] ev_abort_sent_reg;
  reg  [              PORTS-1:0] ev_result_sent_reg;
  reg  [              PORTS-1:0] ev_nack_sent_reg;
  reg  [              PORTS-1:0] ev_ecc_flagged_reg;
  reg  [              PORTS-1:0] ev_partial_sent_reg;
  reg  [              PORTS-1:0] ev_ack_sent_reg;
  reg  [              PORTS-1:0] ev_status_sent_reg;
  reg  [              PORTS-1:0] ev_replay_sent_reg;
  reg  [        ECC_SOURCES-1:0] ecc_corr_reg;
  reg  [        ECC_SOURCES-1:0] ecc_uncorr_reg;
  reg                            clear_reg;
  reg                            err_clear_reg;
  reg                            tog_valid_reg;
  reg  [       `KAY_GROUP_W-1:0] tog_group_reg;
  reg  [        `KAY_PORT_W-1:0] tog_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_reg      <= {PORTS{1'b0}};
      dec_valid_reg       <= 1'b0;
      gev_valid_reg       <= 1'b0;
      ev_abort_sent_reg   <= {PORTS{1'b0}};
      ev_result_sent_reg  <= {PORTS{1'b0}};
      ev_nack_sent_reg    <= {PORTS{1'b0}};
      ev_ecc_flagged_reg  <= {PORTS{1'b0}};
      ev_partial_sent_reg <= {PORTS{1'b0}};
      ev_ack_sent_reg     <= {PORTS{1'b0}};
      ev_status_sent_reg  <= {PORTS{1'b0}};
      ev_replay_sent_reg  <= {PORTS{1'b0}};
      ecc_corr_reg        <= {ECC_SOURCES{1'b0}};
      ecc_uncorr_reg      <= {ECC_SOURCES{1'b0}};
      clear_reg           <= 1'b0;
      err_clear_reg       <= 1'b0;
      tog_valid_reg       <= 1'b0;
    end else begin
      drop_valid_reg      <= drop_take;
      dec_valid_reg       <= dec_valid;
      gev_valid_reg       <= gev_valid;
      ev_abort_sent_reg   <= ev_abort_sent;
      ev_result_sent_reg  <= ev_result_sent;
      ev_nack_sent_reg    <= ev_nack_sent;
      ev_ecc_flagged_reg  <= ev_ecc_flagged;
      ev_partial_sent_reg <= ev_partial_sent;
      ev_ack_sent_reg     <= ev_ack_sent;
      ev_status_sent_reg  <= ev_status_sent;
      ev_replay_sent_reg  <= ev_replay_sent;
      ecc_corr_reg        <= ecc_corr;
      ecc_uncorr_reg      <= ecc_uncorr;
      clear_reg           <= clear;
      err_clear_reg       <= err_clear;
      tog_valid_reg       <= tog_valid;
    end
  end

  always @(posedge clk) begin
    drop_reason_reg    <= drop_reason;
    drop_group_reg     <= drop_group;
    drop_chunk_reg     <= drop_chunk;
    drop_rank_reg      <= drop_rank;
    dec_port_reg       <= dec_port;
    dec_outcome_reg    <= dec_outcome;
    dec_opcode_reg     <= dec_opcode;
    dec_group_reg      <= dec_group;
    dec_wire_group_reg <= dec_wire_group;
    dec_chunk_reg      <= dec_chunk;
    dec_rank_reg       <= dec_rank;
    dec_ecc_flag_reg   <= dec_ecc_flag;
    gev_group_reg      <= gev_group;
    gev_chunk_reg      <= gev_chunk;
    gev_completed_reg  <= gev_completed;
    gev_aborted_reg    <= gev_aborted;
    gev_saturated_reg  <= gev_saturated;
    gev_range_reg      <= gev_range;
    gev_ecc_reg        <= gev_ecc;
    gev_tree_error_reg <= gev_tree_error;
    tog_group_reg      <= tog_group;
    tog_port_reg       <= tog_port;
  end

  // Per-port counter of a decision: contributions only in accepted, replays
  // and repeated acknowledgements in late, parent NACKs in the second set
  wire dec_in_first_set = (dec_outcome_reg == `KAY_RSN_ACCEPTED) ?
      (dec_opcode_reg == `KAY_OP_CONTRIB) :
      (dec_outcome_reg < `KAY_RSN_PARENT_NACK);
  wire dec_late_kind = (dec_outcome_reg == `KAY_RSN_REPLAY) || (dec_outcome_reg == `KAY_RSN_REACK);
  wire [`KAY_REASON_W-1:0] dec_counter = dec_late_kind ? `KAY_RSN_LATE : dec_outcome_reg;
  wire dec_parent_nack = (dec_outcome_reg == `KAY_RSN_PARENT_NACK);

  // ==========================================================================
  // Port counters
  // ==========================================================================

  wire [PORTS*COUNT_W-1:0] port_rd_data;
  wire [PORTS*COUNT_W-1:0] port2_rd_data;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam [`KAY_PORT_W-1:0] PORT_ID = port;

      wire dec_here = dec_valid_reg && (dec_port_reg == PORT_ID);

      kay_stats_port u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear         (clear_reg),
          .drop_valid    (drop_valid_reg[port]),
          .drop_reason   (drop_reason_reg[port*`KAY_REASON_W+:`KAY_REASON_W]),
          .dec_valid     (dec_here && dec_in_first_set),
          .dec_outcome   (dec_counter),
          .ev_abort_sent (ev_abort_sent_reg[port]),
          .ev_result_sent(ev_result_sent_reg[port]),
          .ev_nack_sent  (ev_nack_sent_reg[port]),
          .ev_ecc_flagged(ev_ecc_flagged_reg[port]),
          .rd_index      (rd_index),
          .rd_data       (port_rd_data[port*COUNT_W+:COUNT_W])
      );

      kay_stats_port2 u_port2 (
          .clk            (clk),
          .rst_n          (rst_n),
          .clear          (clear_reg),
          .ev_partial_sent(ev_partial_sent_reg[port]),
          .ev_ack_sent    (ev_ack_sent_reg[port]),
          .ev_status_sent (ev_status_sent_reg[port]),
          .ev_replay_sent (ev_replay_sent_reg[port]),
          .parent_nack    (dec_here && dec_parent_nack),
          .uplink_left    (tog_valid_reg && (tog_port_reg == PORT_ID)),
          .rd_index       (rd_index),
          .rd_data        (port2_rd_data[port*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  // Port select, one cycle behind the counter select
  reg     [`KAY_PORT_W-1:0] rd_port_reg;
  reg                       rd_set_reg;
  reg     [    COUNT_W-1:0] rd_data_reg;
  reg     [    COUNT_W-1:0] port_select;
  integer                   select_port;

  always @(*) begin
    port_select = {COUNT_W{1'b0}};
    for (select_port = 0; select_port < PORTS; select_port = select_port + 1) begin
      if ({29'd0, rd_port_reg} == select_port) begin
        port_select = rd_set_reg ? port2_rd_data[select_port*COUNT_W+:COUNT_W] :
            port_rd_data[select_port*COUNT_W+:COUNT_W];
      end
    end
  end

  always @(posedge clk) begin
    rd_port_reg <= rd_port;
    rd_set_reg  <= rd_set;
    rd_data_reg <= port_select;
  end

  assign rd_data = rd_data_reg;

  // ==========================================================================
  // Per-group counters and completion records
  // ==========================================================================

  kay_stats_group #(
      .PORTS(PORTS)
  ) u_group (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .drop_valid    (drop_valid),
      .drop_ready    (drop_ready),
      .drop_group    (drop_group),
      .dec_valid     (dec_valid_reg),
      .dec_outcome   (dec_outcome_reg),
      .dec_group     (dec_group_reg),
      .gev_valid     (gev_valid_reg),
      .gev_group     (gev_group_reg),
      .gev_completed (gev_completed_reg),
      .gev_aborted   (gev_aborted_reg),
      .gev_saturated (gev_saturated_reg),
      .gev_tree_error(gev_tree_error_reg),
      .rd_en         (group_rd_en),
      .rd_group      (group_rd_group),
      .rd_index      (group_rd_index),
      .rd_data       (group_rd_data)
  );

  kay_stats_record u_record (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_valid        (dec_valid_reg),
      .dec_opcode       (dec_opcode_reg),
      .dec_outcome      (dec_outcome_reg),
      .dec_group        (dec_group_reg),
      .dec_ecc_flag     (dec_ecc_flag_reg),
      .gev_valid        (gev_valid_reg),
      .gev_group        (gev_group_reg),
      .gev_completed    (gev_completed_reg),
      .gev_aborted      (gev_aborted_reg),
      .gev_saturated    (gev_saturated_reg),
      .gev_range        (gev_range_reg),
      .gev_ecc          (gev_ecc_reg),
      .gev_tree_error   (gev_tree_error_reg),
      .tog_valid        (tog_valid_reg),
      .tog_group        (tog_group_reg),
      .load_valid       (load_valid),
      .load_group       (load_group),
      .freed_valid      (freed_valid),
      .freed_group      (freed_group),
      .status_valid     (status_valid),
      .status_group     (status_group),
      .status_flags     (status_flags),
      .status_pending   (status_pending),
      .check_group      (check_group),
      .check_status_busy(check_status_busy),
      .rd_en            (group_rd_en),
      .sel_group        (sel_group),
      .sel_flags        (sel_flags),
      .sel_done         (sel_done),
      .sel_aborted      (sel_aborted),
      .sel_toggles      (sel_toggles)
  );

  // ==========================================================================
  // First-error capture
  // ==========================================================================

  kay_first_error #(
      .PORTS(PORTS)
  ) u_first_error (
      .clk        (clk),
      .rst_n      (rst_n),
      .drop_valid (drop_valid_reg),
      .drop_reason(drop_reason_reg),
      .drop_group (drop_group_reg),
      .drop_chunk (drop_chunk_reg),
      .drop_rank  (drop_rank_reg),
      .dec_valid  (dec_valid_reg),
      .dec_port   (dec_port_reg),
      .dec_outcome(dec_outcome_reg),
      .dec_group  (dec_wire_group_reg),
      .dec_chunk  (dec_chunk_reg),
      .dec_rank   (dec_rank_reg),
      .ecc_uncorr (ecc_uncorr_reg),
      .tree_valid (gev_valid_reg && gev_tree_error_reg),
      .tree_group (gev_group_reg),
      .tree_chunk (gev_chunk_reg),
      .clear      (err_clear_reg),
      .err_info   (err_info),
      .err_chunk  (err_chunk),
      .captured   (first_error_seen)
  );

  assign tree_error_seen = gev_valid_reg && gev_tree_error_reg;
  assign toggle_seen     = tog_valid_reg;

  // ==========================================================================
  // ECC counters
  // ==========================================================================

  reg [ONES_W-1:0] corr_ones;
  reg [ONES_W-1:0] uncorr_ones;
  integer ones_port;

  always @(*) begin
    corr_ones   = {ONES_W{1'b0}};
    uncorr_ones = {ONES_W{1'b0}};
    for (ones_port = 0; ones_port < ECC_SOURCES; ones_port = ones_port + 1) begin
      corr_ones   = corr_ones + {{(ONES_W - 1) {1'b0}}, ecc_corr_reg[ones_port]};
      uncorr_ones = uncorr_ones + {{(ONES_W - 1) {1'b0}}, ecc_uncorr_reg[ones_port]};
    end
  end

  // Pulse counts and clear, one cycle ahead of the counters
  reg [ONES_W-1:0] corr_ones_reg;
  reg [ONES_W-1:0] uncorr_ones_reg;
  reg              ecc_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_ones_reg   <= {ONES_W{1'b0}};
      uncorr_ones_reg <= {ONES_W{1'b0}};
      ecc_clear_reg   <= 1'b0;
    end else begin
      corr_ones_reg   <= corr_ones;
      uncorr_ones_reg <= uncorr_ones;
      ecc_clear_reg   <= clear_reg;
    end
  end

  reg [COUNT_W-1:0] corr_count_reg;
  reg [COUNT_W-1:0] uncorr_count_reg;

  wire [  COUNT_W:0] corr_sum = {1'b0, corr_count_reg} +
                                {{(COUNT_W + 1 - ONES_W) {1'b0}}, corr_ones_reg};
  wire [  COUNT_W:0] uncorr_sum = {1'b0, uncorr_count_reg} +
                                  {{(COUNT_W + 1 - ONES_W) {1'b0}}, uncorr_ones_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_count_reg   <= {COUNT_W{1'b0}};
      uncorr_count_reg <= {COUNT_W{1'b0}};
    end else if (ecc_clear_reg) begin
      corr_count_reg   <= {{(COUNT_W - ONES_W) {1'b0}}, corr_ones_reg};
      uncorr_count_reg <= {{(COUNT_W - ONES_W) {1'b0}}, uncorr_ones_reg};
    end else begin
      corr_count_reg   <= corr_sum[COUNT_W] ? {COUNT_W{1'b1}} : corr_sum[COUNT_W-1:0];
      uncorr_count_reg <= uncorr_sum[COUNT_W] ? {COUNT_W{1'b1}} : uncorr_sum[COUNT_W-1:0];
    end
  end

  assign ecc_corr_count   = corr_count_reg;
  assign ecc_uncorr_count = uncorr_count_reg;
  assign ecc_corr_seen    = |ecc_corr_reg;
  assign ecc_uncorr_seen  = |ecc_uncorr_reg;

endmodule

`default_nettype wire
