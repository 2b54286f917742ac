// ============================================================================
// kay_chunk_tracker_props.sv
// Tracker acceptance, slot count and decision order properties
// ============================================================================

`include "kay_defs.vh"

// Groups whose slot counts are followed. The proof cuts the group memory to
// two entries and sets this to match.
`ifndef KAY_PROPS_GROUPS
`define KAY_PROPS_GROUPS `KAY_GROUPS
`endif

module kay_chunk_tracker_props #(
    parameter int PORTS       = 8,
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    // Descriptors and decisions
    input logic [             PORTS-1:0] desc_ready,
    input logic                          ctl_ready,
    input logic                          abreq_ready,
    input logic                          free_ready,
    input logic [PORTS*`KAY_GROUP_W-1:0] desc_group,
    input logic [PORTS*`KAY_CHUNK_W-1:0] desc_chunk,
    input logic [ PORTS*`KAY_RANK_W-1:0] desc_rank,
    input logic                          dec_valid,
    input logic [       `KAY_PORT_W-1:0] dec_port,
    input logic [     `KAY_REASON_W-1:0] dec_outcome,
    input logic [       `KAY_SLOT_W-1:0] dec_slot,
    input logic [      `KAY_ALLOC_W-1:0] dec_alloc,
    input logic [      `KAY_GROUP_W-1:0] dec_group,
    input logic [      `KAY_CHUNK_W-1:0] dec_chunk,
    input logic [       `KAY_RANK_W-1:0] dec_rank,
    input logic [                   3:0] dec_opcode,
    input logic [     `KAY_REDUCE_W-1:0] dec_reduce,
    input logic [       `KAY_COLL_W-1:0] dec_coll,
    input logic                          dec_fault,
    input logic                          alloc_valid,
    input logic [       `KAY_SLOT_W-1:0] alloc_slot,
    input logic [      `KAY_ALLOC_W-1:0] alloc_alloc,
    input logic                          full_valid,
    // Decision stage and commit
    input logic [                   1:0] s3_kind_reg,
    input logic [       `KAY_SLOT_W-1:0] s3_slot_reg,
    input logic [      `KAY_ALLOC_W-1:0] s3_alloc_reg,
    input logic [      `KAY_QUOTA_W-1:0] s3_quota_reg,
    input logic [                   3:0] s3_opcode_reg,
    input logic                          s3_tree,
    input logic                          slot_wr_en,
    input logic [       `KAY_SLOT_W-1:0] slot_wr_slot,
    input logic                          slot_wr_pair,
    input logic                          slot_wr_in_use,
    input logic [                   2:0] slot_wr_state,
    input logic [      `KAY_GROUP_W-1:0] slot_wr_group,
    input logic [      `KAY_CHUNK_W-1:0] slot_wr_chunk,
    input logic                          group_wr_en,
    input logic [      `KAY_GROUP_W-1:0] group_wr_group,
    input logic [                   1:0] group_wr_status,
    input logic [    `KAY_MEMBERS_W-1:0] group_wr_slots,
    input logic [      `KAY_CHUNK_W-1:0] group_wr_base,
    input logic [             SLOTS-1:0] slot_in_use
);

  localparam int GROUPS = `KAY_PROPS_GROUPS;
  localparam int LATENCY = 4;
  localparam int GROUP_W = `KAY_GROUP_W;
  localparam int CHUNK_W = `KAY_CHUNK_W;
  localparam int RANK_W = `KAY_RANK_W;
  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int ALLOC_W = `KAY_ALLOC_W;
  localparam int COUNT_W = `KAY_MEMBERS_W;
  localparam int AGE_W = 3;

  localparam logic [1:0] EV_DESC = 2'd0;
  localparam logic [1:0] EV_FREE = 2'd3;
  localparam logic [2:0] SLOT_HOLDING = 3'd4;

  // Accepted contributions. Results and acknowledgements accepted into a
  // slot carry no member rank.
  wire                          accepted = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) &&
                                           (dec_opcode == `KAY_OP_CONTRIB);
  wire released = slot_wr_en && !slot_wr_in_use;
  wire alloc_pair = alloc_valid && dec_reduce[`KAY_REDUCE_EXACT_BIT];
  wire alloc_gather = alloc_valid && (dec_coll == `KAY_COLL_GATHER);

  // ==========================================================================
  // Slot shadow
  // ==========================================================================
  // Allocation number, ranks and count of contributions accepted since the
  // allocation, from the event outputs. Key and group from the commit bus.
  // An exact chunk's allocation also holds the odd slot of its pair,
  // reserved until the free of the even slot.

  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0] reserved;
  logic [SLOTS*ALLOC_W-1:0] number;
  logic [SLOTS*MAX_MEMBERS-1:0] ranks;
  logic [SLOTS*GROUP_W-1:0] key_group;
  logic [SLOTS*CHUNK_W-1:0] key_chunk;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam logic [SLOT_W-1:0] INDEX = SLOT_W'(slot);
      localparam logic [SLOT_W-1:0] PARTNER = SLOT_W'(slot ^ 1);

      logic                   held_reg;
      logic                   reserved_reg;
      logic                   gather_reg;
      logic [            1:0] accepts_reg;
      logic [    ALLOC_W-1:0] number_reg;
      logic [MAX_MEMBERS-1:0] ranks_reg;
      logic [    GROUP_W-1:0] group_reg;
      logic [    CHUNK_W-1:0] chunk_reg;

      wire                    alloc_here = alloc_valid && (alloc_slot == INDEX);
      wire                    reserve_here = alloc_pair && (alloc_slot == PARTNER);
      wire                    accept_here = accepted && (dec_slot == INDEX);
      wire                    write_here = slot_wr_en && ((slot_wr_slot == INDEX) ||
                                                          (slot_wr_pair && (slot_wr_slot == PARTNER)));
      wire  [MAX_MEMBERS-1:0] rank_bit = MAX_MEMBERS'(1) << dec_rank;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held_reg     <= 1'b0;
          reserved_reg <= 1'b0;
          gather_reg   <= 1'b0;
          accepts_reg  <= '0;
          number_reg   <= '0;
          ranks_reg    <= '0;
        end else begin
          if (alloc_here) begin
            held_reg     <= 1'b1;
            reserved_reg <= 1'b0;
            gather_reg   <= alloc_gather;
            accepts_reg  <= 2'd1;
            number_reg   <= alloc_alloc;
            ranks_reg    <= rank_bit;
          end else if (reserve_here) begin
            held_reg     <= 1'b1;
            reserved_reg <= 1'b1;
            gather_reg   <= 1'b0;
          end else begin
            if (released && write_here) begin
              held_reg     <= 1'b0;
              reserved_reg <= 1'b0;
            end
            if (accept_here) begin
              ranks_reg <= ranks_reg | rank_bit;
              if (accepts_reg != 2'd3) accepts_reg <= accepts_reg + 2'd1;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (write_here) begin
          group_reg <= slot_wr_group;
          chunk_reg <= slot_wr_chunk;
        end
      end

      // An all-gather allocation accepts its owner's contribution and no
      // other one, so its count stays one until the free
      a_gather_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(held_reg && !reserved_reg && gather_reg) || ((accepts_reg == 2'd1) && !accept_here))
      else $error("%m: all-gather slot %0d accepted a second contribution", slot);

      assign held[slot]                           = held_reg;
      assign reserved[slot]                       = reserved_reg;
      assign number[slot*ALLOC_W+:ALLOC_W]        = number_reg;
      assign ranks[slot*MAX_MEMBERS+:MAX_MEMBERS] = ranks_reg;
      assign key_group[slot*GROUP_W+:GROUP_W]     = group_reg;
      assign key_chunk[slot*CHUNK_W+:CHUNK_W]     = chunk_reg;
    end
  endgenerate

  logic [GROUPS*CHUNK_W-1:0] group_base;

  // Shadow of the decided slot and of the released slot
  logic                      dec_held;
  logic [       ALLOC_W-1:0] dec_number;
  logic [   MAX_MEMBERS-1:0] dec_ranks;
  logic [       GROUP_W-1:0] dec_key_group;
  logic [       CHUNK_W-1:0] dec_key_chunk;
  logic                      release_held;
  logic [       ALLOC_W-1:0] release_number;

  always_comb begin
    dec_held       = 1'b0;
    dec_number     = '0;
    dec_ranks      = '0;
    dec_key_group  = '0;
    dec_key_chunk  = '0;
    release_held   = 1'b0;
    release_number = '0;
    for (int index = 0; index < SLOTS; index++) begin
      if (dec_slot == SLOT_W'(index)) begin
        dec_held      = held[index];
        dec_number    = number[index*ALLOC_W+:ALLOC_W];
        dec_ranks     = ranks[index*MAX_MEMBERS+:MAX_MEMBERS];
        dec_key_group = key_group[index*GROUP_W+:GROUP_W];
        dec_key_chunk = key_chunk[index*CHUNK_W+:CHUNK_W];
      end
      if (slot_wr_slot == SLOT_W'(index)) begin
        release_held   = held[index];
        release_number = number[index*ALLOC_W+:ALLOC_W];
      end
    end
  end

  wire dec_rank_seen = (32'(dec_rank) < MAX_MEMBERS) ? dec_ranks[dec_rank] : 1'b1;
  wire hit_accepted = accepted && !alloc_valid;

  // ==========================================================================
  // Acceptance and release
  // ==========================================================================

  a_alloc_with_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_valid || (accepted && (dec_slot == alloc_slot) && (dec_alloc == alloc_alloc) &&
                       (32'(dec_rank) < MAX_MEMBERS)))
  else $error("%m: allocation of slot %0d without its accepting decision", alloc_slot);

  a_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hit_accepted || (dec_held && (dec_alloc == dec_number) && !dec_rank_seen))
  else
    $error("%m: rank %0d accepted again in slot %0d allocation %0d", dec_rank, dec_slot, dec_alloc);

  a_accept_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hit_accepted || ((dec_group == dec_key_group) && (dec_chunk == dec_key_chunk)))
  else $error("%m: slot %0d accepted a member of another chunk", dec_slot);

  // The owner's contribution of an all-gather chunk is its last member
  a_gather_full :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_gather || full_valid)
  else $error("%m: all-gather slot %0d allocated without its last member", alloc_slot);

  // A fault decision comes from a commit that wrote neither a slot nor a
  // group, and neither allocates nor completes
  logic wrote_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) wrote_reg <= 1'b0;
    else wrote_reg <= slot_wr_en || group_wr_en;
  end

  a_fault_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dec_valid && dec_fault) ||
      (!wrote_reg && !alloc_valid && !full_valid && (dec_outcome != `KAY_RSN_ACCEPTED)))
  else $error("%m: fault decision of slot %0d changed the tracker state", dec_slot);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !released || (release_held && (s3_kind_reg == EV_FREE) && (s3_alloc_reg == release_number)))
  else $error("%m: slot %0d released twice or by a stale free", slot_wr_slot);

  // ==========================================================================
  // Slots per group
  // ==========================================================================
  // The group record and the slot records change in the same commit, so the
  // count of each group equals its slots in use after every cycle.

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam logic [GROUP_W-1:0] INDEX = GROUP_W'(group);

      logic [        1:0] status_reg;
      logic [COUNT_W-1:0] count_reg;
      logic [CHUNK_W-1:0] base_reg;
      logic [COUNT_W-1:0] in_use;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          status_reg <= `KAY_GSTAT_FREE;
        end else if (group_wr_en && (group_wr_group == INDEX)) begin
          status_reg <= group_wr_status;
        end
      end

      always_ff @(posedge clk) begin
        if (group_wr_en && (group_wr_group == INDEX)) begin
          count_reg <= group_wr_slots;
          base_reg  <= group_wr_base;
        end
      end

      always_comb begin
        in_use = '0;
        for (int index = 0; index < SLOTS; index++) begin
          if (slot_in_use[index] && (key_group[index*GROUP_W+:GROUP_W] == INDEX)) begin
            in_use = in_use + 1'b1;
          end
        end
      end

      assign group_base[group*CHUNK_W+:CHUNK_W] = base_reg;

      a_group_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          (status_reg == `KAY_GSTAT_FREE) ? (in_use == '0) : (count_reg == in_use))
      else $error("%m: group %0d counts %0d slots, %0d in use", group, count_reg, in_use);
    end
  endgenerate

  // An allocation takes a free slot, and the quota is that of the descriptor
  logic written_in_use;
  logic [SLOTS-1:0] alloc_onehot;

  always_comb begin
    written_in_use = 1'b0;
    alloc_onehot   = '0;
    for (int index = 0; index < SLOTS; index++) begin
      if (slot_wr_slot == SLOT_W'(index)) begin
        written_in_use = slot_in_use[index];
      end
      if (alloc_valid && (alloc_slot == SLOT_W'(index))) begin
        alloc_onehot[index] = 1'b1;
      end
      if (alloc_pair && (alloc_slot == SLOT_W'(index ^ 1))) begin
        alloc_onehot[index] = 1'b1;
      end
    end
  end

  wire  alloc_commit = slot_wr_en && slot_wr_in_use && !written_in_use;

  // Only the window's base chunk of a tree group may go beyond the quota
  logic at_base;

  always_comb begin
    at_base = 1'b0;
    for (int index = 0; index < GROUPS; index++) begin
      if ((slot_wr_group == GROUP_W'(index)) &&
          (slot_wr_chunk == group_base[index*CHUNK_W+:CHUNK_W])) begin
        at_base = 1'b1;
      end
    end
  end

  a_quota :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_commit || (group_wr_en && ((group_wr_slots <= COUNT_W'(s3_quota_reg)) ||
                                        (s3_tree && at_base))))
  else $error("%m: group %0d above its quota of %0d", group_wr_group, s3_quota_reg);

  // ==========================================================================
  // Events and tree rows
  // ==========================================================================

  wire s3_desc = (s3_kind_reg == EV_DESC);
  wire s3_ack_or_nack = (s3_opcode_reg == `KAY_OP_ACK) || (s3_opcode_reg == `KAY_OP_NACK_BUSY) ||
                        (s3_opcode_reg == `KAY_OP_NACK_ABORT) ||
                        (s3_opcode_reg == `KAY_OP_NACK_DRAIN);

  wire [PORTS+2:0] taken_events = {desc_ready, ctl_ready, abreq_ready, free_ready};

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) (taken_events & (taken_events - 1'b1)) == '0)
  else $error("%m: more than one event taken in a cycle");

  // Acknowledgements and NACKs from the parent never change a slot
  a_ack_nack_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(s3_desc && s3_ack_or_nack && slot_wr_en))
  else $error("%m: opcode %0d wrote slot %0d", s3_opcode_reg, slot_wr_slot);

  // A result writes a slot only to hold the parent's result
  a_result_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s3_desc && (s3_opcode_reg == `KAY_OP_RESULT) && slot_wr_en) ||
      (slot_wr_in_use && (slot_wr_state == SLOT_HOLDING)))
  else $error("%m: result wrote slot %0d with state %0d", slot_wr_slot, slot_wr_state);

  // Results, acknowledgements and NACKs never allocate
  a_alloc_contribution :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s3_desc && (s3_opcode_reg != `KAY_OP_CONTRIB) && alloc_commit))
  else $error("%m: opcode %0d allocated slot %0d", s3_opcode_reg, slot_wr_slot);

  // ==========================================================================
  // Slot pairs
  // ==========================================================================
  // No slot belongs to two chunks: the odd slot of an exact pair is never
  // allocated, written, accepted into or named while its partner holds the
  // chunk.

  logic written_reserved;
  logic dec_reserved;

  always_comb begin
    written_reserved = 1'b0;
    dec_reserved     = 1'b0;
    for (int index = 0; index < SLOTS; index++) begin
      if (slot_wr_slot == SLOT_W'(index)) written_reserved = reserved[index];
      if (dec_slot == SLOT_W'(index)) dec_reserved = reserved[index];
    end
  end

  a_pair_even :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_pair || !alloc_slot[0])
  else $error("%m: exact chunk allocated odd slot %0d", alloc_slot);

  a_reserved_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_wr_en && written_reserved))
  else $error("%m: reserved slot %0d written", slot_wr_slot);

  a_reserved_unnamed :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_valid && dec_reserved))
  else $error("%m: decision names reserved slot %0d", dec_slot);

  // Slot flags against the event outputs, one cycle behind the commit
  a_slots_match :
  assert property (@(posedge clk) disable iff (!rst_n) slot_in_use == (held | alloc_onehot))
  else $error("%m: slots in use %b, allocated and not freed %b", slot_in_use, held | alloc_onehot);

  // ==========================================================================
  // Decision order
  // ==========================================================================
  // One taken descriptor per port is followed to its decision, with the
  // number of older descriptors of the port still ahead of it.

  // Left undriven in the proof, where it becomes a free input
  logic pick;

`ifndef FORMAL
  always_ff @(posedge clk) begin
    pick <= ($urandom_range(3) == 0);
  end
`endif

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam logic [`KAY_PORT_W-1:0] INDEX = `KAY_PORT_W'(port);

      logic [  AGE_W-1:0] pending_reg;
      logic               tracking_reg;
      logic [  AGE_W-1:0] ahead_reg;
      logic [  AGE_W-1:0] age_reg;
      logic [GROUP_W-1:0] group_reg;
      logic [CHUNK_W-1:0] chunk_reg;
      logic [ RANK_W-1:0] rank_reg;

      wire                taken = desc_ready[port];
      wire                decided = dec_valid && (dec_port == INDEX);
      wire                leaves = tracking_reg && decided && (ahead_reg == '0);
      wire                start = taken && pick && (!tracking_reg || leaves);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pending_reg  <= '0;
          tracking_reg <= 1'b0;
        end else begin
          pending_reg <= pending_reg + AGE_W'(taken) - AGE_W'(decided);
          if (start) begin
            tracking_reg <= 1'b1;
            ahead_reg    <= pending_reg - AGE_W'(decided);
            age_reg      <= '0;
          end else if (leaves) begin
            tracking_reg <= 1'b0;
          end else if (tracking_reg) begin
            age_reg <= age_reg + 1'b1;
            if (decided) begin
              ahead_reg <= ahead_reg - 1'b1;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (start) begin
          group_reg <= desc_group[port*GROUP_W+:GROUP_W];
          chunk_reg <= desc_chunk[port*CHUNK_W+:CHUNK_W];
          rank_reg  <= desc_rank[port*RANK_W+:RANK_W];
        end
      end

      a_decision_taken :
      assert property (@(posedge clk) disable iff (!rst_n) !decided || (pending_reg != '0))
      else $error("%m: decision for port %0d without a descriptor", port);

      a_decision_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          !leaves || ((dec_group == group_reg) && (dec_chunk == chunk_reg) &&
                      (dec_rank == rank_reg)))
      else
        $error(
            "%m: port %0d decided group %0d chunk %0d rank %0d out of order",
            port,
            dec_group,
            dec_chunk,
            dec_rank
        );

      a_decision_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          !tracking_reg || (age_reg < AGE_W'(LATENCY)))
      else $error("%m: port %0d descriptor waits for its decision", port);

`ifndef FORMAL
      a_decision_sequence :
      assert property (@(posedge clk) disable iff (!rst_n) taken |-> ##LATENCY decided)
      else
        $error("%m: port %0d descriptor not decided %0d cycles after it was taken", port, LATENCY);
`endif
    end
  endgenerate

endmodule

bind kay_chunk_tracker kay_chunk_tracker_props #(
    .PORTS      (PORTS),
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_chunk_tracker_props (
    .slot_in_use(u_slots.in_use_reg),
    .*
);
