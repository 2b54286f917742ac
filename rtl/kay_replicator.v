// ============================================================================
// kay_replicator.v
// Per-port work queues, group marks and copied reports
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_replicator #(
    parameter PORTS       = 8,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             rep_valid,
    output wire                             rep_ready,
    input  wire [          `KAY_SLOT_W-1:0] rep_slot,
    // Completion frees by slot and keeps the allocation number itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `KAY_ALLOC_W-1:0] rep_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          `KAY_WORK_W-1:0] rep_kind,
    input  wire [         `KAY_GROUP_W-1:0] rep_group,
    input  wire [         `KAY_CHUNK_W-1:0] rep_chunk,
    input  wire [         `KAY_COUNT_W-1:0] rep_count,
    input  wire [           `KAY_FMT_W-1:0] rep_out_fmt,
    input  wire [         `KAY_SCALE_W-1:0] rep_out_scale,
    input  wire                             rep_sat_policy,
    input  wire [                      7:0] rep_flags,
    input  wire [          MAX_MEMBERS-1:0] rep_members,
    input  wire [          `KAY_RANK_W-1:0] rep_owner,
    input  wire                             rep_link,
    input  wire [      `KAY_LINK_GEN_W-1:0] rep_link_gen,
    input  wire [          MAX_MEMBERS-1:0] rep_ranks,
    input  wire                             rep_seq,
    input  wire                             rep_wr_valid,
    input  wire [         `KAY_GROUP_W-1:0] rep_wr_group,
    input  wire [    PORTS*MAX_MEMBERS-1:0] rep_wr_port_members,
    input  wire [          MAX_MEMBERS-1:0] rep_wr_children,
    input  wire [          `KAY_PORT_W-1:0] rep_wr_parent_port,
    input  wire [          `KAY_PORT_W-1:0] rep_wr_parent2_port,
    input  wire                             rep_wr_parent2_en,
    input  wire [     PORTS*`KAY_ALT_W-1:0] rep_wr_alt,
    // The parent port alone decides where a partial goes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                      1:0] rep_wr_role,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         `KAY_GROUP_W-1:0] rep_wr_uplink_group,
    input  wire [          `KAY_RANK_W-1:0] rep_wr_uplink_rank,
    input  wire [         `KAY_EPOCH_W-1:0] rep_wr_epoch,
    input  wire [        `KAY_REDUCE_W-1:0] rep_wr_reduce,
    input  wire [          `KAY_COLL_W-1:0] rep_wr_coll,
    input  wire                             status_valid,
    input  wire [         `KAY_GROUP_W-1:0] status_group,
    input  wire [                      7:0] status_flags,
    output wire [          `KAY_GROUPS-1:0] status_pending,
    input  wire [                PORTS-1:0] status_done,
    input  wire                             dec_valid,
    input  wire [          `KAY_PORT_W-1:0] dec_port,
    input  wire [        `KAY_REASON_W-1:0] dec_outcome,
    input  wire [         `KAY_GROUP_W-1:0] dec_group,
    input  wire                             dec_credited,
    input  wire                             dec_fault,
    input  wire                             pbit_wr_valid,
    input  wire [         `KAY_GROUP_W-1:0] pbit_wr_group,
    input  wire [                PORTS-1:0] pbit_wr_bits,
    // Generations matter to the tracker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              2*PORTS-1:0] pbit_wr_gens,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                PORTS-1:0] work_valid,
    input  wire [                PORTS-1:0] work_ready,
    output wire [    PORTS*`KAY_SLOT_W-1:0] work_slot,
    output wire [    PORTS*`KAY_WORK_W-1:0] work_kind,
    output wire [   PORTS*`KAY_GROUP_W-1:0] work_group,
    output wire [   PORTS*`KAY_CHUNK_W-1:0] work_chunk,
    output wire [   PORTS*`KAY_COUNT_W-1:0] work_count,
    output wire [     PORTS*`KAY_FMT_W-1:0] work_out_fmt,
    output wire [   PORTS*`KAY_SCALE_W-1:0] work_out_scale,
    output wire [                PORTS-1:0] work_sat_policy,
    output wire [              PORTS*8-1:0] work_flags,
    output wire [    PORTS*MAX_MEMBERS-1:0] work_members,
    output wire [    PORTS*MAX_MEMBERS-1:0] work_children,
    output wire [   PORTS*`KAY_EPOCH_W-1:0] work_epoch,
    output wire [  PORTS*`KAY_REDUCE_W-1:0] work_reduce,
    output wire [    PORTS*`KAY_COLL_W-1:0] work_coll,
    output wire [   PORTS*`KAY_GROUP_W-1:0] work_uplink_group,
    output wire [    PORTS*`KAY_RANK_W-1:0] work_uplink_rank,
    output wire [PORTS*`KAY_LINK_GEN_W-1:0] work_link_gen,
    output wire [                PORTS-1:0] work_held,
    output wire [                PORTS-1:0] work_partial,
    input  wire [                PORTS-1:0] copy_taken_valid,
    input  wire [    PORTS*`KAY_SLOT_W-1:0] copy_taken_slot,
    input  wire [                PORTS-1:0] copy_taken_ecc,
    output wire                             copied_valid,
    output wire [          `KAY_SLOT_W-1:0] copied_slot,
    output wire                             copied_ecc,
    output wire                             copied_seq,
    output wire [                SLOTS-1:0] partial_owed
);

  localparam MM = MAX_MEMBERS;
  localparam KIND_W = `KAY_WORK_W;
  localparam GROUPS = `KAY_GROUPS;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam LEVEL_W = $clog2(SLOTS + 1);
  localparam REDUCE_W = `KAY_REDUCE_W;
  localparam COLL_W = `KAY_COLL_W;
  localparam PORT_W = `KAY_PORT_W;
  localparam LINK_GEN_W = `KAY_LINK_GEN_W;
  localparam ALT_W = PORTS * `KAY_ALT_W;
  localparam TREE_W = COLL_W + REDUCE_W + `KAY_EPOCH_W + `KAY_GROUP_W + `KAY_RANK_W;
  localparam PARENT_LSB = PORTS * MM + MM + TREE_W;
  localparam MASK_W = ALT_W + 1 + 2 * PORT_W + TREE_W + MM + PORTS * MM;

  // Item fields shared by every port, kind first and group fields last
  localparam COMMON_W = KIND_W + `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_COUNT_W + `KAY_FMT_W +
  `KAY_SCALE_W
  + 1 + LINK_GEN_W + 8 + TREE_W;

  localparam [KIND_W-1:0] KIND_RESULT = `KAY_WORK_RESULT;
  localparam [KIND_W-1:0] KIND_ABORT = `KAY_WORK_ABORT;
  localparam [KIND_W-1:0] KIND_GROUP_BUSY = `KAY_WORK_GROUP_BUSY;
  localparam [KIND_W-1:0] KIND_PARTIAL = `KAY_WORK_PARTIAL;
  localparam [KIND_W-1:0] KIND_REPLAY = `KAY_WORK_REPLAY;
  localparam [KIND_W-1:0] KIND_STATUS = `KAY_WORK_STATUS;
  localparam [COLL_W-1:0] COLL_SCATTER = `KAY_COLL_SCATTER;
  localparam [COLL_W-1:0] COLL_GATHER = `KAY_COLL_GATHER;

  // ==========================================================================
  // Mask copy and status flags
  // ==========================================================================
  // Completion requests and served marks share the read port.

  wire               take;
  wire               group_go;
  wire [GROUP_W-1:0] group_pick;
  wire [ MASK_W-1:0] mask_word;
  wire [        7:0] flags_word;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(MASK_W)
  ) u_masks (
      .clk(clk),
      .wr_en(rep_wr_valid),
      .wr_addr(rep_wr_group),
      .wr_data({
        rep_wr_alt,
        rep_wr_parent2_en,
        rep_wr_parent2_port,
        rep_wr_parent_port,
        rep_wr_coll,
        rep_wr_reduce,
        rep_wr_epoch,
        rep_wr_uplink_group,
        rep_wr_uplink_rank,
        rep_wr_children,
        rep_wr_port_members
      }),
      .rd_en(take || group_go),
      .rd_addr(group_go ? group_pick : rep_group),
      .rd_data(mask_word)
  );

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(8)
  ) u_status_flags (
      .clk    (clk),
      .wr_en  (status_valid),
      .wr_addr(status_group),
      .wr_data(status_flags),
      .rd_en  (group_go),
      .rd_addr(group_pick),
      .rd_data(flags_word)
  );

  wire    [      PORT_W-1:0] mask_parent = mask_word[PARENT_LSB+:PORT_W];
  wire    [      PORT_W-1:0] mask_parent2 = mask_word[PARENT_LSB+PORT_W+:PORT_W];
  wire                       mask_parent2_en = mask_word[PARENT_LSB+2*PORT_W];
  wire    [       ALT_W-1:0] mask_alt = mask_word[MASK_W-1-:ALT_W];
  reg     [       PORTS-1:0] alt_en;
  reg     [PORTS*PORT_W-1:0] alt_port;
  wire    [      TREE_W-1:0] mask_tree = mask_word[MM+PORTS*MM+:TREE_W];
  wire    [          MM-1:0] mask_children = mask_word[PORTS*MM+:MM];
  wire    [      COLL_W-1:0] mask_coll = mask_tree[TREE_W-1-:COLL_W];

  // Ports with a member that is not a child, for the status marks
  reg     [PORTS*GROUPS-1:0] status_ports_reg;
  reg     [       PORTS-1:0] status_ports_next;
  reg     [       PORTS-1:0] status_targets;
  integer                    port;
  integer                    group;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      alt_en[port] = mask_alt[port*`KAY_ALT_W+PORT_W];
      alt_port[port*PORT_W+:PORT_W] = mask_alt[port*`KAY_ALT_W+:PORT_W];
    end
  end

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      status_ports_next[port] = |(rep_wr_port_members[port*MM+:MM] & ~rep_wr_children);
    end
    status_targets = {PORTS{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (status_group == group[GROUP_W-1:0]) begin
        status_targets = status_ports_reg[group*PORTS+:PORTS];
      end
    end
  end

  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (rep_wr_valid && (rep_wr_group == group[GROUP_W-1:0])) begin
        status_ports_reg[group*PORTS+:PORTS] <= status_ports_next;
      end
    end
  end

  // ==========================================================================
  // Request stage, held while the masks are read
  // ==========================================================================

  reg                    stage_valid_reg;
  reg [ `KAY_SLOT_W-1:0] stage_slot_reg;
  reg [      KIND_W-1:0] stage_kind_reg;
  reg [`KAY_GROUP_W-1:0] stage_group_reg;
  reg [`KAY_CHUNK_W-1:0] stage_chunk_reg;
  reg [`KAY_COUNT_W-1:0] stage_count_reg;
  reg [  `KAY_FMT_W-1:0] stage_out_fmt_reg;
  reg [`KAY_SCALE_W-1:0] stage_out_scale_reg;
  reg                    stage_sat_policy_reg;
  reg [             7:0] stage_flags_reg;
  reg [          MM-1:0] stage_members_reg;
  reg [ `KAY_RANK_W-1:0] stage_owner_reg;
  reg                    stage_link_reg;
  reg [  LINK_GEN_W-1:0] stage_link_gen_reg;
  reg [          MM-1:0] stage_ranks_reg;
  reg                    stage_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      stage_slot_reg       <= rep_slot;
      stage_kind_reg       <= rep_kind;
      stage_group_reg      <= rep_group;
      stage_chunk_reg      <= rep_chunk;
      stage_count_reg      <= rep_count;
      stage_out_fmt_reg    <= rep_out_fmt;
      stage_out_scale_reg  <= rep_out_scale;
      stage_sat_policy_reg <= rep_sat_policy;
      stage_flags_reg      <= rep_flags;
      stage_members_reg    <= rep_members;
      stage_owner_reg      <= rep_owner;
      stage_link_reg       <= rep_link;
      stage_link_gen_reg   <= rep_link_gen;
      stage_ranks_reg      <= rep_ranks;
      stage_seq_reg        <= rep_seq;
    end
  end

  wire [COMMON_W-1:0] stage_common = {
    stage_kind_reg,
    stage_group_reg,
    stage_chunk_reg,
    stage_count_reg,
    stage_out_fmt_reg,
    stage_out_scale_reg,
    stage_sat_policy_reg,
    stage_link_gen_reg,
    stage_flags_reg,
    mask_tree
  };

  // A reduce-scatter result and an all-gather abort go to the chunk's owner
  // alone. The owner's bit is decoded from a register while the masks are
  // read, so only the last select of push_valid waits for the collective.
  wire [MM-1:0] owner_hot = {{(MM - 1) {1'b0}}, 1'b1} << stage_owner_reg;
  wire owner_only = ((stage_kind_reg == KIND_RESULT) && (mask_coll == COLL_SCATTER))
      || ((stage_kind_reg == KIND_ABORT) && (mask_coll == COLL_GATHER));
  wire [MM-1:0] owner_keep = owner_only ? owner_hot : {MM{1'b1}};

  // A partial leaves on the uplink that completion names
  wire [PORT_W-1:0] link_port = (stage_link_reg && mask_parent2_en) ? mask_parent2 : mask_parent;

  // Receivers of the staged request on each port, by kind
  reg [PORTS-1:0] push_valid;
  reg [PORTS*MM-1:0] push_members;
  reg [PORTS*MM-1:0] push_children;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      push_members[port*MM+:MM]  = {MM{1'b0}};
      push_children[port*MM+:MM] = {MM{1'b0}};
      case (stage_kind_reg)
        KIND_RESULT, KIND_ABORT: begin
          push_members[port*MM+:MM] = mask_word[port*MM+:MM] & ~mask_children & owner_keep;
          push_children[port*MM+:MM] = mask_word[port*MM+:MM] & mask_children & owner_keep;
          push_valid[port] = owner_only ? (|(mask_word[port*MM+:MM] & owner_hot)) :
              (|mask_word[port*MM+:MM]);
        end
        KIND_PARTIAL: begin
          push_valid[port] = (link_port == port[PORT_W-1:0]);
        end
        KIND_REPLAY: begin
          push_children[port*MM+:MM] = mask_word[port*MM+:MM] & mask_children & stage_members_reg;
          push_valid[port]           = |push_children[port*MM+:MM];
        end
        default: begin
          push_valid[port] = 1'b0;
        end
      endcase
      push_valid[port] = push_valid[port] && stage_valid_reg;
    end
  end

  // ==========================================================================
  // Second ports
  // ==========================================================================
  // Results and aborts for a child engine last heard on alt(p) are queued on
  // alt(p). LOAD gives an alt port only to a port whose one rank is a child,
  // onto a port without members that no other port names, so port p's item
  // moves whole onto a port with no item of its own. The port bits and the
  // alt map come out of RAMs read with the masks.

  wire [PORTS-1:0] port_bits_read;
  reg              forward_reg;
  reg  [PORTS-1:0] forward_bits_reg;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(PORTS)
  ) u_port_bits (
      .clk    (clk),
      .wr_en  (pbit_wr_valid),
      .wr_addr(pbit_wr_group),
      .wr_data(pbit_wr_bits),
      .rd_en  (take),
      .rd_addr(rep_group),
      .rd_data(port_bits_read)
  );

  // The RAM returns the old word for a write in the cycle of the read, so
  // such a write is passed on here
  always @(posedge clk) begin
    if (take) begin
      forward_reg      <= pbit_wr_valid && (pbit_wr_group == rep_group);
      forward_bits_reg <= pbit_wr_bits;
    end
  end

  wire [PORTS-1:0] port_bits = forward_reg ? forward_bits_reg : port_bits_read;
  wire move_kind = (stage_kind_reg == KIND_RESULT) || (stage_kind_reg == KIND_ABORT);

  // A replay to such a child goes out on both p and alt(p). A child that has
  // completed the chunk sends nothing more, so a port bit left on a link that
  // failed after the result went down would hold every acknowledgement-timer
  // replay on the dead link until the retained slot ends as a tree error.
  wire both_kind = (stage_kind_reg == KIND_REPLAY);

  reg [PORTS-1:0] moved;
  reg [PORTS-1:0] to_alt;
  reg [PORTS*PORTS-1:0] move_into;
  reg [PORTS-1:0] push_held;
  reg [PORTS-1:0] item_valid;
  reg [PORTS*MM-1:0] item_members;
  reg [PORTS*MM-1:0] item_children;
  reg [PORTS-1:0] item_held;
  integer source;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      moved[port] = move_kind && alt_en[port] && port_bits[port];
      to_alt[port] = moved[port] || (both_kind && alt_en[port]);
      push_held[port] = (stage_kind_reg == KIND_ABORT) && alt_en[port]
          && (|(push_children[port*MM+:MM] & stage_ranks_reg));
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      item_valid[port]           = push_valid[port] && !moved[port];
      item_members[port*MM+:MM]  = push_members[port*MM+:MM] & ~{MM{moved[port]}};
      item_children[port*MM+:MM] = push_children[port*MM+:MM] & ~{MM{moved[port]}};
      item_held[port]            = push_held[port] && !moved[port];
      for (source = 0; source < PORTS; source = source + 1) begin
        move_into[port*PORTS+source] = to_alt[source]
            && (alt_port[source*PORT_W+:PORT_W] == port[PORT_W-1:0]);
        item_valid[port] = item_valid[port] || (move_into[port*PORTS+source] && push_valid[source]);
        item_members[port*MM+:MM] = item_members[port*MM+:MM]
            | ({MM{move_into[port*PORTS+source]}} & push_members[source*MM+:MM]);
        item_children[port*MM+:MM] = item_children[port*MM+:MM]
            | ({MM{move_into[port*PORTS+source]}} & push_children[source*MM+:MM]);
        item_held[port] = item_held[port] || (move_into[port*PORTS+source] && push_held[source]);
      end
    end
  end

  // Request fields, once per slot. The ports read the table one at a time,
  // round robin, which only a port with a queue behind it needs.
  wire [            PORTS-1:0] fetch_request;
  wire [PORTS*`KAY_SLOT_W-1:0] fetch_request_slot;
  wire [            PORTS-1:0] fetch_grant;
  wire [         COMMON_W-1:0] table_data;
  reg  [      `KAY_SLOT_W-1:0] fetch_pick;

  kay_rr_arb #(
      .N(PORTS)
  ) u_fetch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(fetch_request),
      .advance(1'b1),
      .grant  (fetch_grant)
  );

  always @(*) begin
    fetch_pick = {`KAY_SLOT_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      fetch_pick = fetch_pick
          | ({`KAY_SLOT_W{fetch_grant[port]}} & fetch_request_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W]);
    end
  end

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(COMMON_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (stage_valid_reg),
      .wr_addr(stage_slot_reg[SLOT_IDX_W-1:0]),
      .wr_data(stage_common),
      .rd_en  (|fetch_grant),
      .rd_addr(fetch_pick[SLOT_IDX_W-1:0]),
      .rd_data(table_data)
  );

  // ==========================================================================
  // Group marks
  // ==========================================================================
  // A refusal or fault decision that held no NACK credit marks its group on
  // its port, and a LOAD clears the group's marks. A status request marks
  // the group on every port with a member that is not a child.

  wire defer = dec_valid && !dec_credited
      && (dec_fault || (dec_outcome == `KAY_RSN_BUSY) || (dec_outcome == `KAY_RSN_DRAINING));
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */

  wire [PORTS*GROUPS-1:0] busy_marks;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PORTS*GROUPS-1:0] status_marks;
  wire [PORTS-1:0] busy_cand;
  wire [PORTS-1:0] status_cand;
  wire [PORTS*GROUP_W-1:0] busy_cand_group;
  wire [PORTS*GROUP_W-1:0] status_cand_group;
  wire [PORTS-1:0] serve_busy;
  wire [PORTS-1:0] serve_status;
  reg [PORTS-1:0] defer_port;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      defer_port[port] = defer && (dec_port == port[`KAY_PORT_W-1:0]);
    end
  end

  kay_work_marks #(
      .PORTS         (PORTS),
      .CLEAR_ON_SERVE(1)
  ) u_busy_marks (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_valid    (defer_port),
      .set_group    (dec_group),
      .clear_valid  (rep_wr_valid),
      .clear_group  (rep_wr_group),
      .serve        (serve_busy),
      .release_valid({PORTS{1'b0}}),
      .release_group({(PORTS * GROUP_W) {1'b0}}),
      .marks        (busy_marks),
      .cand_ready   (busy_cand),
      .cand_group   (busy_cand_group)
  );

  // A status mark stays set until the egress reports its last packet sent,
  // so status_pending covers packets still waiting in the egress. Each port
  // has one status item in flight at a time.
  reg  [        PORTS-1:0] status_lock_reg;
  reg  [PORTS*GROUP_W-1:0] status_lock_group_reg;
  wire [        PORTS-1:0] status_release;
  wire [        PORTS-1:0] status_cand_open;

  kay_work_marks #(
      .PORTS         (PORTS),
      .CLEAR_ON_SERVE(0)
  ) u_status_marks (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_valid    (status_targets & {PORTS{status_valid}}),
      .set_group    (status_group),
      .clear_valid  (1'b0),
      .clear_group  ({GROUP_W{1'b0}}),
      .serve        (serve_status),
      .release_valid(status_release),
      .release_group(status_lock_group_reg),
      .marks        (status_marks),
      .cand_ready   (status_cand_open),
      .cand_group   (status_cand_group)
  );

  assign status_cand = status_cand_open & ~status_lock_reg;

  // ==========================================================================
  // Mark serving
  // ==========================================================================
  // One port per cycle is served, and only while its group item register is
  // free. Completion requests and serves take turns on the mask read while
  // both wait, so rep_ready is never low for two cycles in a row. On a port
  // with both kinds of mark waiting, busy and status serves alternate.

  wire [PORTS-1:0] group_held;
  reg group_turn_reg;
  reg [PORTS-1:0] prefer_status_reg;
  reg serve_valid_reg;
  reg [PORTS-1:0] serve_port_reg;
  reg [GROUP_W-1:0] serve_group_reg;
  reg serve_status_reg;

  wire [PORTS-1:0] port_free = ~group_held & ~({PORTS{serve_valid_reg}} & serve_port_reg);
  wire [PORTS-1:0] pick_status = status_cand & (~busy_cand | prefer_status_reg);
  wire [PORTS-1:0] group_request = (busy_cand | status_cand) & port_free;
  wire [PORTS-1:0] group_grant;
  wire group_want = |group_request;
  reg [GROUP_W-1:0] group_pick_mux;
  reg pick_status_mux;

  kay_rr_arb #(
      .N(PORTS)
  ) u_group_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(group_request),
      .advance(group_go),
      .grant  (group_grant)
  );

  always @(*) begin
    group_pick_mux  = {GROUP_W{1'b0}};
    pick_status_mux = 1'b0;
    for (port = 0; port < PORTS; port = port + 1) begin
      if (group_grant[port]) begin
        group_pick_mux = group_pick_mux | (pick_status[port] ?
            status_cand_group[port*GROUP_W+:GROUP_W] : busy_cand_group[port*GROUP_W+:GROUP_W]);
        pick_status_mux = pick_status_mux | pick_status[port];
      end
    end
  end

  assign group_pick   = group_pick_mux;
  // No request is taken in reset, including its first cycle, before the
  // first edge has cleared the turn and the marks.
  assign rep_ready    = rst_n && !(group_want && group_turn_reg);
  assign take         = rep_valid && rep_ready;
  assign group_go     = group_want && !(rep_valid && !group_turn_reg);
  assign serve_busy   = group_grant & ~pick_status & {PORTS{group_go}};
  assign serve_status = group_grant & pick_status & {PORTS{group_go}};

  always @(posedge clk) begin
    if (!rst_n) begin
      group_turn_reg    <= 1'b0;
      prefer_status_reg <= {PORTS{1'b0}};
      serve_valid_reg   <= 1'b0;
    end else begin
      if (take) begin
        group_turn_reg <= 1'b1;
      end else if (group_go) begin
        group_turn_reg <= 1'b0;
      end
      for (port = 0; port < PORTS; port = port + 1) begin
        if (group_go && group_grant[port] && busy_cand[port] && status_cand[port]) begin
          prefer_status_reg[port] <= !pick_status[port];
        end
      end
      serve_valid_reg <= group_go;
    end
  end

  always @(posedge clk) begin
    if (group_go) begin
      serve_port_reg   <= group_grant;
      serve_group_reg  <= group_pick;
      serve_status_reg <= pick_status_mux;
    end
  end

  // A busy item goes to every member on the port, a status item to every
  // member that is not a child. Neither has a slot, chunk, count or format,
  // and both keep the collective, operator and epoch for the header.
  wire [COMMON_W-1:0] serve_common = {
    serve_status_reg ? KIND_STATUS : KIND_GROUP_BUSY,
    serve_group_reg,
    {(COMMON_W - KIND_W - GROUP_W - 8 - TREE_W) {1'b0}},
    serve_status_reg ? flags_word : 8'd0,
    mask_tree[TREE_W-1-:COLL_W+REDUCE_W+`KAY_EPOCH_W],
    {(TREE_W - COLL_W - REDUCE_W - `KAY_EPOCH_W) {1'b0}}
  };

  reg [PORTS-1:0] group_load;
  reg [PORTS*MM-1:0] group_members;

  // A busy item on alt(p) answers the child of port p, because a refused
  // packet of that child may have arrived there
  reg alt_hit;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      group_members[port*MM+:MM] = mask_word[port*MM+:MM]
          & ~({MM{serve_status_reg}} & mask_children);
      for (source = 0; source < PORTS; source = source + 1) begin
        alt_hit = !serve_status_reg && alt_en[source]
            && (alt_port[source*PORT_W+:PORT_W] == port[PORT_W-1:0]);
        group_members[port*MM+:MM] = group_members[port*MM+:MM]
            | ({MM{alt_hit}} & mask_word[source*MM+:MM]);
      end
      group_load[port] = serve_valid_reg && serve_port_reg[port] && (|group_members[port*MM+:MM]);
    end
  end

  // A status serve that finds no member on its port releases at once
  assign status_release = status_done
      | ({PORTS{serve_valid_reg && serve_status_reg}} & serve_port_reg & ~group_load);

  always @(posedge clk) begin
    if (!rst_n) begin
      status_lock_reg <= {PORTS{1'b0}};
    end else begin
      status_lock_reg <= (status_lock_reg | serve_status) & ~status_release;
    end
  end

  always @(posedge clk) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      if (serve_status[port]) begin
        status_lock_group_reg[port*GROUP_W+:GROUP_W] <= group_pick;
      end
    end
  end

  // ==========================================================================
  // Work queues
  // ==========================================================================
  wire [PORTS*COMMON_W-1:0] work_common;
  wire                      stage_partial = (stage_kind_reg == KIND_PARTIAL);
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PORTS*LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      kay_work_port #(
          .SLOTS      (SLOTS),
          .MAX_MEMBERS(MAX_MEMBERS),
          .COMMON_W   (COMMON_W)
      ) u_port (
          .clk               (clk),
          .rst_n             (rst_n),
          .push_valid        (item_valid[p]),
          .push_slot         (stage_slot_reg),
          .push_common       (stage_common),
          .push_members      (item_members[p*MM+:MM]),
          .push_children     (item_children[p*MM+:MM]),
          .push_held         (item_held[p]),
          .push_partial      (stage_partial),
          .fetch_request     (fetch_request[p]),
          .fetch_request_slot(fetch_request_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]),
          .fetch_grant       (fetch_grant[p]),
          .table_data        (table_data),
          .group_load        (group_load[p]),
          .group_common      (serve_common),
          .group_members     (group_members[p*MM+:MM]),
          .group_held        (group_held[p]),
          .work_valid        (work_valid[p]),
          .work_ready        (work_ready[p]),
          .work_slot         (work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]),
          .work_common       (work_common[p*COMMON_W+:COMMON_W]),
          .work_members      (work_members[p*MM+:MM]),
          .work_children     (work_children[p*MM+:MM]),
          .work_held         (work_held[p]),
          .work_partial      (work_partial[p]),
          .queue_level       (queue_level[p*LEVEL_W+:LEVEL_W])
      );

      assign {
        work_kind[p*KIND_W+:KIND_W],
        work_group[p*`KAY_GROUP_W+:`KAY_GROUP_W],
        work_chunk[p*`KAY_CHUNK_W+:`KAY_CHUNK_W],
        work_count[p*`KAY_COUNT_W+:`KAY_COUNT_W],
        work_out_fmt[p*`KAY_FMT_W+:`KAY_FMT_W],
        work_out_scale[p*`KAY_SCALE_W+:`KAY_SCALE_W],
        work_sat_policy[p],
        work_link_gen[p*LINK_GEN_W+:LINK_GEN_W],
        work_flags[p*8+:8],
        work_coll[p*COLL_W+:COLL_W],
        work_reduce[p*REDUCE_W+:REDUCE_W],
        work_epoch[p*`KAY_EPOCH_W+:`KAY_EPOCH_W],
        work_uplink_group[p*`KAY_GROUP_W+:`KAY_GROUP_W],
        work_uplink_rank[p*`KAY_RANK_W+:`KAY_RANK_W]
      } = work_common[p*COMMON_W+:COMMON_W];
    end
  endgenerate

  // ==========================================================================
  // Status pending
  // ==========================================================================

  reg [GROUPS-1:0] status_marked;

  always @(*) begin
    status_marked = {GROUPS{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      status_marked = status_marked | status_marks[port*GROUPS+:GROUPS];
    end
  end

  assign status_pending = status_marked;

  // ==========================================================================
  // Per-slot copy tracking
  // ==========================================================================
  // pending holds, per slot, the ports that still owe a copy_taken. A slot
  // whose ports have all reported is announced as copied.
  //
  // A request staged for a slot that still owes copies follows a voided
  // partial. The ports still owing move to void_owed, and the new request
  // is tracked and reported alone with its own sequence bit. A take of a
  // void_owed port clears that bit and never reaches the error OR. A report
  // granted in the cycle of the stage covers the earlier request alone and
  // carries its bit.

  reg     [      SLOTS-1:0] busy_reg;
  reg     [      SLOTS-1:0] busy_next;
  reg     [SLOTS*PORTS-1:0] pending_reg;
  reg     [SLOTS*PORTS-1:0] pending_next;
  reg     [SLOTS*PORTS-1:0] void_owed_reg;
  reg     [SLOTS*PORTS-1:0] void_owed_next;
  reg     [      SLOTS-1:0] ecc_reg;
  reg     [      SLOTS-1:0] ecc_next;
  reg     [      SLOTS-1:0] seq_reg;
  reg     [SLOTS*PORTS-1:0] taken;
  reg     [SLOTS*PORTS-1:0] taken_ecc;
  reg     [SLOTS*PORTS-1:0] taken_owed;
  reg     [SLOTS*PORTS-1:0] taken_void;
  wire    [ SLOT_IDX_W-1:0] stage_index = stage_slot_reg[SLOT_IDX_W-1:0];
  wire    [      SLOTS-1:0] copied_request;
  wire    [      SLOTS-1:0] copied_grant;
  wire                      copied_load = |copied_request;
  integer                   slot;

  // Copy reports, decoded per slot and sorted by the bit they clear
  always @(*) begin
    taken = {(SLOTS * PORTS) {1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        taken[slot*PORTS+port] = copy_taken_valid[port]
            && (copy_taken_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W] == slot[`KAY_SLOT_W-1:0]);
      end
    end
    taken_void = taken & void_owed_reg;
    taken_owed = taken & ~void_owed_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      taken_ecc[slot*PORTS+:PORTS] = taken_owed[slot*PORTS+:PORTS] & copy_taken_ecc;
    end
  end

  always @(*) begin
    pending_next   = pending_reg & ~taken_owed;
    void_owed_next = void_owed_reg & ~taken_void;
    busy_next      = busy_reg & ~copied_grant;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      ecc_next[slot] = ecc_reg[slot] | (|taken_ecc[slot*PORTS+:PORTS]);
    end
    if (stage_valid_reg) begin
      void_owed_next[stage_index*PORTS+:PORTS] = void_owed_next[stage_index*PORTS+:PORTS]
          | pending_next[stage_index*PORTS+:PORTS];
      pending_next[stage_index*PORTS+:PORTS] = item_valid;
      ecc_next[stage_index] = 1'b0;
      busy_next[stage_index] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= {SLOTS{1'b0}};
      pending_reg   <= {(SLOTS * PORTS) {1'b0}};
      void_owed_reg <= {(SLOTS * PORTS) {1'b0}};
    end else begin
      busy_reg      <= busy_next;
      pending_reg   <= pending_next;
      void_owed_reg <= void_owed_next;
    end
  end

  always @(posedge clk) begin
    ecc_reg <= ecc_next;
    if (stage_valid_reg) begin
      seq_reg[stage_index] <= stage_seq_reg;
    end
  end

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      assign copied_request[s] = busy_reg[s] && !(|pending_reg[s*PORTS+:PORTS]);
      assign partial_owed[s]   = |void_owed_reg[s*PORTS+:PORTS];
    end
  endgenerate

  // ==========================================================================
  // Copied report to completion
  // ==========================================================================

  reg                   copied_valid_reg;
  reg [`KAY_SLOT_W-1:0] copied_slot_reg;
  reg [`KAY_SLOT_W-1:0] copied_slot_next;
  reg                   copied_ecc_reg;
  reg                   copied_ecc_next;
  reg                   copied_seq_reg;
  reg                   copied_seq_next;

  kay_rr_arb #(
      .N(SLOTS)
  ) u_copied_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(copied_request),
      .advance(copied_load),
      .grant  (copied_grant)
  );

  // One-hot grant to slot fields
  always @(*) begin
    copied_slot_next = {`KAY_SLOT_W{1'b0}};
    copied_ecc_next  = 1'b0;
    copied_seq_next  = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (copied_grant[slot]) begin
        copied_slot_next = copied_slot_next | slot[`KAY_SLOT_W-1:0];
        copied_ecc_next  = copied_ecc_next | ecc_reg[slot];
        copied_seq_next  = copied_seq_next | seq_reg[slot];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copied_valid_reg <= 1'b0;
    end else begin
      copied_valid_reg <= copied_load;
    end
  end

  always @(posedge clk) begin
    if (copied_load) begin
      copied_slot_reg <= copied_slot_next;
      copied_ecc_reg  <= copied_ecc_next;
      copied_seq_reg  <= copied_seq_next;
    end
  end

  assign copied_valid = copied_valid_reg;
  assign copied_slot  = copied_slot_reg;
  assign copied_ecc   = copied_ecc_reg;
  assign copied_seq   = copied_seq_reg;

endmodule

`default_nettype wire
