// ============================================================================
// kay_inr.v
// In-network allreduce engine, top level
// ============================================================================
`default_nettype none
`include "kay_defs.vh"

module kay_inr #(
    parameter PORTS       = 8,
    parameter LANES       = 128,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input wire clk,
    input wire rst_n,

    input  wire [PORTS*LANES*8-1:0] s_axis_tdata,
    input  wire [  PORTS*LANES-1:0] s_axis_tkeep,
    input  wire [        PORTS-1:0] s_axis_tlast,
    input  wire [        PORTS-1:0] s_axis_tuser,
    input  wire [        PORTS-1:0] s_axis_tvalid,
    output wire [        PORTS-1:0] s_axis_tready,

    output wire [PORTS*LANES*8-1:0] m_axis_tdata,
    output wire [  PORTS*LANES-1:0] m_axis_tkeep,
    output wire [        PORTS-1:0] m_axis_tlast,
    output wire [        PORTS-1:0] m_axis_tuser,
    output wire [        PORTS-1:0] m_axis_tvalid,
    input  wire [        PORTS-1:0] m_axis_tready,

    input  wire [`KAY_ADDR_W-1:0] s_axil_awaddr,
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [           31:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    output wire [            1:0] s_axil_bresp,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    input  wire [`KAY_ADDR_W-1:0] s_axil_araddr,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    output wire [           31:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,

    output wire irq
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam DATA_W = LANES * 8;
  localparam SIDE_W = LANES / 4;
  localparam ROW_W = LANES * 32;
  localparam CODE_W = LANES * `KAY_ECC_W;
  localparam RPB = (`KAY_ROWS_MAX + PORTS - 1) / PORTS;
  localparam BANK_ROWS = SLOTS * RPB;
  localparam BANK_ADDR_W = (BANK_ROWS > 1) ? $clog2(BANK_ROWS) : 1;
  localparam MM = MAX_MEMBERS;
  localparam BLK_W = `KAY_PB_BLOCK_W;
  localparam BLKS = `KAY_PB_BLOCKS;
  localparam PKT_BLK_W = `KAY_PB_PKT_BLOCKS * `KAY_PB_BLOCK_W;

  // --------------------------------------------------------------------------
  // Rotation phase
  // --------------------------------------------------------------------------
  // Copies 0 to PORTS-1 drive the lanes, PORTS to 2*PORTS-1 the egress
  // ports, and the last two the bank and result rotators.
  localparam PHASE_W = `KAY_PORT_W;
  localparam PHASE_COPIES = 2 * PORTS + 2;
  localparam PHASE_BANKS = 2 * PORTS;
  localparam PHASE_RESULTS = 2 * PORTS + 1;

  wire [PHASE_COPIES*PHASE_W-1:0] phase_copies;
  wire [       PORTS*PHASE_W-1:0] lane_phase = phase_copies[0+:PORTS*PHASE_W];
  wire [       PORTS*PHASE_W-1:0] egress_phase = phase_copies[PORTS*PHASE_W+:PORTS*PHASE_W];
  wire [             PHASE_W-1:0] bank_phase = phase_copies[PHASE_BANKS*PHASE_W+:PHASE_W];
  wire [             PHASE_W-1:0] result_phase = phase_copies[PHASE_RESULTS*PHASE_W+:PHASE_W];

  kay_phase #(
      .PORTS (PORTS),
      .COPIES(PHASE_COPIES)
  ) u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase_copies)
  );

  // --------------------------------------------------------------------------
  // Group-table lookup
  // --------------------------------------------------------------------------
  wire [             PORTS-1:0] lookup_req_valid;
  wire [             PORTS-1:0] lookup_req_ready;
  wire [PORTS*`KAY_GROUP_W-1:0] lookup_req_group;
  wire [             PORTS-1:0] lookup_req_down;
  wire [             PORTS-1:0] lookup_resp_valid;

  wire                          lk_valid;
  wire                          lk_ready;
  wire [      `KAY_GROUP_W-1:0] lk_group;
  wire [       `KAY_PORT_W-1:0] lk_port;
  wire                          lk_resp_valid;
  wire [       `KAY_PORT_W-1:0] lk_resp_port;
  wire                          lk_group_valid;
  wire                          lk_draining;
  wire [        `KAY_GEN_W-1:0] lk_generation;
  wire [                MM-1:0] lk_members;
  wire [                MM-1:0] lk_port_members;
  wire [                MM-1:0] lk_children;
  wire [                   1:0] lk_role;
  wire [       `KAY_PORT_W-1:0] lk_parent_port;
  wire [        `KAY_FMT_W-1:0] lk_in_fmt;
  wire [        `KAY_FMT_W-1:0] lk_out_fmt;
  wire [      `KAY_SCALE_W-1:0] lk_in_scale;
  wire [      `KAY_SCALE_W-1:0] lk_out_scale;
  wire                          lk_sat_policy;
  wire [      `KAY_QUOTA_W-1:0] lk_quota;
  wire [    `KAY_MEMBERS_W-1:0] lk_member_count;
  wire [    `KAY_TIMEOUT_W-1:0] lk_timeout;
  wire                          lk_down;
  wire [      `KAY_GROUP_W-1:0] lk_local_group;
  wire [      `KAY_EPOCH_W-1:0] lk_epoch;
  wire [     `KAY_REDUCE_W-1:0] lk_reduce;
  wire [       `KAY_COLL_W-1:0] lk_coll;
  wire [       `KAY_RANK_W-1:0] lk_uplink_rank;
  wire [    `KAY_TIMEOUT_W-1:0] lk_ptimeout;
  wire [      `KAY_RETRY_W-1:0] lk_retry_limit;
  wire [      `KAY_DELAY_W-1:0] lk_retry_delay;
  wire [       `KAY_PORT_W-1:0] lk_parent2_port;
  wire                          lk_parent2_en;
  wire                          lk_alt_valid;
  wire [       `KAY_PORT_W-1:0] lk_alt_of;

  kay_lookup_arb #(
      .PORTS(PORTS)
  ) u_lookup_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (lookup_req_valid),
      .req_ready    (lookup_req_ready),
      .req_group    (lookup_req_group),
      .req_down     (lookup_req_down),
      .lk_valid     (lk_valid),
      .lk_ready     (lk_ready),
      .lk_group     (lk_group),
      .lk_port      (lk_port),
      .lk_down      (lk_down),
      .lk_resp_valid(lk_resp_valid),
      .lk_resp_port (lk_resp_port),
      .resp_valid   (lookup_resp_valid)
  );

  // --------------------------------------------------------------------------
  // Ingress to tracker and lanes
  // --------------------------------------------------------------------------
  wire [                      PORTS-1:0] desc_valid;
  wire [                      PORTS-1:0] desc_ready;
  wire [                    PORTS*4-1:0] desc_opcode;
  wire [         PORTS*`KAY_GROUP_W-1:0] desc_group;
  wire [         PORTS*`KAY_CHUNK_W-1:0] desc_chunk;
  wire [          PORTS*`KAY_RANK_W-1:0] desc_rank;
  wire [         PORTS*`KAY_COUNT_W-1:0] desc_count;
  wire [           PORTS*`KAY_GEN_W-1:0] desc_generation;
  wire [                   PORTS*MM-1:0] desc_members;
  wire [         PORTS*`KAY_QUOTA_W-1:0] desc_quota;
  wire [       PORTS*`KAY_TIMEOUT_W-1:0] desc_timeout;
  wire [           PORTS*`KAY_FMT_W-1:0] desc_out_fmt;
  wire [         PORTS*`KAY_SCALE_W-1:0] desc_out_scale;
  wire [                      PORTS-1:0] desc_sat_policy;
  wire [                      PORTS-1:0] desc_credited;
  wire [         PORTS*`KAY_GROUP_W-1:0] desc_wire_group;
  wire [         PORTS*`KAY_EPOCH_W-1:0] desc_epoch;
  wire [        PORTS*`KAY_REDUCE_W-1:0] desc_reduce;
  wire [          PORTS*`KAY_COLL_W-1:0] desc_coll;
  wire [          PORTS*`KAY_RANK_W-1:0] desc_owner;
  wire [        PORTS*`KAY_REASON_W-1:0] desc_fault;
  wire [                      PORTS-1:0] desc_child;
  wire [                      PORTS-1:0] desc_ecc_flag;
  wire [                    PORTS*2-1:0] desc_role;
  wire [                   PORTS*MM-1:0] desc_children;
  wire [       PORTS*`KAY_TIMEOUT_W-1:0] desc_ptimeout;
  wire [         PORTS*`KAY_RETRY_W-1:0] desc_retry_limit;
  wire [         PORTS*`KAY_DELAY_W-1:0] desc_retry_delay;
  wire [          PORTS*`KAY_PORT_W-1:0] desc_parent_port;
  wire [          PORTS*`KAY_PORT_W-1:0] desc_parent2_port;
  wire [                      PORTS-1:0] desc_parent2_en;
  wire [                      PORTS-1:0] desc_held;
  wire [      PORTS*`KAY_LINK_GEN_W-1:0] desc_link_gen;
  wire [                      PORTS-1:0] desc_link;
  wire [          PORTS*`KAY_PORT_W-1:0] desc_link_port;

  wire [                      PORTS-1:0] rec_valid;
  wire [            PORTS*PKT_BLK_W-1:0] rec_blocks;
  wire [         PORTS*`KAY_COUNT_W-1:0] rec_count;
  wire [           PORTS*`KAY_FMT_W-1:0] rec_fmt;
  wire [         PORTS*`KAY_SCALE_W-1:0] rec_in_scale;
  wire [       PORTS*`KAY_MEMBERS_W-1:0] rec_member_count;
  wire [           PORTS*`KAY_FMT_W-1:0] rec_out_fmt;
  wire [        PORTS*`KAY_REDUCE_W-1:0] rec_reduce;
  wire [         PORTS*`KAY_SCALE_W-1:0] rec_out_scale;
  wire [                      PORTS-1:0] rec_kind;
  wire [                      PORTS-1:0] rec_range;

  wire [                      PORTS-1:0] credit_tracker;
  wire [                      PORTS-1:0] credit_egress;

  wire [                      PORTS-1:0] drop_valid;
  wire [        PORTS*`KAY_REASON_W-1:0] drop_reason;
  wire [         PORTS*`KAY_GROUP_W-1:0] drop_group;
  wire [         PORTS*`KAY_CHUNK_W-1:0] drop_chunk;
  wire [                    PORTS*8-1:0] drop_rank;
  wire [                      PORTS-1:0] drop_ready;

  // --------------------------------------------------------------------------
  // Packet buffers
  // --------------------------------------------------------------------------
  wire [                      PORTS-1:0] pb_alloc_avail;
  wire [                PORTS*BLK_W-1:0] pb_alloc_block;
  wire [                      PORTS-1:0] pb_alloc_en;
  wire [                      PORTS-1:0] pb_wr_en;
  wire [                PORTS*BLK_W-1:0] pb_wr_block;
  wire [       PORTS*`KAY_PB_BEAT_W-1:0] pb_wr_beat;
  wire [               PORTS*DATA_W-1:0] pb_wr_data;
  wire [               PORTS*SIDE_W-1:0] pb_wr_side;
  wire [                 PORTS*BLKS-1:0] pb_free_ingress;
  wire [                 PORTS*BLKS-1:0] pb_free_lane;
  wire [                      PORTS-1:0] pb_rd_en;
  wire [                PORTS*BLK_W-1:0] pb_rd_block;
  wire [       PORTS*`KAY_PB_BEAT_W-1:0] pb_rd_beat;
  wire [             PORTS*4*DATA_W-1:0] pb_rd_data;
  wire [             PORTS*4*SIDE_W-1:0] pb_rd_side;

  // --------------------------------------------------------------------------
  // Tracker events
  // --------------------------------------------------------------------------
  wire                                   dec_valid;
  wire [                `KAY_PORT_W-1:0] dec_port;
  wire [              `KAY_REASON_W-1:0] dec_outcome;
  wire [                `KAY_SLOT_W-1:0] dec_slot;
  wire [               `KAY_ALLOC_W-1:0] dec_alloc;
  wire [               `KAY_GROUP_W-1:0] dec_group;
  wire [               `KAY_CHUNK_W-1:0] dec_chunk;
  wire [                `KAY_RANK_W-1:0] dec_rank;
  wire                                   dec_credited;
  wire [                            3:0] dec_opcode;
  wire [               `KAY_GROUP_W-1:0] dec_wire_group;
  wire [               `KAY_EPOCH_W-1:0] dec_epoch;
  wire [              `KAY_REDUCE_W-1:0] dec_reduce;
  wire [                `KAY_COLL_W-1:0] dec_coll;
  wire                                   dec_fault;
  wire                                   dec_ecc_flag;
  wire                                   dec_held;
  wire                                   dec_ack_mirror;
  wire                                   dec_ack_moved;
  wire [                `KAY_PORT_W-1:0] dec_ack_port;

  wire                                   alloc_valid;
  wire [                `KAY_SLOT_W-1:0] alloc_slot;
  wire [               `KAY_ALLOC_W-1:0] alloc_alloc;
  wire [               `KAY_GROUP_W-1:0] alloc_group;
  wire [               `KAY_CHUNK_W-1:0] alloc_chunk;
  wire [               `KAY_COUNT_W-1:0] alloc_count;
  wire [             `KAY_TIMEOUT_W-1:0] alloc_timeout;
  wire [                 `KAY_FMT_W-1:0] alloc_out_fmt;
  wire [               `KAY_SCALE_W-1:0] alloc_out_scale;
  wire                                   alloc_sat_policy;
  wire [                            1:0] alloc_role;
  wire [                         MM-1:0] alloc_children;
  wire [             `KAY_TIMEOUT_W-1:0] alloc_ptimeout;
  wire [               `KAY_RETRY_W-1:0] alloc_retry_limit;
  wire [               `KAY_DELAY_W-1:0] alloc_retry_delay;
  wire [                `KAY_RANK_W-1:0] alloc_owner;
  wire [                `KAY_PORT_W-1:0] alloc_parent_port;
  wire [                `KAY_PORT_W-1:0] alloc_parent2_port;
  wire                                   alloc_parent2_en;

  wire                                   full_valid;
  wire [                `KAY_SLOT_W-1:0] full_slot;
  wire [               `KAY_ALLOC_W-1:0] full_alloc;
  wire                                   abort_valid;
  wire [                `KAY_SLOT_W-1:0] abort_slot;
  wire [               `KAY_ALLOC_W-1:0] abort_alloc;
  wire [                         MM-1:0] abort_ranks;

  wire                                   ctl_valid;
  wire                                   ctl_ready;
  wire                                   ctl_op;
  wire [               `KAY_GROUP_W-1:0] ctl_group;
  wire [                 `KAY_GEN_W-1:0] ctl_generation;
  wire [               `KAY_CHUNK_W-1:0] ctl_base;
  wire                                   ctl_done_valid;
  wire [               `KAY_GROUP_W-1:0] ctl_done_group;
  wire                                   freed_valid;
  wire [               `KAY_GROUP_W-1:0] freed_group;

  wire                                   abreq_valid;
  wire                                   abreq_ready;
  wire [                `KAY_SLOT_W-1:0] abreq_slot;
  wire [               `KAY_ALLOC_W-1:0] abreq_alloc;
  wire                                   abreq_force;

  wire                                   free_valid;
  wire                                   free_ready;
  wire [                `KAY_SLOT_W-1:0] free_slot;
  wire [               `KAY_ALLOC_W-1:0] free_alloc;
  wire                                   free_completed;

  wire                                   phase_valid;
  wire [                `KAY_SLOT_W-1:0] phase_slot;
  wire [               `KAY_ALLOC_W-1:0] phase_alloc;
  wire [                            1:0] phase_state;

  wire                                   copied_valid;
  wire [                `KAY_SLOT_W-1:0] copied_slot;
  wire                                   copied_ecc;
  wire                                   copied_seq;
  wire                                   rep_seq;
  wire [                      SLOTS-1:0] partial_void;
  wire [                      SLOTS-1:0] partial_owed;

  wire                                   gev_valid;
  wire [               `KAY_GROUP_W-1:0] gev_group;
  wire [               `KAY_CHUNK_W-1:0] gev_chunk;
  wire                                   gev_completed;
  wire                                   gev_aborted;
  wire                                   gev_saturated;
  wire                                   gev_range;
  wire                                   gev_ecc;
  wire                                   gev_tree_error;

  // --------------------------------------------------------------------------
  // Second tree
  // --------------------------------------------------------------------------
  wire                                   pbit_wr_valid;
  wire [               `KAY_GROUP_W-1:0] pbit_wr_group;
  wire [                      PORTS-1:0] pbit_wr_bits;
  wire [      PORTS*`KAY_LINK_GEN_W-1:0] pbit_wr_gens;

  wire                                   link_valid;
  wire [               `KAY_GROUP_W-1:0] link_group;
  wire                                   link_load;
  wire                                   link_value;
  wire [                `KAY_GROUPS-1:0] link_current;
  wire [`KAY_GROUPS*`KAY_LINK_GEN_W-1:0] link_gen;

  wire                                   tog_valid;
  wire [               `KAY_GROUP_W-1:0] tog_group;
  wire [                `KAY_PORT_W-1:0] tog_port;

  // --------------------------------------------------------------------------
  // Lanes to banks
  // --------------------------------------------------------------------------
  wire [                      PORTS-1:0] op_valid;
  wire [                      PORTS-1:0] op_kind;
  wire [          PORTS*`KAY_SLOT_W-1:0] op_slot;
  wire [         PORTS*`KAY_ALLOC_W-1:0] op_alloc;
  wire [           PORTS*`KAY_ROW_W-1:0] op_row;
  wire [          PORTS*BANK_ADDR_W-1:0] op_addr;
  wire [       PORTS*`KAY_MEMBERS_W-1:0] op_member_count;
  wire [           PORTS*`KAY_FMT_W-1:0] op_out_fmt;
  wire [        PORTS*`KAY_REDUCE_W-1:0] op_reduce;
  wire [         PORTS*`KAY_SCALE_W-1:0] op_out_scale;
  wire [         PORTS*`KAY_SCALE_W-1:0] op_in_scale;
  wire [                      PORTS-1:0] op_range;
  wire [                PORTS*ROW_W-1:0] op_data;

  wire [                      PORTS-1:0] retire_valid;
  wire [          PORTS*`KAY_SLOT_W-1:0] retire_slot;

  wire [                      PORTS-1:0] row_valid;
  wire [          PORTS*`KAY_SLOT_W-1:0] row_slot;
  wire [         PORTS*`KAY_ALLOC_W-1:0] row_alloc;
  wire [           PORTS*`KAY_ROW_W-1:0] row_index;
  wire [                      PORTS-1:0] row_saturated;
  wire [                      PORTS-1:0] row_range;
  wire [                      PORTS-1:0] poison_valid;
  wire [          PORTS*`KAY_SLOT_W-1:0] poison_slot;
  wire [         PORTS*`KAY_ALLOC_W-1:0] poison_alloc;
  wire [                      PORTS-1:0] bank_ecc_corr;

  wire [                      PORTS-1:0] rb_rd_en;
  wire [          PORTS*BANK_ADDR_W-1:0] rb_rd_addr;
  wire [               PORTS*CODE_W-1:0] rb_rd_data;

  // --------------------------------------------------------------------------
  // Replication and egress
  // --------------------------------------------------------------------------
  wire                                   rep_valid;
  wire                                   rep_ready;
  wire [                `KAY_SLOT_W-1:0] rep_slot;
  wire [               `KAY_ALLOC_W-1:0] rep_alloc;
  wire [                `KAY_WORK_W-1:0] rep_kind;
  wire [                         MM-1:0] rep_members;
  wire [                `KAY_RANK_W-1:0] rep_owner;
  wire [               `KAY_GROUP_W-1:0] rep_group;
  wire [               `KAY_CHUNK_W-1:0] rep_chunk;
  wire [               `KAY_COUNT_W-1:0] rep_count;
  wire [                 `KAY_FMT_W-1:0] rep_out_fmt;
  wire [               `KAY_SCALE_W-1:0] rep_out_scale;
  wire                                   rep_sat_policy;
  wire [                            7:0] rep_flags;
  wire                                   rep_link;
  wire [            `KAY_LINK_GEN_W-1:0] rep_link_gen;
  wire [                         MM-1:0] rep_ranks;

  wire                                   rep_wr_valid;
  wire [               `KAY_GROUP_W-1:0] rep_wr_group;
  wire [                   PORTS*MM-1:0] rep_wr_port_members;
  wire [                         MM-1:0] rep_wr_children;
  wire [                `KAY_PORT_W-1:0] rep_wr_parent_port;
  wire [                            1:0] rep_wr_role;
  wire [               `KAY_GROUP_W-1:0] rep_wr_uplink_group;
  wire [                `KAY_RANK_W-1:0] rep_wr_uplink_rank;
  wire [               `KAY_EPOCH_W-1:0] rep_wr_epoch;
  wire [              `KAY_REDUCE_W-1:0] rep_wr_reduce;
  wire [                `KAY_COLL_W-1:0] rep_wr_coll;
  wire [                `KAY_PORT_W-1:0] rep_wr_parent2_port;
  wire                                   rep_wr_parent2_en;
  wire [           PORTS*`KAY_ALT_W-1:0] rep_wr_alt;

  wire                                   status_valid;
  wire [               `KAY_GROUP_W-1:0] status_group;
  wire [                            7:0] status_flags;
  wire [                `KAY_GROUPS-1:0] status_pending;

  wire [                      PORTS-1:0] work_valid;
  wire [                      PORTS-1:0] work_ready;
  wire [          PORTS*`KAY_SLOT_W-1:0] work_slot;
  wire [          PORTS*`KAY_WORK_W-1:0] work_kind;
  wire [         PORTS*`KAY_GROUP_W-1:0] work_group;
  wire [         PORTS*`KAY_CHUNK_W-1:0] work_chunk;
  wire [         PORTS*`KAY_COUNT_W-1:0] work_count;
  wire [           PORTS*`KAY_FMT_W-1:0] work_out_fmt;
  wire [         PORTS*`KAY_SCALE_W-1:0] work_out_scale;
  wire [                      PORTS-1:0] work_sat_policy;
  wire [                    PORTS*8-1:0] work_flags;
  wire [                   PORTS*MM-1:0] work_members;
  wire [                   PORTS*MM-1:0] work_children;
  wire [         PORTS*`KAY_EPOCH_W-1:0] work_epoch;
  wire [        PORTS*`KAY_REDUCE_W-1:0] work_reduce;
  wire [          PORTS*`KAY_COLL_W-1:0] work_coll;
  wire [         PORTS*`KAY_GROUP_W-1:0] work_uplink_group;
  wire [          PORTS*`KAY_RANK_W-1:0] work_uplink_rank;
  wire [      PORTS*`KAY_LINK_GEN_W-1:0] work_link_gen;
  wire [                      PORTS-1:0] work_held;
  wire [                      PORTS-1:0] work_partial;

  wire [                      PORTS-1:0] copy_taken_valid;
  wire [          PORTS*`KAY_SLOT_W-1:0] copy_taken_slot;
  wire [                      PORTS-1:0] copy_taken_ecc;

  wire [                      PORTS-1:0] rq_en;
  wire [          PORTS*BANK_ADDR_W-1:0] rq_addr;
  wire [               PORTS*CODE_W-1:0] rs_data;

  wire [                      PORTS-1:0] ev_result_sent;
  wire [                      PORTS-1:0] ev_partial_sent;
  wire [                      PORTS-1:0] ev_ack_sent;
  wire [                      PORTS-1:0] ev_status_sent;
  wire [                      PORTS-1:0] ev_replay_sent;
  wire [                      PORTS-1:0] status_done;
  wire [                      PORTS-1:0] ev_abort_sent;
  wire [                      PORTS-1:0] ev_nack_sent;
  wire [                      PORTS-1:0] ev_ecc_flagged;
  wire [                      PORTS-1:0] egress_ecc_corr;
  wire [                      PORTS-1:0] egress_ecc_uncorr;

  // --------------------------------------------------------------------------
  // Per-port ingress, packet buffer and egress
  // --------------------------------------------------------------------------
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port

      // Credit back for every credited decision that sends no reply
      assign credit_tracker[port] = dec_valid && (dec_port == port) && dec_credited && !(
          `KAY_DEC_REPLIES(dec_outcome, dec_opcode, dec_fault)
          && !dec_ack_moved);

      kay_ingress #(
          .LANES      (LANES),
          .MAX_MEMBERS(MAX_MEMBERS),
          .PORT_INDEX (port)
      ) u_ingress (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_axis_tdata     (s_axis_tdata[port*DATA_W+:DATA_W]),
          .s_axis_tkeep     (s_axis_tkeep[port*LANES+:LANES]),
          .s_axis_tlast     (s_axis_tlast[port]),
          .s_axis_tuser     (s_axis_tuser[port]),
          .s_axis_tvalid    (s_axis_tvalid[port]),
          .s_axis_tready    (s_axis_tready[port]),
          .lookup_req_valid (lookup_req_valid[port]),
          .lookup_req_ready (lookup_req_ready[port]),
          .lookup_req_group (lookup_req_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .lookup_req_down  (lookup_req_down[port]),
          .lookup_resp_valid(lookup_resp_valid[port]),
          .lk_group_valid   (lk_group_valid),
          .lk_draining      (lk_draining),
          .lk_generation    (lk_generation),
          .lk_members       (lk_members),
          .lk_port_members  (lk_port_members),
          .lk_children      (lk_children),
          .lk_role          (lk_role),
          .lk_parent_port   (lk_parent_port),
          .lk_in_fmt        (lk_in_fmt),
          .lk_out_fmt       (lk_out_fmt),
          .lk_in_scale      (lk_in_scale),
          .lk_out_scale     (lk_out_scale),
          .lk_sat_policy    (lk_sat_policy),
          .lk_quota         (lk_quota),
          .lk_member_count  (lk_member_count),
          .lk_timeout       (lk_timeout),
          .lk_local_group   (lk_local_group),
          .lk_epoch         (lk_epoch),
          .lk_reduce        (lk_reduce),
          .lk_coll          (lk_coll),
          .lk_uplink_rank   (lk_uplink_rank),
          .lk_ptimeout      (lk_ptimeout),
          .lk_retry_limit   (lk_retry_limit),
          .lk_retry_delay   (lk_retry_delay),
          .lk_parent2_port  (lk_parent2_port),
          .lk_parent2_en    (lk_parent2_en),
          .lk_alt_valid     (lk_alt_valid),
          .lk_alt_of        (lk_alt_of),
          .pb_alloc_avail   (pb_alloc_avail[port]),
          .pb_alloc_block   (pb_alloc_block[port*BLK_W+:BLK_W]),
          .pb_alloc_en      (pb_alloc_en[port]),
          .pb_wr_en         (pb_wr_en[port]),
          .pb_wr_block      (pb_wr_block[port*BLK_W+:BLK_W]),
          .pb_wr_beat       (pb_wr_beat[port*`KAY_PB_BEAT_W+:`KAY_PB_BEAT_W]),
          .pb_wr_data       (pb_wr_data[port*DATA_W+:DATA_W]),
          .pb_wr_side       (pb_wr_side[port*SIDE_W+:SIDE_W]),
          .pb_free_mask     (pb_free_ingress[port*BLKS+:BLKS]),
          .desc_valid       (desc_valid[port]),
          .desc_ready       (desc_ready[port]),
          .desc_opcode      (desc_opcode[port*4+:4]),
          .desc_group       (desc_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .desc_chunk       (desc_chunk[port*`KAY_CHUNK_W+:`KAY_CHUNK_W]),
          .desc_rank        (desc_rank[port*`KAY_RANK_W+:`KAY_RANK_W]),
          .desc_count       (desc_count[port*`KAY_COUNT_W+:`KAY_COUNT_W]),
          .desc_generation  (desc_generation[port*`KAY_GEN_W+:`KAY_GEN_W]),
          .desc_members     (desc_members[port*MM+:MM]),
          .desc_quota       (desc_quota[port*`KAY_QUOTA_W+:`KAY_QUOTA_W]),
          .desc_timeout     (desc_timeout[port*`KAY_TIMEOUT_W+:`KAY_TIMEOUT_W]),
          .desc_out_fmt     (desc_out_fmt[port*`KAY_FMT_W+:`KAY_FMT_W]),
          .desc_out_scale   (desc_out_scale[port*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .desc_sat_policy  (desc_sat_policy[port]),
          .desc_credited    (desc_credited[port]),
          .desc_wire_group  (desc_wire_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .desc_epoch       (desc_epoch[port*`KAY_EPOCH_W+:`KAY_EPOCH_W]),
          .desc_reduce      (desc_reduce[port*`KAY_REDUCE_W+:`KAY_REDUCE_W]),
          .desc_coll        (desc_coll[port*`KAY_COLL_W+:`KAY_COLL_W]),
          .desc_owner       (desc_owner[port*`KAY_RANK_W+:`KAY_RANK_W]),
          .desc_fault       (desc_fault[port*`KAY_REASON_W+:`KAY_REASON_W]),
          .desc_child       (desc_child[port]),
          .desc_ecc_flag    (desc_ecc_flag[port]),
          .desc_role        (desc_role[port*2+:2]),
          .desc_children    (desc_children[port*MM+:MM]),
          .desc_ptimeout    (desc_ptimeout[port*`KAY_TIMEOUT_W+:`KAY_TIMEOUT_W]),
          .desc_retry_limit (desc_retry_limit[port*`KAY_RETRY_W+:`KAY_RETRY_W]),
          .desc_retry_delay (desc_retry_delay[port*`KAY_DELAY_W+:`KAY_DELAY_W]),
          .desc_parent_port (desc_parent_port[port*`KAY_PORT_W+:`KAY_PORT_W]),
          .desc_parent2_port(desc_parent2_port[port*`KAY_PORT_W+:`KAY_PORT_W]),
          .desc_parent2_en  (desc_parent2_en[port]),
          .desc_held        (desc_held[port]),
          .desc_link_gen    (desc_link_gen[port*`KAY_LINK_GEN_W+:`KAY_LINK_GEN_W]),
          .desc_link        (desc_link[port]),
          .desc_link_port   (desc_link_port[port*`KAY_PORT_W+:`KAY_PORT_W]),
          .rec_valid        (rec_valid[port]),
          .rec_blocks       (rec_blocks[port*PKT_BLK_W+:PKT_BLK_W]),
          .rec_count        (rec_count[port*`KAY_COUNT_W+:`KAY_COUNT_W]),
          .rec_fmt          (rec_fmt[port*`KAY_FMT_W+:`KAY_FMT_W]),
          .rec_in_scale     (rec_in_scale[port*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .rec_member_count (rec_member_count[port*`KAY_MEMBERS_W+:`KAY_MEMBERS_W]),
          .rec_out_fmt      (rec_out_fmt[port*`KAY_FMT_W+:`KAY_FMT_W]),
          .rec_reduce       (rec_reduce[port*`KAY_REDUCE_W+:`KAY_REDUCE_W]),
          .rec_out_scale    (rec_out_scale[port*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .rec_kind         (rec_kind[port]),
          .rec_range        (rec_range[port]),
          .credit_tracker   (credit_tracker[port]),
          .credit_egress    (credit_egress[port]),
          .drop_valid       (drop_valid[port]),
          .drop_ready       (drop_ready[port]),
          .drop_reason      (drop_reason[port*`KAY_REASON_W+:`KAY_REASON_W]),
          .drop_group       (drop_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .drop_chunk       (drop_chunk[port*`KAY_CHUNK_W+:`KAY_CHUNK_W]),
          .drop_rank        (drop_rank[port*8+:8])
      );

      kay_pkt_buffer #(
          .LANES(LANES)
      ) u_pkt_buffer (
          .clk              (clk),
          .rst_n            (rst_n),
          .alloc_avail      (pb_alloc_avail[port]),
          .alloc_block      (pb_alloc_block[port*BLK_W+:BLK_W]),
          .alloc_en         (pb_alloc_en[port]),
          .wr_en            (pb_wr_en[port]),
          .wr_block         (pb_wr_block[port*BLK_W+:BLK_W]),
          .wr_beat          (pb_wr_beat[port*`KAY_PB_BEAT_W+:`KAY_PB_BEAT_W]),
          .wr_data          (pb_wr_data[port*DATA_W+:DATA_W]),
          .wr_side          (pb_wr_side[port*SIDE_W+:SIDE_W]),
          .free_mask_ingress(pb_free_ingress[port*BLKS+:BLKS]),
          .free_mask_lane   (pb_free_lane[port*BLKS+:BLKS]),
          .rd_en            (pb_rd_en[port]),
          .rd_block         (pb_rd_block[port*BLK_W+:BLK_W]),
          .rd_beat          (pb_rd_beat[port*`KAY_PB_BEAT_W+:`KAY_PB_BEAT_W]),
          .rd_data          (pb_rd_data[port*4*DATA_W+:4*DATA_W]),
          .rd_side          (pb_rd_side[port*4*SIDE_W+:4*SIDE_W])
      );

      kay_egress #(
          .PORTS      (PORTS),
          .LANES      (LANES),
          .SLOTS      (SLOTS),
          .MAX_MEMBERS(MAX_MEMBERS),
          .PORT_INDEX (port)
      ) u_egress (
          .clk              (clk),
          .rst_n            (rst_n),
          .phase            (egress_phase[port*PHASE_W+:PHASE_W]),
          .work_valid       (work_valid[port]),
          .work_ready       (work_ready[port]),
          .work_slot        (work_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W]),
          .work_kind        (work_kind[port*`KAY_WORK_W+:`KAY_WORK_W]),
          .work_group       (work_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .work_chunk       (work_chunk[port*`KAY_CHUNK_W+:`KAY_CHUNK_W]),
          .work_count       (work_count[port*`KAY_COUNT_W+:`KAY_COUNT_W]),
          .work_out_fmt     (work_out_fmt[port*`KAY_FMT_W+:`KAY_FMT_W]),
          .work_out_scale   (work_out_scale[port*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .work_sat_policy  (work_sat_policy[port]),
          .work_flags       (work_flags[port*8+:8]),
          .work_members     (work_members[port*MM+:MM]),
          .work_children    (work_children[port*MM+:MM]),
          .work_epoch       (work_epoch[port*`KAY_EPOCH_W+:`KAY_EPOCH_W]),
          .work_reduce      (work_reduce[port*`KAY_REDUCE_W+:`KAY_REDUCE_W]),
          .work_coll        (work_coll[port*`KAY_COLL_W+:`KAY_COLL_W]),
          .work_uplink_group(work_uplink_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
          .work_uplink_rank (work_uplink_rank[port*`KAY_RANK_W+:`KAY_RANK_W]),
          .work_link_gen    (work_link_gen[port*`KAY_LINK_GEN_W+:`KAY_LINK_GEN_W]),
          .work_held        (work_held[port]),
          .work_partial     (work_partial[port]),
          .partial_void     (partial_void),
          .copy_taken_valid (copy_taken_valid[port]),
          .copy_taken_slot  (copy_taken_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W]),
          .copy_taken_ecc   (copy_taken_ecc[port]),
          .rq_en            (rq_en[port]),
          .rq_addr          (rq_addr[port*BANK_ADDR_W+:BANK_ADDR_W]),
          .rs_data          (rs_data[port*CODE_W+:CODE_W]),
          .dec_valid        (dec_valid),
          .dec_port         (dec_port),
          .dec_outcome      (dec_outcome),
          .dec_opcode       (dec_opcode),
          .dec_wire_group   (dec_wire_group),
          .dec_epoch        (dec_epoch),
          .dec_reduce       (dec_reduce),
          .dec_coll         (dec_coll),
          .dec_fault        (dec_fault),
          .dec_chunk        (dec_chunk),
          .dec_rank         (dec_rank),
          .dec_credited     (dec_credited),
          .dec_ack_mirror   (dec_ack_mirror),
          .dec_ack_moved    (dec_ack_moved),
          .dec_ack_port     (dec_ack_port),
          .credit_egress    (credit_egress[port]),
          .m_axis_tdata     (m_axis_tdata[port*DATA_W+:DATA_W]),
          .m_axis_tkeep     (m_axis_tkeep[port*LANES+:LANES]),
          .m_axis_tlast     (m_axis_tlast[port]),
          .m_axis_tuser     (m_axis_tuser[port]),
          .m_axis_tvalid    (m_axis_tvalid[port]),
          .m_axis_tready    (m_axis_tready[port]),
          .ev_result_sent   (ev_result_sent[port]),
          .ev_abort_sent    (ev_abort_sent[port]),
          .ev_nack_sent     (ev_nack_sent[port]),
          .ev_ecc_flagged   (ev_ecc_flagged[port]),
          .ev_partial_sent  (ev_partial_sent[port]),
          .ev_ack_sent      (ev_ack_sent[port]),
          .ev_status_sent   (ev_status_sent[port]),
          .ev_replay_sent   (ev_replay_sent[port]),
          .status_done      (status_done[port]),
          .ecc_corr         (egress_ecc_corr[port]),
          .ecc_uncorr       (egress_ecc_uncorr[port])
      );

    end
  endgenerate

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  kay_control #(
      .PORTS      (PORTS),
      .LANES      (LANES),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_control (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .irq                (irq),
      .lk_valid           (lk_valid),
      .lk_ready           (lk_ready),
      .lk_group           (lk_group),
      .lk_port            (lk_port),
      .lk_down            (lk_down),
      .lk_resp_valid      (lk_resp_valid),
      .lk_resp_port       (lk_resp_port),
      .lk_group_valid     (lk_group_valid),
      .lk_draining        (lk_draining),
      .lk_generation      (lk_generation),
      .lk_members         (lk_members),
      .lk_port_members    (lk_port_members),
      .lk_children        (lk_children),
      .lk_role            (lk_role),
      .lk_parent_port     (lk_parent_port),
      .lk_in_fmt          (lk_in_fmt),
      .lk_out_fmt         (lk_out_fmt),
      .lk_in_scale        (lk_in_scale),
      .lk_out_scale       (lk_out_scale),
      .lk_sat_policy      (lk_sat_policy),
      .lk_quota           (lk_quota),
      .lk_member_count    (lk_member_count),
      .lk_timeout         (lk_timeout),
      .lk_local_group     (lk_local_group),
      .lk_epoch           (lk_epoch),
      .lk_reduce          (lk_reduce),
      .lk_coll            (lk_coll),
      .lk_uplink_rank     (lk_uplink_rank),
      .lk_ptimeout        (lk_ptimeout),
      .lk_retry_limit     (lk_retry_limit),
      .lk_retry_delay     (lk_retry_delay),
      .lk_parent2_port    (lk_parent2_port),
      .lk_parent2_en      (lk_parent2_en),
      .lk_alt_valid       (lk_alt_valid),
      .lk_alt_of          (lk_alt_of),
      .ctl_valid          (ctl_valid),
      .ctl_ready          (ctl_ready),
      .ctl_op             (ctl_op),
      .ctl_group          (ctl_group),
      .ctl_generation     (ctl_generation),
      .ctl_base           (ctl_base),
      .ctl_done_valid     (ctl_done_valid),
      .ctl_done_group     (ctl_done_group),
      .freed_valid        (freed_valid),
      .freed_group        (freed_group),
      .rep_wr_valid       (rep_wr_valid),
      .rep_wr_group       (rep_wr_group),
      .rep_wr_port_members(rep_wr_port_members),
      .rep_wr_children    (rep_wr_children),
      .rep_wr_parent_port (rep_wr_parent_port),
      .rep_wr_role        (rep_wr_role),
      .rep_wr_uplink_group(rep_wr_uplink_group),
      .rep_wr_uplink_rank (rep_wr_uplink_rank),
      .rep_wr_epoch       (rep_wr_epoch),
      .rep_wr_reduce      (rep_wr_reduce),
      .rep_wr_coll        (rep_wr_coll),
      .rep_wr_parent2_port(rep_wr_parent2_port),
      .rep_wr_parent2_en  (rep_wr_parent2_en),
      .rep_wr_alt         (rep_wr_alt),
      .link_valid         (link_valid),
      .link_group         (link_group),
      .link_load          (link_load),
      .link_value         (link_value),
      .link_current       (link_current),
      .link_gen           (link_gen),
      .tog_valid          (tog_valid),
      .tog_group          (tog_group),
      .tog_port           (tog_port),
      .pbit_wr_valid      (pbit_wr_valid),
      .pbit_wr_group      (pbit_wr_group),
      .pbit_wr_bits       (pbit_wr_bits),
      .status_valid       (status_valid),
      .status_group       (status_group),
      .status_flags       (status_flags),
      .status_pending     (status_pending),
      .drop_valid         (drop_valid),
      .drop_reason        (drop_reason),
      .drop_group         (drop_group),
      .drop_chunk         (drop_chunk),
      .drop_rank          (drop_rank),
      .drop_ready         (drop_ready),
      .dec_valid          (dec_valid),
      .dec_port           (dec_port),
      .dec_outcome        (dec_outcome),
      .dec_group          (dec_group),
      .dec_chunk          (dec_chunk),
      .dec_rank           (dec_rank),
      .dec_opcode         (dec_opcode),
      .dec_wire_group     (dec_wire_group),
      .dec_ecc_flag       (dec_ecc_flag),
      .gev_valid          (gev_valid),
      .gev_group          (gev_group),
      .gev_chunk          (gev_chunk),
      .gev_completed      (gev_completed),
      .gev_aborted        (gev_aborted),
      .gev_saturated      (gev_saturated),
      .gev_range          (gev_range),
      .gev_ecc            (gev_ecc),
      .gev_tree_error     (gev_tree_error),
      .ev_partial_sent    (ev_partial_sent),
      .ev_ack_sent        (ev_ack_sent),
      .ev_status_sent     (ev_status_sent),
      .ev_replay_sent     (ev_replay_sent),
      .ev_result_sent     (ev_result_sent),
      .ev_abort_sent      (ev_abort_sent),
      .ev_nack_sent       (ev_nack_sent),
      .ev_ecc_flagged     (ev_ecc_flagged),
      .ecc_corr           ({egress_ecc_corr, bank_ecc_corr}),
      .ecc_uncorr         ({egress_ecc_uncorr, poison_valid})
  );

  // --------------------------------------------------------------------------
  // Chunk tracker
  // --------------------------------------------------------------------------
  kay_chunk_tracker #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_tracker (
      .clk               (clk),
      .rst_n             (rst_n),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc_opcode       (desc_opcode),
      .desc_group        (desc_group),
      .desc_chunk        (desc_chunk),
      .desc_rank         (desc_rank),
      .desc_count        (desc_count),
      .desc_generation   (desc_generation),
      .desc_members      (desc_members),
      .desc_quota        (desc_quota),
      .desc_timeout      (desc_timeout),
      .desc_out_fmt      (desc_out_fmt),
      .desc_out_scale    (desc_out_scale),
      .desc_sat_policy   (desc_sat_policy),
      .desc_credited     (desc_credited),
      .desc_wire_group   (desc_wire_group),
      .desc_epoch        (desc_epoch),
      .desc_reduce       (desc_reduce),
      .desc_coll         (desc_coll),
      .desc_owner        (desc_owner),
      .desc_fault        (desc_fault),
      .desc_child        (desc_child),
      .desc_ecc_flag     (desc_ecc_flag),
      .desc_role         (desc_role),
      .desc_children     (desc_children),
      .desc_ptimeout     (desc_ptimeout),
      .desc_retry_limit  (desc_retry_limit),
      .desc_retry_delay  (desc_retry_delay),
      .desc_parent_port  (desc_parent_port),
      .desc_parent2_port (desc_parent2_port),
      .desc_parent2_en   (desc_parent2_en),
      .desc_held         (desc_held),
      .desc_link_gen     (desc_link_gen),
      .desc_link         (desc_link),
      .desc_link_port    (desc_link_port),
      .link_current      (link_current),
      .ctl_valid         (ctl_valid),
      .ctl_ready         (ctl_ready),
      .ctl_op            (ctl_op),
      .ctl_group         (ctl_group),
      .ctl_generation    (ctl_generation),
      .ctl_base          (ctl_base),
      .ctl_done_valid    (ctl_done_valid),
      .ctl_done_group    (ctl_done_group),
      .freed_valid       (freed_valid),
      .freed_group       (freed_group),
      .abreq_valid       (abreq_valid),
      .abreq_ready       (abreq_ready),
      .abreq_slot        (abreq_slot),
      .abreq_alloc       (abreq_alloc),
      .abreq_force       (abreq_force),
      .free_valid        (free_valid),
      .free_ready        (free_ready),
      .free_slot         (free_slot),
      .free_alloc        (free_alloc),
      .free_completed    (free_completed),
      .phase_valid       (phase_valid),
      .phase_slot        (phase_slot),
      .phase_alloc       (phase_alloc),
      .phase_state       (phase_state),
      .dec_valid         (dec_valid),
      .dec_port          (dec_port),
      .dec_outcome       (dec_outcome),
      .dec_slot          (dec_slot),
      .dec_alloc         (dec_alloc),
      .dec_group         (dec_group),
      .dec_chunk         (dec_chunk),
      .dec_rank          (dec_rank),
      .dec_credited      (dec_credited),
      .dec_opcode        (dec_opcode),
      .dec_wire_group    (dec_wire_group),
      .dec_epoch         (dec_epoch),
      .dec_reduce        (dec_reduce),
      .dec_coll          (dec_coll),
      .dec_fault         (dec_fault),
      .dec_ecc_flag      (dec_ecc_flag),
      .dec_held          (dec_held),
      .dec_ack_mirror    (dec_ack_mirror),
      .dec_ack_moved     (dec_ack_moved),
      .dec_ack_port      (dec_ack_port),
      .pbit_wr_valid     (pbit_wr_valid),
      .pbit_wr_group     (pbit_wr_group),
      .pbit_wr_bits      (pbit_wr_bits),
      .pbit_wr_gens      (pbit_wr_gens),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_alloc       (alloc_alloc),
      .alloc_group       (alloc_group),
      .alloc_chunk       (alloc_chunk),
      .alloc_count       (alloc_count),
      .alloc_timeout     (alloc_timeout),
      .alloc_out_fmt     (alloc_out_fmt),
      .alloc_out_scale   (alloc_out_scale),
      .alloc_sat_policy  (alloc_sat_policy),
      .alloc_role        (alloc_role),
      .alloc_children    (alloc_children),
      .alloc_ptimeout    (alloc_ptimeout),
      .alloc_retry_limit (alloc_retry_limit),
      .alloc_retry_delay (alloc_retry_delay),
      .alloc_owner       (alloc_owner),
      .alloc_parent_port (alloc_parent_port),
      .alloc_parent2_port(alloc_parent2_port),
      .alloc_parent2_en  (alloc_parent2_en),
      .full_valid        (full_valid),
      .full_slot         (full_slot),
      .full_alloc        (full_alloc),
      .abort_valid       (abort_valid),
      .abort_slot        (abort_slot),
      .abort_alloc       (abort_alloc),
      .abort_ranks       (abort_ranks)
  );

  // --------------------------------------------------------------------------
  // Completion and timeout
  // --------------------------------------------------------------------------
  kay_completion #(
      .PORTS      (PORTS),
      .LANES      (LANES),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_completion (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_alloc       (alloc_alloc),
      .alloc_group       (alloc_group),
      .alloc_chunk       (alloc_chunk),
      .alloc_count       (alloc_count),
      .alloc_timeout     (alloc_timeout),
      .alloc_out_fmt     (alloc_out_fmt),
      .alloc_out_scale   (alloc_out_scale),
      .alloc_sat_policy  (alloc_sat_policy),
      .alloc_role        (alloc_role),
      .alloc_children    (alloc_children),
      .alloc_ptimeout    (alloc_ptimeout),
      .alloc_retry_limit (alloc_retry_limit),
      .alloc_retry_delay (alloc_retry_delay),
      .alloc_owner       (alloc_owner),
      .alloc_parent_port (alloc_parent_port),
      .alloc_parent2_port(alloc_parent2_port),
      .alloc_parent2_en  (alloc_parent2_en),
      .full_valid        (full_valid),
      .full_slot         (full_slot),
      .full_alloc        (full_alloc),
      .abort_valid       (abort_valid),
      .abort_slot        (abort_slot),
      .abort_alloc       (abort_alloc),
      .abort_ranks       (abort_ranks),
      .dec_valid         (dec_valid),
      .dec_outcome       (dec_outcome),
      .dec_opcode        (dec_opcode),
      .dec_slot          (dec_slot),
      .dec_alloc         (dec_alloc),
      .dec_rank          (dec_rank),
      .dec_ecc_flag      (dec_ecc_flag),
      .dec_held          (dec_held),
      .link_valid        (link_valid),
      .link_group        (link_group),
      .link_load         (link_load),
      .link_value        (link_value),
      .link_current      (link_current),
      .link_gen          (link_gen),
      .tog_valid         (tog_valid),
      .tog_group         (tog_group),
      .tog_port          (tog_port),
      .retire_valid      (retire_valid),
      .retire_slot       (retire_slot),
      .row_valid         (row_valid),
      .row_slot          (row_slot),
      .row_alloc         (row_alloc),
      .row_index         (row_index),
      .row_saturated     (row_saturated),
      .row_range         (row_range),
      .poison_valid      (poison_valid),
      .poison_slot       (poison_slot),
      .poison_alloc      (poison_alloc),
      .abreq_valid       (abreq_valid),
      .abreq_ready       (abreq_ready),
      .abreq_slot        (abreq_slot),
      .abreq_alloc       (abreq_alloc),
      .abreq_force       (abreq_force),
      .rep_valid         (rep_valid),
      .rep_ready         (rep_ready),
      .rep_slot          (rep_slot),
      .rep_alloc         (rep_alloc),
      .rep_kind          (rep_kind),
      .rep_group         (rep_group),
      .rep_chunk         (rep_chunk),
      .rep_count         (rep_count),
      .rep_out_fmt       (rep_out_fmt),
      .rep_out_scale     (rep_out_scale),
      .rep_sat_policy    (rep_sat_policy),
      .rep_flags         (rep_flags),
      .rep_members       (rep_members),
      .rep_owner         (rep_owner),
      .rep_link          (rep_link),
      .rep_link_gen      (rep_link_gen),
      .rep_ranks         (rep_ranks),
      .rep_seq           (rep_seq),
      .partial_void      (partial_void),
      .partial_owed      (partial_owed),
      .copied_valid      (copied_valid),
      .copied_slot       (copied_slot),
      .copied_ecc        (copied_ecc),
      .copied_seq        (copied_seq),
      .phase_valid       (phase_valid),
      .phase_slot        (phase_slot),
      .phase_alloc       (phase_alloc),
      .phase_state       (phase_state),
      .free_valid        (free_valid),
      .free_ready        (free_ready),
      .free_slot         (free_slot),
      .free_alloc        (free_alloc),
      .free_completed    (free_completed),
      .gev_valid         (gev_valid),
      .gev_group         (gev_group),
      .gev_chunk         (gev_chunk),
      .gev_completed     (gev_completed),
      .gev_aborted       (gev_aborted),
      .gev_saturated     (gev_saturated),
      .gev_range         (gev_range),
      .gev_ecc           (gev_ecc),
      .gev_tree_error    (gev_tree_error)
  );

  // --------------------------------------------------------------------------
  // Bank scheduler and rotator
  // --------------------------------------------------------------------------
  kay_bank_sched #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_bank_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (bank_phase),
      .lane_phase      (lane_phase),
      .rec_valid       (rec_valid),
      .rec_blocks      (rec_blocks),
      .rec_count       (rec_count),
      .rec_fmt         (rec_fmt),
      .rec_in_scale    (rec_in_scale),
      .rec_member_count(rec_member_count),
      .rec_out_fmt     (rec_out_fmt),
      .rec_reduce      (rec_reduce),
      .rec_out_scale   (rec_out_scale),
      .rec_kind        (rec_kind),
      .rec_range       (rec_range),
      .dec_valid       (dec_valid),
      .dec_port        (dec_port),
      .dec_outcome     (dec_outcome),
      .dec_opcode      (dec_opcode),
      .dec_fault       (dec_fault),
      .dec_slot        (dec_slot),
      .dec_alloc       (dec_alloc),
      .pb_rd_en        (pb_rd_en),
      .pb_rd_block     (pb_rd_block),
      .pb_rd_beat      (pb_rd_beat),
      .pb_rd_data      (pb_rd_data),
      .pb_rd_side      (pb_rd_side),
      .pb_free_mask    (pb_free_lane),
      .op_valid        (op_valid),
      .op_kind         (op_kind),
      .op_slot         (op_slot),
      .op_alloc        (op_alloc),
      .op_row          (op_row),
      .op_addr         (op_addr),
      .op_member_count (op_member_count),
      .op_out_fmt      (op_out_fmt),
      .op_reduce       (op_reduce),
      .op_out_scale    (op_out_scale),
      .op_in_scale     (op_in_scale),
      .op_range        (op_range),
      .op_data         (op_data),
      .retire_valid    (retire_valid),
      .retire_slot     (retire_slot)
  );

  // --------------------------------------------------------------------------
  // Accumulator banks
  // --------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < PORTS; bank = bank + 1) begin : g_bank
      kay_acc_bank #(
          .PORTS(PORTS),
          .LANES(LANES),
          .SLOTS(SLOTS)
      ) u_acc_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .op_valid       (op_valid[bank]),
          .op_kind        (op_kind[bank]),
          .op_slot        (op_slot[bank*`KAY_SLOT_W+:`KAY_SLOT_W]),
          .op_alloc       (op_alloc[bank*`KAY_ALLOC_W+:`KAY_ALLOC_W]),
          .op_row         (op_row[bank*`KAY_ROW_W+:`KAY_ROW_W]),
          .op_addr        (op_addr[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .op_member_count(op_member_count[bank*`KAY_MEMBERS_W+:`KAY_MEMBERS_W]),
          .op_out_fmt     (op_out_fmt[bank*`KAY_FMT_W+:`KAY_FMT_W]),
          .op_reduce      (op_reduce[bank*`KAY_REDUCE_W+:`KAY_REDUCE_W]),
          .op_out_scale   (op_out_scale[bank*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .op_in_scale    (op_in_scale[bank*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .op_range       (op_range[bank]),
          .op_data        (op_data[bank*ROW_W+:ROW_W]),
          .alloc_valid    (alloc_valid),
          .alloc_slot     (alloc_slot),
          .row_valid      (row_valid[bank]),
          .row_slot       (row_slot[bank*`KAY_SLOT_W+:`KAY_SLOT_W]),
          .row_alloc      (row_alloc[bank*`KAY_ALLOC_W+:`KAY_ALLOC_W]),
          .row_index      (row_index[bank*`KAY_ROW_W+:`KAY_ROW_W]),
          .row_saturated  (row_saturated[bank]),
          .row_range      (row_range[bank]),
          .poison_valid   (poison_valid[bank]),
          .poison_slot    (poison_slot[bank*`KAY_SLOT_W+:`KAY_SLOT_W]),
          .poison_alloc   (poison_alloc[bank*`KAY_ALLOC_W+:`KAY_ALLOC_W]),
          .ecc_corr       (bank_ecc_corr[bank]),
          .rb_rd_en       (rb_rd_en[bank]),
          .rb_rd_addr     (rb_rd_addr[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .rb_rd_data     (rb_rd_data[bank*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Replicator and result crossbar
  // --------------------------------------------------------------------------
  kay_replicator #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_replicator (
      .clk                (clk),
      .rst_n              (rst_n),
      .rep_valid          (rep_valid),
      .rep_ready          (rep_ready),
      .rep_slot           (rep_slot),
      .rep_alloc          (rep_alloc),
      .rep_kind           (rep_kind),
      .rep_group          (rep_group),
      .rep_chunk          (rep_chunk),
      .rep_count          (rep_count),
      .rep_out_fmt        (rep_out_fmt),
      .rep_out_scale      (rep_out_scale),
      .rep_sat_policy     (rep_sat_policy),
      .rep_flags          (rep_flags),
      .rep_members        (rep_members),
      .rep_owner          (rep_owner),
      .rep_link           (rep_link),
      .rep_link_gen       (rep_link_gen),
      .rep_ranks          (rep_ranks),
      .rep_seq            (rep_seq),
      .rep_wr_valid       (rep_wr_valid),
      .rep_wr_group       (rep_wr_group),
      .rep_wr_port_members(rep_wr_port_members),
      .rep_wr_children    (rep_wr_children),
      .rep_wr_parent_port (rep_wr_parent_port),
      .rep_wr_role        (rep_wr_role),
      .rep_wr_uplink_group(rep_wr_uplink_group),
      .rep_wr_uplink_rank (rep_wr_uplink_rank),
      .rep_wr_epoch       (rep_wr_epoch),
      .rep_wr_reduce      (rep_wr_reduce),
      .rep_wr_coll        (rep_wr_coll),
      .rep_wr_parent2_port(rep_wr_parent2_port),
      .rep_wr_parent2_en  (rep_wr_parent2_en),
      .rep_wr_alt         (rep_wr_alt),
      .pbit_wr_valid      (pbit_wr_valid),
      .pbit_wr_group      (pbit_wr_group),
      .pbit_wr_bits       (pbit_wr_bits),
      .pbit_wr_gens       (pbit_wr_gens),
      .status_valid       (status_valid),
      .status_group       (status_group),
      .status_flags       (status_flags),
      .status_pending     (status_pending),
      .status_done        (status_done),
      .dec_valid          (dec_valid),
      .dec_port           (dec_port),
      .dec_outcome        (dec_outcome),
      .dec_group          (dec_group),
      .dec_credited       (dec_credited),
      .dec_fault          (dec_fault),
      .work_valid         (work_valid),
      .work_ready         (work_ready),
      .work_slot          (work_slot),
      .work_kind          (work_kind),
      .work_group         (work_group),
      .work_chunk         (work_chunk),
      .work_count         (work_count),
      .work_out_fmt       (work_out_fmt),
      .work_out_scale     (work_out_scale),
      .work_sat_policy    (work_sat_policy),
      .work_flags         (work_flags),
      .work_members       (work_members),
      .work_children      (work_children),
      .work_epoch         (work_epoch),
      .work_reduce        (work_reduce),
      .work_coll          (work_coll),
      .work_uplink_group  (work_uplink_group),
      .work_uplink_rank   (work_uplink_rank),
      .work_link_gen      (work_link_gen),
      .work_held          (work_held),
      .work_partial       (work_partial),
      .copy_taken_valid   (copy_taken_valid),
      .copy_taken_slot    (copy_taken_slot),
      .copy_taken_ecc     (copy_taken_ecc),
      .copied_valid       (copied_valid),
      .copied_slot        (copied_slot),
      .copied_ecc         (copied_ecc),
      .copied_seq         (copied_seq),
      .partial_owed       (partial_owed)
  );

  kay_result_xbar #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_result_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (result_phase),
      .rq_en     (rq_en),
      .rq_addr   (rq_addr),
      .rs_data   (rs_data),
      .rb_rd_en  (rb_rd_en),
      .rb_rd_addr(rb_rd_addr),
      .rb_rd_data(rb_rd_data)
  );

endmodule

`default_nettype wire
