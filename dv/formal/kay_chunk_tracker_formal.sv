// ============================================================================
// kay_chunk_tracker_formal.sv
// Proof harness for the chunk tracker
// ============================================================================

`include "kay_defs.vh"

module kay_chunk_tracker_formal #(
    parameter int PORTS       = 2,
    parameter int SLOTS       = 2,
    parameter int MAX_MEMBERS = 8
) (
    input logic                            clk,
    input logic [               PORTS-1:0] desc_valid,
    input logic [  PORTS*`KAY_GROUP_W-1:0] desc_group,
    input logic [  PORTS*`KAY_CHUNK_W-1:0] desc_chunk,
    input logic [   PORTS*`KAY_RANK_W-1:0] desc_rank,
    input logic [  PORTS*`KAY_COUNT_W-1:0] desc_count,
    input logic [    PORTS*`KAY_GEN_W-1:0] desc_generation,
    input logic [PORTS*`KAY_TIMEOUT_W-1:0] desc_timeout,
    input logic [    PORTS*`KAY_FMT_W-1:0] desc_out_fmt,
    input logic [  PORTS*`KAY_SCALE_W-1:0] desc_out_scale,
    input logic [               PORTS-1:0] desc_sat_policy,
    input logic [               PORTS-1:0] desc_credited,
    input logic [             PORTS*4-1:0] desc_opcode,
    input logic [  PORTS*`KAY_GROUP_W-1:0] desc_wire_group,
    input logic [  PORTS*`KAY_EPOCH_W-1:0] desc_epoch,
    input logic [ PORTS*`KAY_REDUCE_W-1:0] desc_reduce,
    input logic [ PORTS*`KAY_REASON_W-1:0] desc_fault,
    input logic [               PORTS-1:0] desc_ecc_flag,
    input logic [PORTS*`KAY_TIMEOUT_W-1:0] desc_ptimeout,
    input logic [  PORTS*`KAY_RETRY_W-1:0] desc_retry_limit,
    input logic [  PORTS*`KAY_DELAY_W-1:0] desc_retry_delay,
    input logic [   PORTS*`KAY_PORT_W-1:0] desc_parent_port,
    input logic [   PORTS*`KAY_PORT_W-1:0] desc_parent2_port,
    input logic [               PORTS-1:0] desc_parent2_en,
    input logic [               PORTS-1:0] desc_held,
    input logic [PORTS*`KAY_LINK_GEN_W-1:0] desc_link_gen,
    input logic [               PORTS-1:0] desc_link,
    input logic [   PORTS*`KAY_PORT_W-1:0] desc_link_port,
    input logic [             `KAY_GROUPS-1:0] link_current,
    input logic                            ctl_valid,
    input logic                            ctl_op,
    input logic [        `KAY_GROUP_W-1:0] ctl_group,
    input logic [          `KAY_GEN_W-1:0] ctl_generation,
    input logic [        `KAY_CHUNK_W-1:0] ctl_base,
    input logic                            abreq_valid,
    input logic [         `KAY_SLOT_W-1:0] abreq_slot,
    input logic [        `KAY_ALLOC_W-1:0] abreq_alloc,
    input logic                            abreq_force,
    input logic                            free_valid,
    input logic [         `KAY_SLOT_W-1:0] free_slot,
    input logic [        `KAY_ALLOC_W-1:0] free_alloc,
    input logic                            phase_valid,
    input logic [         `KAY_SLOT_W-1:0] phase_slot,
    input logic [        `KAY_ALLOC_W-1:0] phase_alloc,
    input logic [                     1:0] phase_state
);

  localparam int GROUP_W = `KAY_GROUP_W;
  localparam int CHUNK_W = `KAY_CHUNK_W;
  localparam int RANK_W = `KAY_RANK_W;
  localparam int COUNT_W = `KAY_COUNT_W;
  localparam int GEN_W = `KAY_GEN_W;
  localparam int QUOTA_W = `KAY_QUOTA_W;
  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int ALLOC_W = `KAY_ALLOC_W;
  localparam int COLL_W = `KAY_COLL_W;
  localparam int REASON_W = `KAY_REASON_W;
  localparam int FIELDS_W = 4 + GROUP_W + CHUNK_W + RANK_W + COUNT_W + GEN_W + REASON_W;

  logic                        rst_n = 1'b0;

  // Group contexts, fixed for the whole run
  logic [1:0][MAX_MEMBERS-1:0] members_reg;
  logic [1:0][    QUOTA_W-1:0] quota_reg;
  logic [1:0][            1:0] role_reg;
  logic [1:0][MAX_MEMBERS-1:0] children_reg;
  logic [1:0][     COLL_W-1:0] coll_reg;
  logic [1:0][3:0][RANK_W-1:0] owner_reg;

  always_ff @(posedge clk) begin
    rst_n        <= 1'b1;
    members_reg  <= members_reg;
    quota_reg    <= quota_reg;
    role_reg     <= role_reg;
    children_reg <= children_reg;
    coll_reg     <= coll_reg;
    owner_reg    <= owner_reg;
  end

  logic [PORTS*MAX_MEMBERS-1:0] desc_members;
  logic [    PORTS*QUOTA_W-1:0] desc_quota;
  logic [          PORTS*2-1:0] desc_role;
  logic [PORTS*MAX_MEMBERS-1:0] desc_children;
  logic [            PORTS-1:0] desc_child;
  logic [     PORTS*COLL_W-1:0] desc_coll;
  logic [     PORTS*RANK_W-1:0] desc_owner;

  // Each chunk has a fixed owner among the members, and the ingress gives
  // an all-gather contribution the owner's bit as its member bitmap
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      desc_coll[port*COLL_W+:COLL_W] = coll_reg[desc_group[port*GROUP_W]];
      desc_owner[port*RANK_W+:RANK_W] =
          owner_reg[desc_group[port*GROUP_W]][desc_chunk[port*CHUNK_W+:2]];
      if (coll_reg[desc_group[port*GROUP_W]] == `KAY_COLL_GATHER) begin
        desc_members[port*MAX_MEMBERS+:MAX_MEMBERS] = MAX_MEMBERS'(1) <<
            desc_owner[port*RANK_W+:RANK_W];
      end else begin
        desc_members[port*MAX_MEMBERS+:MAX_MEMBERS] = members_reg[desc_group[port*GROUP_W]];
      end
      desc_quota[port*QUOTA_W+:QUOTA_W] = quota_reg[desc_group[port*GROUP_W]];
      desc_role[port*2+:2] = role_reg[desc_group[port*GROUP_W]];
      desc_children[port*MAX_MEMBERS+:MAX_MEMBERS] = children_reg[desc_group[port*GROUP_W]];
      desc_child[port] = children_reg[desc_group[port*GROUP_W]][desc_rank[port*RANK_W+:RANK_W]];
    end
  end

  logic [         PORTS-1:0] desc_ready;
  logic                      ctl_ready;
  logic                      ctl_done_valid;
  logic [       GROUP_W-1:0] ctl_done_group;
  logic                      freed_valid;
  logic [       GROUP_W-1:0] freed_group;
  logic                      abreq_ready;
  logic                      free_ready;
  logic                      free_completed;
  logic                      dec_valid;
  logic                      dec_credited;
  logic [               3:0] dec_opcode;
  logic [       GROUP_W-1:0] dec_wire_group;
  logic [  `KAY_EPOCH_W-1:0] dec_epoch;
  logic [ `KAY_REDUCE_W-1:0] dec_reduce;
  logic [        COLL_W-1:0] dec_coll;
  logic                      dec_fault;
  logic                      dec_ecc_flag;
  logic                      dec_held;
  logic                      dec_ack_mirror;
  logic                      dec_ack_moved;
  logic [   `KAY_PORT_W-1:0] dec_ack_port;
  logic [   `KAY_PORT_W-1:0] alloc_parent_port;
  logic [   `KAY_PORT_W-1:0] alloc_parent2_port;
  logic                      alloc_parent2_en;
  logic [   MAX_MEMBERS-1:0] abort_ranks;
  logic                      pbit_wr_valid;
  logic [       GROUP_W-1:0] pbit_wr_group;
  logic [         PORTS-1:0] pbit_wr_bits;
  logic [PORTS*`KAY_LINK_GEN_W-1:0] pbit_wr_gens;
  logic [   `KAY_PORT_W-1:0] dec_port;
  logic [ `KAY_REASON_W-1:0] dec_outcome;
  logic [        SLOT_W-1:0] dec_slot;
  logic [       ALLOC_W-1:0] dec_alloc;
  logic [       GROUP_W-1:0] dec_group;
  logic [       CHUNK_W-1:0] dec_chunk;
  logic [        RANK_W-1:0] dec_rank;
  logic                      alloc_valid;
  logic [        SLOT_W-1:0] alloc_slot;
  logic [       ALLOC_W-1:0] alloc_alloc;
  logic [       GROUP_W-1:0] alloc_group;
  logic [       CHUNK_W-1:0] alloc_chunk;
  logic [       COUNT_W-1:0] alloc_count;
  logic [`KAY_TIMEOUT_W-1:0] alloc_timeout;
  logic [    `KAY_FMT_W-1:0] alloc_out_fmt;
  logic [  `KAY_SCALE_W-1:0] alloc_out_scale;
  logic                      alloc_sat_policy;
  logic [               1:0] alloc_role;
  logic [   MAX_MEMBERS-1:0] alloc_children;
  logic [`KAY_TIMEOUT_W-1:0] alloc_ptimeout;
  logic [  `KAY_RETRY_W-1:0] alloc_retry_limit;
  logic [  `KAY_DELAY_W-1:0] alloc_retry_delay;
  logic [        RANK_W-1:0] alloc_owner;
  logic                      full_valid;
  logic [        SLOT_W-1:0] full_slot;
  logic [       ALLOC_W-1:0] full_alloc;
  logic                      abort_valid;
  logic [        SLOT_W-1:0] abort_slot;
  logic [       ALLOC_W-1:0] abort_alloc;

  kay_chunk_tracker #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .desc_reduce      (desc_reduce),
      .desc_coll        (desc_coll),
      .desc_owner       (desc_owner),
      .desc_fault       (desc_fault),
      .desc_child       (desc_child),
      .desc_ecc_flag    (desc_ecc_flag),
      .desc_role        (desc_role),
      .desc_children    (desc_children),
      .desc_ptimeout    (desc_ptimeout),
      .desc_retry_limit (desc_retry_limit),
      .desc_retry_delay (desc_retry_delay),
      .desc_parent_port (desc_parent_port),
      .desc_parent2_port(desc_parent2_port),
      .desc_parent2_en  (desc_parent2_en),
      .desc_held        (desc_held),
      .desc_link_gen    (desc_link_gen),
      .desc_link        (desc_link),
      .desc_link_port   (desc_link_port),
      .link_current     (link_current),
      .ctl_valid        (ctl_valid),
      .ctl_ready        (ctl_ready),
      .ctl_op           (ctl_op),
      .ctl_group        (ctl_group),
      .ctl_generation   (ctl_generation),
      .ctl_base         (ctl_base),
      .ctl_done_valid   (ctl_done_valid),
      .ctl_done_group   (ctl_done_group),
      .freed_valid      (freed_valid),
      .freed_group      (freed_group),
      .abreq_valid      (abreq_valid),
      .abreq_ready      (abreq_ready),
      .abreq_slot       (abreq_slot),
      .abreq_alloc      (abreq_alloc),
      .abreq_force      (abreq_force),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free_slot        (free_slot),
      .free_alloc       (free_alloc),
      .free_completed   (free_completed),
      .phase_valid      (phase_valid),
      .phase_slot       (phase_slot),
      .phase_alloc      (phase_alloc),
      .phase_state      (phase_state),
      .dec_valid        (dec_valid),
      .dec_port         (dec_port),
      .dec_outcome      (dec_outcome),
      .dec_slot         (dec_slot),
      .dec_alloc        (dec_alloc),
      .dec_group        (dec_group),
      .dec_chunk        (dec_chunk),
      .dec_rank         (dec_rank),
      .dec_credited     (dec_credited),
      .dec_opcode       (dec_opcode),
      .dec_wire_group   (dec_wire_group),
      .dec_epoch        (dec_epoch),
      .dec_reduce       (dec_reduce),
      .dec_coll         (dec_coll),
      .dec_fault        (dec_fault),
      .dec_ecc_flag     (dec_ecc_flag),
      .dec_held         (dec_held),
      .dec_ack_mirror   (dec_ack_mirror),
      .dec_ack_moved    (dec_ack_moved),
      .dec_ack_port     (dec_ack_port),
      .alloc_valid      (alloc_valid),
      .alloc_slot       (alloc_slot),
      .alloc_alloc      (alloc_alloc),
      .alloc_group      (alloc_group),
      .alloc_chunk      (alloc_chunk),
      .alloc_count      (alloc_count),
      .alloc_timeout    (alloc_timeout),
      .alloc_out_fmt    (alloc_out_fmt),
      .alloc_out_scale  (alloc_out_scale),
      .alloc_sat_policy (alloc_sat_policy),
      .alloc_role       (alloc_role),
      .alloc_children   (alloc_children),
      .alloc_ptimeout   (alloc_ptimeout),
      .alloc_retry_limit(alloc_retry_limit),
      .alloc_retry_delay(alloc_retry_delay),
      .alloc_owner      (alloc_owner),
      .alloc_parent_port(alloc_parent_port),
      .alloc_parent2_port(alloc_parent2_port),
      .alloc_parent2_en (alloc_parent2_en),
      .full_valid       (full_valid),
      .full_slot        (full_slot),
      .full_alloc       (full_alloc),
      .abort_valid      (abort_valid),
      .abort_slot       (abort_slot),
      .abort_alloc      (abort_alloc),
      .abort_ranks      (abort_ranks),
      .pbit_wr_valid    (pbit_wr_valid),
      .pbit_wr_group    (pbit_wr_group),
      .pbit_wr_bits     (pbit_wr_bits),
      .pbit_wr_gens     (pbit_wr_gens)
  );

  // ==========================================================================
  // Slot ends seen by the replicator
  // ==========================================================================
  // A free names the current allocation of a slot whose last member arrived
  // or that was aborted, or the allocation before it. Aborts name either of
  // the two. Repeated frees and aborts stay legal.

  logic [SLOTS-1:0] used_reg;
  logic [SLOTS-1:0] reused_reg;
  logic [SLOTS-1:0] ended_reg;
  logic [SLOTS-1:0] completed_reg;
  logic [SLOTS*ALLOC_W-1:0] number_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_reg      <= '0;
      reused_reg    <= '0;
      ended_reg     <= '0;
      completed_reg <= '0;
      number_reg    <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (alloc_valid && (alloc_slot == SLOT_W'(slot))) begin
          used_reg[slot]                    <= 1'b1;
          reused_reg[slot]                  <= used_reg[slot];
          number_reg[slot*ALLOC_W+:ALLOC_W] <= alloc_alloc;
          ended_reg[slot]                   <= full_valid;
          completed_reg[slot]               <= full_valid;
        end else begin
          if (full_valid && (full_slot == SLOT_W'(slot))) begin
            ended_reg[slot]     <= 1'b1;
            completed_reg[slot] <= 1'b1;
          end
          if (abort_valid && (abort_slot == SLOT_W'(slot))) begin
            ended_reg[slot]     <= 1'b1;
            completed_reg[slot] <= 1'b0;
          end
        end
      end
    end
  end

  logic free_legal;
  logic abreq_legal;

  always_comb begin
    free_legal     = 1'b0;
    abreq_legal    = 1'b0;
    free_completed = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (free_slot == SLOT_W'(slot)) begin
        free_legal = used_reg[slot] &&
                     ((ended_reg[slot] && (free_alloc == number_reg[slot*ALLOC_W+:ALLOC_W])) ||
                      (reused_reg[slot] && (free_alloc == number_reg[slot*ALLOC_W+:ALLOC_W] - 1'b1)));
        free_completed = completed_reg[slot];
      end
      if (abreq_slot == SLOT_W'(slot)) begin
        abreq_legal = used_reg[slot] &&
                      ((abreq_alloc == number_reg[slot*ALLOC_W+:ALLOC_W]) ||
                       (reused_reg[slot] && (abreq_alloc == number_reg[slot*ALLOC_W+:ALLOC_W] - 1'b1)));
      end
    end
  end

  // ==========================================================================
  // Handshakes held until taken
  // ==========================================================================

  logic [PORTS-1:0] desc_wait_reg;
  logic [PORTS*FIELDS_W-1:0] desc_fields_reg;
  logic ctl_wait_reg;
  logic abreq_wait_reg;
  logic free_wait_reg;
  logic [1+GROUP_W+GEN_W+CHUNK_W-1:0] ctl_fields_reg;
  logic [SLOT_W+ALLOC_W:0] abreq_fields_reg;
  logic [SLOT_W+ALLOC_W-1:0] free_fields_reg;
  logic [PORTS*FIELDS_W-1:0] desc_fields;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      desc_fields[port*FIELDS_W+:FIELDS_W] = {
        desc_opcode[port*4+:4],
        desc_group[port*GROUP_W+:GROUP_W],
        desc_chunk[port*CHUNK_W+:CHUNK_W],
        desc_rank[port*RANK_W+:RANK_W],
        desc_count[port*COUNT_W+:COUNT_W],
        desc_generation[port*GEN_W+:GEN_W],
        desc_fault[port*REASON_W+:REASON_W]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_wait_reg  <= '0;
      ctl_wait_reg   <= 1'b0;
      abreq_wait_reg <= 1'b0;
      free_wait_reg  <= 1'b0;
    end else begin
      desc_wait_reg  <= desc_valid & ~desc_ready;
      ctl_wait_reg   <= ctl_valid && !ctl_ready;
      abreq_wait_reg <= abreq_valid && !abreq_ready;
      free_wait_reg  <= free_valid && !free_ready;
    end
    desc_fields_reg  <= desc_fields;
    ctl_fields_reg   <= {ctl_op, ctl_group, ctl_generation, ctl_base};
    abreq_fields_reg <= {abreq_slot, abreq_alloc, abreq_force};
    free_fields_reg  <= {free_slot, free_alloc};
  end

  // ==========================================================================
  // Legal inputs
  // ==========================================================================
  // Groups 0 and 1, chunks, counts and generations 0 to 3, members and ranks
  // as the ingress passes them. An all-gather group is a flat group without
  // the exact flag, as LOAD requires, and any descriptor may come as a fault.

  always_comb begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        assume (desc_group[port*GROUP_W+:GROUP_W] < 2);
        assume (desc_chunk[port*CHUNK_W+:CHUNK_W] < 4);
        assume (desc_count[port*COUNT_W+:COUNT_W] < 4);
        assume (desc_generation[port*GEN_W+:GEN_W] < 4);
        assume (desc_rank[port*RANK_W+:RANK_W] < MAX_MEMBERS);
        assume (desc_members[port*MAX_MEMBERS+desc_rank[port*RANK_W+:RANK_W]]);
        assume (desc_opcode[port*4+:4] <= `KAY_OP_ACK);
        assume (desc_fault[port*REASON_W+:REASON_W] <= `KAY_RSN_KEEP);
        assume (desc_link_port[port*`KAY_PORT_W+:`KAY_PORT_W] < PORTS);
        if (coll_reg[desc_group[port*GROUP_W]] == `KAY_COLL_GATHER) begin
          assume (!desc_reduce[port*`KAY_REDUCE_W+`KAY_REDUCE_EXACT_BIT]);
        end
        if (desc_wait_reg[port]) begin
          assume (desc_valid[port]);
          assume (desc_fields[port*FIELDS_W+:FIELDS_W] == desc_fields_reg[port*FIELDS_W+:FIELDS_W]);
        end
      end
      for (int group = 0; group < 2; group++) begin
        assume (members_reg[group] != '0);
        assume ((quota_reg[group] != '0) && (quota_reg[group] <= QUOTA_W'(SLOTS)));
        assume (role_reg[group] != 2'd3);
        assume ((children_reg[group] & ~members_reg[group]) == '0);
        assume (coll_reg[group] != 2'd3);
        if (coll_reg[group] == `KAY_COLL_GATHER) begin
          assume ((role_reg[group] == `KAY_ROLE_ROOT) && (children_reg[group] == '0));
        end
        for (int chunk = 0; chunk < 4; chunk++) begin
          assume (owner_reg[group][chunk] < MAX_MEMBERS);
          assume (members_reg[group][owner_reg[group][chunk]]);
        end
      end

      assume (ctl_group < 2);
      assume (ctl_generation < 4);
      assume (ctl_base < 4);
      if (ctl_wait_reg) begin
        assume (ctl_valid && ({ctl_op, ctl_group, ctl_generation, ctl_base} == ctl_fields_reg));
      end

      assume (abreq_slot < SLOTS);
      if (abreq_valid) begin
        assume (abreq_legal);
      end
      if (abreq_wait_reg) begin
        assume (abreq_valid && ({abreq_slot, abreq_alloc, abreq_force} == abreq_fields_reg));
      end

      assume (phase_slot < SLOTS);

      assume (free_slot < SLOTS);
      if (free_valid) begin
        assume (free_legal);
      end
      if (free_wait_reg) begin
        assume (free_valid && ({free_slot, free_alloc} == free_fields_reg));
      end
    end
  end

  // ==========================================================================
  // Quota against the group contexts
  // ==========================================================================

  genvar group;
  generate
    for (group = 0; group < 2; group = group + 1) begin : g_group
      // A tree group's base chunk may go beyond the quota
      wire flat = (role_reg[group] == `KAY_ROLE_ROOT) && (children_reg[group] == '0);

      a_within_quota :
      assert property (@(posedge clk) disable iff (!rst_n)
          !flat || (u_dut.u_chunk_tracker_props.g_group[group].in_use <= quota_reg[group]))
      else $error("%m: group %0d holds more slots than its quota", group);
    end
  endgenerate

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // Checked by the cover task, so that the bounded proof is known to reach a
  // second allocation of a slot, a duplicate, an abort, a freed group, an
  // accepted parent result, a replay, a slot beyond the quota, an exact
  // chunk on a pair once used, an ordinary chunk on the odd slot of a pair
  // that an exact chunk held, an all-gather allocation, a late all-gather
  // copy and a fault descriptor on a chunk that holds a slot.

  wire alloc_pair = alloc_valid && dec_reduce[`KAY_REDUCE_EXACT_BIT];
  logic pair_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) pair_seen_reg <= 1'b0;
    else if (alloc_pair) pair_seen_reg <= 1'b1;
  end

  c_slot_reused :
  cover property (@(posedge clk) rst_n && alloc_valid && (alloc_slot == '0) && used_reg[0]);

  c_duplicate :
  cover property (@(posedge clk) rst_n && dec_valid && (dec_outcome == `KAY_RSN_DUPLICATE));

  c_abort :
  cover property (@(posedge clk) rst_n && abort_valid);

  c_group_freed :
  cover property (@(posedge clk) rst_n && freed_valid);

  c_result_accepted :
  cover property (@(posedge clk) rst_n && dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) &&
                  (dec_opcode == `KAY_OP_RESULT));

  c_replay :
  cover property (@(posedge clk) rst_n && dec_valid && (dec_outcome == `KAY_RSN_REPLAY));

  c_pair_reused :
  cover property (@(posedge clk) rst_n && alloc_pair && used_reg[0]);

  c_odd_after_pair :
  cover property (@(posedge clk) rst_n && alloc_valid && !alloc_pair && (alloc_slot == 1) &&
                  pair_seen_reg);

  c_gather_alloc :
  cover property (@(posedge clk) rst_n && alloc_valid && (dec_coll == `KAY_COLL_GATHER));

  // The decided chunk holds the slot that its decision names
  wire dec_on_slot = u_dut.u_chunk_tracker_props.dec_held &&
                     (u_dut.u_chunk_tracker_props.dec_key_group == dec_group) &&
                     (u_dut.u_chunk_tracker_props.dec_key_chunk == dec_chunk);

  c_gather_late :
  cover property (@(posedge clk) rst_n && dec_valid && (dec_coll == `KAY_COLL_GATHER) &&
                  (dec_outcome == `KAY_RSN_LATE) && (dec_opcode == `KAY_OP_CONTRIB) && dec_on_slot);

  c_fault_on_slot :
  cover property (@(posedge clk) rst_n && dec_valid && dec_fault && dec_on_slot);

  c_beyond_quota :
  cover property (@(posedge clk) rst_n && alloc_valid &&
                  (u_dut.u_chunk_tracker_props.g_group[0].in_use > quota_reg[0]));

endmodule
