// ============================================================================
// kay_chunk_tracker.v
// Chunk tracker: event arbitration and decision pipeline
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_chunk_tracker #(
    parameter PORTS       = 8,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Descriptors
    input  wire [                PORTS-1:0] desc_valid,
    output wire [                PORTS-1:0] desc_ready,
    input  wire [              PORTS*4-1:0] desc_opcode,
    input  wire [   PORTS*`KAY_GROUP_W-1:0] desc_group,
    input  wire [   PORTS*`KAY_CHUNK_W-1:0] desc_chunk,
    input  wire [    PORTS*`KAY_RANK_W-1:0] desc_rank,
    input  wire [   PORTS*`KAY_COUNT_W-1:0] desc_count,
    input  wire [     PORTS*`KAY_GEN_W-1:0] desc_generation,
    input  wire [    PORTS*MAX_MEMBERS-1:0] desc_members,
    input  wire [   PORTS*`KAY_QUOTA_W-1:0] desc_quota,
    input  wire [ PORTS*`KAY_TIMEOUT_W-1:0] desc_timeout,
    input  wire [     PORTS*`KAY_FMT_W-1:0] desc_out_fmt,
    input  wire [   PORTS*`KAY_SCALE_W-1:0] desc_out_scale,
    input  wire [                PORTS-1:0] desc_sat_policy,
    input  wire [                PORTS-1:0] desc_credited,
    input  wire [   PORTS*`KAY_GROUP_W-1:0] desc_wire_group,
    input  wire [   PORTS*`KAY_EPOCH_W-1:0] desc_epoch,
    input  wire [  PORTS*`KAY_REDUCE_W-1:0] desc_reduce,
    input  wire [    PORTS*`KAY_COLL_W-1:0] desc_coll,
    input  wire [    PORTS*`KAY_RANK_W-1:0] desc_owner,
    input  wire [  PORTS*`KAY_REASON_W-1:0] desc_fault,
    input  wire [                PORTS-1:0] desc_child,
    input  wire [                PORTS-1:0] desc_ecc_flag,
    input  wire [              PORTS*2-1:0] desc_role,
    input  wire [    PORTS*MAX_MEMBERS-1:0] desc_children,
    input  wire [ PORTS*`KAY_TIMEOUT_W-1:0] desc_ptimeout,
    input  wire [   PORTS*`KAY_RETRY_W-1:0] desc_retry_limit,
    input  wire [   PORTS*`KAY_DELAY_W-1:0] desc_retry_delay,
    input  wire [    PORTS*`KAY_PORT_W-1:0] desc_parent_port,
    input  wire [    PORTS*`KAY_PORT_W-1:0] desc_parent2_port,
    input  wire [                PORTS-1:0] desc_parent2_en,
    input  wire [                PORTS-1:0] desc_held,
    input  wire [PORTS*`KAY_LINK_GEN_W-1:0] desc_link_gen,
    input  wire [                PORTS-1:0] desc_link,
    input  wire [    PORTS*`KAY_PORT_W-1:0] desc_link_port,
    // Current uplink of every group
    input  wire [          `KAY_GROUPS-1:0] link_current,
    // Control requests
    input  wire                             ctl_valid,
    output wire                             ctl_ready,
    input  wire                             ctl_op,
    input  wire [         `KAY_GROUP_W-1:0] ctl_group,
    input  wire [           `KAY_GEN_W-1:0] ctl_generation,
    input  wire [         `KAY_CHUNK_W-1:0] ctl_base,
    output wire                             ctl_done_valid,
    output wire [         `KAY_GROUP_W-1:0] ctl_done_group,
    output wire                             freed_valid,
    output wire [         `KAY_GROUP_W-1:0] freed_group,
    // Abort requests
    input  wire                             abreq_valid,
    output wire                             abreq_ready,
    input  wire [          `KAY_SLOT_W-1:0] abreq_slot,
    input  wire [         `KAY_ALLOC_W-1:0] abreq_alloc,
    input  wire                             abreq_force,
    // Free requests
    input  wire                             free_valid,
    output wire                             free_ready,
    input  wire [          `KAY_SLOT_W-1:0] free_slot,
    input  wire [         `KAY_ALLOC_W-1:0] free_alloc,
    input  wire                             free_completed,
    // Slot phases from completion
    input  wire                             phase_valid,
    input  wire [          `KAY_SLOT_W-1:0] phase_slot,
    input  wire [         `KAY_ALLOC_W-1:0] phase_alloc,
    input  wire [                      1:0] phase_state,
    // Decisions
    output wire                             dec_valid,
    output wire [          `KAY_PORT_W-1:0] dec_port,
    output wire [        `KAY_REASON_W-1:0] dec_outcome,
    output wire [          `KAY_SLOT_W-1:0] dec_slot,
    output wire [         `KAY_ALLOC_W-1:0] dec_alloc,
    output wire [         `KAY_GROUP_W-1:0] dec_group,
    output wire [         `KAY_CHUNK_W-1:0] dec_chunk,
    output wire [          `KAY_RANK_W-1:0] dec_rank,
    output wire                             dec_credited,
    output wire [                      3:0] dec_opcode,
    output wire [         `KAY_GROUP_W-1:0] dec_wire_group,
    output wire [         `KAY_EPOCH_W-1:0] dec_epoch,
    output wire [        `KAY_REDUCE_W-1:0] dec_reduce,
    output wire [          `KAY_COLL_W-1:0] dec_coll,
    output wire                             dec_fault,
    output wire                             dec_ecc_flag,
    output wire                             dec_held,
    output wire                             dec_ack_mirror,
    output wire                             dec_ack_moved,
    output wire [          `KAY_PORT_W-1:0] dec_ack_port,
    // Allocations
    output wire                             alloc_valid,
    output wire [          `KAY_SLOT_W-1:0] alloc_slot,
    output wire [         `KAY_ALLOC_W-1:0] alloc_alloc,
    output wire [         `KAY_GROUP_W-1:0] alloc_group,
    output wire [         `KAY_CHUNK_W-1:0] alloc_chunk,
    output wire [         `KAY_COUNT_W-1:0] alloc_count,
    output wire [       `KAY_TIMEOUT_W-1:0] alloc_timeout,
    output wire [           `KAY_FMT_W-1:0] alloc_out_fmt,
    output wire [         `KAY_SCALE_W-1:0] alloc_out_scale,
    output wire                             alloc_sat_policy,
    output wire [                      1:0] alloc_role,
    output wire [          MAX_MEMBERS-1:0] alloc_children,
    output wire [       `KAY_TIMEOUT_W-1:0] alloc_ptimeout,
    output wire [         `KAY_RETRY_W-1:0] alloc_retry_limit,
    output wire [         `KAY_DELAY_W-1:0] alloc_retry_delay,
    output wire [          `KAY_RANK_W-1:0] alloc_owner,
    output wire [          `KAY_PORT_W-1:0] alloc_parent_port,
    output wire [          `KAY_PORT_W-1:0] alloc_parent2_port,
    output wire                             alloc_parent2_en,
    // Last member accepted
    output wire                             full_valid,
    output wire [          `KAY_SLOT_W-1:0] full_slot,
    output wire [         `KAY_ALLOC_W-1:0] full_alloc,
    // Aborts applied
    output wire                             abort_valid,
    output wire [          `KAY_SLOT_W-1:0] abort_slot,
    output wire [         `KAY_ALLOC_W-1:0] abort_alloc,
    output wire [          MAX_MEMBERS-1:0] abort_ranks,
    // Port bits of the second tree
    output wire                             pbit_wr_valid,
    output wire [         `KAY_GROUP_W-1:0] pbit_wr_group,
    output wire [                PORTS-1:0] pbit_wr_bits,
    output wire [PORTS*`KAY_LINK_GEN_W-1:0] pbit_wr_gens
);

  localparam PORT_W = `KAY_PORT_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam RANK_W = `KAY_RANK_W;
  localparam COUNT_W = `KAY_COUNT_W;
  localparam GEN_W = `KAY_GEN_W;
  localparam QUOTA_W = `KAY_QUOTA_W;
  localparam TIMEOUT_W = `KAY_TIMEOUT_W;
  localparam SCALE_W = `KAY_SCALE_W;
  localparam SLOT_W = `KAY_SLOT_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam WINDOW = `KAY_WINDOW;
  localparam SLOTS_W = `KAY_MEMBERS_W;
  localparam EPOCH_W = `KAY_EPOCH_W;
  localparam RETRY_W = `KAY_RETRY_W;
  localparam DELAY_W = `KAY_DELAY_W;
  localparam REDUCE_W = `KAY_REDUCE_W;
  localparam COLL_W = `KAY_COLL_W;
  localparam REASON_W = `KAY_REASON_W;
  localparam LINK_GEN_W = `KAY_LINK_GEN_W;

  // Tree fields, operator, collective, owner, fault and second tree fields,
  // carried as one word from the pick to the outputs
  localparam TREE_DELAY_LSB = 0;
  localparam TREE_RETRY_LSB = TREE_DELAY_LSB + DELAY_W;
  localparam TREE_PTIMEOUT_LSB = TREE_RETRY_LSB + RETRY_W;
  localparam TREE_CHILDREN_LSB = TREE_PTIMEOUT_LSB + TIMEOUT_W;
  localparam TREE_ROLE_LSB = TREE_CHILDREN_LSB + MAX_MEMBERS;
  localparam TREE_ECC_LSB = TREE_ROLE_LSB + 2;
  localparam TREE_CHILD_LSB = TREE_ECC_LSB + 1;
  localparam TREE_EPOCH_LSB = TREE_CHILD_LSB + 1;
  localparam TREE_REDUCE_LSB = TREE_EPOCH_LSB + EPOCH_W;
  localparam TREE_WIRE_LSB = TREE_REDUCE_LSB + REDUCE_W;
  localparam TREE_COLL_LSB = TREE_WIRE_LSB + GROUP_W;
  localparam TREE_OWNER_LSB = TREE_COLL_LSB + COLL_W;
  localparam TREE_FAULT_LSB = TREE_OWNER_LSB + RANK_W;
  localparam TREE_FLAG_LSB = TREE_FAULT_LSB + REASON_W;
  localparam TREE_PARENT_LSB = TREE_FLAG_LSB + 1;
  localparam TREE_PARENT2_LSB = TREE_PARENT_LSB + PORT_W;
  localparam TREE_PARENT2_EN_LSB = TREE_PARENT2_LSB + PORT_W;
  localparam TREE_HELD_LSB = TREE_PARENT2_EN_LSB + 1;
  localparam TREE_LINK_GEN_LSB = TREE_HELD_LSB + 1;
  localparam TREE_LINK_LSB = TREE_LINK_GEN_LSB + LINK_GEN_W;
  localparam TREE_LINK_PORT_LSB = TREE_LINK_LSB + 1;
  localparam TREE_W = TREE_LINK_PORT_LSB + PORT_W;

  // Event kinds
  localparam [1:0] EV_DESC = 2'd0;
  localparam [1:0] EV_CTL = 2'd1;
  localparam [1:0] EV_ABORT = 2'd2;
  localparam [1:0] EV_FREE = 2'd3;

  // Internal requesters
  localparam REQ_CTL = 0;
  localparam REQ_ABORT = 1;
  localparam REQ_FREE = 2;
  localparam REQUESTERS = 3;

  integer p;

  // ==========================================================================
  // Abort ordering
  // ==========================================================================
  // An abort request first notes the ports whose waiting descriptor names its
  // chunk, and waits until each of them has been served. A last member that
  // arrives with a timeout therefore completes its chunk.

  wire [GROUP_W-1:0] abort_key_group;
  wire [CHUNK_W-1:0] abort_key_chunk;
  reg [PORTS-1:0] abort_key_match;

  always @* begin
    for (p = 0; p < PORTS; p = p + 1) begin
      abort_key_match[p] = desc_valid[p] &&
                           (desc_group[p*GROUP_W+:GROUP_W] == abort_key_group) &&
                           (desc_chunk[p*CHUNK_W+:CHUNK_W] == abort_key_chunk);
    end
  end

  reg abreq_seen_reg;
  reg [PORTS-1:0] abreq_wait_reg;

  wire [PORTS-1:0] abreq_wait = abreq_seen_reg ? abreq_wait_reg : abort_key_match;
  wire abreq_eligible = abreq_valid && abreq_seen_reg && !(|abreq_wait_reg);
  wire abreq_blocked = abreq_valid && abreq_seen_reg && (|abreq_wait_reg);

  // ==========================================================================
  // Stage 0: arbitration
  // ==========================================================================

  wire [PORTS-1:0] desc_grant;
  wire [REQUESTERS-1:0] int_request;
  wire [REQUESTERS-1:0] int_grant;

  assign int_request[REQ_CTL]   = ctl_valid;
  assign int_request[REQ_ABORT] = abreq_eligible;
  assign int_request[REQ_FREE]  = free_valid;

  wire any_desc = |desc_valid;
  wire any_int = |int_request;

  // The classes alternate while both wait. Descriptors go first while an abort
  // waits for one of them. Nothing is taken while the reset is low.
  reg  prefer_int_reg;

  wire take_int = rst_n && any_int && (!any_desc || (prefer_int_reg && !abreq_blocked));
  wire take_desc = rst_n && any_desc && !take_int;

  kay_rr_arb #(
      .N(PORTS)
  ) u_desc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(desc_valid),
      .advance(take_desc),
      .grant  (desc_grant)
  );

  kay_rr_arb #(
      .N(REQUESTERS)
  ) u_int_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(int_request),
      .advance(take_int),
      .grant  (int_grant)
  );

  wire [PORTS-1:0] desc_taken = desc_grant & {PORTS{take_desc}};

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_int_reg <= 1'b0;
      abreq_seen_reg <= 1'b0;
      abreq_wait_reg <= {PORTS{1'b0}};
    end else begin
      if (take_desc) begin
        prefer_int_reg <= 1'b1;
      end else if (take_int) begin
        prefer_int_reg <= 1'b0;
      end
      abreq_seen_reg <= abreq_valid && !abreq_ready;
      abreq_wait_reg <= abreq_wait & ~desc_taken;
    end
  end


  assign desc_ready  = desc_taken;
  assign ctl_ready   = take_int && int_grant[REQ_CTL];
  assign abreq_ready = take_int && int_grant[REQ_ABORT];
  assign free_ready  = take_int && int_grant[REQ_FREE];

  // Descriptor fields of the granted port
  reg [PORT_W-1:0] pick_port;
  reg [3:0] pick_opcode;
  reg [GROUP_W-1:0] pick_group;
  reg [CHUNK_W-1:0] pick_chunk;
  reg [RANK_W-1:0] pick_rank;
  reg [COUNT_W-1:0] pick_count;
  reg [GEN_W-1:0] pick_generation;
  reg [MAX_MEMBERS-1:0] pick_members;
  reg [QUOTA_W-1:0] pick_quota;
  reg [TIMEOUT_W-1:0] pick_timeout;
  reg [`KAY_FMT_W-1:0] pick_out_fmt;
  reg [SCALE_W-1:0] pick_out_scale;
  reg pick_sat_policy;
  reg pick_credited;

  always @* begin
    pick_port       = {PORT_W{1'b0}};
    pick_opcode     = 4'd0;
    pick_group      = {GROUP_W{1'b0}};
    pick_chunk      = {CHUNK_W{1'b0}};
    pick_rank       = {RANK_W{1'b0}};
    pick_count      = {COUNT_W{1'b0}};
    pick_generation = {GEN_W{1'b0}};
    pick_members    = {MAX_MEMBERS{1'b0}};
    pick_quota      = {QUOTA_W{1'b0}};
    pick_timeout    = {TIMEOUT_W{1'b0}};
    pick_out_fmt    = {`KAY_FMT_W{1'b0}};
    pick_out_scale  = {SCALE_W{1'b0}};
    pick_sat_policy = 1'b0;
    pick_credited   = 1'b0;
    for (p = 0; p < PORTS; p = p + 1) begin
      pick_port = pick_port | ({PORT_W{desc_grant[p]}} & p[PORT_W-1:0]);
      pick_opcode = pick_opcode | ({4{desc_grant[p]}} & desc_opcode[p*4+:4]);
      pick_group = pick_group | ({GROUP_W{desc_grant[p]}} & desc_group[p*GROUP_W+:GROUP_W]);
      pick_chunk = pick_chunk | ({CHUNK_W{desc_grant[p]}} & desc_chunk[p*CHUNK_W+:CHUNK_W]);
      pick_rank = pick_rank | ({RANK_W{desc_grant[p]}} & desc_rank[p*RANK_W+:RANK_W]);
      pick_count = pick_count | ({COUNT_W{desc_grant[p]}} & desc_count[p*COUNT_W+:COUNT_W]);
      pick_generation = pick_generation |
                        ({GEN_W{desc_grant[p]}} & desc_generation[p*GEN_W+:GEN_W]);
      pick_members    = pick_members |
                        ({MAX_MEMBERS{desc_grant[p]}} & desc_members[p*MAX_MEMBERS+:MAX_MEMBERS]);
      pick_quota = pick_quota | ({QUOTA_W{desc_grant[p]}} & desc_quota[p*QUOTA_W+:QUOTA_W]);
      pick_timeout    = pick_timeout |
                        ({TIMEOUT_W{desc_grant[p]}} & desc_timeout[p*TIMEOUT_W+:TIMEOUT_W]);
      pick_out_fmt = pick_out_fmt | ({`KAY_FMT_W{desc_grant[p]}} & desc_out_fmt[p*`KAY_FMT_W+:`KAY_FMT_W]);
      pick_out_scale  = pick_out_scale |
                        ({SCALE_W{desc_grant[p]}} & desc_out_scale[p*SCALE_W+:SCALE_W]);
      pick_sat_policy = pick_sat_policy | (desc_grant[p] & desc_sat_policy[p]);
      pick_credited = pick_credited | (desc_grant[p] & desc_credited[p]);
    end
  end

  // Carried fields of the granted port. The tree flag (role other than root,
  // or children) is formed per port ahead of the grant.
  reg [TREE_W-1:0] port_tree;
  reg [TREE_W-1:0] pick_tree;

  always @* begin
    pick_tree = {TREE_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      port_tree = {
        desc_link_port[p*PORT_W+:PORT_W],
        desc_link[p],
        desc_link_gen[p*LINK_GEN_W+:LINK_GEN_W],
        desc_held[p],
        desc_parent2_en[p],
        desc_parent2_port[p*PORT_W+:PORT_W],
        desc_parent_port[p*PORT_W+:PORT_W],
        (desc_role[p*2+:2] != `KAY_ROLE_ROOT) || (|desc_children[p*MAX_MEMBERS+:MAX_MEMBERS]),
        desc_fault[p*REASON_W+:REASON_W],
        desc_owner[p*RANK_W+:RANK_W],
        desc_coll[p*COLL_W+:COLL_W],
        desc_wire_group[p*GROUP_W+:GROUP_W],
        desc_reduce[p*REDUCE_W+:REDUCE_W],
        desc_epoch[p*EPOCH_W+:EPOCH_W],
        desc_child[p],
        desc_ecc_flag[p],
        desc_role[p*2+:2],
        desc_children[p*MAX_MEMBERS+:MAX_MEMBERS],
        desc_ptimeout[p*TIMEOUT_W+:TIMEOUT_W],
        desc_retry_limit[p*RETRY_W+:RETRY_W],
        desc_retry_delay[p*DELAY_W+:DELAY_W]
      };
      pick_tree = pick_tree | ({TREE_W{desc_grant[p]}} & port_tree);
    end
  end

  // Internal request fields. Frees and aborts take their key from the slot,
  // which cannot change while their allocation number is current.
  wire [SLOT_W-1:0] int_slot = int_grant[REQ_FREE] ? free_slot : abreq_slot;
  wire [ALLOC_W-1:0] int_alloc = int_grant[REQ_FREE] ? free_alloc : abreq_alloc;
  wire [GROUP_W-1:0] slot_group;
  wire [CHUNK_W-1:0] slot_chunk;
  wire [GROUP_W-1:0] int_group = int_grant[REQ_CTL] ? ctl_group : slot_group;
  wire [CHUNK_W-1:0] int_chunk = int_grant[REQ_CTL] ? ctl_base : slot_chunk;
  wire [1:0] int_kind = int_grant[REQ_CTL] ? EV_CTL : int_grant[REQ_ABORT] ? EV_ABORT : EV_FREE;

  // ==========================================================================
  // Event pipeline
  // ==========================================================================
  // A load carries its window base in the chunk field.

  reg s1_valid_reg;
  reg [1:0] s1_kind_reg;
  reg [PORT_W-1:0] s1_port_reg;
  reg [3:0] s1_opcode_reg;
  reg [GROUP_W-1:0] s1_group_reg;
  reg [CHUNK_W-1:0] s1_chunk_reg;
  reg [RANK_W-1:0] s1_rank_reg;
  reg [COUNT_W-1:0] s1_count_reg;
  reg [GEN_W-1:0] s1_generation_reg;
  reg [MAX_MEMBERS-1:0] s1_members_reg;
  reg [QUOTA_W-1:0] s1_quota_reg;
  reg [TIMEOUT_W-1:0] s1_timeout_reg;
  reg [`KAY_FMT_W-1:0] s1_out_fmt_reg;
  reg [SCALE_W-1:0] s1_out_scale_reg;
  reg s1_sat_policy_reg;
  reg s1_credited_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [ALLOC_W-1:0] s1_alloc_reg;
  reg s1_force_reg;
  reg s1_completed_reg;
  reg s1_ctl_op_reg;

  reg s2_valid_reg;
  reg [1:0] s2_kind_reg;
  reg [PORT_W-1:0] s2_port_reg;
  reg [3:0] s2_opcode_reg;
  reg [GROUP_W-1:0] s2_group_reg;
  reg [CHUNK_W-1:0] s2_chunk_reg;
  reg [RANK_W-1:0] s2_rank_reg;
  reg [COUNT_W-1:0] s2_count_reg;
  reg [GEN_W-1:0] s2_generation_reg;
  reg [MAX_MEMBERS-1:0] s2_members_reg;
  reg [QUOTA_W-1:0] s2_quota_reg;
  reg [TIMEOUT_W-1:0] s2_timeout_reg;
  reg [`KAY_FMT_W-1:0] s2_out_fmt_reg;
  reg [SCALE_W-1:0] s2_out_scale_reg;
  reg s2_sat_policy_reg;
  reg s2_credited_reg;
  reg [SLOT_W-1:0] s2_slot_reg;
  reg [ALLOC_W-1:0] s2_alloc_reg;
  reg s2_force_reg;
  reg s2_completed_reg;
  reg s2_ctl_op_reg;

  reg s3_valid_reg;
  reg [1:0] s3_kind_reg;
  reg [PORT_W-1:0] s3_port_reg;
  reg [3:0] s3_opcode_reg;
  reg [GROUP_W-1:0] s3_group_reg;
  reg [CHUNK_W-1:0] s3_chunk_reg;
  reg [RANK_W-1:0] s3_rank_reg;
  reg [COUNT_W-1:0] s3_count_reg;
  reg [GEN_W-1:0] s3_generation_reg;
  reg [MAX_MEMBERS-1:0] s3_members_reg;
  reg [QUOTA_W-1:0] s3_quota_reg;
  reg [TIMEOUT_W-1:0] s3_timeout_reg;
  reg [`KAY_FMT_W-1:0] s3_out_fmt_reg;
  reg [SCALE_W-1:0] s3_out_scale_reg;
  reg s3_sat_policy_reg;
  reg s3_credited_reg;
  reg [SLOT_W-1:0] s3_slot_reg;
  reg [ALLOC_W-1:0] s3_alloc_reg;
  reg s3_force_reg;
  reg s3_completed_reg;
  reg s3_ctl_op_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= take_desc || take_int;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
    end
  end

  // Stage 1 load
  always @(posedge clk) begin
    s1_kind_reg       <= take_desc ? EV_DESC : int_kind;
    s1_port_reg       <= pick_port;
    s1_opcode_reg     <= pick_opcode;
    s1_group_reg      <= take_desc ? pick_group : int_group;
    s1_chunk_reg      <= take_desc ? pick_chunk : int_chunk;
    s1_rank_reg       <= pick_rank;
    s1_count_reg      <= pick_count;
    s1_generation_reg <= take_desc ? pick_generation : ctl_generation;
    s1_members_reg    <= pick_members;
    s1_quota_reg      <= pick_quota;
    s1_timeout_reg    <= pick_timeout;
    s1_out_fmt_reg    <= pick_out_fmt;
    s1_out_scale_reg  <= pick_out_scale;
    s1_sat_policy_reg <= pick_sat_policy;
    s1_credited_reg   <= pick_credited;
    s1_slot_reg       <= int_slot;
    s1_alloc_reg      <= int_alloc;
    s1_force_reg      <= abreq_force;
    s1_completed_reg  <= free_completed;
    s1_ctl_op_reg     <= ctl_op;
  end

  // Stages 2 and 3
  always @(posedge clk) begin
    s2_kind_reg       <= s1_kind_reg;
    s2_port_reg       <= s1_port_reg;
    s2_opcode_reg     <= s1_opcode_reg;
    s2_group_reg      <= s1_group_reg;
    s2_chunk_reg      <= s1_chunk_reg;
    s2_rank_reg       <= s1_rank_reg;
    s2_count_reg      <= s1_count_reg;
    s2_generation_reg <= s1_generation_reg;
    s2_members_reg    <= s1_members_reg;
    s2_quota_reg      <= s1_quota_reg;
    s2_timeout_reg    <= s1_timeout_reg;
    s2_out_fmt_reg    <= s1_out_fmt_reg;
    s2_out_scale_reg  <= s1_out_scale_reg;
    s2_sat_policy_reg <= s1_sat_policy_reg;
    s2_credited_reg   <= s1_credited_reg;
    s2_slot_reg       <= s1_slot_reg;
    s2_alloc_reg      <= s1_alloc_reg;
    s2_force_reg      <= s1_force_reg;
    s2_completed_reg  <= s1_completed_reg;
    s2_ctl_op_reg     <= s1_ctl_op_reg;

    s3_kind_reg       <= s2_kind_reg;
    s3_port_reg       <= s2_port_reg;
    s3_opcode_reg     <= s2_opcode_reg;
    s3_group_reg      <= s2_group_reg;
    s3_chunk_reg      <= s2_chunk_reg;
    s3_rank_reg       <= s2_rank_reg;
    s3_count_reg      <= s2_count_reg;
    s3_generation_reg <= s2_generation_reg;
    s3_members_reg    <= s2_members_reg;
    s3_quota_reg      <= s2_quota_reg;
    s3_timeout_reg    <= s2_timeout_reg;
    s3_out_fmt_reg    <= s2_out_fmt_reg;
    s3_out_scale_reg  <= s2_out_scale_reg;
    s3_sat_policy_reg <= s2_sat_policy_reg;
    s3_credited_reg   <= s2_credited_reg;
    s3_slot_reg       <= s2_slot_reg;
    s3_alloc_reg      <= s2_alloc_reg;
    s3_force_reg      <= s2_force_reg;
    s3_completed_reg  <= s2_completed_reg;
    s3_ctl_op_reg     <= s2_ctl_op_reg;
  end

  reg [TREE_W-1:0] s1_tree_reg;
  reg [TREE_W-1:0] s2_tree_reg;
  reg [TREE_W-1:0] s3_tree_reg;
  reg [TREE_W-1:0] out_tree_reg;
  reg [3:0] out_opcode_reg;

  always @(posedge clk) begin
    s1_tree_reg    <= pick_tree;
    s2_tree_reg    <= s1_tree_reg;
    s3_tree_reg    <= s2_tree_reg;
    out_tree_reg   <= s3_tree_reg;
    out_opcode_reg <= s3_opcode_reg;
  end

  wire s3_tree = s3_tree_reg[TREE_FLAG_LSB];
  wire s3_exact = s3_tree_reg[TREE_REDUCE_LSB+`KAY_REDUCE_EXACT_BIT];

  // ==========================================================================
  // Slot records, group state and decision
  // ==========================================================================

  wire last_slot_write;
  wire [SLOT_W-1:0] last_slot_index;
  wire last_slot_cam_valid;
  wire [GROUP_W-1:0] last_slot_group;
  wire [CHUNK_W-1:0] last_slot_chunk;
  wire last_group_write;
  wire [GROUP_W-1:0] last_group_index;
  wire [GEN_W-1:0] last_group_generation;
  wire [CHUNK_W-1:0] last_group_base;
  wire [WINDOW-1:0] last_group_done;
  wire [SLOTS_W-1:0] last_group_slots;

  wire view_hit;
  wire [SLOT_W-1:0] view_hit_slot;
  wire view_in_use;
  wire [2:0] view_state;
  wire [ALLOC_W-1:0] view_alloc;
  wire [COUNT_W-1:0] view_count;
  wire [MAX_MEMBERS-1:0] view_bitmap;
  wire view_first_valid;
  wire [SLOT_W-1:0] view_first_slot;
  wire [ALLOC_W-1:0] view_first_alloc;
  wire view_second_valid;
  wire [SLOT_W-1:0] view_second_slot;
  wire [ALLOC_W-1:0] view_second_alloc;
  wire view_pair;
  wire view_half_first_valid;
  wire [SLOT_W-1:0] view_half_first_slot;
  wire [ALLOC_W-1:0] view_half_first_alloc;
  wire view_half_second_valid;
  wire [SLOT_W-1:0] view_half_second_slot;
  wire [ALLOC_W-1:0] view_half_second_alloc;
  wire view_pair_first_valid;
  wire [SLOT_W-1:0] view_pair_first_slot;
  wire [ALLOC_W-1:0] view_pair_first_alloc;
  wire view_pair_second_valid;
  wire [SLOT_W-1:0] view_pair_second_slot;
  wire [ALLOC_W-1:0] view_pair_second_alloc;
  wire last_partner_in_use;
  wire [ALLOC_W-1:0] last_partner_alloc;
  wire [1:0] view_status;
  wire [GEN_W-1:0] view_generation;
  wire [CHUNK_W-1:0] view_base;
  wire [WINDOW-1:0] view_done;
  wire [SLOTS_W-1:0] view_slots;
  wire [CHUNK_W-1:0] view_offset;
  wire s3_known;
  wire [REASON_W-1:0] s3_outcome;
  wire bits_wr_en;
  wire [PORTS*(1+LINK_GEN_W)-1:0] bits_wr_data;
  wire [PORTS*(1+LINK_GEN_W)-1:0] group_bits;

  wire slot_wr_en;
  wire [SLOT_W-1:0] slot_wr_slot;
  wire slot_wr_pair;
  wire slot_wr_cam_valid;
  wire slot_wr_in_use;
  wire [2:0] slot_wr_state;
  wire [ALLOC_W-1:0] slot_wr_alloc;
  wire [GROUP_W-1:0] slot_wr_group;
  wire [CHUNK_W-1:0] slot_wr_chunk;
  wire [COUNT_W-1:0] slot_wr_count;
  wire [MAX_MEMBERS-1:0] slot_wr_bitmap;
  wire group_wr_en;
  wire [GROUP_W-1:0] group_wr_group;
  wire [1:0] group_wr_status;
  wire [GEN_W-1:0] group_wr_generation;
  wire [CHUNK_W-1:0] group_wr_base;
  wire [WINDOW-1:0] group_wr_done;
  wire [SLOTS_W-1:0] group_wr_slots;

  kay_tracker_slots #(
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_slot         (int_slot),
      .lookup_group        (slot_group),
      .lookup_chunk        (slot_chunk),
      .abort_slot          (abreq_slot),
      .abort_group         (abort_key_group),
      .abort_chunk         (abort_key_chunk),
      .s1_valid            (s1_valid_reg),
      .s1_is_desc          (s1_kind_reg == EV_DESC),
      .s1_group            (s1_group_reg),
      .s1_chunk            (s1_chunk_reg),
      .s1_slot             (s1_slot_reg),
      .phase_valid         (phase_valid),
      .phase_slot          (phase_slot),
      .phase_alloc         (phase_alloc),
      .phase_state         (phase_state),
      .s2_is_desc          (s2_kind_reg == EV_DESC),
      .s2_group            (s2_group_reg),
      .s2_chunk            (s2_chunk_reg),
      .last_slot_write     (last_slot_write),
      .last_slot_index     (last_slot_index),
      .last_slot_cam_valid (last_slot_cam_valid),
      .last_slot_group     (last_slot_group),
      .last_slot_chunk     (last_slot_chunk),
      .s3_hit              (view_hit),
      .s3_hit_slot         (view_hit_slot),
      .s3_in_use           (view_in_use),
      .s3_state            (view_state),
      .s3_alloc            (view_alloc),
      .s3_count            (view_count),
      .s3_bitmap           (view_bitmap),
      .s3_first_valid      (view_first_valid),
      .s3_first_slot       (view_first_slot),
      .s3_first_alloc      (view_first_alloc),
      .s3_second_valid     (view_second_valid),
      .s3_second_slot      (view_second_slot),
      .s3_second_alloc     (view_second_alloc),
      .s3_pair             (view_pair),
      .s3_half_first_valid (view_half_first_valid),
      .s3_half_first_slot  (view_half_first_slot),
      .s3_half_first_alloc (view_half_first_alloc),
      .s3_half_second_valid(view_half_second_valid),
      .s3_half_second_slot (view_half_second_slot),
      .s3_half_second_alloc(view_half_second_alloc),
      .s3_pair_first_valid (view_pair_first_valid),
      .s3_pair_first_slot  (view_pair_first_slot),
      .s3_pair_first_alloc (view_pair_first_alloc),
      .s3_pair_second_valid(view_pair_second_valid),
      .s3_pair_second_slot (view_pair_second_slot),
      .s3_pair_second_alloc(view_pair_second_alloc),
      .last_partner_in_use (last_partner_in_use),
      .last_partner_alloc  (last_partner_alloc),
      .wr_en               (slot_wr_en),
      .wr_slot             (slot_wr_slot),
      .wr_pair             (slot_wr_pair),
      .wr_cam_valid        (slot_wr_cam_valid),
      .wr_in_use           (slot_wr_in_use),
      .wr_state            (slot_wr_state),
      .wr_alloc            (slot_wr_alloc),
      .wr_group            (slot_wr_group),
      .wr_chunk            (slot_wr_chunk),
      .wr_count            (slot_wr_count),
      .wr_bitmap           (slot_wr_bitmap)
  );

  kay_tracker_groups #(
      .PORTS(PORTS)
  ) u_groups (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s1_valid             (s1_valid_reg),
      .s1_group             (s1_group_reg),
      .s2_group             (s2_group_reg),
      .s2_chunk             (s2_chunk_reg),
      .last_group_write     (last_group_write),
      .last_group_index     (last_group_index),
      .last_group_generation(last_group_generation),
      .last_group_base      (last_group_base),
      .last_group_done      (last_group_done),
      .last_group_slots     (last_group_slots),
      .s3_status            (view_status),
      .s3_generation        (view_generation),
      .s3_base              (view_base),
      .s3_done              (view_done),
      .s3_slots             (view_slots),
      .s3_offset            (view_offset),
      .wr_en                (group_wr_en),
      .wr_group             (group_wr_group),
      .wr_status            (group_wr_status),
      .wr_generation        (group_wr_generation),
      .wr_base              (group_wr_base),
      .wr_done              (group_wr_done),
      .wr_slots             (group_wr_slots),
      .bits_wr_en           (bits_wr_en),
      .bits_wr_data         (bits_wr_data),
      .s2_bits              (group_bits)
  );

  kay_tracker_decide #(
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_decide (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ev_valid              (s3_valid_reg),
      .ev_kind               (s3_kind_reg),
      .ev_port               (s3_port_reg),
      .ev_opcode             (s3_opcode_reg),
      .ev_group              (s3_group_reg),
      .ev_chunk              (s3_chunk_reg),
      .ev_rank               (s3_rank_reg),
      .ev_count              (s3_count_reg),
      .ev_generation         (s3_generation_reg),
      .ev_members            (s3_members_reg),
      .ev_quota              (s3_quota_reg),
      .ev_timeout            (s3_timeout_reg),
      .ev_out_fmt            (s3_out_fmt_reg),
      .ev_out_scale          (s3_out_scale_reg),
      .ev_sat_policy         (s3_sat_policy_reg),
      .ev_credited           (s3_credited_reg),
      .ev_slot               (s3_slot_reg),
      .ev_alloc              (s3_alloc_reg),
      .ev_force              (s3_force_reg),
      .ev_completed          (s3_completed_reg),
      .ev_ctl_op             (s3_ctl_op_reg),
      .ev_role               (s3_tree_reg[TREE_ROLE_LSB+:2]),
      .ev_tree               (s3_tree),
      .ev_child              (s3_tree_reg[TREE_CHILD_LSB]),
      .ev_exact              (s3_exact),
      .ev_fault              (s3_tree_reg[TREE_FAULT_LSB+:REASON_W]),
      .slot_hit              (view_hit),
      .slot_hit_slot         (view_hit_slot),
      .slot_in_use           (view_in_use),
      .slot_state            (view_state),
      .slot_alloc            (view_alloc),
      .slot_count            (view_count),
      .slot_bitmap           (view_bitmap),
      .slot_first_valid      (view_first_valid),
      .slot_first_slot       (view_first_slot),
      .slot_first_alloc      (view_first_alloc),
      .slot_second_valid     (view_second_valid),
      .slot_second_slot      (view_second_slot),
      .slot_second_alloc     (view_second_alloc),
      .slot_pair             (view_pair),
      .slot_half_first_valid (view_half_first_valid),
      .slot_half_first_slot  (view_half_first_slot),
      .slot_half_first_alloc (view_half_first_alloc),
      .slot_half_second_valid(view_half_second_valid),
      .slot_half_second_slot (view_half_second_slot),
      .slot_half_second_alloc(view_half_second_alloc),
      .slot_pair_first_valid (view_pair_first_valid),
      .slot_pair_first_slot  (view_pair_first_slot),
      .slot_pair_first_alloc (view_pair_first_alloc),
      .slot_pair_second_valid(view_pair_second_valid),
      .slot_pair_second_slot (view_pair_second_slot),
      .slot_pair_second_alloc(view_pair_second_alloc),
      .last_partner_in_use   (last_partner_in_use),
      .last_partner_alloc    (last_partner_alloc),
      .group_status          (view_status),
      .group_generation      (view_generation),
      .group_base            (view_base),
      .group_done            (view_done),
      .group_slots           (view_slots),
      .group_offset          (view_offset),
      .slot_wr_en            (slot_wr_en),
      .slot_wr_slot          (slot_wr_slot),
      .slot_wr_pair          (slot_wr_pair),
      .slot_wr_cam_valid     (slot_wr_cam_valid),
      .slot_wr_in_use        (slot_wr_in_use),
      .slot_wr_state         (slot_wr_state),
      .slot_wr_alloc         (slot_wr_alloc),
      .slot_wr_group         (slot_wr_group),
      .slot_wr_chunk         (slot_wr_chunk),
      .slot_wr_count         (slot_wr_count),
      .slot_wr_bitmap        (slot_wr_bitmap),
      .group_wr_en           (group_wr_en),
      .group_wr_group        (group_wr_group),
      .group_wr_status       (group_wr_status),
      .group_wr_generation   (group_wr_generation),
      .group_wr_base         (group_wr_base),
      .group_wr_done         (group_wr_done),
      .group_wr_slots        (group_wr_slots),
      .last_slot_write       (last_slot_write),
      .last_slot_index       (last_slot_index),
      .last_slot_cam_valid   (last_slot_cam_valid),
      .last_slot_group       (last_slot_group),
      .last_slot_chunk       (last_slot_chunk),
      .last_group_write      (last_group_write),
      .last_group_index      (last_group_index),
      .last_group_generation (last_group_generation),
      .last_group_base       (last_group_base),
      .last_group_done       (last_group_done),
      .last_group_slots      (last_group_slots),
      .ctl_done_valid        (ctl_done_valid),
      .ctl_done_group        (ctl_done_group),
      .freed_valid           (freed_valid),
      .freed_group           (freed_group),
      .dec_valid             (dec_valid),
      .dec_port              (dec_port),
      .dec_outcome           (dec_outcome),
      .dec_slot              (dec_slot),
      .dec_alloc             (dec_alloc),
      .dec_group             (dec_group),
      .dec_chunk             (dec_chunk),
      .dec_rank              (dec_rank),
      .dec_credited          (dec_credited),
      .dec_fault             (dec_fault),
      .alloc_valid           (alloc_valid),
      .alloc_slot            (alloc_slot),
      .alloc_alloc           (alloc_alloc),
      .alloc_group           (alloc_group),
      .alloc_chunk           (alloc_chunk),
      .alloc_count           (alloc_count),
      .alloc_timeout         (alloc_timeout),
      .alloc_out_fmt         (alloc_out_fmt),
      .alloc_out_scale       (alloc_out_scale),
      .alloc_sat_policy      (alloc_sat_policy),
      .full_valid            (full_valid),
      .full_slot             (full_slot),
      .full_alloc            (full_alloc),
      .abort_valid           (abort_valid),
      .abort_slot            (abort_slot),
      .abort_alloc           (abort_alloc),
      .abort_ranks           (abort_ranks),
      .s3_known              (s3_known),
      .s3_outcome            (s3_outcome)
  );

  // ==========================================================================
  // Port bits and acknowledgement routing
  // ==========================================================================

  kay_tracker_links #(
      .PORTS(PORTS)
  ) u_links (
      .clk            (clk),
      .rst_n          (rst_n),
      .s2_group       (s2_group_reg),
      .s2_bits        (group_bits),
      .ev_valid       (s3_valid_reg),
      .ev_kind        (s3_kind_reg),
      .ev_opcode      (s3_opcode_reg),
      .ev_group       (s3_group_reg),
      .ev_port        (s3_port_reg),
      .ev_ctl_op      (s3_ctl_op_reg),
      .ev_child       (s3_tree_reg[TREE_CHILD_LSB]),
      .ev_fault       (s3_tree_reg[TREE_FAULT_LSB+:REASON_W]),
      .ev_known       (s3_known),
      .ev_outcome     (s3_outcome),
      .ev_link        (s3_tree_reg[TREE_LINK_LSB]),
      .ev_link_port   (s3_tree_reg[TREE_LINK_PORT_LSB+:PORT_W]),
      .ev_link_gen    (s3_tree_reg[TREE_LINK_GEN_LSB+:LINK_GEN_W]),
      .ev_parent_port (s3_tree_reg[TREE_PARENT_LSB+:PORT_W]),
      .ev_parent2_port(s3_tree_reg[TREE_PARENT2_LSB+:PORT_W]),
      .ev_parent2_en  (s3_tree_reg[TREE_PARENT2_EN_LSB]),
      .link_current   (link_current),
      .dec_ack_mirror (dec_ack_mirror),
      .dec_ack_moved  (dec_ack_moved),
      .dec_ack_port   (dec_ack_port),
      .bits_wr_en     (bits_wr_en),
      .bits_wr_data   (bits_wr_data),
      .pbit_wr_valid  (pbit_wr_valid),
      .pbit_wr_group  (pbit_wr_group),
      .pbit_wr_bits   (pbit_wr_bits),
      .pbit_wr_gens   (pbit_wr_gens)
  );

  // ==========================================================================
  // Carried fields of decisions and allocations
  // ==========================================================================

  assign dec_opcode         = out_opcode_reg;
  assign dec_wire_group     = out_tree_reg[TREE_WIRE_LSB+:GROUP_W];
  assign dec_epoch          = out_tree_reg[TREE_EPOCH_LSB+:EPOCH_W];
  assign dec_reduce         = out_tree_reg[TREE_REDUCE_LSB+:REDUCE_W];
  assign dec_coll           = out_tree_reg[TREE_COLL_LSB+:COLL_W];
  assign dec_ecc_flag       = out_tree_reg[TREE_ECC_LSB];
  assign alloc_role         = out_tree_reg[TREE_ROLE_LSB+:2];
  assign alloc_children     = out_tree_reg[TREE_CHILDREN_LSB+:MAX_MEMBERS];
  assign alloc_ptimeout     = out_tree_reg[TREE_PTIMEOUT_LSB+:TIMEOUT_W];
  assign alloc_retry_limit  = out_tree_reg[TREE_RETRY_LSB+:RETRY_W];
  assign alloc_retry_delay  = out_tree_reg[TREE_DELAY_LSB+:DELAY_W];
  assign alloc_owner        = out_tree_reg[TREE_OWNER_LSB+:RANK_W];

  // Second tree fields
  assign alloc_parent_port  = out_tree_reg[TREE_PARENT_LSB+:PORT_W];
  assign alloc_parent2_port = out_tree_reg[TREE_PARENT2_LSB+:PORT_W];
  assign alloc_parent2_en   = out_tree_reg[TREE_PARENT2_EN_LSB];
  assign dec_held           = out_tree_reg[TREE_HELD_LSB];

endmodule

`default_nettype wire
