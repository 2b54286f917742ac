// ============================================================================
// tb_ingress.sv
// Self-checking testbench for the ingress, owner and packet buffer
// ============================================================================

`include "kay_defs.vh"

module tb_ingress;

  parameter int LANES = 128;
  parameter int MAX_MEMBERS = 64;

  localparam int DATA_W = LANES * 8;
  localparam int SIDE_W = LANES / 4;
  localparam int SIDE_BYTES = SIDE_W / 8;
  localparam int SCALE_BYTES = LANES / 2;
  localparam int ARB_PORTS = 2;
  localparam int BLOCKS = `KAY_PB_BLOCKS;
  localparam int BLOCK_BEATS = `KAY_PB_BLOCK_BEATS;
  localparam int CREDITS = 8;
  localparam int PENDING = 4;
  localparam int MAX_COUNT = 16 * LANES;
  localparam int LOOKUP_LAT = `KAY_LOOKUP_LAT;
  localparam int MAX_REPORTS = 20;

  // ==========================================================================
  // Clock, reset and DUT wiring
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [DATA_W-1:0] tdata = '0;
  logic [LANES-1:0] tkeep = '0;
  logic tlast = 1'b0;
  logic tuser = 1'b0;
  logic tvalid = 1'b0;
  wire tready;

  wire [ARB_PORTS-1:0] req_valid;
  wire [ARB_PORTS-1:0] req_ready;
  wire [ARB_PORTS*`KAY_GROUP_W-1:0] req_group;
  wire [ARB_PORTS-1:0] resp_valid;
  logic other_valid = 1'b0;
  logic [`KAY_GROUP_W-1:0] other_group = '0;
  bit other_down = 1'b0;
  longint cycle = 0;

  wire lk_valid;
  logic lk_ready = 1'b1;
  wire [`KAY_GROUP_W-1:0] lk_group;
  wire [`KAY_PORT_W-1:0] lk_port;
  logic lk_resp_valid;
  logic [`KAY_PORT_W-1:0] lk_resp_port;
  logic lk_group_valid;
  logic lk_draining;
  logic [`KAY_GEN_W-1:0] lk_generation;
  logic [MAX_MEMBERS-1:0] lk_members;
  logic [MAX_MEMBERS-1:0] lk_port_members;
  logic [MAX_MEMBERS-1:0] lk_children;
  logic [1:0] lk_role;
  logic [`KAY_PORT_W-1:0] lk_parent_port;
  logic [`KAY_FMT_W-1:0] lk_in_fmt;
  logic [`KAY_FMT_W-1:0] lk_out_fmt;
  logic [`KAY_SCALE_W-1:0] lk_in_scale;
  logic [`KAY_SCALE_W-1:0] lk_out_scale;
  logic lk_sat_policy;
  logic [`KAY_QUOTA_W-1:0] lk_quota;
  logic [`KAY_MEMBERS_W-1:0] lk_member_count;
  logic [`KAY_TIMEOUT_W-1:0] lk_timeout;
  logic [`KAY_GROUP_W-1:0] lk_local_group;
  logic [`KAY_EPOCH_W-1:0] lk_epoch;
  logic [`KAY_RANK_W-1:0] lk_uplink_rank;
  logic [`KAY_TIMEOUT_W-1:0] lk_ptimeout;
  logic [`KAY_RETRY_W-1:0] lk_retry_limit;
  logic [`KAY_DELAY_W-1:0] lk_retry_delay;
  logic [`KAY_REDUCE_W-1:0] lk_reduce;
  logic [`KAY_COLL_W-1:0] lk_coll;
  logic [`KAY_PORT_W-1:0] lk_parent2_port;
  logic lk_parent2_en;
  logic lk_alt_valid;
  logic [`KAY_PORT_W-1:0] lk_alt_of;
  wire req_down;

  wire pb_alloc_avail;
  wire [`KAY_PB_BLOCK_W-1:0] pb_alloc_block;
  wire pb_alloc_en;
  wire pb_wr_en;
  wire [`KAY_PB_BLOCK_W-1:0] pb_wr_block;
  wire [`KAY_PB_BEAT_W-1:0] pb_wr_beat;
  wire [DATA_W-1:0] pb_wr_data;
  wire [LANES/4-1:0] pb_wr_side;
  wire [BLOCKS-1:0] pb_free_mask;
  logic [BLOCKS-1:0] free_mask_lane = '0;
  logic rd_en = 1'b0;
  logic [`KAY_PB_BLOCK_W-1:0] rd_block = '0;
  logic [`KAY_PB_BEAT_W-1:0] rd_beat = '0;
  wire [`KAY_PB_WAYS*DATA_W-1:0] rd_data;
  wire [`KAY_PB_WAYS*LANES/4-1:0] rd_side;

  wire desc_valid;
  logic desc_ready = 1'b0;
  wire [3:0] desc_opcode;
  wire [`KAY_GROUP_W-1:0] desc_group;
  wire [`KAY_CHUNK_W-1:0] desc_chunk;
  wire [`KAY_RANK_W-1:0] desc_rank;
  wire [`KAY_COUNT_W-1:0] desc_count;
  wire [`KAY_GEN_W-1:0] desc_generation;
  wire [MAX_MEMBERS-1:0] desc_members;
  wire [`KAY_QUOTA_W-1:0] desc_quota;
  wire [`KAY_TIMEOUT_W-1:0] desc_timeout;
  wire [`KAY_FMT_W-1:0] desc_out_fmt;
  wire [`KAY_SCALE_W-1:0] desc_out_scale;
  wire desc_sat_policy;
  wire desc_credited;
  wire [`KAY_GROUP_W-1:0] desc_wire_group;
  wire [`KAY_EPOCH_W-1:0] desc_epoch;
  wire desc_child;
  wire desc_ecc_flag;
  wire [1:0] desc_role;
  wire [MAX_MEMBERS-1:0] desc_children;
  wire [`KAY_TIMEOUT_W-1:0] desc_ptimeout;
  wire [`KAY_RETRY_W-1:0] desc_retry_limit;
  wire [`KAY_DELAY_W-1:0] desc_retry_delay;
  wire [`KAY_REDUCE_W-1:0] desc_reduce;
  wire [`KAY_COLL_W-1:0] desc_coll;
  wire [`KAY_RANK_W-1:0] desc_owner;
  wire [`KAY_REASON_W-1:0] desc_fault;
  wire [`KAY_PORT_W-1:0] desc_parent_port;
  wire [`KAY_PORT_W-1:0] desc_parent2_port;
  wire desc_parent2_en;
  wire desc_held;
  wire [`KAY_LINK_GEN_W-1:0] desc_link_gen;
  wire desc_link;
  wire [`KAY_PORT_W-1:0] desc_link_port;
  wire rec_valid;
  wire [`KAY_PB_PKT_BLOCKS*`KAY_PB_BLOCK_W-1:0] rec_blocks;
  wire [`KAY_COUNT_W-1:0] rec_count;
  wire [`KAY_FMT_W-1:0] rec_fmt;
  wire [`KAY_SCALE_W-1:0] rec_in_scale;
  wire [`KAY_MEMBERS_W-1:0] rec_member_count;
  wire [`KAY_FMT_W-1:0] rec_out_fmt;
  wire [`KAY_SCALE_W-1:0] rec_out_scale;
  wire [`KAY_REDUCE_W-1:0] rec_reduce;
  wire rec_kind;
  wire rec_range;
  logic credit_tracker = 1'b0;
  logic credit_egress = 1'b0;
  wire drop_valid;
  logic drop_ready = 1'b1;
  wire [`KAY_REASON_W-1:0] drop_reason;
  wire [`KAY_GROUP_W-1:0] drop_group;
  wire [`KAY_CHUNK_W-1:0] drop_chunk;
  wire [7:0] drop_rank;

  assign req_valid[1] = other_valid;
  assign req_group[`KAY_GROUP_W+:`KAY_GROUP_W] = other_group;

  kay_lookup_arb #(
      .PORTS(ARB_PORTS)
  ) u_lookup_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_group    (req_group),
      .lk_valid     (lk_valid),
      .lk_ready     (lk_ready),
      .lk_group     (lk_group),
      .lk_port      (lk_port),
      .lk_resp_valid(lk_resp_valid),
      .lk_resp_port (lk_resp_port),
      .resp_valid   (resp_valid)
  );

  kay_ingress #(
      .LANES      (LANES),
      .MAX_MEMBERS(MAX_MEMBERS),
      .PORT_INDEX (0)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tdata     (tdata),
      .s_axis_tkeep     (tkeep),
      .s_axis_tlast     (tlast),
      .s_axis_tuser     (tuser),
      .s_axis_tvalid    (tvalid),
      .s_axis_tready    (tready),
      .lookup_req_valid (req_valid[0]),
      .lookup_req_ready (req_ready[0]),
      .lookup_req_group (req_group[0+:`KAY_GROUP_W]),
      .lookup_req_down  (req_down),
      .lookup_resp_valid(resp_valid[0]),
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
      .lk_uplink_rank   (lk_uplink_rank),
      .lk_ptimeout      (lk_ptimeout),
      .lk_retry_limit   (lk_retry_limit),
      .lk_retry_delay   (lk_retry_delay),
      .lk_reduce        (lk_reduce),
      .lk_coll          (lk_coll),
      .lk_parent2_port  (lk_parent2_port),
      .lk_parent2_en    (lk_parent2_en),
      .lk_alt_valid     (lk_alt_valid),
      .lk_alt_of        (lk_alt_of),
      .pb_alloc_avail   (pb_alloc_avail),
      .pb_alloc_block   (pb_alloc_block),
      .pb_alloc_en      (pb_alloc_en),
      .pb_wr_en         (pb_wr_en),
      .pb_wr_block      (pb_wr_block),
      .pb_wr_beat       (pb_wr_beat),
      .pb_wr_data       (pb_wr_data),
      .pb_wr_side       (pb_wr_side),
      .pb_free_mask     (pb_free_mask),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc_opcode      (desc_opcode),
      .desc_group       (desc_group),
      .desc_chunk       (desc_chunk),
      .desc_rank        (desc_rank),
      .desc_count       (desc_count),
      .desc_generation  (desc_generation),
      .desc_members     (desc_members),
      .desc_quota       (desc_quota),
      .desc_timeout     (desc_timeout),
      .desc_out_fmt     (desc_out_fmt),
      .desc_out_scale   (desc_out_scale),
      .desc_sat_policy  (desc_sat_policy),
      .desc_credited    (desc_credited),
      .desc_wire_group  (desc_wire_group),
      .desc_epoch       (desc_epoch),
      .desc_child       (desc_child),
      .desc_ecc_flag    (desc_ecc_flag),
      .desc_role        (desc_role),
      .desc_children    (desc_children),
      .desc_ptimeout    (desc_ptimeout),
      .desc_retry_limit (desc_retry_limit),
      .desc_retry_delay (desc_retry_delay),
      .desc_reduce      (desc_reduce),
      .desc_coll        (desc_coll),
      .desc_owner       (desc_owner),
      .desc_fault       (desc_fault),
      .desc_parent_port (desc_parent_port),
      .desc_parent2_port(desc_parent2_port),
      .desc_parent2_en  (desc_parent2_en),
      .desc_held        (desc_held),
      .desc_link_gen    (desc_link_gen),
      .desc_link        (desc_link),
      .desc_link_port   (desc_link_port),
      .rec_valid        (rec_valid),
      .rec_blocks       (rec_blocks),
      .rec_count        (rec_count),
      .rec_fmt          (rec_fmt),
      .rec_in_scale     (rec_in_scale),
      .rec_member_count (rec_member_count),
      .rec_out_fmt      (rec_out_fmt),
      .rec_out_scale    (rec_out_scale),
      .rec_reduce       (rec_reduce),
      .rec_kind         (rec_kind),
      .rec_range        (rec_range),
      .credit_tracker   (credit_tracker),
      .credit_egress    (credit_egress),
      .drop_valid       (drop_valid),
      .drop_ready       (drop_ready),
      .drop_reason      (drop_reason),
      .drop_group       (drop_group),
      .drop_chunk       (drop_chunk),
      .drop_rank        (drop_rank)
  );

  kay_pkt_buffer #(
      .LANES(LANES)
  ) u_pkt_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_avail      (pb_alloc_avail),
      .alloc_block      (pb_alloc_block),
      .alloc_en         (pb_alloc_en),
      .wr_en            (pb_wr_en),
      .wr_block         (pb_wr_block),
      .wr_beat          (pb_wr_beat),
      .wr_data          (pb_wr_data),
      .wr_side          (pb_wr_side),
      .free_mask_ingress(pb_free_mask),
      .free_mask_lane   (free_mask_lane),
      .rd_en            (rd_en),
      .rd_block         (rd_block),
      .rd_beat          (rd_beat),
      .rd_data          (rd_data),
      .rd_side          (rd_side)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR at %0t: %s", $time, text);
    end
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at %0t", $time);
      $finish;
    end
  endfunction

  // ==========================================================================
  // Group table and lookup responder
  // ==========================================================================

  typedef struct {
    bit                      valid;
    bit                      draining;
    bit [`KAY_GEN_W-1:0]     generation;
    bit [MAX_MEMBERS-1:0]    members;
    bit [MAX_MEMBERS-1:0]    port_members[ARB_PORTS];
    bit [MAX_MEMBERS-1:0]    children;
    bit [`KAY_FMT_W-1:0]     in_fmt;
    bit [`KAY_FMT_W-1:0]     out_fmt;
    bit [`KAY_SCALE_W-1:0]   in_scale;
    bit [`KAY_SCALE_W-1:0]   out_scale;
    bit                      sat_policy;
    bit [`KAY_QUOTA_W-1:0]   quota;
    bit [`KAY_MEMBERS_W-1:0] member_count;
    bit [`KAY_TIMEOUT_W-1:0] timeout;
    bit [1:0]                role;
    bit [`KAY_PORT_W-1:0]    parent_port;
    bit [`KAY_GROUP_W-1:0]   uplink_group;
    bit [`KAY_RANK_W-1:0]    uplink_rank;
    bit [`KAY_EPOCH_W-1:0]   epoch;
    bit [`KAY_TIMEOUT_W-1:0] ptimeout;
    bit [`KAY_RETRY_W-1:0]   retry_limit;
    bit [`KAY_DELAY_W-1:0]   retry_delay;
    bit [`KAY_REDUCE_W-1:0]  reduce;
    bit [`KAY_COLL_W-1:0]    coll;
    bit [`KAY_PORT_W-1:0]    parent2_port;
    bit                      parent2_en;
    // Per arrival port: whether it is the second port of a port p, that p,
    // and the members of p
    bit                      alt_valid[ARB_PORTS];
    bit [`KAY_PORT_W-1:0]    alt_of[ARB_PORTS];
    bit [MAX_MEMBERS-1:0]    alt_members[ARB_PORTS];
  } context_t;

  context_t contexts[`KAY_GROUPS];

  // Reverse map of uplink groups, as the group table keeps it
  bit uplink_valid[`KAY_GROUPS];
  bit [`KAY_GROUP_W-1:0] uplink_local[`KAY_GROUPS];

  // Tree groups of the directed cases
  localparam int LEAF_GROUP = 5;
  localparam int INTER_GROUP = 6;
  localparam int ROOT_GROUP = 7;
  localparam int DRAIN_LEAF_GROUP = 8;
  localparam int FREE_LEAF_GROUP = 9;
  localparam int LEAF_UPLINK = 200;
  localparam int INTER_UPLINK = 201;
  localparam int DRAIN_UPLINK = 202;
  localparam int FREE_UPLINK = 203;
  localparam int UNMAPPED_UPLINK = 204;

  // Member groups of the newer input formats
  localparam int BF16_GROUP = 10;
  localparam int FP16_GROUP = 11;
  localparam int MX_E4M3_GROUP = 12;
  localparam int MX_E5M2_GROUP = 13;

  // Reduce-scatter and all-gather groups, members from rank 0 up. The last
  // member of the all-gather group sits on the other port.
  localparam int GATHER_GROUP = 14;
  localparam int SCATTER_GROUP = 15;
  localparam int GATHER_ONE_GROUP = 16;
  localparam int GATHER_FULL_GROUP = 17;
  localparam int ALT_ROOT_GROUP = 18;
  localparam int SECOND_LEAF_GROUP = 19;
  localparam int SECOND_OFF_GROUP = 20;
  localparam int SECOND_ELSE_GROUP = 21;
  localparam int LAST_FIXED_GROUP = SECOND_ELSE_GROUP;
  localparam int SECOND_UPLINK = 205;
  localparam int SECOND_OFF_UPLINK = 206;
  localparam int SECOND_ELSE_UPLINK = 207;
  localparam int GATHER_MEMBERS = (MAX_MEMBERS < 5) ? MAX_MEMBERS : 5;
  localparam int SCATTER_MEMBERS = (MAX_MEMBERS < 3) ? MAX_MEMBERS : 3;

  localparam bit [`KAY_REDUCE_W-1:0] OPERATORS[4] = '{
      `KAY_REDUCE_SUM,
      `KAY_REDUCE_MIN,
      `KAY_REDUCE_MAX,
      `KAY_REDUCE_EXACT
  };

  localparam bit [`KAY_FMT_W-1:0] INPUT_FORMATS[6] = '{
      `KAY_FMT_E4M3,
      `KAY_FMT_E5M2,
      `KAY_FMT_BF16,
      `KAY_FMT_FP16,
      `KAY_FMT_MX_E4M3,
      `KAY_FMT_MX_E5M2
  };

  function automatic bit [MAX_MEMBERS-1:0] random_members();
    bit [MAX_MEMBERS-1:0] value;
    for (int index = 0; index < MAX_MEMBERS; index++) begin
      value[index] = ($urandom_range(3) != 0);
    end
    return value;
  endfunction

  function automatic void build_table();
    for (int group = 0; group < `KAY_GROUPS; group++) begin
      context_t entry;
      bit [MAX_MEMBERS-1:0] split;
      entry.valid = ($urandom_range(4) != 0);
      entry.draining = entry.valid && ($urandom_range(5) == 0);
      entry.generation = $urandom;
      entry.members = random_members();
      split = random_members();
      entry.port_members[0] = entry.members & split;
      entry.port_members[1] = entry.members & ~split;
      entry.children = '0;
      entry.in_fmt = INPUT_FORMATS[$urandom_range(5)];
      entry.out_fmt = $urandom_range(`KAY_FMT_FP16);
      entry.in_scale = $urandom;
      entry.out_scale = $urandom;
      entry.sat_policy = $urandom;
      entry.quota = $urandom;
      entry.member_count = $countones(entry.members);
      entry.timeout = $urandom;
      entry.role = `KAY_ROLE_ROOT;
      entry.parent_port = $urandom;
      entry.uplink_group = $urandom;
      entry.uplink_rank = $urandom;
      entry.epoch = $urandom;
      entry.ptimeout = $urandom;
      entry.retry_limit = $urandom;
      entry.retry_delay = $urandom;
      entry.reduce = OPERATORS[$urandom_range(3)];
      entry.coll = `KAY_COLL_ALLREDUCE;
      entry.parent2_port = '0;
      entry.parent2_en = 1'b0;
      for (int port = 0; port < ARB_PORTS; port++) begin
        entry.alt_valid[port] = 1'b0;
        entry.alt_of[port] = '0;
        entry.alt_members[port] = '0;
      end
      contexts[group] = entry;
      uplink_valid[group] = 1'b0;
      uplink_local[group] = '0;
    end

    // Fixed groups for the directed cases
    contexts[1].valid = 1'b1;
    contexts[1].draining = 1'b0;
    contexts[1].in_fmt = `KAY_FMT_E4M3;
    contexts[1].members[3:0] = 4'b1111;
    contexts[1].port_members[0][3:0] = 4'b0111;
    contexts[1].port_members[1][3:0] = 4'b1000;
    contexts[1].members[4] = 1'b0;
    contexts[1].port_members[0][4] = 1'b0;
    contexts[1].port_members[1][4] = 1'b0;

    contexts[2].valid = 1'b1;
    contexts[2].draining = 1'b1;
    contexts[2].in_fmt = `KAY_FMT_E5M2;
    contexts[2].members[0] = 1'b1;
    contexts[2].port_members[0][0] = 1'b1;
    contexts[2].port_members[1][0] = 1'b0;

    contexts[3].valid = 1'b0;
    contexts[3].in_fmt = `KAY_FMT_E4M3;

    contexts[4] = contexts[1];
    contexts[4].members[5] = 1'b1;
    contexts[4].port_members[0][5] = 1'b1;
    contexts[4].port_members[1][5] = 1'b0;
    contexts[4].children[5] = 1'b1;

    // Leaf whose parent is on this port, ranks 0 and 1 here and 2 and 3 on
    // the other port
    contexts[LEAF_GROUP].valid = 1'b1;
    contexts[LEAF_GROUP].draining = 1'b0;
    contexts[LEAF_GROUP].role = `KAY_ROLE_LEAF;
    contexts[LEAF_GROUP].in_fmt = `KAY_FMT_E4M3;
    contexts[LEAF_GROUP].members = '0;
    contexts[LEAF_GROUP].members[3:0] = 4'b1111;
    contexts[LEAF_GROUP].port_members[0] = '0;
    contexts[LEAF_GROUP].port_members[0][1:0] = 2'b11;
    contexts[LEAF_GROUP].port_members[1] = '0;
    contexts[LEAF_GROUP].port_members[1][3:2] = 2'b11;
    contexts[LEAF_GROUP].children = '0;
    contexts[LEAF_GROUP].parent_port = 0;
    contexts[LEAF_GROUP].uplink_group = LEAF_UPLINK;
    contexts[LEAF_GROUP].uplink_rank = 3;
    contexts[LEAF_GROUP].epoch = 7;

    // Intermediate whose parent is on the other port, children 4 and 5 here
    contexts[INTER_GROUP] = contexts[LEAF_GROUP];
    contexts[INTER_GROUP].role = `KAY_ROLE_INTER;
    contexts[INTER_GROUP].in_fmt = `KAY_FMT_E5M2;
    contexts[INTER_GROUP].members[5:4] = 2'b11;
    contexts[INTER_GROUP].port_members[0][5:4] = 2'b11;
    contexts[INTER_GROUP].children[5:4] = 2'b11;
    contexts[INTER_GROUP].parent_port = 1;
    contexts[INTER_GROUP].uplink_group = INTER_UPLINK;
    contexts[INTER_GROUP].uplink_rank = 1;
    contexts[INTER_GROUP].epoch = 9;

    // Root with one child engine on this port
    contexts[ROOT_GROUP] = contexts[LEAF_GROUP];
    contexts[ROOT_GROUP].role = `KAY_ROLE_ROOT;
    contexts[ROOT_GROUP].children[1] = 1'b1;
    contexts[ROOT_GROUP].epoch = 3;

    contexts[DRAIN_LEAF_GROUP] = contexts[LEAF_GROUP];
    contexts[DRAIN_LEAF_GROUP].draining = 1'b1;
    contexts[DRAIN_LEAF_GROUP].uplink_group = DRAIN_UPLINK;
    contexts[DRAIN_LEAF_GROUP].uplink_rank = 0;
    contexts[DRAIN_LEAF_GROUP].epoch = 1;

    contexts[FREE_LEAF_GROUP] = contexts[LEAF_GROUP];
    contexts[FREE_LEAF_GROUP].valid = 1'b0;
    contexts[FREE_LEAF_GROUP].uplink_group = FREE_UPLINK;

    uplink_valid[LEAF_UPLINK] = 1'b1;
    uplink_local[LEAF_UPLINK] = LEAF_GROUP;
    uplink_valid[INTER_UPLINK] = 1'b1;
    uplink_local[INTER_UPLINK] = INTER_GROUP;
    uplink_valid[DRAIN_UPLINK] = 1'b1;
    uplink_local[DRAIN_UPLINK] = DRAIN_LEAF_GROUP;
    uplink_valid[FREE_UPLINK] = 1'b1;
    uplink_local[FREE_UPLINK] = FREE_LEAF_GROUP;
    uplink_valid[UNMAPPED_UPLINK] = 1'b0;

    contexts[BF16_GROUP] = contexts[1];
    contexts[BF16_GROUP].in_fmt = `KAY_FMT_BF16;
    contexts[FP16_GROUP] = contexts[1];
    contexts[FP16_GROUP].in_fmt = `KAY_FMT_FP16;
    contexts[MX_E4M3_GROUP] = contexts[1];
    contexts[MX_E4M3_GROUP].in_fmt = `KAY_FMT_MX_E4M3;
    contexts[MX_E5M2_GROUP] = contexts[1];
    contexts[MX_E5M2_GROUP].in_fmt = `KAY_FMT_MX_E5M2;

    contexts[GATHER_GROUP] = strided_group(`KAY_COLL_GATHER, GATHER_MEMBERS);
    contexts[GATHER_GROUP].port_members[0][GATHER_MEMBERS-1] = 1'b0;
    contexts[GATHER_GROUP].port_members[1][GATHER_MEMBERS-1] = 1'b1;
    contexts[SCATTER_GROUP] = strided_group(`KAY_COLL_SCATTER, SCATTER_MEMBERS);
    contexts[SCATTER_GROUP].reduce = OPERATORS[$urandom_range(3)];
    contexts[SCATTER_GROUP].in_fmt = `KAY_FMT_BF16;
    contexts[GATHER_ONE_GROUP] = strided_group(`KAY_COLL_GATHER, 1);
    contexts[GATHER_FULL_GROUP] = strided_group(`KAY_COLL_GATHER, MAX_MEMBERS);
    contexts[GATHER_FULL_GROUP].in_fmt = `KAY_FMT_MX_E5M2;

    // Second tree. A root whose child engine 2 sits on port 5, with this
    // port as its second port, and leaves whose parent answers on a second
    // parent port: this one, this one but disabled, and another one.
    contexts[ALT_ROOT_GROUP] = contexts[ROOT_GROUP];
    contexts[ALT_ROOT_GROUP].members = '0;
    contexts[ALT_ROOT_GROUP].members[2:0] = 3'b111;
    contexts[ALT_ROOT_GROUP].port_members[0] = '0;
    contexts[ALT_ROOT_GROUP].port_members[1] = '0;
    contexts[ALT_ROOT_GROUP].port_members[1][1:0] = 2'b11;
    contexts[ALT_ROOT_GROUP].children = '0;
    contexts[ALT_ROOT_GROUP].children[2] = 1'b1;
    contexts[ALT_ROOT_GROUP].alt_valid[0] = 1'b1;
    contexts[ALT_ROOT_GROUP].alt_of[0] = 3'd5;
    contexts[ALT_ROOT_GROUP].alt_members[0] = '0;
    contexts[ALT_ROOT_GROUP].alt_members[0][2] = 1'b1;
    contexts[ALT_ROOT_GROUP].epoch = 11;

    contexts[SECOND_LEAF_GROUP] = contexts[LEAF_GROUP];
    contexts[SECOND_LEAF_GROUP].parent_port = 1;
    contexts[SECOND_LEAF_GROUP].parent2_port = 0;
    contexts[SECOND_LEAF_GROUP].parent2_en = 1'b1;
    contexts[SECOND_LEAF_GROUP].uplink_group = SECOND_UPLINK;
    contexts[SECOND_LEAF_GROUP].uplink_rank = 2;
    contexts[SECOND_LEAF_GROUP].epoch = 12;
    contexts[SECOND_OFF_GROUP] = contexts[SECOND_LEAF_GROUP];
    contexts[SECOND_OFF_GROUP].parent2_en = 1'b0;
    contexts[SECOND_OFF_GROUP].uplink_group = SECOND_OFF_UPLINK;
    contexts[SECOND_ELSE_GROUP] = contexts[SECOND_LEAF_GROUP];
    contexts[SECOND_ELSE_GROUP].parent_port = 2;
    contexts[SECOND_ELSE_GROUP].parent2_port = 3;
    contexts[SECOND_ELSE_GROUP].uplink_group = SECOND_ELSE_UPLINK;
    uplink_valid[SECOND_UPLINK] = 1'b1;
    uplink_local[SECOND_UPLINK] = SECOND_LEAF_GROUP;
    uplink_valid[SECOND_OFF_UPLINK] = 1'b1;
    uplink_local[SECOND_OFF_UPLINK] = SECOND_OFF_GROUP;
    uplink_valid[SECOND_ELSE_UPLINK] = 1'b1;
    uplink_local[SECOND_ELSE_UPLINK] = SECOND_ELSE_GROUP;

    for (int group = 0; group <= LAST_FIXED_GROUP; group++) begin
      contexts[group].member_count = $countones(contexts[group].members);
    end
  endfunction

  // An active root group of ranks 0 to count - 1, all on this port, as LOAD
  // takes it for reduce-scatter and all-gather
  function automatic context_t strided_group(input bit [`KAY_COLL_W-1:0] coll, input int count);
    context_t entry;
    entry = contexts[1];
    entry.valid = 1'b1;
    entry.draining = 1'b0;
    entry.coll = coll;
    entry.reduce = `KAY_REDUCE_SUM;
    entry.in_fmt = `KAY_FMT_E4M3;
    entry.role = `KAY_ROLE_ROOT;
    entry.children = '0;
    entry.members = '0;
    for (int rank = 0; rank < count; rank++) begin
      entry.members[rank] = 1'b1;
    end
    entry.port_members[0] = entry.members;
    entry.port_members[1] = '0;
    entry.member_count = count;
    return entry;
  endfunction

  // Owner of a chunk, or -1 for a group without members
  function automatic int chunk_owner(input context_t entry, input int chunk);
    return (entry.member_count == 0) ? -1 : chunk % entry.member_count;
  endfunction

  // The local group that a lookup reaches, or -1
  function automatic int lookup_local(input bit down, input int group);
    if (!down) begin
      return contexts[group].valid ? group : -1;
    end
    if (!uplink_valid[group] || !contexts[uplink_local[group]].valid) begin
      return -1;
    end
    return uplink_local[group];
  endfunction

  function automatic bit opcode_down(input bit [3:0] opcode);
    return (opcode == `KAY_OP_RESULT) || (opcode == `KAY_OP_NACK_BUSY) ||
        (opcode == `KAY_OP_NACK_ABORT) || (opcode == `KAY_OP_NACK_DRAIN);
  endfunction

  function automatic bit opcode_header_only(input bit [3:0] opcode);
    return (opcode >= `KAY_OP_NACK_BUSY) && (opcode <= `KAY_OP_STATUS);
  endfunction

  function automatic bit opcode_reserved(input bit [3:0] opcode);
    return opcode > `KAY_OP_STATUS;
  endfunction

  typedef struct {
    bit [`KAY_GROUP_W-1:0] group;
    bit [`KAY_PORT_W-1:0]  port;
    bit                    down;
    bit                    valid;
  } lookup_t;

  lookup_t lookup_pipe[LOOKUP_LAT];
  int lookups_answered[ARB_PORTS];
  int lookup_ready_percent = 100;
  int lookup_ready_period = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LOOKUP_LAT; stage++) begin
        lookup_pipe[stage].valid <= 1'b0;
      end
      lk_ready <= 1'b1;
    end else begin
      lookup_pipe[0].valid <= lk_valid && lk_ready;
      lookup_pipe[0].group <= lk_group;
      lookup_pipe[0].port  <= lk_port;
      lookup_pipe[0].down  <= (lk_port == 0) ? req_down : other_down;
      for (int stage = 1; stage < LOOKUP_LAT; stage++) begin
        lookup_pipe[stage] <= lookup_pipe[stage-1];
      end
      if (lookup_ready_period != 0) begin
        lk_ready <= ((cycle % lookup_ready_period) == 0);
      end else begin
        lk_ready <= ($urandom_range(99) < lookup_ready_percent);
      end
    end
  end

  always @(*) begin
    lookup_t  answer;
    context_t entry;
    int local_group;
    answer = lookup_pipe[LOOKUP_LAT-1];
    local_group = lookup_local(answer.down, answer.group);
    entry = contexts[(local_group < 0) ? (answer.down ? uplink_local[answer.group] : answer.group)
                     : local_group];
    lk_resp_valid = answer.valid;
    lk_resp_port = answer.port;
    lk_group_valid = (local_group >= 0);
    lk_local_group = (local_group >= 0) ? local_group : ~answer.group;
    lk_epoch = entry.epoch;
    lk_uplink_rank = entry.uplink_rank;
    lk_ptimeout = entry.ptimeout;
    lk_retry_limit = entry.retry_limit;
    lk_retry_delay = entry.retry_delay;
    lk_reduce = entry.reduce;
    lk_coll = entry.coll;
    lk_draining = entry.draining;
    lk_generation = entry.generation;
    lk_members = entry.members;
    lk_port_members = entry.port_members[answer.port%ARB_PORTS] |
        (entry.alt_valid[answer.port%ARB_PORTS] ? entry.alt_members[answer.port%ARB_PORTS] : '0);
    lk_parent2_port = entry.parent2_port;
    lk_parent2_en = entry.parent2_en;
    lk_alt_valid = entry.alt_valid[answer.port%ARB_PORTS];
    lk_alt_of = entry.alt_of[answer.port%ARB_PORTS];
    lk_children = entry.children;
    lk_role = entry.role;
    lk_parent_port = entry.parent_port;
    lk_in_fmt = entry.in_fmt;
    lk_out_fmt = entry.out_fmt;
    lk_in_scale = entry.in_scale;
    lk_out_scale = entry.out_scale;
    lk_sat_policy = entry.sat_policy;
    lk_quota = entry.quota;
    lk_member_count = entry.member_count;
    lk_timeout = entry.timeout;
  end

  // Second port competing for lookups
  bit other_enable = 1'b0;
  int other_requests = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      other_valid <= 1'b0;
      other_requests = 0;
      lookups_answered[1] = 0;
    end else begin
      if (resp_valid[1]) begin
        lookups_answered[1]++;
      end
      if (other_valid && req_ready[1]) begin
        other_requests++;
        other_valid <= 1'b0;
      end
      if ((!other_valid || req_ready[1]) && other_enable && ($urandom_range(3) != 0)) begin
        other_valid <= 1'b1;
        other_group <= $urandom;
        other_down  <= $urandom;
      end
    end
  end

  // ==========================================================================
  // Stream driver
  // ==========================================================================

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [LANES-1:0]  keep;
    bit                last;
    bit                user;
    int                gap;
  } beat_t;

  beat_t send_queue[$];
  bit presenting = 1'b0;
  bit flush_driver = 1'b0;
  int gap_left = 0;
  int stall_cycles = 0;

  always @(posedge clk) begin
    if (flush_driver) begin
      tvalid <= 1'b0;
      presenting = 1'b0;
      flush_driver = 1'b0;
      gap_left = 0;
    end else begin
      if (presenting && tready) begin
        void'(send_queue.pop_front());
        presenting = 1'b0;
        gap_left   = (send_queue.size() != 0) ? send_queue[0].gap : 0;
      end else if (presenting) begin
        stall_cycles++;
      end
      if (!presenting) begin
        if (send_queue.size() == 0) begin
          tvalid <= 1'b0;
        end else if (gap_left > 0) begin
          gap_left--;
          tvalid <= 1'b0;
        end else begin
          presenting = 1'b1;
          tvalid <= 1'b1;
          tdata  <= send_queue[0].data;
          tkeep  <= send_queue[0].keep;
          tlast  <= send_queue[0].last;
          tuser  <= send_queue[0].user;
        end
      end
    end
  end

  // ==========================================================================
  // Packet construction
  // ==========================================================================

  typedef struct {
    bit [3:0]  opcode;
    bit [3:0]  format;
    bit [7:0]  group;
    bit [15:0] chunk;
    bit [7:0]  rank;
    bit [15:0] count;
    bit [7:0]  flags;
    bit [7:0]  epoch;
    bit [2:0]  reduce;
    bit [2:0]  out_fmt;
    bit [1:0]  coll;
    bit        held;
    bit [1:0]  link_gen;
    int        beats;
    bit        header_keep_bad;
    int        keep_beat;
    int        user_beat;
    bit        no_last;
    int        gap;
    bit        random_gaps;
    bit        header_keep_least;
    int        scale_keep_miss;
  } packet_t;

  int gap_percent = 30;

  function automatic int format_bytes(input bit [3:0] format);
    case (format)
      4'd2: return 4;
      4'd3, 4'd4: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic bit format_mx(input bit [3:0] format);
    return (format == 4'd5) || (format == 4'd6);
  endfunction

  // Scale bytes that an MX header must carry for a count
  function automatic int scale_blocks(input int count);
    return (count + 31) / 32;
  endfunction

  function automatic int declared_beats(input bit [3:0] format, input int count);
    return (count * format_bytes(format) + LANES - 1) / LANES;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic packet_t good_packet(input int group, input int rank, input int count);
    packet_t packet;
    packet.opcode = `KAY_OP_CONTRIB;
    packet.format = {1'b0, contexts[group].in_fmt};
    packet.group = group;
    packet.chunk = $urandom;
    packet.rank = rank;
    packet.count = count;
    packet.flags = 8'h00;
    packet.epoch = contexts[group].epoch;
    packet.reduce = contexts[group].reduce;
    packet.out_fmt = $urandom;
    packet.coll = contexts[group].coll;
    packet.held = 1'b0;
    packet.link_gen = 2'd0;
    packet.beats = declared_beats(packet.format, count);
    packet.header_keep_bad = 1'b0;
    packet.keep_beat = -1;
    packet.user_beat = -1;
    packet.no_last = 1'b0;
    packet.gap = 0;
    packet.random_gaps = 1'b0;
    packet.header_keep_least = 1'b0;
    packet.scale_keep_miss = -1;
    return packet;
  endfunction

  // A packet from the parent for a local leaf or intermediate group
  function automatic packet_t parent_packet(input int local_group, input bit [3:0] opcode,
                                            input int count);
    packet_t packet;
    packet = good_packet(local_group, contexts[local_group].uplink_rank, count);
    packet.opcode = opcode;
    packet.group = contexts[local_group].uplink_group;
    if (opcode == `KAY_OP_RESULT) begin
      packet.out_fmt = contexts[local_group].out_fmt;
      packet.format = `KAY_FMT_FP32;
      packet.beats  = declared_beats(packet.format, count);
    end else begin
      packet.format = 4'd0;
      packet.count  = 0;
      packet.beats  = 0;
    end
    return packet;
  endfunction

  // A contribution or acknowledgement from a child engine
  function automatic packet_t child_packet(input int group, input int rank, input bit [3:0] opcode,
                                           input int count);
    packet_t packet;
    packet = good_packet(group, rank, count);
    packet.opcode = opcode;
    if (opcode == `KAY_OP_CONTRIB) begin
      packet.format = `KAY_FMT_FP32;
      packet.beats  = declared_beats(packet.format, count);
    end else begin
      packet.format = 4'd0;
      packet.count  = 0;
      packet.beats  = 0;
    end
    return packet;
  endfunction

  function automatic int pick_gap(input packet_t packet);
    if (packet.random_gaps && ($urandom_range(99) < gap_percent)) begin
      return $urandom_range(3) + 1;
    end
    return 0;
  endfunction

  function automatic void send_packet(input packet_t packet);
    beat_t beat;
    int bytes_total;
    int last_bytes;
    int flip_lane;
    bytes_total = packet.count * format_bytes(packet.format);

    // Header beat
    beat.data = random_data();
    beat.data[127:0] = '0;
    beat.data[`KAY_HDR_OPCODE] = packet.opcode;
    beat.data[`KAY_HDR_FORMAT] = packet.format;
    beat.data[`KAY_HDR_GROUP] = packet.group;
    beat.data[`KAY_HDR_CHUNK] = packet.chunk;
    beat.data[`KAY_HDR_RANK] = packet.rank;
    beat.data[`KAY_HDR_COUNT] = packet.count;
    beat.data[`KAY_HDR_FLAGS] = packet.flags;
    beat.data[`KAY_HDR_EPOCH] = packet.epoch;
    beat.data[`KAY_HDR_REDUCE] = packet.reduce;
    beat.data[`KAY_HDR_OUT_FMT] = packet.out_fmt;
    beat.data[`KAY_HDR_COLL] = packet.coll;
    beat.data[`KAY_HDR_HELD] = packet.held;
    beat.data[`KAY_HDR_LINK_GEN] = packet.link_gen;
    beat.keep = '1;
    if (packet.header_keep_least) begin
      beat.keep[LANES-1:16] = '0;
      for (int block = 0; format_mx(packet.format) && block < scale_blocks(packet.count) &&
           block < SCALE_BYTES; block++) begin
        beat.keep[16+block] = 1'b1;
      end
    end
    if (packet.scale_keep_miss >= 0) begin
      beat.keep[16+packet.scale_keep_miss] = 1'b0;
    end
    if (packet.header_keep_bad) begin
      beat.keep[$urandom_range(15)] = 1'b0;
    end
    beat.user = (packet.user_beat == 0);
    beat.last = (packet.beats == 0) && !packet.no_last;
    beat.gap  = packet.gap + pick_gap(packet);
    send_queue.push_back(beat);

    // Payload beats
    for (int index = 0; index < packet.beats; index++) begin
      beat.data  = random_data();
      last_bytes = bytes_total - index * LANES;
      if (last_bytes >= LANES || last_bytes <= 0) begin
        beat.keep = '1;
      end else begin
        beat.keep = '0;
        for (int lane = 0; lane < last_bytes; lane++) begin
          beat.keep[lane] = 1'b1;
        end
      end
      // Draw the lane before the flip. Verilator evaluates the index of a
      // compound assignment twice, so it would read one random lane and
      // write another, and the keep could stay correct.
      if (packet.keep_beat == index) begin
        flip_lane = $urandom_range(LANES - 1);
        beat.keep[flip_lane] ^= 1'b1;
      end
      beat.user = (packet.user_beat == index + 1);
      beat.last = (index == packet.beats - 1) && !packet.no_last;
      beat.gap  = pick_gap(packet);
      send_queue.push_back(beat);
    end
  endfunction

  // ==========================================================================
  // Reference judgement of the accepted beat stream
  // ==========================================================================

  typedef struct {
    bit                     accept;
    bit                     fault;
    bit                     gather;
    int                     owner;
    bit [`KAY_REASON_W-1:0] reason;
    bit [3:0]               opcode;
    bit [3:0]               format;
    bit [7:0]               group;
    bit [15:0]              chunk;
    bit [7:0]               rank;
    bit [15:0]              count;
    bit [7:0]               flags;
    bit [2:0]               reduce;
    bit [2:0]               out_fmt;
    bit [1:0]               coll;
    bit                     held;
    bit [1:0]               link_gen;
    bit                     child;
    int                     local_group;
    int                     stored;
    context_t               entry;
    logic [DATA_W-1:0]      payload[$];
    logic [SIDE_W-1:0]      side[$];
  } outcome_t;

  beat_t current_packet[$];
  outcome_t expected[$];
  int reason_seen[16];
  int fault_seen[16];
  int accepted_total = 0;
  int beats_accepted = 0;

  // Judgement of interface section 5.2, in its order
  function automatic outcome_t judge(input beat_t packet[$]);
    outcome_t result;
    logic [127:0] header;
    int payload_beats;
    int bytes_total;
    int beats_needed;
    bit header_only;
    bit down;
    bit count_ok;
    bit errored;
    bit length_bad;
    bit keep_bad;
    bit protocol_bad;
    bit unknown;
    bit rank_bad;
    bit format_bad;
    bit [3:0] wanted_format;
    bit [7:0] epoch;
    int local_group;
    context_t entry;

    header = packet[0].data[127:0];
    payload_beats = packet.size() - 1;
    result.opcode = header[`KAY_HDR_OPCODE];
    result.format = header[`KAY_HDR_FORMAT];
    result.group = header[`KAY_HDR_GROUP];
    result.chunk = header[`KAY_HDR_CHUNK];
    result.rank = header[`KAY_HDR_RANK];
    result.count = header[`KAY_HDR_COUNT];
    result.flags = header[`KAY_HDR_FLAGS];
    result.reduce = header[`KAY_HDR_REDUCE];
    result.out_fmt = header[`KAY_HDR_OUT_FMT];
    result.coll = header[`KAY_HDR_COLL];
    result.held = header[`KAY_HDR_HELD];
    result.link_gen = header[`KAY_HDR_LINK_GEN];
    epoch = header[`KAY_HDR_EPOCH];
    header_only = opcode_header_only(result.opcode);
    down = opcode_down(result.opcode);
    local_group = lookup_local(down, result.group);
    result.local_group = (local_group >= 0) ? local_group : result.group;
    entry = contexts[result.local_group];
    result.entry = entry;

    errored = 1'b0;
    foreach (packet[index]) begin
      errored |= packet[index].user;
    end

    // Header-only opcodes need no payload, and a reserved opcode meets no
    // length condition. Contributions and results keep the count rule.
    count_ok = (result.count >= 1) && (result.count <= MAX_COUNT);
    bytes_total = result.count * format_bytes(result.format);
    beats_needed = (count_ok && !header_only) ? declared_beats(result.format, result.count) : 0;
    if (header_only) begin
      length_bad = (payload_beats != 0);
    end else if (opcode_reserved(result.opcode)) begin
      length_bad = 1'b0;
    end else begin
      length_bad = !count_ok || (payload_beats != beats_needed);
    end

    // Scale bytes and payload keep go with the payload of a contribution or
    // result only, and a reserved opcode is judged on its header bytes
    keep_bad = (packet[0].keep[15:0] != 16'hFFFF);
    if (format_mx(result.format) && count_ok && !header_only && !opcode_reserved(result.opcode) &&
        (payload_beats != 0)) begin
      for (int block = 0; block < scale_blocks(result.count); block++) begin
        if (!packet[0].keep[16+block]) begin
          keep_bad = 1'b1;
        end
      end
    end
    for (int index = 0; index < payload_beats && index < beats_needed &&
                    !opcode_reserved(result.opcode); index++) begin
      logic [LANES-1:0] wanted;
      int remaining;
      remaining = bytes_total - index * LANES;
      wanted = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        wanted[lane] = (lane < remaining);
      end
      if (packet[index+1].keep !== wanted) begin
        keep_bad = 1'b1;
      end
    end

    // A child engine is a rank of the found group's children bitmap
    result.child = (local_group >= 0) && !down && (result.rank < MAX_MEMBERS) &&
        entry.children[result.rank];
    case (result.opcode)
      `KAY_OP_CONTRIB: protocol_bad = 1'b0;
      `KAY_OP_ACK: protocol_bad = !result.child;
      // A result or NACK of no uplink group comes from a member
      default: protocol_bad = !down || (local_group < 0);
    endcase

    unknown = (local_group < 0) || ((down || result.child) && (epoch != entry.epoch));

    // The parent answers on its port or the enabled second one, and a child
    // engine may send on the second port of its own port
    if (down) begin
      rank_bad = (result.rank != entry.uplink_rank) ||
          !((entry.parent_port == 0) || (entry.parent2_en && entry.parent2_port == 0));
    end else begin
      rank_bad = (result.rank >= MAX_MEMBERS);
      if (!rank_bad) begin
        rank_bad = !entry.members[result.rank] || !(entry.port_members[0][result.rank] ||
            (entry.alt_valid[0] && entry.alt_members[0][result.rank]));
      end
    end
    // A contribution to an all-gather chunk comes from its owner only
    result.gather = (result.opcode == `KAY_OP_CONTRIB) && (entry.coll == `KAY_COLL_GATHER);
    result.owner = chunk_owner(entry, result.chunk);
    if (!rank_bad && result.gather && (result.rank != result.owner)) begin
      rank_bad = 1'b1;
    end
    wanted_format = (result.child || down) ? {1'b0, `KAY_FMT_FP32} : {1'b0, entry.in_fmt};
    format_bad = ((result.opcode == `KAY_OP_CONTRIB) || (result.opcode == `KAY_OP_RESULT)) &&
        ((result.format != wanted_format) || (result.reduce != entry.reduce) ||
         (result.coll != entry.coll));
    // Only a result to an exact group carries a checked output format
    if ((result.opcode == `KAY_OP_RESULT) && entry.reduce[`KAY_REDUCE_EXACT_BIT] &&
        (result.out_fmt != entry.out_fmt)) begin
      format_bad = 1'b1;
    end

    if (errored) begin
      result.reason = `KAY_RSN_ERRORED;
    end else if (length_bad) begin
      result.reason = `KAY_RSN_LENGTH;
    end else if (keep_bad) begin
      result.reason = `KAY_RSN_KEEP;
    end else if (protocol_bad) begin
      result.reason = `KAY_RSN_PROTOCOL;
    end else if (unknown) begin
      result.reason = `KAY_RSN_UNKNOWN;
    end else if (rank_bad) begin
      result.reason = `KAY_RSN_RANK;
    end else if (format_bad) begin
      result.reason = `KAY_RSN_FORMAT;
    end else begin
      result.reason = `KAY_RSN_ACCEPTED;
    end
    result.accept = (result.reason == `KAY_RSN_ACCEPTED);

    // An all-gather contribution with a clean header beat goes to the tracker
    // as a fault when only the payload checks fail
    result.fault = result.gather && !packet[0].user && (errored || length_bad || keep_bad) &&
        !protocol_bad && !unknown && !rank_bad && !format_bad;

    result.stored = (payload_beats < beats_needed) ? payload_beats : beats_needed;
    for (int index = 0; index < result.stored; index++) begin
      result.payload.push_back(packet[index+1].data);
    end

    // Side words: the scale bytes of each row's blocks inside the count, or zero
    for (int index = 0; index < result.stored; index++) begin
      logic [SIDE_W-1:0] side;
      side = '0;
      for (int slot = 0; slot < SIDE_BYTES; slot++) begin
        int block;
        block = index * SIDE_BYTES + slot;
        if (format_mx(result.format) && block < scale_blocks(result.count) &&
            block < SCALE_BYTES) begin
          side[slot*8+:8] = packet[0].data[`KAY_HDR_SCALES_LSB+block*8+:8];
        end
      end
      result.side.push_back(side);
    end
    return result;
  endfunction

  // Ready falls only for a full pending queue or a block that cannot be had
  int pending = 0;
  int ready_checks = 0;

  function automatic bit ready_wanted();
    logic [127:0] header;
    int index;
    int count;
    int beats_needed;
    if (current_packet.size() == 0) begin
      return (pending < PENDING);
    end
    header = current_packet[0].data[127:0];
    index = current_packet.size() - 1;
    count = header[`KAY_HDR_COUNT];
    beats_needed = (count >= 1 && count <= MAX_COUNT && !opcode_header_only(header[`KAY_HDR_OPCODE]))
        ? declared_beats(header[`KAY_HDR_FORMAT], count) : 0;
    return !((index % BLOCK_BEATS == 0) && (index < beats_needed) && !pb_alloc_avail);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending = 0;
    end else begin
      if (tvalid) begin
        ready_checks++;
        if (tready !== ready_wanted()) begin
          fail($sformatf(
               "tready %b at beat %0d of a packet, expected %b",
               tready,
               current_packet.size(),
               ready_wanted()
               ));
        end
      end
      if (tvalid && tready && current_packet.size() == 0) begin
        pending++;
      end
      if ((drop_valid && drop_ready) || (desc_valid && desc_ready)) begin
        pending--;
      end
    end
  end

  // Beats as the DUT takes them
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beat_t beat;
      beat.data = tdata;
      beat.keep = tkeep;
      beat.last = tlast;
      beat.user = tuser;
      beat.gap  = 0;
      beats_accepted++;
      current_packet.push_back(beat);
      if (tlast) begin
        expected.push_back(judge(current_packet));
        current_packet.delete();
      end
    end
  end

  // ==========================================================================
  // Tracker sink, lane reader and credit returns
  // ==========================================================================

  typedef struct {
    bit [`KAY_PB_BLOCK_W-1:0] blocks[`KAY_PB_PKT_BLOCKS];
    int                       block_count;
    logic [DATA_W-1:0]        payload[$];
    logic [SIDE_W-1:0]        side[$];
  } stored_t;

  typedef struct {
    bit [BLOCKS-1:0] mask;
    longint          due;
  } release_t;

  stored_t read_queue[$];
  release_t release_queue[$];
  longint tracker_returns[$];
  longint egress_returns[$];

  int desc_ready_percent = 70;
  int desc_ready_period = 0;
  bit hold_credits = 1'b0;
  bit hold_releases = 1'b0;
  int descriptors = 0;
  int drops = 0;
  int credits_out = 0;
  int credits_held = 0;
  int uncredited = 0;
  int header_only_accepted = 0;
  int accepted_opcode[16];
  int drop_ready_percent = 100;
  int drop_stall_cycles = 0;
  int reduce_accepted[8];
  int coll_accepted[4];
  int faults_uncredited = 0;
  int range_records = 0;
  int side_words_read = 0;
  int links_accepted = 0;
  int second_parent_accepted = 0;

  always @(posedge clk) begin
    cycle++;
  end

  function automatic void check_descriptor();
    outcome_t want;
    stored_t  stored;
    int       want_count;
    int       want_member_count;
    bit       partial;
    bit       want_range;
    bit [MAX_MEMBERS-1:0] want_members;
    if (expected.size() == 0) begin
      fail("descriptor with no packet expected");
      return;
    end
    want = expected.pop_front();
    want_members = want.gather ? MAX_MEMBERS'(1) << want.owner : want.entry.members;
    want_member_count = want.gather ? 1 : want.entry.member_count;
    // Allreduce descriptors carry no owner
    if (want.entry.coll != `KAY_COLL_ALLREDUCE && want.entry.member_count != 0 &&
        desc_owner !== want.owner[`KAY_RANK_W-1:0]) begin
      fail($sformatf("owner %0d of chunk %0d in a group of %0d members", desc_owner, want.chunk,
                     want.entry.member_count));
    end
    if (desc_coll !== want.entry.coll) begin
      fail($sformatf("collective %0d in the descriptor, expected %0d", desc_coll, want.entry.coll));
    end
    if (want.fault) begin
      check_fault(want, want_members);
      return;
    end
    if (desc_fault !== `KAY_RSN_ACCEPTED || rec_valid !== 1'b1 || pb_free_mask !== '0) begin
      fail($sformatf("fault %0d, rec_valid %b and freed blocks %b with an accepted descriptor",
                     desc_fault, rec_valid, pb_free_mask));
    end
    if (!want.accept) begin
      fail($sformatf(
           "descriptor for group %0d chunk %0d, expected drop reason %0d",
           desc_group,
           desc_chunk,
           want.reason
           ));
      return;
    end
    want_count = opcode_header_only(want.opcode) ? 0 : want.count;
    if (desc_opcode !== want.opcode || desc_group !== want.local_group ||
        desc_wire_group !== want.group || desc_chunk !== want.chunk ||
        desc_rank !== want.rank[`KAY_RANK_W-1:0] || desc_count !== want_count[`KAY_COUNT_W-1:0]) begin
      fail($sformatf(
           "descriptor header fields g%0d/%0d c%0d r%0d n%0d, expected g%0d/%0d c%0d r%0d n%0d",
           desc_group,
           desc_wire_group,
           desc_chunk,
           desc_rank,
           desc_count,
           want.local_group,
           want.group,
           want.chunk,
           want.rank,
           want_count
           ));
    end
    if (desc_epoch !== want.entry.epoch || desc_child !== want.child ||
        desc_ecc_flag !== ((want.opcode == `KAY_OP_RESULT) && want.flags[`KAY_FLAG_ECC_ERROR]) ||
        desc_role !== want.entry.role || desc_children !== want.entry.children ||
        desc_ptimeout !== want.entry.ptimeout || desc_retry_limit !== want.entry.retry_limit ||
        desc_retry_delay !== want.entry.retry_delay) begin
      fail($sformatf("descriptor tree fields differ for group %0d opcode %0d", want.local_group,
                     want.opcode));
    end
    if (desc_generation !== want.entry.generation || desc_members !== want_members ||
        desc_quota !== want.entry.quota || desc_timeout !== want.entry.timeout ||
        desc_out_fmt !== want.entry.out_fmt || desc_out_scale !== want.entry.out_scale ||
        desc_sat_policy !== want.entry.sat_policy) begin
      fail($sformatf("descriptor context fields differ for group %0d", want.group));
    end
    if (desc_parent_port !== want.entry.parent_port ||
        desc_parent2_port !== want.entry.parent2_port ||
        desc_parent2_en !== want.entry.parent2_en || desc_held !== want.held ||
        desc_link_gen !== want.link_gen || desc_link !== want.entry.alt_valid[0] ||
        desc_link_port !== (want.entry.alt_valid[0] ? want.entry.alt_of[0] : 3'd0)) begin
      fail($sformatf(
           "second tree fields parent %0d/%0d/%b held %b gen %0d link %b port %0d for group %0d",
           desc_parent_port, desc_parent2_port, desc_parent2_en, desc_held, desc_link_gen,
           desc_link, desc_link_port, want.local_group));
    end
    if (desc_link) links_accepted++;
    if (desc_parent2_en && desc_parent2_port == 0 && desc_parent_port != 0) begin
      second_parent_accepted++;
    end
    if (desc_reduce !== want.entry.reduce || rec_reduce !== want.entry.reduce) begin
      fail($sformatf("operator %0d in the descriptor and %0d in the record, expected %0d",
                     desc_reduce, rec_reduce, want.entry.reduce));
    end
    reduce_accepted[want.entry.reduce]++;
    coll_accepted[want.entry.coll]++;
    // Partials skip the overflow check, which the parent's result makes
    partial = (want.opcode == `KAY_OP_CONTRIB) && (want.entry.role != `KAY_ROLE_ROOT);
    if (rec_count !== want_count[`KAY_COUNT_W-1:0] ||
        (want_count != 0 && rec_fmt !== want.format[`KAY_FMT_W-1:0]) ||
        rec_in_scale !== want.entry.in_scale || rec_member_count !== want_member_count ||
        rec_out_fmt !== (partial ? `KAY_FMT_FP32 : want.entry.out_fmt) ||
        rec_out_scale !== (partial ? '0 : want.entry.out_scale) ||
        rec_kind !== ((want.opcode == `KAY_OP_RESULT) ? `KAY_OPK_RESULT : `KAY_OPK_ADD)) begin
      fail($sformatf("lane record fields differ for group %0d chunk %0d", want.group, want.chunk));
    end
    // The range flag of a partial or of the parent's result goes to the lane
    want_range = want.flags[`KAY_FLAG_RANGE] && ((want.opcode == `KAY_OP_RESULT) ||
        ((want.opcode == `KAY_OP_CONTRIB) && want.child));
    if (rec_range !== want_range) begin
      fail($sformatf("range flag %b in the record of opcode %0d from rank %0d, expected %b",
                     rec_range, want.opcode, want.rank, want_range));
    end
    range_records += rec_range;
    stored.block_count = (want.stored + BLOCK_BEATS - 1) / BLOCK_BEATS;
    for (int index = 0; index < `KAY_PB_PKT_BLOCKS; index++) begin
      stored.blocks[index] = rec_blocks[index*`KAY_PB_BLOCK_W+:`KAY_PB_BLOCK_W];
    end
    stored.payload = want.payload;
    stored.side = want.side;
    if (want_count == 0) begin
      header_only_accepted++;
      if (rec_blocks !== '0) begin
        fail("header-only record with blocks");
      end
    end else begin
      read_queue.push_back(stored);
    end
    accepted_total++;
    accepted_opcode[want.opcode]++;
  endfunction

  // A fault goes to the tracker with its drop reason, sends no lane record
  // and returns its blocks at the transfer
  function automatic void check_fault(input outcome_t want, input bit [MAX_MEMBERS-1:0] members);
    int freed;
    fault_seen[want.reason]++;
    faults_uncredited += !desc_credited;
    if (desc_fault !== want.reason || rec_valid !== 1'b0) begin
      fail($sformatf("fault %0d with rec_valid %b for group %0d chunk %0d, expected fault %0d",
                     desc_fault, rec_valid, desc_group, desc_chunk, want.reason));
    end
    if (desc_opcode !== want.opcode || desc_group !== want.local_group ||
        desc_chunk !== want.chunk || desc_rank !== want.rank[`KAY_RANK_W-1:0] ||
        desc_members !== members || desc_generation !== want.entry.generation) begin
      fail($sformatf("fault descriptor fields g%0d c%0d r%0d, expected g%0d c%0d r%0d", desc_group,
                     desc_chunk, desc_rank, want.local_group, want.chunk, want.rank));
    end
    freed = $countones(pb_free_mask);
    if (freed != (want.stored + BLOCK_BEATS - 1) / BLOCK_BEATS) begin
      fail($sformatf("fault freed %0d blocks for %0d stored beats", freed, want.stored));
    end
  endfunction

  function automatic void check_drop();
    outcome_t want;
    int freed;
    if (expected.size() == 0) begin
      fail("drop with no packet expected");
      return;
    end
    want = expected.pop_front();
    reason_seen[drop_reason]++;
    if (want.accept || want.fault || drop_reason !== want.reason) begin
      fail($sformatf(
           "drop reason %0d for group %0d chunk %0d, expected %s %0d",
           drop_reason,
           drop_group,
           drop_chunk,
           want.accept ? "accept" : (want.fault ? "fault" : "reason"),
           want.reason
           ));
    end
    if (drop_group !== want.local_group || drop_chunk !== want.chunk || drop_rank !== want.rank) begin
      fail($sformatf(
           "drop fields g%0d c%0d r%0d, expected g%0d c%0d r%0d",
           drop_group,
           drop_chunk,
           drop_rank,
           want.local_group,
           want.chunk,
           want.rank
           ));
    end
    freed = $countones(pb_free_mask);
    if (freed != (want.stored + BLOCK_BEATS - 1) / BLOCK_BEATS) begin
      fail($sformatf("drop freed %0d blocks for %0d stored beats", freed, want.stored));
    end
  endfunction

  // Decisions and credits. credits_held follows the credits the design has
  // counted out, and credits_out those whose return is still to be driven.
  // A descriptor without a credit gets no return.
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_ready <= 1'b0;
      drop_ready <= 1'b1;
      credit_tracker <= 1'b0;
      credit_egress <= 1'b0;
      credits_held = 0;
    end else begin
      if (desc_valid && desc_credited !== (credits_held < CREDITS)) begin
        fail($sformatf("descriptor credited %b with %0d credits held", desc_credited, credits_held
             ));
      end
      if (desc_valid && desc_ready) begin
        descriptors++;
        check_descriptor();
        if (desc_credited) begin
          credits_out++;
          credits_held++;
          if ($urandom_range(3) != 0) begin
            tracker_returns.push_back(cycle + $urandom_range(6) + 1);
          end else begin
            egress_returns.push_back(cycle + $urandom_range(40) + 5);
          end
        end else begin
          uncredited++;
        end
      end
      credits_held = credits_held - credit_tracker - credit_egress;
      if (drop_valid && drop_ready) begin
        drops++;
        check_drop();
      end else if (pb_free_mask != '0 && !(desc_valid && desc_ready)) begin
        fail("blocks freed without a drop or a fault");
      end
      if (drop_valid && !drop_ready) begin
        drop_stall_cycles++;
      end
      drop_ready <= ($urandom_range(99) < drop_ready_percent);

      if (desc_ready_period != 0) begin
        desc_ready <= ((cycle % desc_ready_period) == 0);
      end else begin
        desc_ready <= ($urandom_range(99) < desc_ready_percent);
      end

      credit_tracker <= 1'b0;
      credit_egress  <= 1'b0;
      if (!hold_credits && tracker_returns.size() != 0 && tracker_returns[0] <= cycle) begin
        void'(tracker_returns.pop_front());
        credit_tracker <= 1'b1;
        credits_out--;
      end
      if (!hold_credits && egress_returns.size() != 0 && egress_returns[0] <= cycle) begin
        void'(egress_returns.pop_front());
        credit_egress <= 1'b1;
        credits_out--;
      end
    end
  end

  // Lane reader: reads each accepted packet back, then releases its blocks
  int read_index = 0;
  int read_stage = 0;
  int read_group_pending = 0;
  stored_t reading;
  bit reading_active = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en <= 1'b0;
      free_mask_lane <= '0;
      read_stage = 0;
      reading_active = 1'b0;
    end else begin
      // Read data is registered, so it is compared two edges after the request
      if (read_stage == 1) begin
        for (int way = 0; way < `KAY_PB_WAYS; way++) begin
          int beat_number;
          beat_number = read_group_pending * `KAY_PB_WAYS + way;
          if (beat_number < reading.payload.size()) begin
            if (rd_data[way*DATA_W+:DATA_W] !== reading.payload[beat_number]) begin
              fail($sformatf("payload beat %0d read back wrong", beat_number));
            end
            if (rd_side[way*SIDE_W+:SIDE_W] !== reading.side[beat_number]) begin
              fail($sformatf("side word of beat %0d read back as %h, expected %h", beat_number,
                             rd_side[way*SIDE_W+:SIDE_W], reading.side[beat_number]));
            end
            side_words_read += (reading.side[beat_number] != '0);
          end
        end
        if ((read_group_pending + 1) * `KAY_PB_WAYS >= reading.payload.size()) begin
          release_t item;
          item.mask = '0;
          for (int index = 0; index < reading.block_count; index++) begin
            item.mask[reading.blocks[index]] = 1'b1;
          end
          item.due = cycle + $urandom_range(4);
          if (item.mask != '0) begin
            release_queue.push_back(item);
          end
          reading_active = 1'b0;
        end
      end
      if (read_stage > 0) begin
        read_stage--;
      end

      // Start the next packet
      if (!reading_active && read_queue.size() != 0) begin
        reading = read_queue.pop_front();
        reading_active = 1'b1;
        read_index = 0;
        if (reading.payload.size() == 0) begin
          fail("accepted packet with no stored payload");
          reading_active = 1'b0;
        end
      end

      // Issue one aligned group read
      rd_en <= 1'b0;
      if (reading_active && read_stage == 0) begin
        rd_en <= 1'b1;
        rd_block <= reading.blocks[read_index/(BLOCK_BEATS/`KAY_PB_WAYS)];
        rd_beat <= (read_index % (BLOCK_BEATS / `KAY_PB_WAYS)) * `KAY_PB_WAYS;
        read_group_pending = read_index;
        read_stage = 2;
        read_index++;
      end

      // Release blocks
      free_mask_lane <= '0;
      if (!hold_releases && release_queue.size() != 0 && release_queue[0].due <= cycle) begin
        free_mask_lane <= release_queue.pop_front().mask;
      end
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every sent packet is judged, read back and released
  task automatic drain(input string step, input int limit = 20000);
    int waited;
    waited = 0;
    while ((send_queue.size() != 0 || presenting || expected.size() != 0 ||
            read_queue.size() != 0 || reading_active || release_queue.size() != 0 ||
            free_mask_lane != '0 || (!hold_credits && credits_out != 0)) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "%s: no progress after %0d cycles (%0d beats to send, %0d outcomes due)",
           step,
           limit,
           send_queue.size(),
           expected.size()
           ));
    end
    wait_cycles(4);
  endtask

  task automatic check_idle(input string step);
    if (u_pkt_buffer.free_reg !== {BLOCKS{1'b1}}) begin
      fail($sformatf("%s: blocks still held, free list %b", step, u_pkt_buffer.free_reg));
    end
    if (!hold_credits && u_ingress.credit_reg !== CREDITS) begin
      fail($sformatf("%s: %0d credits after drain", step, u_ingress.credit_reg));
    end
    if (u_ingress.reserved_reg !== 0) begin
      fail($sformatf("%s: %0d entries still reserved", step, u_ingress.reserved_reg));
    end
  endtask

  task automatic apply_reset(input int cycles);
    send_queue.delete();
    flush_driver = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (tready !== 1'b0 && !rst_n) begin
        fail("tready high during reset");
      end
    end
    expected.delete();
    current_packet.delete();
    read_queue.delete();
    release_queue.delete();
    tracker_returns.delete();
    egress_returns.delete();
    credits_out  = 0;
    credits_held = 0;
  endtask

  // A packet presented in the first cycle after reset must be taken then
  task automatic reset_then_packet(input int cycles);
    packet_t packet;
    apply_reset(cycles - 1);
    packet = good_packet(1, 0, LANES * 2);
    send_packet(packet);
    @(posedge clk);
    expected.delete();
    current_packet.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    if (tvalid !== 1'b1 || tready !== 1'b1) begin
      fail($sformatf("first beat after reset not taken (tvalid %b tready %b)", tvalid, tready));
    end
  endtask

  // Step 1: directed drop reasons and their order
  task automatic step_reasons();
    packet_t packet;
    int prior[16];
    prior = reason_seen;

    send_packet(good_packet(1, 0, LANES));

    packet = good_packet(1, 1, LANES * 3);
    packet.user_beat = 2;
    send_packet(packet);

    packet = good_packet(1, 1, LANES);
    packet.user_beat = 0;
    packet.opcode = `KAY_OP_RESULT;
    send_packet(packet);

    packet = good_packet(1, 0, LANES);
    packet.count = 0;
    packet.beats = 1;
    send_packet(packet);

    packet = good_packet(1, 0, LANES);
    packet.count = MAX_COUNT + 1;
    packet.beats = 16;
    send_packet(packet);

    packet = good_packet(1, 0, LANES * 4);
    packet.beats = 3;
    send_packet(packet);

    packet = good_packet(1, 0, LANES * 2 + 5);
    packet.beats = 4;
    packet.keep_beat = 1;
    send_packet(packet);

    packet = good_packet(1, 0, 7);
    packet.beats = 0;
    send_packet(packet);

    packet = good_packet(1, 0, LANES * 2);
    packet.header_keep_bad = 1'b1;
    send_packet(packet);

    packet = good_packet(1, 0, LANES * 3);
    packet.keep_beat = 0;
    send_packet(packet);

    packet = good_packet(1, 0, LANES * 2 + 9);
    packet.keep_beat = 2;
    packet.opcode = `KAY_OP_NACK_BUSY;
    send_packet(packet);

    packet = good_packet(1, 2, LANES);
    packet.opcode = `KAY_OP_RESULT;
    send_packet(packet);

    packet = good_packet(1, 2, LANES);
    packet.opcode = `KAY_OP_NACK_DRAIN;
    packet.group = 3;
    send_packet(packet);

    packet = good_packet(3, 0, LANES);
    packet.format = `KAY_FMT_E5M2;
    send_packet(packet);

    packet = good_packet(1, MAX_MEMBERS, LANES);
    send_packet(packet);

    packet = good_packet(1, 255, LANES);
    send_packet(packet);

    packet = good_packet(1, 4, LANES);
    send_packet(packet);

    packet = good_packet(1, 3, LANES);
    packet.format = `KAY_FMT_E5M2;
    send_packet(packet);

    packet = good_packet(1, 2, LANES);
    packet.format = `KAY_FMT_E5M2;
    send_packet(packet);

    packet = good_packet(2, 0, LANES);
    packet.format = `KAY_FMT_E4M3;
    send_packet(packet);

    send_packet(good_packet(2, 0, LANES * 16));

    packet = good_packet(4, 5, LANES * 4);
    packet.format = `KAY_FMT_FP32;
    packet.beats = 16;
    send_packet(packet);

    packet = good_packet(4, 5, LANES);
    send_packet(packet);

    packet = good_packet(1, 1, LANES * 8);
    packet.format = `KAY_FMT_BF16;
    packet.beats = 16;
    send_packet(packet);

    send_packet(good_packet(1, 2, 1));

    packet = good_packet(1, 0, LANES);
    packet.opcode = 4'd9;
    send_packet(packet);

    drain("reasons");
    check_idle("reasons");
    for (int reason = `KAY_RSN_ERRORED; reason <= `KAY_RSN_FORMAT; reason++) begin
      if (reason_seen[reason] == prior[reason]) begin
        fail($sformatf("reason %0d never seen", reason));
      end
    end
  endtask

  // Step 1b: tree packets through every check of the order
  task automatic step_tree();
    packet_t packet;
    int prior[16];
    int accepted_before;
    int opcodes_before[16];
    int header_only_before;
    prior = reason_seen;
    accepted_before = accepted_total;
    opcodes_before = accepted_opcode;
    header_only_before = header_only_accepted;

    // Accepted: results, NACKs, acknowledgements and partials
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES * 3 + 5);
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, MAX_COUNT / 4);
    packet.flags[`KAY_FLAG_ECC_ERROR] = 1'b1;
    send_packet(packet);
    send_packet(parent_packet(LEAF_GROUP, `KAY_OP_NACK_BUSY, 0));
    send_packet(parent_packet(LEAF_GROUP, `KAY_OP_NACK_ABORT, 0));
    packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_DRAIN, 0);
    packet.count  = 77;
    packet.format = 4'd3;
    send_packet(packet);
    send_packet(parent_packet(DRAIN_LEAF_GROUP, `KAY_OP_RESULT, LANES));
    send_packet(child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0));
    send_packet(child_packet(INTER_GROUP, 4, `KAY_OP_ACK, 0));
    send_packet(child_packet(INTER_GROUP, 5, `KAY_OP_CONTRIB, LANES * 2));
    send_packet(child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, MAX_COUNT / 4));
    send_packet(good_packet(LEAF_GROUP, 1, LANES * 5));
    send_packet(good_packet(INTER_GROUP, 0, LANES));
    send_packet(good_packet(ROOT_GROUP, 0, LANES));
    packet = good_packet(LEAF_GROUP, 0, LANES);
    packet.epoch = ~packet.epoch;
    send_packet(packet);

    // 1 errored
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.user_beat = 1;
    send_packet(packet);
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0);
    packet.user_beat = 0;
    send_packet(packet);

    // 2 length
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0);
    packet.beats = 1;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_BUSY, 0);
    packet.count = LANES;
    packet.beats = 2;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.count = 0;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES * 2);
    packet.beats = 1;
    send_packet(packet);
    packet = child_packet(INTER_GROUP, 4, `KAY_OP_CONTRIB, LANES);
    packet.beats = 0;
    send_packet(packet);

    // 3 keep
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES + 3);
    packet.keep_beat = 4;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_ABORT, 0);
    packet.header_keep_bad = 1'b1;
    send_packet(packet);

    // 4 protocol: status, a reserved code, an acknowledgement from a member
    packet = child_packet(LEAF_GROUP, 0, `KAY_OP_STATUS, 0);
    send_packet(packet);
    packet = good_packet(LEAF_GROUP, 0, LANES);
    packet.opcode = 4'd13;
    send_packet(packet);
    send_packet(child_packet(LEAF_GROUP, 0, `KAY_OP_ACK, 0));
    send_packet(child_packet(ROOT_GROUP, 0, `KAY_OP_ACK, 0));
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0);
    packet.group = 3;
    send_packet(packet);

    // 4 protocol for no uplink map or a freed group, 5 unknown group for the
    // wrong epoch
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.group = UNMAPPED_UPLINK;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_BUSY, 0);
    packet.group = LEAF_GROUP;
    send_packet(packet);
    send_packet(parent_packet(FREE_LEAF_GROUP, `KAY_OP_NACK_ABORT, 0));
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.epoch = packet.epoch + 1;
    send_packet(packet);
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0);
    packet.epoch = packet.epoch ^ 8'h80;
    send_packet(packet);
    packet = child_packet(INTER_GROUP, 5, `KAY_OP_CONTRIB, LANES);
    packet.epoch = 0;
    send_packet(packet);

    // 6 rank: not the uplink rank, not the parent port
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.rank = packet.rank + 1;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_DRAIN, 0);
    packet.rank = 8'd255;
    send_packet(packet);
    send_packet(parent_packet(INTER_GROUP, `KAY_OP_NACK_BUSY, 0));
    send_packet(parent_packet(INTER_GROUP, `KAY_OP_RESULT, LANES));
    send_packet(good_packet(LEAF_GROUP, 2, LANES));

    // 7 format
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.format = `KAY_FMT_E4M3;
    packet.beats  = declared_beats(packet.format, packet.count);
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.format = `KAY_FMT_BF16;
    packet.beats  = declared_beats(packet.format, packet.count);
    send_packet(packet);
    packet = child_packet(INTER_GROUP, 4, `KAY_OP_CONTRIB, LANES);
    packet.format = `KAY_FMT_E5M2;
    packet.beats  = declared_beats(packet.format, packet.count);
    send_packet(packet);
    packet = good_packet(ROOT_GROUP, 0, LANES);
    packet.format = `KAY_FMT_FP32;
    packet.beats  = declared_beats(packet.format, packet.count);
    send_packet(packet);

    drain("tree");
    check_idle("tree");
    for (int reason = `KAY_RSN_ERRORED; reason <= `KAY_RSN_FORMAT; reason++) begin
      if (reason_seen[reason] == prior[reason]) begin
        fail($sformatf("tree packets gave no drop for reason %0d", reason));
      end
    end
    if (accepted_total - accepted_before != 14) begin
      fail($sformatf("%0d tree packets accepted, expected 14", accepted_total - accepted_before));
    end
    if (header_only_accepted - header_only_before != 5) begin
      fail($sformatf(
           "%0d header-only packets accepted, expected 5",
           header_only_accepted - header_only_before
           ));
    end
    if (accepted_opcode[`KAY_OP_RESULT] - opcodes_before[`KAY_OP_RESULT] != 3 ||
        accepted_opcode[`KAY_OP_ACK] - opcodes_before[`KAY_OP_ACK] != 2) begin
      fail("tree results or acknowledgements missing");
    end
  endtask

  // Step 1c: the operator field with the exact flag. Contributions, partials
  // and results must carry their group's operator and exact flag, and NACKs
  // and acknowledgements pass with any code.
  task automatic step_reduce();
    int groups[4] = '{1, LEAF_GROUP, INTER_GROUP, ROOT_GROUP};
    bit [2:0] kept[4];
    packet_t packet;
    int format_before;
    int rank_before;
    int accepted_before;
    int by_operator_before[8];
    int wanted;

    foreach (groups[index]) kept[index] = contexts[groups[index]].reduce;
    foreach (OPERATORS[operator]) begin
      wanted = OPERATORS[operator];
      foreach (groups[index]) contexts[groups[index]].reduce = wanted;
      format_before = reason_seen[`KAY_RSN_FORMAT];
      rank_before = reason_seen[`KAY_RSN_RANK];
      accepted_before = accepted_total;
      by_operator_before = reduce_accepted;

      // Matching wanted: member contribution, partials and a result
      send_packet(good_packet(1, 0, LANES * 2));
      send_packet(child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, LANES));
      send_packet(child_packet(INTER_GROUP, 5, `KAY_OP_CONTRIB, LANES));
      send_packet(parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES + 1));

      // Every other code, 3 and the exact flag on any operator included, is a
      // format drop
      for (int code = 0; code < 8; code++) begin
        if (code == wanted) continue;
        packet = good_packet(1, 0, LANES * 2);
        packet.reduce = code;
        send_packet(packet);
        packet = child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, LANES);
        packet.reduce = code;
        send_packet(packet);
        packet = child_packet(INTER_GROUP, 5, `KAY_OP_CONTRIB, LANES);
        packet.reduce = code;
        send_packet(packet);
        packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES + 1);
        packet.reduce = code;
        send_packet(packet);
      end

      // Header-only packets pass with any code
      for (int code = 0; code < 8; code++) begin
        packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_BUSY, 0);
        packet.reduce = code;
        send_packet(packet);
        packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_ABORT, 0);
        packet.reduce = code;
        send_packet(packet);
        packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_DRAIN, 0);
        packet.reduce = code;
        send_packet(packet);
        packet = child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0);
        packet.reduce = code;
        send_packet(packet);
      end

      // An earlier check keeps its reason
      packet = good_packet(1, 4, LANES);
      packet.reduce = wanted ^ 1;
      send_packet(packet);

      drain("reduce");
      check_idle("reduce");
      if (accepted_total - accepted_before != 36) begin
        fail($sformatf("wanted %0d: %0d packets accepted, expected 36", wanted,
                       accepted_total - accepted_before));
      end
      if (reduce_accepted[wanted] - by_operator_before[wanted] != 36) begin
        fail($sformatf("wanted %0d: %0d descriptors carried it, expected 36", wanted,
                       reduce_accepted[wanted] - by_operator_before[wanted]));
      end
      if (reason_seen[`KAY_RSN_FORMAT] - format_before != 28) begin
        fail($sformatf("wanted %0d: %0d format drops, expected 28", wanted,
                       reason_seen[`KAY_RSN_FORMAT] - format_before));
      end
      if (reason_seen[`KAY_RSN_RANK] - rank_before != 1) begin
        fail($sformatf("wanted %0d: %0d rank drops, expected 1", wanted,
                       reason_seen[`KAY_RSN_RANK] - rank_before));
      end
    end
    foreach (groups[index]) contexts[groups[index]].reduce = kept[index];
  endtask

  // Step 1e: the output format field. Only a result from the parent to an
  // exact group must carry the group's output format.
  task automatic step_exact();
    int groups[4] = '{1, LEAF_GROUP, INTER_GROUP, ROOT_GROUP};
    context_t kept[4];
    packet_t packet;
    int prior[16];
    int accepted_before;
    int results_before;
    int wanted_accepted;
    int wanted_format;

    foreach (groups[index]) kept[index] = contexts[groups[index]];
    foreach (groups[index]) begin
      contexts[groups[index]].reduce = `KAY_REDUCE_EXACT;
      contexts[groups[index]].in_fmt = `KAY_FMT_E5M2;
    end
    prior = reason_seen;
    accepted_before = accepted_total;
    results_before = accepted_opcode[`KAY_OP_RESULT];
    wanted_accepted = 0;
    wanted_format = 0;

    // Results to the exact leaf in each output format, with every code
    for (int out_fmt = `KAY_FMT_E4M3; out_fmt <= `KAY_FMT_FP16; out_fmt++) begin
      contexts[LEAF_GROUP].out_fmt = out_fmt;
      for (int code = 0; code < 8; code++) begin
        packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES + 1);
        packet.out_fmt = code;
        send_packet(packet);
      end
      drain("exact results");
      wanted_accepted += 1;
      wanted_format += 7;
    end

    // Unchecked: NACKs to the exact leaf, partials to exact parents and
    // contributions of members, all with another output format
    contexts[LEAF_GROUP].out_fmt = `KAY_FMT_E5M2;
    for (int code = 0; code < 8; code++) begin
      packet_t unchecked[$];
      if (code == `KAY_FMT_E5M2) continue;
      unchecked = '{
          parent_packet(LEAF_GROUP, `KAY_OP_NACK_BUSY, 0),
          parent_packet(LEAF_GROUP, `KAY_OP_NACK_ABORT, 0),
          parent_packet(LEAF_GROUP, `KAY_OP_NACK_DRAIN, 0),
          child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, LANES),
          child_packet(INTER_GROUP, 4, `KAY_OP_CONTRIB, LANES),
          child_packet(INTER_GROUP, 5, `KAY_OP_ACK, 0),
          good_packet(1, 0, LANES * 2)
      };
      foreach (unchecked[index]) begin
        unchecked[index].out_fmt = code;
        send_packet(unchecked[index]);
      end
      wanted_accepted += unchecked.size();
    end

    // The exact flag alone differs: contribution, partial and result
    packet = good_packet(1, 1, LANES);
    packet.reduce = `KAY_REDUCE_SUM;
    send_packet(packet);
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, LANES);
    packet.reduce = `KAY_REDUCE_SUM;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.reduce = `KAY_REDUCE_SUM;
    send_packet(packet);
    wanted_format += 3;

    // Both the operator and the output format differ, counted once
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.reduce = `KAY_REDUCE_MAX;
    packet.out_fmt = `KAY_FMT_FP32;
    send_packet(packet);
    wanted_format += 1;

    // Earlier checks keep their reasons
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.out_fmt = `KAY_FMT_BF16;
    packet.rank = packet.rank + 1;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.out_fmt = `KAY_FMT_BF16;
    packet.epoch = packet.epoch + 1;
    send_packet(packet);
    drain("exact");
    check_idle("exact");

    // The same results to an ordinary leaf pass with any output format
    contexts[LEAF_GROUP].reduce = `KAY_REDUCE_SUM;
    for (int code = 0; code < 8; code++) begin
      packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES + 1);
      packet.out_fmt = code;
      send_packet(packet);
      wanted_accepted += 1;
    end
    drain("ordinary results");
    check_idle("ordinary results");

    if (accepted_total - accepted_before != wanted_accepted) begin
      fail($sformatf("exact: %0d packets accepted, expected %0d", accepted_total - accepted_before,
                     wanted_accepted));
    end
    if (accepted_opcode[`KAY_OP_RESULT] - results_before != 13) begin
      fail($sformatf("exact: %0d results accepted, expected 13",
                     accepted_opcode[`KAY_OP_RESULT] - results_before));
    end
    if (reason_seen[`KAY_RSN_FORMAT] - prior[`KAY_RSN_FORMAT] != wanted_format) begin
      fail($sformatf("exact: %0d format drops, expected %0d",
                     reason_seen[`KAY_RSN_FORMAT] - prior[`KAY_RSN_FORMAT], wanted_format));
    end
    if (reason_seen[`KAY_RSN_RANK] - prior[`KAY_RSN_RANK] != 1 ||
        reason_seen[`KAY_RSN_UNKNOWN] - prior[`KAY_RSN_UNKNOWN] != 1) begin
      fail("exact: an output format mismatch hid an earlier reason");
    end
    foreach (groups[index]) contexts[groups[index]] = kept[index];
  endtask

  // The owner's contribution to a chunk
  function automatic packet_t owner_packet(input int group, input int chunk, input int count);
    packet_t packet;
    packet = good_packet(group, chunk_owner(contexts[group], chunk), count);
    packet.chunk = chunk;
    return packet;
  endfunction

  // A chunk of the all-gather group whose owner is on this port
  function automatic int local_gather_chunk();
    int chunk;
    do begin
      chunk = $urandom_range(16'hFFFF);
    end while (chunk % GATHER_MEMBERS == GATHER_MEMBERS - 1);
    return chunk;
  endfunction

  // Step 1f: reduce-scatter and all-gather. The header's collective is
  // checked with the operator, an all-gather chunk takes its owner's
  // contribution only, and an all-gather contribution whose payload fails
  // after a clean header beat goes to the tracker as a fault.
  task automatic step_collectives();
    packet_t packet;
    int prior[16];
    int faults_before[16];
    int colls_before[4];
    int accepted_before;
    int uncredited_before;
    int wanted[16];
    int wanted_faults[16];
    int wanted_accepted;
    int chunks[17] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 65531, 65532, 65533, 65534, 65535};
    int owner;
    int other;
    int full_chunk;
    prior = reason_seen;
    faults_before = fault_seen;
    colls_before = coll_accepted;
    accepted_before = accepted_total;
    wanted = '{default: 0};
    wanted_faults = '{default: 0};
    wanted_accepted = 0;

    // Another collective: contributions, partials and results are format
    // drops, and NACKs and acknowledgements pass with any code
    for (int code = 1; code < 4; code++) begin
      packet = good_packet(1, 0, LANES);
      packet.coll = code;
      send_packet(packet);
      packet = child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, LANES);
      packet.coll = code;
      send_packet(packet);
      packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
      packet.coll = code;
      send_packet(packet);
      packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_ABORT, 0);
      packet.coll = code;
      send_packet(packet);
      packet = child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0);
      packet.coll = code;
      send_packet(packet);
    end
    wanted[`KAY_RSN_FORMAT] += 9;
    wanted_accepted += 6;
    for (int code = 0; code < 4; code++) begin
      if (code != `KAY_COLL_GATHER) begin
        packet = owner_packet(GATHER_FULL_GROUP, $urandom_range(16'hFFFF), LANES);
        packet.coll = code;
        send_packet(packet);
        wanted[`KAY_RSN_FORMAT]++;
      end
      if (code != `KAY_COLL_SCATTER) begin
        packet = good_packet(SCATTER_GROUP, code % SCATTER_MEMBERS, LANES);
        packet.coll = code;
        send_packet(packet);
        wanted[`KAY_RSN_FORMAT]++;
      end
    end

    // An earlier check keeps its reason
    packet = good_packet(GATHER_GROUP, GATHER_MEMBERS + 1, LANES);
    packet.coll = `KAY_COLL_ALLREDUCE;
    send_packet(packet);
    wanted[`KAY_RSN_RANK]++;

    // Chunks from zero and up to the wrap. The all-gather owner is accepted
    // alone, and every other member is a rank drop, as is the owner on the
    // other port. Every member of the reduce-scatter group is accepted.
    foreach (chunks[index]) begin
      owner = chunks[index] % GATHER_MEMBERS;
      send_packet(owner_packet(GATHER_GROUP, chunks[index], LANES));
      if (owner == GATHER_MEMBERS - 1) begin
        wanted[`KAY_RSN_RANK]++;
      end else begin
        wanted_accepted++;
      end
      other = (owner + 1 + index % (GATHER_MEMBERS - 1)) % GATHER_MEMBERS;
      packet = good_packet(GATHER_GROUP, other, LANES * 2);
      packet.chunk = chunks[index];
      send_packet(packet);
      wanted[`KAY_RSN_RANK]++;

      send_packet(owner_packet(GATHER_ONE_GROUP, chunks[index], MAX_COUNT));
      full_chunk = (chunks[index] * 7 + 3) % 65536;
      send_packet(owner_packet(GATHER_FULL_GROUP, full_chunk, 33));
      packet = good_packet(GATHER_FULL_GROUP, (full_chunk + 1) % MAX_MEMBERS, 33);
      packet.chunk = full_chunk;
      send_packet(packet);
      wanted_accepted += 2;
      wanted[`KAY_RSN_RANK]++;

      for (int rank = 0; rank < SCATTER_MEMBERS; rank++) begin
        packet = good_packet(SCATTER_GROUP, rank, LANES + rank);
        packet.chunk = chunks[index];
        send_packet(packet);
        wanted_accepted++;
      end
    end
    drain("collectives");
    check_idle("collectives");

    // Faults of the owner's contribution after a clean header beat: tuser on
    // each payload beat, and on a beat after a keep fault
    for (int beat = 1; beat <= 4; beat++) begin
      packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 4);
      packet.user_beat = beat;
      send_packet(packet);
    end
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 3);
    packet.user_beat = 3;
    packet.keep_beat = 1;
    send_packet(packet);
    wanted_faults[`KAY_RSN_ERRORED] += 5;

    // Length: a beat short, a beat long, count 0, count too large, no payload
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 3);
    packet.beats = 2;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 3);
    packet.beats = 4;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES);
    packet.count = 0;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES);
    packet.count = MAX_COUNT + 1;
    packet.beats = 3;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES);
    packet.beats = 0;
    send_packet(packet);
    wanted_faults[`KAY_RSN_LENGTH] += 5;

    // Keep: a full beat, the ragged last beat, the header, an MX scale byte
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 2 + 5);
    packet.keep_beat = 0;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 2 + 5);
    packet.keep_beat = 2;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES);
    packet.header_keep_bad = 1'b1;
    send_packet(packet);
    packet = owner_packet(GATHER_FULL_GROUP, $urandom_range(16'hFFFF), 33);
    packet.scale_keep_miss = 1;
    send_packet(packet);
    wanted_faults[`KAY_RSN_KEEP] += 4;

    // Ordinary drops: tuser on the header beat, a non-owner, the owner on the
    // other port, another collective, a reduce-scatter and an allreduce group
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 2);
    packet.user_beat = 0;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 2);
    packet.user_beat = 0;
    packet.beats = 1;
    send_packet(packet);
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 2);
    packet.rank = (packet.rank + 1) % (GATHER_MEMBERS - 1);
    packet.user_beat = 1;
    send_packet(packet);
    packet = good_packet(SCATTER_GROUP, 1, LANES * 2);
    packet.user_beat = 2;
    send_packet(packet);
    wanted[`KAY_RSN_ERRORED] += 4;
    packet = owner_packet(GATHER_GROUP, GATHER_MEMBERS - 1, LANES);
    packet.beats = 2;
    send_packet(packet);
    packet = good_packet(1, 0, LANES);
    packet.beats = 2;
    send_packet(packet);
    wanted[`KAY_RSN_LENGTH] += 2;
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES);
    packet.coll = `KAY_COLL_SCATTER;
    packet.keep_beat = 0;
    send_packet(packet);
    wanted[`KAY_RSN_KEEP]++;
    drain("collective faults");
    check_idle("collective faults");

    // A fault sent while every credit is out goes without one
    uncredited_before = faults_uncredited;
    hold_credits = 1'b1;
    desc_ready_percent = 100;
    for (int index = 0; index < CREDITS; index++) begin
      send_packet(good_packet(1, index % 3, LANES));
    end
    wanted_accepted += CREDITS;
    packet = owner_packet(GATHER_GROUP, local_gather_chunk(), LANES * 2);
    packet.user_beat = 2;
    send_packet(packet);
    wanted_faults[`KAY_RSN_ERRORED]++;
    drain("uncredited fault");
    if (faults_uncredited - uncredited_before != 1) begin
      fail($sformatf("%0d faults without a credit, expected 1",
                     faults_uncredited - uncredited_before));
    end
    hold_credits = 1'b0;
    desc_ready_percent = 70;
    drain("uncredited fault");
    check_idle("uncredited fault");

    for (int reason = `KAY_RSN_ERRORED; reason <= `KAY_RSN_FORMAT; reason++) begin
      if (reason_seen[reason] - prior[reason] != wanted[reason]) begin
        fail($sformatf("collectives: %0d drops for reason %0d, expected %0d",
                       reason_seen[reason] - prior[reason], reason, wanted[reason]));
      end
      if (fault_seen[reason] - faults_before[reason] != wanted_faults[reason]) begin
        fail($sformatf("collectives: %0d faults for reason %0d, expected %0d",
                       fault_seen[reason] - faults_before[reason], reason, wanted_faults[reason]));
      end
    end
    if (accepted_total - accepted_before != wanted_accepted) begin
      fail($sformatf("collectives: %0d packets accepted, expected %0d",
                     accepted_total - accepted_before, wanted_accepted));
    end
    if (coll_accepted[`KAY_COLL_GATHER] == colls_before[`KAY_COLL_GATHER] ||
        coll_accepted[`KAY_COLL_SCATTER] == colls_before[`KAY_COLL_SCATTER]) begin
      fail("collectives: no all-gather or reduce-scatter descriptor");
    end
  endtask

  // Step 1d: the statistics hold off the drops. Every drop waits, the port
  // stops once its pending entries are full, and no drop is lost.
  task automatic step_drop_stall();
    packet_t packet;
    int drops_before;
    int stalls_before;
    int accepted_before;
    drops_before = drops;
    stalls_before = drop_stall_cycles;
    accepted_before = accepted_total;
    drop_ready_percent = 0;
    for (int index = 0; index < 2 * PENDING + 2; index++) begin
      packet = good_packet(3, 0, LANES);
      send_packet(packet);
    end
    send_packet(good_packet(1, 0, LANES));
    wait_cycles(200);
    if (drops != drops_before) begin
      fail("a drop was taken while drop_ready was low");
    end
    if (!drop_valid) begin
      fail("no drop waiting while drop_ready is low");
    end
    if (send_queue.size() == 0 && !presenting) begin
      fail("the port kept taking packets while its drops waited");
    end
    if (pending != PENDING) begin
      fail($sformatf("%0d packets pending behind held drops, expected %0d", pending, PENDING));
    end

    // A drop taken in the first cycle that drop_ready rises
    drop_ready_percent = 100;
    drain("drop stall");
    check_idle("drop stall");
    if (drops - drops_before != 2 * PENDING + 2) begin
      fail($sformatf("%0d drops after the stall, expected %0d", drops - drops_before, 2 * PENDING + 2));
    end
    if (accepted_total != accepted_before + 1) begin
      fail("packet behind the held drops was not accepted");
    end
    if (drop_stall_cycles == stalls_before) begin
      fail("no cycle with a held drop");
    end

    // Drops taken in a random fraction of cycles, with good packets between
    drop_ready_percent = 30;
    for (int index = 0; index < 60; index++) begin
      if ($urandom_range(1) != 0) begin
        packet = good_packet(3, 0, LANES);
      end else begin
        packet = good_packet(1, index % 3, LANES);
      end
      send_packet(packet);
    end
    drain("drop backpressure");
    check_idle("drop backpressure");
    drop_ready_percent = 100;
  endtask

  // Step 1d: reset while drops are held, then a packet in the first cycle
  task automatic step_reset_held_drop();
    int accepted_before;
    drop_ready_percent = 0;
    for (int index = 0; index < PENDING + 2; index++) begin
      send_packet(parent_packet(LEAF_GROUP, `KAY_OP_NACK_BUSY, 0));
      send_packet(good_packet(3, 0, LANES));
    end
    wait_cycles(60);
    if (!drop_valid) begin
      fail("no drop held before the reset");
    end
    drop_ready_percent = 100;
    accepted_before = accepted_total;
    reset_then_packet(2);
    drain("reset with held drops");
    check_idle("reset with held drops");
    if (accepted_total != accepted_before + 1) begin
      fail("packet after the reset with held drops was not accepted");
    end
  endtask

  // Step 1e: 16-bit and MX packets through the length and keep checks, and
  // the range flag. The outcomes are counted as well as judged one by one.
  task automatic step_formats();
    packet_t packet;
    int prior[16];
    int wanted[16];
    int accepted_before;
    int range_before;
    int side_before;
    int wide_groups[2] = '{BF16_GROUP, FP16_GROUP};
    int mx_groups[2] = '{MX_E4M3_GROUP, MX_E5M2_GROUP};
    int mx_counts[8] = '{1, 31, 32, 33, LANES, LANES + 1, MAX_COUNT - 5, MAX_COUNT};
    prior = reason_seen;
    accepted_before = accepted_total;
    range_before = range_records;
    side_before = side_words_read;
    wanted = '{default: 0};

    // Accepted: 33 beats, a ragged last beat, two beats, one element
    foreach (wide_groups[index]) begin
      send_packet(good_packet(wide_groups[index], 0, MAX_COUNT));
      send_packet(good_packet(wide_groups[index], 1, MAX_COUNT - 1));
      send_packet(good_packet(wide_groups[index], 2, LANES / 2 + 3));
      packet = good_packet(wide_groups[index], 0, 1);
      packet.header_keep_least = 1'b1;
      send_packet(packet);
    end

    // Accepted MX packets, every other one with tkeep on the needed scale bytes only
    foreach (mx_groups[group_index]) begin
      foreach (mx_counts[index]) begin
        packet = good_packet(mx_groups[group_index], index % 3, mx_counts[index]);
        packet.header_keep_least = (index % 2 == 1);
        send_packet(packet);
      end
    end

    // A scale byte past the last block, or in a header-only packet, is not needed
    packet = good_packet(MX_E4M3_GROUP, 0, 33);
    packet.scale_keep_miss = 2;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_NACK_BUSY, 0);
    packet.format = `KAY_FMT_MX_E4M3;
    packet.count = MAX_COUNT;
    packet.scale_keep_miss = 0;
    send_packet(packet);

    // 1 errored: tuser on each beat of a 33-beat packet
    for (int beat = 0; beat <= 32; beat++) begin
      packet = good_packet(wide_groups[beat%2], beat % 3, MAX_COUNT);
      packet.user_beat = beat;
      send_packet(packet);
    end
    wanted[`KAY_RSN_ERRORED] = 33;

    // 2 length: one beat short, one beat long, and ahead of a missing scale byte
    foreach (wide_groups[index]) begin
      packet = good_packet(wide_groups[index], 0, MAX_COUNT);
      packet.beats = 31;
      send_packet(packet);
      packet = good_packet(wide_groups[index], 1, LANES + 1);
      packet.beats = 4;
      send_packet(packet);
    end
    packet = good_packet(MX_E5M2_GROUP, 0, LANES * 3);
    packet.beats = 2;
    packet.scale_keep_miss = 0;
    send_packet(packet);
    wanted[`KAY_RSN_LENGTH] = 5;

    // 3 keep: the last beat of 16-bit packets, and missing scale bytes
    foreach (wide_groups[index]) begin
      packet = good_packet(wide_groups[index], 2, MAX_COUNT - 3);
      packet.keep_beat = packet.beats - 1;
      send_packet(packet);
    end
    foreach (mx_groups[index]) begin
      packet = good_packet(mx_groups[index], 0, MAX_COUNT);
      packet.scale_keep_miss = SCALE_BYTES - 1;
      send_packet(packet);
      packet = good_packet(mx_groups[index], 1, 33);
      packet.header_keep_least = 1'b1;
      packet.scale_keep_miss = 1;
      send_packet(packet);
      packet = good_packet(mx_groups[index], 2, 1);
      packet.scale_keep_miss = 0;
      send_packet(packet);
    end
    wanted[`KAY_RSN_KEEP] = 8;

    // 7 format: another new format, reserved code 7, a 16-bit partial
    packet = good_packet(1, 0, LANES);
    packet.format = `KAY_FMT_MX_E4M3;
    send_packet(packet);
    packet = good_packet(BF16_GROUP, 0, LANES);
    packet.format = `KAY_FMT_FP16;
    send_packet(packet);
    packet = good_packet(MX_E4M3_GROUP, 0, LANES);
    packet.format = `KAY_FMT_MX_E5M2;
    send_packet(packet);
    packet = good_packet(1, 0, LANES + 5);
    packet.format = 4'd7;
    send_packet(packet);
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, LANES);
    packet.format = `KAY_FMT_FP16;
    packet.beats = declared_beats(packet.format, packet.count);
    send_packet(packet);
    wanted[`KAY_RSN_FORMAT] = 5;

    // Range flag of a partial and of a result, ignored in a member's
    // contribution and an acknowledgement
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_CONTRIB, LANES);
    packet.flags[`KAY_FLAG_RANGE] = 1'b1;
    send_packet(packet);
    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES * 2);
    packet.flags[`KAY_FLAG_RANGE] = 1'b1;
    send_packet(packet);
    send_packet(child_packet(INTER_GROUP, 5, `KAY_OP_CONTRIB, LANES));
    packet = good_packet(MX_E4M3_GROUP, 0, LANES);
    packet.flags[`KAY_FLAG_RANGE] = 1'b1;
    send_packet(packet);
    packet = child_packet(ROOT_GROUP, 1, `KAY_OP_ACK, 0);
    packet.flags[`KAY_FLAG_RANGE] = 1'b1;
    send_packet(packet);

    drain("formats");
    check_idle("formats");
    for (int reason = `KAY_RSN_ERRORED; reason <= `KAY_RSN_FORMAT; reason++) begin
      if (reason_seen[reason] - prior[reason] != wanted[reason]) begin
        fail($sformatf("formats: %0d drops for reason %0d, expected %0d",
                       reason_seen[reason] - prior[reason], reason, wanted[reason]));
      end
    end
    if (accepted_total - accepted_before != 31) begin
      fail($sformatf("formats: %0d packets accepted, expected 31", accepted_total - accepted_before));
    end
    if (range_records - range_before != 2) begin
      fail($sformatf("formats: %0d records with the range flag, expected 2",
                     range_records - range_before));
    end
    if (side_words_read == side_before) begin
      fail("formats: no scale bytes read back from the side column");
    end
  endtask

  // Step 2a: reserved opcodes meet no length condition, so they are dropped
  // as protocol with any count and any number of payload beats. The status
  // opcode is header-only and keeps the length rule.
  task automatic step_reserved();
    packet_t packet;
    int prior[16];
    int wanted[16];
    prior  = reason_seen;
    wanted = '{default: 0};

    for (int opcode = `KAY_OP_STATUS + 1; opcode <= 15; opcode++) begin
      // Header only, with tkeep on the header bytes alone
      packet = good_packet(1, 0, 0);
      packet.opcode = opcode;
      packet.beats = 0;
      packet.header_keep_least = 1'b1;
      send_packet(packet);
      packet.count = $urandom_range(MAX_COUNT - 1) + 1;
      send_packet(packet);
      packet.count = MAX_COUNT + $urandom_range(100) + 1;
      send_packet(packet);
      packet.format = ($urandom_range(1) != 0) ? `KAY_FMT_MX_E4M3 : `KAY_FMT_MX_E5M2;
      packet.count = LANES;
      packet.scale_keep_miss = 0;
      send_packet(packet);

      // Payload beats against count 0, an exact count, and short and long ones
      packet = good_packet(1, 0, 0);
      packet.opcode = opcode;
      packet.beats = 1;
      send_packet(packet);
      packet = good_packet(1, 0, LANES * 2 + 5);
      packet.opcode = opcode;
      send_packet(packet);
      packet.beats = 1;
      send_packet(packet);
      packet = good_packet(1, 0, LANES);
      packet.opcode = opcode;
      packet.beats = 3;
      send_packet(packet);
      wanted[`KAY_RSN_PROTOCOL] += 8;
    end

    // Status: protocol on its header alone, length with a payload beat
    packet = good_packet(1, 0, 5);
    packet.opcode = `KAY_OP_STATUS;
    packet.beats = 0;
    send_packet(packet);
    wanted[`KAY_RSN_PROTOCOL]++;
    packet.beats = 1;
    send_packet(packet);
    wanted[`KAY_RSN_LENGTH]++;

    // A contribution that ends on its header stays a length drop
    packet = good_packet(1, 0, 0);
    packet.beats = 0;
    packet.header_keep_least = 1'b1;
    send_packet(packet);
    wanted[`KAY_RSN_LENGTH]++;

    drain("reserved");
    check_idle("reserved");
    for (int reason = `KAY_RSN_ERRORED; reason <= `KAY_RSN_FORMAT; reason++) begin
      if (reason_seen[reason] - prior[reason] != wanted[reason]) begin
        fail($sformatf("reserved: %0d drops for reason %0d, expected %0d",
                       reason_seen[reason] - prior[reason], reason, wanted[reason]));
      end
    end
  endtask

  // Step 2: the first packet's tlast is lost, so both merge into one drop
  task automatic step_lost_last();
    packet_t packet;
    int length_before;
    int accepted_before;
    length_before = reason_seen[`KAY_RSN_LENGTH];
    accepted_before = accepted_total;

    packet = good_packet(4, 5, MAX_COUNT);
    packet.format = `KAY_FMT_FP32;
    packet.beats = 64;
    packet.no_last = 1'b1;
    send_packet(packet);
    packet.no_last = 1'b0;
    packet.chunk++;
    send_packet(packet);
    send_packet(good_packet(1, 0, LANES * 16));

    drain("lost tlast");
    check_idle("lost tlast");
    if (reason_seen[`KAY_RSN_LENGTH] != length_before + 1) begin
      fail($sformatf(
           "lost tlast gave %0d length drops", reason_seen[`KAY_RSN_LENGTH] - length_before));
    end
    if (accepted_total != accepted_before + 1) begin
      fail("packet after the lost tlast was not accepted");
    end
  endtask

  // Step 3: back-to-back 17-beat fp8 and MX packets must stream without a bubble
  task automatic step_full_rate();
    int stalls_before;
    int accepted_before;
    int packets;
    packets = 48;
    accepted_before = accepted_total;
    // One descriptor and one lookup slot in eight cycles, as with eight busy ports
    desc_ready_period = 8;
    lookup_ready_period = 4;
    other_enable = 1'b1;
    wait_cycles(2);
    stalls_before = stall_cycles;
    for (int index = 0; index < packets; index++) begin
      int group;
      group = (index % 2 == 0) ? 1 : MX_E4M3_GROUP + (index / 2) % 2;
      send_packet(good_packet(group, index % 3, MAX_COUNT));
    end
    while (send_queue.size() != 0) begin
      @(posedge clk);
    end
    if (stall_cycles != stalls_before) begin
      fail($sformatf("full-rate stream stalled %0d cycles", stall_cycles - stalls_before));
    end
    drain("full rate");
    check_idle("full rate");
    if (accepted_total != accepted_before + packets) begin
      fail($sformatf("full rate accepted %0d of %0d", accepted_total - accepted_before, packets));
    end
    desc_ready_period   = 0;
    lookup_ready_period = 0;
  endtask

  // Step 4: short packets back to back must not deadlock
  task automatic step_short();
    int accepted_before;
    accepted_before = accepted_total;
    for (int index = 0; index < 80; index++) begin
      send_packet(good_packet(1, index % 3, $urandom_range(LANES - 1) + 1));
    end
    drain("short packets");
    check_idle("short packets");
    if (accepted_total != accepted_before + 80) begin
      fail("short packets were not all accepted");
    end
  endtask

  // Step 5: credits run out and the descriptors keep flowing without one
  task automatic step_credits();
    int prior;
    int prior_uncredited;
    int total;
    total = 2 * CREDITS + PENDING + 2;
    hold_credits = 1'b1;
    desc_ready_percent = 100;
    prior = descriptors;
    prior_uncredited = uncredited;
    for (int index = 0; index < total; index++) begin
      send_packet(good_packet(1, 0, LANES));
    end
    wait_cycles(200);
    if (descriptors - prior != total) begin
      fail($sformatf(
           "%0d of %0d descriptors passed with the credits held", descriptors - prior, total));
    end
    if (uncredited - prior_uncredited != total - CREDITS) begin
      fail($sformatf(
           "%0d descriptors without a credit, expected %0d",
           uncredited - prior_uncredited,
           total - CREDITS
           ));
    end
    if (u_ingress.credit_reg != 0 || desc_valid) begin
      fail($sformatf("%0d credits left, descriptor valid %b", u_ingress.credit_reg, desc_valid));
    end
    if (send_queue.size() != 0 || presenting) begin
      fail("tready held low while the credits are out");
    end

    // Without a credit the tracker side still takes its time
    desc_ready_percent = 30;
    prior = descriptors;
    for (int index = 0; index < CREDITS; index++) begin
      send_packet(good_packet(1, 1, LANES));
    end
    drain("uncredited");
    if (descriptors - prior != CREDITS || u_ingress.credit_reg != 0) begin
      fail("descriptors without a credit were lost or took one");
    end

    hold_credits = 1'b0;
    desc_ready_percent = 70;
    drain("credits");
    check_idle("credits");
  endtask

  // Step 6: with no free block, ready falls exactly where a block is needed
  int stall_position = -1;

  task automatic step_blocks();
    packet_t packet;
    hold_releases = 1'b1;
    for (int index = 0; index < BLOCKS - 2; index++) begin
      send_packet(good_packet(1, 0, MAX_COUNT));
    end
    packet = good_packet(4, 5, MAX_COUNT);
    packet.format = `KAY_FMT_FP32;
    packet.beats = declared_beats(packet.format, packet.count);
    send_packet(packet);
    wait_cycles(300);
    if (!(tvalid && !tready)) begin
      fail("tready high with no block for the next beat");
    end
    if (current_packet.size() != 1 + 2 * BLOCK_BEATS) begin
      fail($sformatf(
           "stalled after %0d beats of the packet, expected %0d",
           current_packet.size(),
           1 + 2 * BLOCK_BEATS
           ));
    end
    if (pb_alloc_avail) begin
      fail("stalled with a free block");
    end
    hold_releases = 1'b0;
    drain("blocks");
    check_idle("blocks");

    // Beats past the declared length, and payload of a bad count, need no block
    hold_releases = 1'b1;
    for (int index = 0; index < BLOCKS; index++) begin
      send_packet(good_packet(1, 1, MAX_COUNT));
    end
    packet = good_packet(1, 1, 0);
    packet.beats = 3;
    send_packet(packet);
    packet = good_packet(1, 1, MAX_COUNT + 1);
    packet.beats = 17;
    send_packet(packet);
    wait_cycles(300);
    if (send_queue.size() != 0 || presenting) begin
      fail("beats that need no block were held back");
    end
    hold_releases = 1'b0;
    drain("blocks");

    hold_releases = 1'b1;
    for (int index = 0; index < BLOCKS - 1; index++) begin
      send_packet(good_packet(1, 1, MAX_COUNT));
    end
    packet = good_packet(1, 1, MAX_COUNT);
    packet.beats = BLOCK_BEATS + 3;
    send_packet(packet);
    packet = good_packet(1, 1, LANES);
    send_packet(packet);
    wait_cycles(300);
    if (send_queue.size() != 0 || presenting) begin
      fail("extra beats after a full block were held back");
    end
    hold_releases = 1'b0;
    drain("blocks");
    check_idle("blocks");
  endtask

  // Step 7: random traffic with faults, gaps and backpressure
  task automatic step_random(input int packets);
    for (int index = 0; index < packets; index++) begin
      packet_t packet;
      int group;
      int rank;
      group = $urandom_range(LAST_FIXED_GROUP);
      rank = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(MAX_MEMBERS - 1);
      packet = good_packet(group, rank, $urandom_range(MAX_COUNT - 1) + 1);
      if (contexts[group].coll == `KAY_COLL_GATHER && $urandom_range(1) != 0) begin
        packet.rank = chunk_owner(contexts[group], packet.chunk);
      end
      case ($urandom_range(7))
        0: begin
          int tree_groups[4] = '{LEAF_GROUP, INTER_GROUP, DRAIN_LEAF_GROUP, FREE_LEAF_GROUP};
          packet = parent_packet(tree_groups[$urandom_range(3)], $urandom_range(1, 4),
                                 $urandom_range(MAX_COUNT / 4 - 1) + 1);
        end
        1: begin
          int tree_groups[2] = '{ROOT_GROUP, INTER_GROUP};
          packet = child_packet(tree_groups[$urandom_range(1)], $urandom_range(6),
                                ($urandom_range(1) != 0) ? `KAY_OP_ACK : `KAY_OP_CONTRIB,
                                $urandom_range(MAX_COUNT / 4 - 1) + 1);
        end
        default: ;
      endcase
      if ($urandom_range(15) == 0) begin
        packet.epoch = $urandom;
      end
      packet.flags[`KAY_FLAG_RANGE] = ($urandom_range(3) == 0);
      packet.random_gaps = 1'b1;
      case ($urandom_range(
          19
      ))
        0: packet.user_beat = $urandom_range(packet.beats);
        1: packet.header_keep_bad = 1'b1;
        2: packet.keep_beat = $urandom_range(packet.beats);
        3: packet.beats = packet.beats + $urandom_range(3) + 1;
        4: packet.beats = $urandom_range(packet.beats);
        5: packet.opcode = $urandom_range(15);
        6: packet.format = $urandom_range(7);
        7: begin
          packet.format = `KAY_FMT_FP32;
          packet.count  = $urandom_range(MAX_COUNT / 4) + 1;
          packet.beats  = declared_beats(packet.format, packet.count);
        end
        8: begin
          packet.format = ($urandom_range(1) != 0) ? `KAY_FMT_BF16 : `KAY_FMT_FP16;
          packet.count  = $urandom_range(MAX_COUNT - 1) + 1;
          packet.beats  = declared_beats(packet.format, packet.count);
        end
        9: packet.count = ($urandom_range(1) != 0) ? 0 : MAX_COUNT + $urandom_range(100) + 1;
        10: packet.no_last = ($urandom_range(3) == 0);
        11: packet.reduce = $urandom_range(7);
        12: begin
          packet.format = ($urandom_range(1) != 0) ? `KAY_FMT_MX_E4M3 : `KAY_FMT_MX_E5M2;
          packet.beats  = declared_beats(packet.format, packet.count);
        end
        13: packet.scale_keep_miss = $urandom_range(SCALE_BYTES - 1);
        14: packet.header_keep_least = 1'b1;
        15: packet.out_fmt = $urandom_range(7);
        16: packet.coll = $urandom_range(3);
        default: ;
      endcase
      // The last packet must end, or the drain waits on a packet still open
      if (index == packets - 1) begin
        packet.no_last = 1'b0;
      end
      send_packet(packet);
    end
    drain("random", 200000);
    check_idle("random");
  endtask

  // Step 8: reset in mid-packet, then a packet in the first cycle after it
  task automatic step_reset();
    packet_t packet;
    int accepted_before;
    packet = good_packet(1, 0, MAX_COUNT);
    send_packet(packet);
    send_packet(packet);
    wait_cycles(25);
    if (current_packet.size() == 0) begin
      fail("reset step did not reach mid-packet");
    end
    accepted_before = accepted_total;
    reset_then_packet(3);
    drain("reset");
    check_idle("reset");
    if (accepted_total != accepted_before + 1) begin
      fail("packet after reset was not accepted");
    end
  endtask

  // Step 9: the second tree. A child engine's packets on the second port of
  // its port, the parent's on the second parent port, and the held flag and
  // link generation passed on from every header.
  task automatic step_links();
    packet_t packet;
    int rank_before;
    int links_before;
    int second_before;
    int accepted_before;
    rank_before = reason_seen[`KAY_RSN_RANK];
    links_before = links_accepted;
    second_before = second_parent_accepted;
    accepted_before = accepted_total;

    packet = child_packet(ALT_ROOT_GROUP, 2, `KAY_OP_CONTRIB, LANES * 2);
    packet.link_gen = 2'd3;
    send_packet(packet);
    packet = child_packet(ALT_ROOT_GROUP, 2, `KAY_OP_ACK, 0);
    packet.held = 1'b1;
    packet.link_gen = 2'd1;
    send_packet(packet);
    send_packet(good_packet(ALT_ROOT_GROUP, 0, LANES));

    packet = parent_packet(SECOND_LEAF_GROUP, `KAY_OP_RESULT, LANES + 1);
    packet.link_gen = 2'd2;
    send_packet(packet);
    packet = parent_packet(SECOND_LEAF_GROUP, `KAY_OP_NACK_ABORT, 0);
    packet.held = 1'b1;
    send_packet(packet);
    send_packet(parent_packet(SECOND_OFF_GROUP, `KAY_OP_RESULT, LANES));
    send_packet(parent_packet(SECOND_ELSE_GROUP, `KAY_OP_NACK_BUSY, 0));

    packet = parent_packet(LEAF_GROUP, `KAY_OP_RESULT, LANES);
    packet.held = 1'b1;
    packet.link_gen = 2'd3;
    send_packet(packet);
    packet = good_packet(1, 0, LANES);
    packet.held = 1'b1;
    packet.link_gen = 2'd2;
    send_packet(packet);

    drain("links");
    check_idle("links");
    if (accepted_total - accepted_before != 6) begin
      fail($sformatf("%0d second tree packets accepted, expected 6",
                     accepted_total - accepted_before));
    end
    if (reason_seen[`KAY_RSN_RANK] - rank_before != 3) begin
      fail($sformatf("%0d second tree rank drops, expected 3",
                     reason_seen[`KAY_RSN_RANK] - rank_before));
    end
    if (links_accepted - links_before != 2 || second_parent_accepted - second_before != 2) begin
      fail("packets on a second port not passed as such");
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    build_table();
    reset_then_packet(4);
    drain("first packet");

    step_reasons();
    step_tree();
    step_reduce();
    step_exact();
    step_collectives();
    step_drop_stall();
    step_reset_held_drop();
    step_formats();
    step_reserved();
    step_lost_last();
    step_full_rate();
    step_short();
    step_credits();
    step_blocks();
    lookup_ready_percent = 80;
    other_enable = 1'b1;
    drop_ready_percent = 60;
    step_random(1500);
    drop_ready_percent = 100;
    step_reset();
    other_enable = 1'b0;
    lookup_ready_percent = 100;
    step_random(300);
    step_links();

    $display("packets judged %0d, accepted %0d, dropped %0d, beats %0d", descriptors + drops,
             accepted_total, drops, beats_accepted);
    for (int reason = `KAY_RSN_ERRORED; reason <= `KAY_RSN_FORMAT; reason++) begin
      $display("  reason %0d: %0d drops, %0d faults", reason, reason_seen[reason],
               fault_seen[reason]);
    end
    $display("  accepted by collective: %0d allreduce, %0d reduce-scatter, %0d all-gather",
             coll_accepted[`KAY_COLL_ALLREDUCE], coll_accepted[`KAY_COLL_SCATTER],
             coll_accepted[`KAY_COLL_GATHER]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

endmodule
