// ============================================================================
// kay_replicator_formal.sv
// Proof harness for the replicator's owner-only items
// ============================================================================

`include "kay_defs.vh"

module kay_replicator_formal #(
    parameter int PORTS       = 2,
    parameter int SLOTS       = 2,
    parameter int MAX_MEMBERS = 4
) (
    input logic                         clk,
    input logic                         reset_again,
    input logic                         rep_valid,
    input logic [      `KAY_SLOT_W-1:0] rep_slot,
    input logic [     `KAY_ALLOC_W-1:0] rep_alloc,
    input logic [      `KAY_WORK_W-1:0] rep_kind,
    input logic [     `KAY_GROUP_W-1:0] rep_group,
    input logic [     `KAY_CHUNK_W-1:0] rep_chunk,
    input logic [     `KAY_COUNT_W-1:0] rep_count,
    input logic [       `KAY_FMT_W-1:0] rep_out_fmt,
    input logic [     `KAY_SCALE_W-1:0] rep_out_scale,
    input logic                         rep_sat_policy,
    input logic [                  7:0] rep_flags,
    input logic [      MAX_MEMBERS-1:0] rep_members,
    input logic [      `KAY_RANK_W-1:0] rep_owner,
    input logic                         rep_link,
    input logic [  `KAY_LINK_GEN_W-1:0] rep_link_gen,
    input logic [      MAX_MEMBERS-1:0] rep_ranks,
    input logic                         rep_seq,
    input logic                         rep_wr_valid,
    input logic [     `KAY_GROUP_W-1:0] rep_wr_group,
    input logic [PORTS*MAX_MEMBERS-1:0] rep_wr_port_members,
    input logic [      MAX_MEMBERS-1:0] rep_wr_children,
    input logic [      `KAY_PORT_W-1:0] rep_wr_parent_port,
    input logic [      `KAY_PORT_W-1:0] rep_wr_parent2_port,
    input logic                         rep_wr_parent2_en,
    input logic [ PORTS*`KAY_ALT_W-1:0] rep_wr_alt,
    input logic [                  1:0] rep_wr_role,
    input logic [     `KAY_GROUP_W-1:0] rep_wr_uplink_group,
    input logic [      `KAY_RANK_W-1:0] rep_wr_uplink_rank,
    input logic [     `KAY_EPOCH_W-1:0] rep_wr_epoch,
    input logic [    `KAY_REDUCE_W-1:0] rep_wr_reduce,
    input logic [      `KAY_COLL_W-1:0] rep_wr_coll,
    input logic                         dec_valid,
    input logic [      `KAY_PORT_W-1:0] dec_port,
    input logic [    `KAY_REASON_W-1:0] dec_outcome,
    input logic [     `KAY_GROUP_W-1:0] dec_group,
    input logic                         dec_credited,
    input logic                         dec_fault,
    input logic                         pbit_wr_valid,
    input logic [     `KAY_GROUP_W-1:0] pbit_wr_group,
    input logic [            PORTS-1:0] pbit_wr_bits,
    input logic [          2*PORTS-1:0] pbit_wr_gens,
    input logic [            PORTS-1:0] work_ready,
    input logic [            PORTS-1:0] copy_taken_valid,
    input logic [PORTS*`KAY_SLOT_W-1:0] copy_taken_slot,
    input logic [            PORTS-1:0] copy_taken_ecc
);

  localparam int GROUPS = `KAY_GROUPS;
  localparam int MM = MAX_MEMBERS;
  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int KIND_W = `KAY_WORK_W;
  localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  logic                           rst_n = 1'b0;
  logic                           rep_ready;
  logic [        `KAY_GROUPS-1:0] status_pending;
  logic [              PORTS-1:0] work_valid;
  logic [  PORTS*`KAY_SLOT_W-1:0] work_slot;
  logic [  PORTS*`KAY_WORK_W-1:0] work_kind;
  logic [ PORTS*`KAY_GROUP_W-1:0] work_group;
  logic [ PORTS*`KAY_CHUNK_W-1:0] work_chunk;
  logic [ PORTS*`KAY_COUNT_W-1:0] work_count;
  logic [   PORTS*`KAY_FMT_W-1:0] work_out_fmt;
  logic [ PORTS*`KAY_SCALE_W-1:0] work_out_scale;
  logic [              PORTS-1:0] work_sat_policy;
  logic [            PORTS*8-1:0] work_flags;
  logic [           PORTS*MM-1:0] work_members;
  logic [           PORTS*MM-1:0] work_children;
  logic [ PORTS*`KAY_EPOCH_W-1:0] work_epoch;
  logic [PORTS*`KAY_REDUCE_W-1:0] work_reduce;
  logic [  PORTS*`KAY_COLL_W-1:0] work_coll;
  logic [ PORTS*`KAY_GROUP_W-1:0] work_uplink_group;
  logic [  PORTS*`KAY_RANK_W-1:0] work_uplink_rank;
  logic [PORTS*`KAY_LINK_GEN_W-1:0] work_link_gen;
  logic [              PORTS-1:0] work_held;
  logic [              PORTS-1:0] work_partial;
  logic                           copied_valid;
  logic [        `KAY_SLOT_W-1:0] copied_slot;
  logic                           copied_ecc;
  logic                           copied_seq;
  logic [              SLOTS-1:0] partial_owed;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  // Status requests are left out, since they only add group items, which
  // the busy marks bring as well
  kay_replicator #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_dut (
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
      .rep_wr_parent2_port(rep_wr_parent2_port),
      .rep_wr_parent2_en  (rep_wr_parent2_en),
      .rep_wr_alt         (rep_wr_alt),
      .rep_wr_role        (rep_wr_role),
      .rep_wr_uplink_group(rep_wr_uplink_group),
      .rep_wr_uplink_rank (rep_wr_uplink_rank),
      .rep_wr_epoch       (rep_wr_epoch),
      .rep_wr_reduce      (rep_wr_reduce),
      .rep_wr_coll        (rep_wr_coll),
      .status_valid       (1'b0),
      .status_group       ({`KAY_GROUP_W{1'b0}}),
      .status_flags       (8'd0),
      .status_pending     (status_pending),
      .status_done        ({PORTS{1'b0}}),
      .dec_valid          (dec_valid),
      .dec_port           (dec_port),
      .dec_outcome        (dec_outcome),
      .dec_group          (dec_group),
      .dec_credited       (dec_credited),
      .dec_fault          (dec_fault),
      .pbit_wr_valid      (pbit_wr_valid),
      .pbit_wr_group      (pbit_wr_group),
      .pbit_wr_bits       (pbit_wr_bits),
      .pbit_wr_gens       (pbit_wr_gens),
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

  // ==========================================================================
  // Completion and egress
  // ==========================================================================
  // Completion hands a slot over again only after the copied report that
  // carries the slot's sequence bit, which it inverts at every request,
  // except that a result or abort may follow a partial at once, as after a
  // voided partial. An egress port reports a copy only for a slot item it
  // has taken.

  logic [      SLOTS-1:0] slot_out_reg;
  logic [      SLOTS-1:0] slot_seq_reg;
  logic [      SLOTS-1:0] slot_partial_reg;
  logic [PORTS*SLOTS-1:0] copy_owed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_out_reg  <= '0;
      copy_owed_reg <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (rep_valid && rep_ready && (rep_slot == slot)) begin
          slot_out_reg[slot] <= 1'b1;
        end else if (copied_valid && (copied_slot == slot) && (copied_seq == slot_seq_reg[slot]))
        begin
          slot_out_reg[slot] <= 1'b0;
        end
        for (int port = 0; port < PORTS; port++) begin
          if (work_valid[port] && work_ready[port] &&
              (work_slot[port*SLOT_W+:SLOT_W] == slot) &&
              !(work_kind[port*KIND_W+:KIND_W] inside {`KAY_WORK_GROUP_BUSY, `KAY_WORK_STATUS}))
          begin
            copy_owed_reg[port*SLOTS+slot] <= 1'b1;
          end else if (copy_taken_valid[port] &&
                       (copy_taken_slot[port*SLOT_W+:SLOT_W] == slot)) begin
            copy_owed_reg[port*SLOTS+slot] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rep_valid && rep_ready) begin
      slot_seq_reg[rep_slot[SLOT_IDX_W-1:0]]     <= rep_seq;
      slot_partial_reg[rep_slot[SLOT_IDX_W-1:0]] <= (rep_kind == `KAY_WORK_PARTIAL);
    end
  end

  wire move_stage = u_dut.stage_valid_reg && u_dut.busy_reg[u_dut.stage_index];
  wire [PORTS-1:0] stage_owed = u_dut.pending_reg[u_dut.stage_index*PORTS+:PORTS] |
      u_dut.void_owed_reg[u_dut.stage_index*PORTS+:PORTS];

  // ==========================================================================
  // Assumptions
  // ==========================================================================
  // LOAD keeps collective 3 out and the port masks apart. It gives a second
  // port only to a port whose one rank is a child, onto another port in
  // range without members, and no two ports the same second port.

  always_comb begin
    assume (u_dut.u_replicator_owner_props.slot_reg < SLOTS);
    if (rep_valid) begin
      assume (rep_slot < SLOTS);
      assume (rep_seq != slot_seq_reg[rep_slot[SLOT_IDX_W-1:0]]);
      assume (!slot_out_reg[rep_slot[SLOT_IDX_W-1:0]] ||
          (slot_partial_reg[rep_slot[SLOT_IDX_W-1:0]] &&
          ((rep_kind == `KAY_WORK_RESULT) || (rep_kind == `KAY_WORK_ABORT))));
      assume (rep_group < GROUPS);
      assume (rep_kind inside {`KAY_WORK_RESULT, `KAY_WORK_ABORT, `KAY_WORK_PARTIAL,
          `KAY_WORK_REPLAY});
    end
    if (rep_wr_valid) begin
      assume (rep_wr_group < GROUPS);
      assume (rep_wr_parent_port < PORTS);
      assume (rep_wr_coll != 2'd3);
      assume (rep_wr_parent2_port < PORTS);
      for (int port = 0; port < PORTS; port++) begin
        for (int other = port + 1; other < PORTS; other++) begin
          assume ((rep_wr_port_members[port*MM+:MM] & rep_wr_port_members[other*MM+:MM]) == '0);
        end
        if (rep_wr_alt[port*`KAY_ALT_W+`KAY_PORT_W]) begin
          assume ((rep_wr_port_members[port*MM+:MM] != '0) &&
              ((rep_wr_port_members[port*MM+:MM] & (rep_wr_port_members[port*MM+:MM] - 1'b1)) ==
              '0));
          assume ((rep_wr_port_members[port*MM+:MM] & ~rep_wr_children) == '0);
          assume (rep_wr_alt[port*`KAY_ALT_W+:`KAY_PORT_W] != port);
          assume (rep_wr_alt[port*`KAY_ALT_W+:`KAY_PORT_W] < PORTS);
          for (int other = 0; other < PORTS; other++) begin
            if (rep_wr_alt[port*`KAY_ALT_W+:`KAY_PORT_W] == other) begin
              assume (rep_wr_port_members[other*MM+:MM] == '0);
            end
            if ((other != port) && rep_wr_alt[other*`KAY_ALT_W+`KAY_PORT_W]) begin
              assume (rep_wr_alt[other*`KAY_ALT_W+:`KAY_PORT_W] !=
                  rep_wr_alt[port*`KAY_ALT_W+:`KAY_PORT_W]);
            end
          end
        end
      end
    end
    if (pbit_wr_valid) begin
      assume (pbit_wr_group < GROUPS);
    end
    // LOAD keeps members and children off the parent ports, so a request
    // that passes a voided partial never meets it in a port
    if (u_dut.stage_valid_reg) begin
      assume ((u_dut.item_valid & stage_owed) == '0);
    end
    if (dec_valid) begin
      assume (dec_port < PORTS);
      assume (dec_group < GROUPS);
    end
    for (int port = 0; port < PORTS; port++) begin
      if (copy_taken_valid[port]) begin
        assume (copy_taken_slot[port*SLOT_W+:SLOT_W] < SLOTS);
        assume (copy_owed_reg[port*SLOTS+copy_taken_slot[port*SLOT_W+:SLOT_IDX_W]]);
      end
    end
  end

  // ==========================================================================
  // Copies owed aside
  // ==========================================================================
  // A slot and port owe copies of one request at most, partial_owed shows
  // the copies owed aside, and those never raise the slot's error.

  logic [SLOTS-1:0] owed_error;

  always_comb begin
    owed_error = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (u_dut.taken[slot*PORTS+port] && copy_taken_ecc[port] &&
            !u_dut.void_owed_reg[slot*PORTS+port]) begin
          owed_error[slot] = 1'b1;
        end
      end
    end
  end

  logic [SLOTS-1:0] ecc_last_reg;
  logic [SLOTS-1:0] error_last_reg;
  logic             checked_reg = 1'b0;

  always_ff @(posedge clk) begin
    ecc_last_reg   <= u_dut.ecc_reg;
    error_last_reg <= owed_error;
    checked_reg    <= rst_n;
  end

  always_comb begin
    if (rst_n) begin
      assert ((u_dut.pending_reg & u_dut.void_owed_reg) == '0);
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (partial_owed[slot] == (u_dut.void_owed_reg[slot*PORTS+:PORTS] != '0));
        if (checked_reg && !ecc_last_reg[slot] && !error_last_reg[slot]) begin
          assert (!u_dut.ecc_reg[slot]);
        end
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  // A reduce-scatter result of the tracked slot leaves port 0 through its
  // queue and a slot table fetch, within the depth of the bounded proof.

`ifdef REACH
  // A result passes a partial that still owes its copy, and the copy is
  // taken aside
  always_comb begin
    if (rst_n) begin
      cover (move_stage && (u_dut.pending_reg[u_dut.stage_index*PORTS+:PORTS] != '0) &&
          (u_dut.item_valid != '0));
      cover (u_dut.taken_void != '0);
    end
  end

  wire tracked_scatter = u_dut.u_replicator_owner_props.tracked_reg &&
      u_dut.u_replicator_owner_props.scatter_result;

  always_comb begin
    if (rst_n) begin
      cover (tracked_scatter && u_dut.g_port[0].u_port.take_fetch &&
          (u_dut.g_port[0].u_port.fetch_slot_reg == u_dut.u_replicator_owner_props.slot_reg));
    end
  end

  // A tracked abort moved onto port 1 leaves with the held flag
  wire tracked_moved = u_dut.u_replicator_owner_props.tracked_reg &&
      (u_dut.u_replicator_owner_props.kind_reg == `KAY_WORK_ABORT) &&
      u_dut.u_replicator_owner_props.bits_reg[0];

  always_comb begin
    if (rst_n) begin
      cover (tracked_moved && work_valid[1] && work_held[1] &&
          (work_slot[SLOT_W+:SLOT_W] == u_dut.u_replicator_owner_props.slot_reg));
    end
  end
`endif

endmodule
