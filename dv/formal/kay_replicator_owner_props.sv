// ============================================================================
// kay_replicator_owner_props.sv
// Receivers of result and abort items by collective
// ============================================================================

`include "kay_defs.vh"

module kay_replicator_owner_props #(
    parameter int PORTS       = 8,
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rep_valid,
    input logic                         rep_ready,
    input logic [      `KAY_SLOT_W-1:0] rep_slot,
    input logic [      `KAY_WORK_W-1:0] rep_kind,
    input logic [     `KAY_GROUP_W-1:0] rep_group,
    input logic [      `KAY_RANK_W-1:0] rep_owner,
    input logic [      MAX_MEMBERS-1:0] rep_ranks,
    input logic                         rep_wr_valid,
    input logic [     `KAY_GROUP_W-1:0] rep_wr_group,
    input logic [PORTS*MAX_MEMBERS-1:0] rep_wr_port_members,
    input logic [      MAX_MEMBERS-1:0] rep_wr_children,
    input logic [      `KAY_COLL_W-1:0] rep_wr_coll,
    input logic [ PORTS*`KAY_ALT_W-1:0] rep_wr_alt,
    input logic                         pbit_wr_valid,
    input logic [     `KAY_GROUP_W-1:0] pbit_wr_group,
    input logic [            PORTS-1:0] pbit_wr_bits,
    input logic                         stage_valid_reg,
    input logic [      `KAY_SLOT_W-1:0] stage_slot_reg,
    input logic [            PORTS-1:0] item_valid,
    input logic [            PORTS-1:0] work_valid,
    input logic [PORTS*`KAY_SLOT_W-1:0] work_slot,
    input logic [PORTS*`KAY_WORK_W-1:0] work_kind,
    input logic [PORTS*`KAY_COLL_W-1:0] work_coll,
    input logic [PORTS*MAX_MEMBERS-1:0] work_members,
    input logic [PORTS*MAX_MEMBERS-1:0] work_children,
    input logic [            PORTS-1:0] work_held,
    input logic [            PORTS-1:0] work_partial
);

  localparam int GROUPS = `KAY_GROUPS;
  localparam int MM = MAX_MEMBERS;
  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int KIND_W = `KAY_WORK_W;
  localparam int COLL_W = `KAY_COLL_W;
  localparam int RANK_W = `KAY_RANK_W;
  localparam int INDEX_W = $clog2(GROUPS);
  localparam int PORT_W = `KAY_PORT_W;
  localparam int ALT_W = PORTS * `KAY_ALT_W;

  // ==========================================================================
  // Group copy
  // ==========================================================================
  // Collective, port members, children and second ports of every loaded
  // group, as LOAD wrote them, and the port bits of the tracker's last word.
  // A group never loaded, or without a port-bit word, since reset is not
  // followed.

  logic [  GROUPS-1:0] loaded_reg;
  logic [  GROUPS-1:0] bits_known_reg;
  logic [  COLL_W-1:0] coll_copy     [GROUPS];
  logic [PORTS*MM-1:0] members_copy  [GROUPS];
  logic [      MM-1:0] children_copy [GROUPS];
  logic [   ALT_W-1:0] alt_copy      [GROUPS];
  logic [   PORTS-1:0] bits_copy     [GROUPS];
  logic [ INDEX_W-1:0] load_index;
  logic [ INDEX_W-1:0] bits_index;
  logic [ INDEX_W-1:0] request_index;
  logic                load;
  logic                bits_write;

  assign load_index    = rep_wr_group[INDEX_W-1:0];
  assign bits_index    = pbit_wr_group[INDEX_W-1:0];
  assign request_index = rep_group[INDEX_W-1:0];
  assign load          = rep_wr_valid && (rep_wr_group < GROUPS);
  assign bits_write    = pbit_wr_valid && (pbit_wr_group < GROUPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg     <= '0;
      bits_known_reg <= '0;
    end else begin
      if (load) begin
        loaded_reg[load_index] <= 1'b1;
      end
      if (bits_write) begin
        bits_known_reg[bits_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      coll_copy[load_index]     <= rep_wr_coll;
      members_copy[load_index]  <= rep_wr_port_members;
      children_copy[load_index] <= rep_wr_children;
      alt_copy[load_index]      <= rep_wr_alt;
    end
    if (bits_write) begin
      bits_copy[bits_index] <= pbit_wr_bits;
    end
  end

  // ==========================================================================
  // Tracked slot
  // ==========================================================================
  // One slot number is followed from the request that takes it. The proof
  // starts the register at any value, the simulation picks it at random in
  // reset. A LOAD in the cycle of the request leaves the request with the
  // old context, as the mask read does, while a port-bit word in that cycle
  // already applies.

  logic [SLOT_W-1:0] slot_reg;

  always_ff @(posedge clk) begin
`ifndef FORMAL
    if (!rst_n) begin
      slot_reg <= SLOT_W'($urandom_range(SLOTS - 1));
    end
`else
    slot_reg <= slot_reg;
`endif
  end

  // Request fields and the group's context at the request
  logic                taken_here;
  logic                tracked_reg;
  logic [  KIND_W-1:0] kind_reg;
  logic [  RANK_W-1:0] owner_reg;
  logic [  COLL_W-1:0] coll_reg;
  logic [PORTS*MM-1:0] members_reg;
  logic [      MM-1:0] children_reg;
  logic [   ALT_W-1:0] alt_reg;
  logic [   PORTS-1:0] bits_reg;
  logic [      MM-1:0] ranks_reg;
  logic                bits_now;

  assign bits_now = bits_write && (bits_index == request_index);
  assign taken_here = rep_valid && rep_ready && (rep_slot == slot_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
    end else if (taken_here) begin
      tracked_reg <= (rep_group < GROUPS) && loaded_reg[request_index] &&
          (bits_known_reg[request_index] || bits_now) &&
          ((rep_kind == `KAY_WORK_RESULT) || (rep_kind == `KAY_WORK_ABORT));
    end
  end

  always_ff @(posedge clk) begin
    if (taken_here) begin
      kind_reg     <= rep_kind;
      owner_reg    <= rep_owner;
      coll_reg     <= coll_copy[request_index];
      members_reg  <= members_copy[request_index];
      children_reg <= children_copy[request_index];
      alt_reg      <= alt_copy[request_index];
      bits_reg     <= bits_now ? pbit_wr_bits : bits_copy[request_index];
      ranks_reg    <= rep_ranks;
    end
  end

  // ==========================================================================
  // Expected receivers
  // ==========================================================================
  // A reduce-scatter result and an all-gather abort keep only the owner.
  // Every other result and abort goes to every member and child of the
  // group, on the port that holds it, or on its second port when the port
  // bit names that. An abort carries the held flag on a port where it
  // reaches a child in the rank bitmap from a port with a second port.

  wire [MM-1:0] owner_hot = {{(MM - 1) {1'b0}}, 1'b1} << owner_reg;
  wire scatter_result = (kind_reg == `KAY_WORK_RESULT) && (coll_reg == `KAY_COLL_SCATTER);
  wire owner_only = scatter_result ||
      ((kind_reg == `KAY_WORK_ABORT) && (coll_reg == `KAY_COLL_GATHER));
  wire [MM-1:0] keep = owner_only ? owner_hot : {MM{1'b1}};

  logic [   PORTS-1:0] want_port;
  logic [   PORTS-1:0] owner_port;
  logic [   PORTS-1:0] want_held;
  logic [PORTS*MM-1:0] want_ranks;
  logic [PORTS*MM-1:0] owner_ranks;
  logic [PORTS*MM-1:0] second_ranks;

  // Each rank goes to the port that holds it, or to that port's second port
  always_comb begin
    want_ranks   = '0;
    owner_ranks  = '0;
    second_ranks = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int q = 0; q < PORTS; q++) begin
        if ((q == p) ? !(alt_reg[p*`KAY_ALT_W+PORT_W] && bits_reg[p]) :
            (alt_reg[p*`KAY_ALT_W+PORT_W] && bits_reg[p] &&
             (alt_reg[p*`KAY_ALT_W+:PORT_W] == q))) begin
          want_ranks[q*MM+:MM]  = want_ranks[q*MM+:MM] | (members_reg[p*MM+:MM] & keep);
          owner_ranks[q*MM+:MM] = owner_ranks[q*MM+:MM] | (members_reg[p*MM+:MM] & owner_hot);
          if (alt_reg[p*`KAY_ALT_W+PORT_W]) begin
            second_ranks[q*MM+:MM] = second_ranks[q*MM+:MM] | (members_reg[p*MM+:MM] & keep);
          end
        end
      end
    end
    for (int q = 0; q < PORTS; q++) begin
      want_port[q]  = |want_ranks[q*MM+:MM];
      owner_port[q] = |owner_ranks[q*MM+:MM];
      want_held[q]  = (kind_reg == `KAY_WORK_ABORT) &&
          (|(second_ranks[q*MM+:MM] & children_reg & ranks_reg));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_owner_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tracked_reg && stage_valid_reg && (stage_slot_reg == slot_reg)) ||
      (item_valid == want_port))
  else $error("%m: slot %0d pushed to ports %b, expected %b", slot_reg, item_valid, want_port);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    wire [KIND_W-1:0] kind = work_kind[p*KIND_W+:KIND_W];
    // A voided partial may show the fields of the request that followed it
    wire item_here = tracked_reg && work_valid[p] && (work_slot[p*SLOT_W+:SLOT_W] == slot_reg) &&
        !work_partial[p] && ((kind == `KAY_WORK_RESULT) || (kind == `KAY_WORK_ABORT));

    // A reduce-scatter result item goes only to the owner's port
    a_scatter_owner_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(item_here && scatter_result) || (owner_port[p] &&
        (work_members[p*MM+:MM] == (owner_hot & ~children_reg)) &&
        (work_children[p*MM+:MM] == (owner_hot & children_reg))))
    else
      $error(
          "%m: reduce-scatter result of slot %0d on port %0d, owner %0d", slot_reg, p, owner_reg
      );

    a_item_receivers :
    assert property (@(posedge clk) disable iff (!rst_n)
        !item_here || (want_port[p] &&
        (work_members[p*MM+:MM] == (want_ranks[p*MM+:MM] & ~children_reg)) &&
        (work_children[p*MM+:MM] == (want_ranks[p*MM+:MM] & children_reg)) &&
        (work_held[p] == want_held[p]) && (work_coll[p*COLL_W+:COLL_W] == coll_reg)))
    else
      $error(
          "%m: slot %0d item on port %0d names members %h and children %h",
          slot_reg,
          p,
          work_members[p*MM+:MM],
          work_children[p*MM+:MM]
      );
  end

endmodule

bind kay_replicator kay_replicator_owner_props #(
    .PORTS      (PORTS),
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_replicator_owner_props (.*);
