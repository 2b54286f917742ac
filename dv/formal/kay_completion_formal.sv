// ============================================================================
// kay_completion_formal.sv
// Proof harness for the completion unit
// ============================================================================

`include "kay_defs.vh"

module kay_completion_formal #(
    parameter int PORTS = 2,
    parameter int LANES = 32,
    parameter int SLOTS = 2
) (
    input logic                          clk,
    input logic                          alloc_valid,
    input logic [       `KAY_SLOT_W-1:0] alloc_slot,
    input logic [      `KAY_ALLOC_W-1:0] alloc_alloc,
    input logic [      `KAY_GROUP_W-1:0] alloc_group,
    input logic [      `KAY_CHUNK_W-1:0] alloc_chunk,
    input logic [      `KAY_COUNT_W-1:0] alloc_count,
    input logic [    `KAY_TIMEOUT_W-1:0] alloc_timeout,
    input logic [        `KAY_FMT_W-1:0] alloc_out_fmt,
    input logic [      `KAY_SCALE_W-1:0] alloc_out_scale,
    input logic                          alloc_sat_policy,
    input logic [                   1:0] alloc_role,
    input logic [                   7:0] alloc_children,
    input logic [      `KAY_TIMEOUT_W-1:0] alloc_ptimeout,
    input logic [        `KAY_RETRY_W-1:0] alloc_retry_limit,
    input logic [        `KAY_DELAY_W-1:0] alloc_retry_delay,
    input logic [         `KAY_RANK_W-1:0] alloc_owner,
    input logic                          full_valid,
    input logic [       `KAY_SLOT_W-1:0] full_slot,
    input logic [      `KAY_ALLOC_W-1:0] full_alloc,
    input logic                          abort_valid,
    input logic [       `KAY_SLOT_W-1:0] abort_slot,
    input logic [      `KAY_ALLOC_W-1:0] abort_alloc,
    input logic                          dec_valid,
    input logic [     `KAY_REASON_W-1:0] dec_outcome,
    input logic [                   3:0] dec_opcode,
    input logic [       `KAY_RANK_W-1:0] dec_rank,
    input logic                          dec_ecc_flag,
    input logic [       `KAY_SLOT_W-1:0] dec_slot,
    input logic [      `KAY_ALLOC_W-1:0] dec_alloc,
    input logic [             PORTS-1:0] retire_valid,
    input logic [ PORTS*`KAY_SLOT_W-1:0] retire_slot,
    input logic [             PORTS-1:0] row_valid,
    input logic [ PORTS*`KAY_SLOT_W-1:0] row_slot,
    input logic [PORTS*`KAY_ALLOC_W-1:0] row_alloc,
    input logic [  PORTS*`KAY_ROW_W-1:0] row_index,
    input logic [             PORTS-1:0] row_saturated,
    input logic [             PORTS-1:0] row_range,
    input logic [             PORTS-1:0] poison_valid,
    input logic [ PORTS*`KAY_SLOT_W-1:0] poison_slot,
    input logic [PORTS*`KAY_ALLOC_W-1:0] poison_alloc,
    input logic                          abreq_ready,
    input logic                          rep_ready,
    input logic                          copied_valid,
    input logic [       `KAY_SLOT_W-1:0] copied_slot,
    input logic                          copied_ecc,
    input logic                          copied_seq,
    input logic [             SLOTS-1:0] partial_owed,
    input logic                          free_ready,
    input logic [                   2:0] alloc_parent_port,
    input logic [                   2:0] alloc_parent2_port,
    input logic                          alloc_parent2_en,
    input logic [                   7:0] abort_ranks,
    input logic                          dec_held,
    input logic                          link_valid,
    input logic [        `KAY_GROUP_W-1:0] link_group,
    input logic                          link_load,
    input logic                          link_value
);

  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int ALLOC_W = `KAY_ALLOC_W;
  localparam int ROW_W = `KAY_ROW_W;
  localparam int ROWS = `KAY_ROWS_MAX;
  localparam int LANE_W = `KAY_MEMBERS_W;
  localparam int MM = 8;

  logic                    rst_n = 1'b0;

  logic                    abreq_valid;
  logic [      SLOT_W-1:0] abreq_slot;
  logic [     ALLOC_W-1:0] abreq_alloc;
  logic                    abreq_force;
  logic                    rep_valid;
  logic [      SLOT_W-1:0] rep_slot;
  logic [     ALLOC_W-1:0] rep_alloc;
  logic [ `KAY_WORK_W-1:0] rep_kind;
  logic [`KAY_GROUP_W-1:0] rep_group;
  logic [`KAY_CHUNK_W-1:0] rep_chunk;
  logic [`KAY_COUNT_W-1:0] rep_count;
  logic [  `KAY_FMT_W-1:0] rep_out_fmt;
  logic [`KAY_SCALE_W-1:0] rep_out_scale;
  logic                    rep_sat_policy;
  logic [             7:0] rep_flags;
  logic [          MM-1:0] rep_members;
  logic [ `KAY_RANK_W-1:0] rep_owner;
  logic                    phase_valid;
  logic [      SLOT_W-1:0] phase_slot;
  logic [     ALLOC_W-1:0] phase_alloc;
  logic [             1:0] phase_state;
  logic                    free_valid;
  logic [      SLOT_W-1:0] free_slot;
  logic [     ALLOC_W-1:0] free_alloc;
  logic                    free_completed;
  logic                    gev_valid;
  logic [`KAY_GROUP_W-1:0] gev_group;
  logic [`KAY_CHUNK_W-1:0] gev_chunk;
  logic                    gev_completed;
  logic                    gev_aborted;
  logic                    gev_saturated;
  logic                    gev_range;
  logic                    gev_ecc;
  logic                    gev_tree_error;
  logic                    rep_link;
  logic [             1:0] rep_link_gen;
  logic [          MM-1:0] rep_ranks;
  logic                    rep_seq;
  logic [       SLOTS-1:0] partial_void;
  logic [           255:0] link_current;
  logic [           511:0] link_gen;
  logic                    tog_valid;
  logic [`KAY_GROUP_W-1:0] tog_group;
  logic [             2:0] tog_port;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  kay_completion #(
      .PORTS      (PORTS),
      .LANES      (LANES),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MM)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_slot      (alloc_slot),
      .alloc_alloc     (alloc_alloc),
      .alloc_group     (alloc_group),
      .alloc_chunk     (alloc_chunk),
      .alloc_count     (alloc_count),
      .alloc_timeout   (alloc_timeout),
      .alloc_out_fmt   (alloc_out_fmt),
      .alloc_out_scale (alloc_out_scale),
      .alloc_sat_policy(alloc_sat_policy),
      .alloc_role(alloc_role),
      .alloc_children(alloc_children),
      .alloc_ptimeout(alloc_ptimeout),
      .alloc_retry_limit(alloc_retry_limit),
      .alloc_retry_delay(alloc_retry_delay),
      .alloc_owner(alloc_owner),
      .alloc_parent_port(alloc_parent_port),
      .alloc_parent2_port(alloc_parent2_port),
      .alloc_parent2_en(alloc_parent2_en),
      .full_valid      (full_valid),
      .full_slot       (full_slot),
      .full_alloc      (full_alloc),
      .abort_valid     (abort_valid),
      .abort_slot      (abort_slot),
      .abort_alloc     (abort_alloc),
      .abort_ranks     (abort_ranks),
      .dec_valid       (dec_valid),
      .dec_outcome     (dec_outcome),
      .dec_opcode(dec_opcode),
      .dec_rank(dec_rank),
      .dec_ecc_flag(dec_ecc_flag),
      .dec_held(dec_held),
      .dec_slot        (dec_slot),
      .dec_alloc       (dec_alloc),
      .retire_valid    (retire_valid),
      .retire_slot     (retire_slot),
      .row_valid       (row_valid),
      .row_slot        (row_slot),
      .row_alloc       (row_alloc),
      .row_index       (row_index),
      .row_saturated   (row_saturated),
      .row_range       (row_range),
      .poison_valid    (poison_valid),
      .poison_slot     (poison_slot),
      .poison_alloc    (poison_alloc),
      .abreq_valid     (abreq_valid),
      .abreq_ready     (abreq_ready),
      .abreq_slot      (abreq_slot),
      .abreq_alloc     (abreq_alloc),
      .abreq_force     (abreq_force),
      .rep_valid       (rep_valid),
      .rep_ready       (rep_ready),
      .rep_slot        (rep_slot),
      .rep_alloc       (rep_alloc),
      .rep_kind        (rep_kind),
      .rep_group       (rep_group),
      .rep_chunk       (rep_chunk),
      .rep_count       (rep_count),
      .rep_out_fmt     (rep_out_fmt),
      .rep_out_scale   (rep_out_scale),
      .rep_sat_policy  (rep_sat_policy),
      .rep_flags       (rep_flags),
      .rep_members(rep_members),
      .rep_owner(rep_owner),
      .rep_link(rep_link),
      .rep_link_gen(rep_link_gen),
      .rep_ranks(rep_ranks),
      .rep_seq(rep_seq),
      .copied_valid(copied_valid),
      .copied_slot(copied_slot),
      .copied_ecc(copied_ecc),
      .copied_seq(copied_seq),
      .partial_void(partial_void),
      .partial_owed(partial_owed),
      .phase_valid(phase_valid),
      .phase_slot(phase_slot),
      .phase_alloc(phase_alloc),
      .phase_state(phase_state),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_slot(free_slot),
      .free_alloc(free_alloc),
      .free_completed(free_completed),
      .gev_valid(gev_valid),
      .gev_group(gev_group),
      .gev_chunk(gev_chunk),
      .gev_completed(gev_completed),
      .gev_aborted(gev_aborted),
      .gev_saturated(gev_saturated),
      .gev_range(gev_range),
      .gev_ecc(gev_ecc),
      .gev_tree_error(gev_tree_error),
      .link_valid(link_valid),
      .link_group(link_group),
      .link_load(link_load),
      .link_value(link_value),
      .link_current(link_current),
      .link_gen(link_gen),
      .tog_valid(tog_valid),
      .tog_group(tog_group),
      .tog_port(tog_port)
  );

  // ==========================================================================
  // Tracker, lanes and banks
  // ==========================================================================
  // The environment follows the allocation shadow of the bound properties.
  // Aborts answer the unit's own requests, as the tracker does.

  wire accepted = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) &&
                  (dec_opcode == `KAY_OP_CONTRIB);
  wire result_in = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) &&
                   (dec_opcode == `KAY_OP_RESULT);
  wire abreq_taken = abreq_valid && abreq_ready;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam logic [SLOT_W-1:0] INDEX = SLOT_W'(slot);

      wire                live = u_dut.u_completion_props.g_slot[slot].live_reg;
      wire                full = u_dut.u_completion_props.g_slot[slot].full_reg;
      wire                aborted = u_dut.u_completion_props.g_slot[slot].aborted_reg;
      wire                sent = u_dut.u_completion_props.g_slot[slot].sent_reg;
      wire                freed = u_dut.u_completion_props.g_slot[slot].freed_reg;
      wire                resulted = u_dut.u_completion_props.g_slot[slot].resulted_reg;
      wire                closed = u_dut.u_completion_props.g_slot[slot].closed_reg;
      wire                outstanding = u_dut.u_completion_props.g_slot[slot].outstanding_reg;
      wire                passed = u_dut.u_completion_props.g_slot[slot].passed_reg;
      wire                last_seq = u_dut.u_completion_props.g_slot[slot].seq_reg;
      wire  [ALLOC_W-1:0] number = u_dut.u_completion_props.g_slot[slot].number_reg;
      wire  [   ROWS-1:0] rows = u_dut.u_completion_props.g_slot[slot].rows_reg;
      wire  [   ROWS-1:0] done = u_dut.u_completion_props.g_slot[slot].done_reg;
      wire  [ LANE_W-1:0] lanes = u_dut.u_completion_props.g_slot[slot].lanes_reg;
      wire  [ LANE_W-1:0] retired = u_dut.u_completion_props.g_slot[slot].retired;

      // Parent's result accepted
      logic               held_reg;

      // Copies owed by the voided partial one cycle earlier
      logic               owed_reg;

      always_ff @(posedge clk) owed_reg <= rst_n && partial_owed[slot];

      always_ff @(posedge clk) begin
        if (!rst_n || (alloc_valid && (alloc_slot == INDEX))) begin
          held_reg <= 1'b0;
        end else if (result_in && (dec_slot == INDEX)) begin
          held_reg <= 1'b1;
        end
      end

      // Abort request taken by the tracker and not yet answered
      logic               asked_reg;
      logic               forced_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || (alloc_valid && (alloc_slot == INDEX)) ||
            (abort_valid && (abort_slot == INDEX))) begin
          asked_reg  <= 1'b0;
          forced_reg <= 1'b0;
        end else if (abreq_taken && (abreq_slot == INDEX) && (abreq_alloc == number)) begin
          asked_reg  <= 1'b1;
          forced_reg <= abreq_force;
        end
      end

      always_comb begin
        if (rst_n) begin
          // A slot is allocated again only after its free was taken
          if (alloc_valid && (alloc_slot == INDEX)) begin
            assume (!live || freed);
            assume (alloc_alloc == number + 1'b1);
          end

          // Members join an open allocation until the last one
          if (accepted && (dec_slot == INDEX) && !(alloc_valid && (alloc_slot == INDEX))) begin
            assume (live && !sent && !full && !aborted && (dec_alloc == number));
          end

          // Aborts follow a request, and a full slot only when forced
          if (abort_valid && (abort_slot == INDEX)) begin
            assume (live && !sent && !aborted && (abort_alloc == number) && asked_reg);
            assume (!full || forced_reg);
          end

          // A lane retires only packets it was given
          assume (retired <= lanes);

          // Copies are reported only for a request at the replicator, with
          // the seq of the last one, or of a voided partial passed by it
          if (copied_valid && (copied_slot == INDEX)) begin
            assume ((outstanding && (copied_seq == last_seq)) ||
                    (passed && (copied_seq != last_seq)));
          end

          // The replicator moves the copies still owed by a voided partial
          // aside at the stage of the request that passed it, before it
          // reports that request. They are then only taken.
          if (partial_owed[slot] && !owed_reg) begin
            assume (passed && partial_void[slot]);
          end

          // The parent's result is accepted once, and the parent's NACKs
          // come, only while the partial waits. Replays and acknowledgements
          // come only after the result.
          if (result_in && (dec_slot == INDEX)) begin
            assume (live && sent && !resulted && !closed && !aborted && !held_reg &&
                    (dec_alloc == number));
          end
          if (dec_valid && (dec_slot == INDEX) && (dec_alloc == number)) begin
            if (dec_outcome == `KAY_RSN_PARENT_NACK) begin
              assume (sent && !resulted && !closed && !held_reg);
            end
            if ((dec_outcome == `KAY_RSN_REPLAY) ||
                ((dec_outcome == `KAY_RSN_ACCEPTED) && (dec_opcode == `KAY_OP_ACK))) begin
              assume (resulted);
            end
          end
        end
      end
    end
  endgenerate

  always_comb begin
    if (rst_n) begin
      if (alloc_valid) begin
        assume (alloc_slot < SLOTS);
        assume (accepted && (dec_slot == alloc_slot) && (dec_alloc == alloc_alloc));
        assume ((alloc_count != '0) && (alloc_count <= `KAY_COUNT_W'(ROWS * LANES)));
      end
      if (accepted) begin
        assume (dec_slot < SLOTS);
      end
      if (full_valid) begin
        assume (accepted && (full_slot == dec_slot) && (full_alloc == dec_alloc));
      end
      if (abort_valid) begin
        assume (!dec_valid && (abort_slot < SLOTS));
      end
      if (copied_valid) begin
        assume (copied_slot < SLOTS);
      end
      if (result_in) begin
        assume (dec_slot < SLOTS);
      end

`ifndef TREE
      // Flat groups only: roots without children, contributions only
      if (alloc_valid) begin
        assume ((alloc_role == `KAY_ROLE_ROOT) && (alloc_children == '0));
        assume (!alloc_parent2_en);
      end
      assume (!link_valid);
      if (dec_valid) begin
        assume (dec_opcode == `KAY_OP_CONTRIB);
        assume ((dec_outcome != `KAY_RSN_REPLAY) && (dec_outcome != `KAY_RSN_PARENT_NACK));
      end
      assume (!copied_ecc);
      assume (partial_owed == '0);
`endif

      // The tracker takes an abort request long before the slot can be
      // allocated again
      if (alloc_valid && abreq_valid) begin
        assume (abreq_slot != alloc_slot);
      end
      if (alloc_valid && u_dut.skid_valid_reg) begin
        assume (u_dut.skid_slot_reg != alloc_slot);
      end
    end
  end

  // Rows end in the bank that holds them, once, after the last member
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire  [ SLOT_W-1:0] row_slot_here = row_slot[port*SLOT_W+:SLOT_W];
      wire  [ALLOC_W-1:0] row_alloc_here = row_alloc[port*ALLOC_W+:ALLOC_W];
      wire  [  ROW_W-1:0] row_here = row_index[port*ROW_W+:ROW_W];
      wire  [ SLOT_W-1:0] poison_slot_here = poison_slot[port*SLOT_W+:SLOT_W];
      wire  [ALLOC_W-1:0] poison_alloc_here = poison_alloc[port*ALLOC_W+:ALLOC_W];

      logic               row_open;
      logic               poison_open;

      always_comb begin
        row_open    = 1'b0;
        poison_open = 1'b0;
        for (int index = 0; index < SLOTS; index++) begin
          if (row_slot_here == SLOT_W'(index)) begin
            row_open = u_dut.u_completion_props.live[index] &&
                       !u_dut.u_completion_props.resulted[index] &&
                       !u_dut.u_completion_props.closed[index] &&
                       u_dut.u_completion_props.full[index] &&
                       (u_dut.u_completion_props.number[index*ALLOC_W+:ALLOC_W] == row_alloc_here);
          end
          if (poison_slot_here == SLOT_W'(index)) begin
            poison_open = u_dut.u_completion_props.live[index] &&
                          !u_dut.u_completion_props.sent[index] &&
                          (u_dut.u_completion_props.number[index*ALLOC_W+:ALLOC_W] ==
                           poison_alloc_here);
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          if (retire_valid[port]) begin
            assume (retire_slot[port*SLOT_W+:SLOT_W] < SLOTS);
          end
          if (row_valid[port]) begin
            assume ((row_slot_here < SLOTS) && row_open);
            assume ((32'(row_here) % PORTS) == port);
            assume (!(alloc_valid && (alloc_slot == row_slot_here)));
          end
          if (poison_valid[port]) begin
            assume ((poison_slot_here < SLOTS) && poison_open);
            assume (!(alloc_valid && (alloc_slot == poison_slot_here)));
          end
        end
      end
    end
  endgenerate

  // A row ends once, within the chunk
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_rows
      always_comb begin
        if (rst_n) begin
          for (int bank = 0; bank < PORTS; bank++) begin
            if (row_valid[bank] && (row_slot[bank*SLOT_W+:SLOT_W] == SLOT_W'(slot))) begin
              assume (g_slot[slot].rows[row_index[bank*ROW_W+:ROW_W]]);
              assume (!g_slot[slot].done[row_index[bank*ROW_W+:ROW_W]]);
            end
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Helper assertions that make the proof inductive. They tie each slot's
  // state to the allocation shadow one cycle earlier, because the unit
  // registers its inputs before it applies them.

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_OPEN = 3'd1;
  localparam logic [2:0] ST_ABORTED = 3'd2;
  localparam logic [2:0] ST_READY = 3'd3;
  localparam logic [2:0] ST_SENT = 3'd4;
  localparam logic [4:0] QUIET_DRAINED = 5'(12 + `KAY_CONV_LAT);
  localparam logic [3:0] DRAIN_LAST = 4'(11 + `KAY_CONV_LAT);

`ifndef TREE
  always_comb begin
    if (rst_n) begin
      if (u_dut.u_request.pick_valid_reg) begin
        assert (!u_dut.u_request.pick_retained_reg && (u_dut.u_request.pick_phase_reg == 2'd0));
      end
      if (u_dut.u_request.rep_valid_reg) begin
        assert (!u_dut.u_request.rep_timed_reg && (u_dut.u_request.rep_phase_reg == 2'd0));
      end
    end
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_invariant
      localparam logic [SLOT_W-1:0] INDEX = SLOT_W'(slot);

      // Shadow now
      wire                live = u_dut.u_completion_props.g_slot[slot].live_reg;
      wire  [ALLOC_W-1:0] number = u_dut.u_completion_props.g_slot[slot].number_reg;
      wire  [   ROWS-1:0] rows = u_dut.u_completion_props.g_slot[slot].rows_reg;
      wire  [   ROWS-1:0] done = u_dut.u_completion_props.g_slot[slot].done_reg;
      wire                full = u_dut.u_completion_props.g_slot[slot].full_reg;
      wire                aborted = u_dut.u_completion_props.g_slot[slot].aborted_reg;
      wire                sent = u_dut.u_completion_props.g_slot[slot].sent_reg;
      wire  [ LANE_W-1:0] lanes = u_dut.u_completion_props.g_slot[slot].lanes_reg;
      wire  [        4:0] quiet = u_dut.u_completion_props.g_slot[slot].quiet_reg;

      // Shadow one cycle earlier
      logic               live_reg;
      logic [ALLOC_W-1:0] number_reg;
      logic [   ROWS-1:0] rows_reg;
      logic [   ROWS-1:0] done_reg;
      logic               full_reg;
      logic               aborted_reg;
      logic               sent_reg;
      logic [ LANE_W-1:0] lanes_reg;
      logic [        4:0] quiet_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          live_reg    <= 1'b0;
          number_reg  <= '0;
          rows_reg    <= '0;
          done_reg    <= '0;
          full_reg    <= 1'b0;
          aborted_reg <= 1'b0;
          sent_reg    <= 1'b0;
          lanes_reg   <= '0;
          quiet_reg   <= '0;
        end else begin
          live_reg    <= live;
          number_reg  <= number;
          rows_reg    <= rows;
          done_reg    <= done;
          full_reg    <= full;
          aborted_reg <= aborted;
          sent_reg    <= sent;
          lanes_reg   <= lanes;
          quiet_reg   <= quiet;
        end
      end

      // Unit state
      wire [2:0] unit_state = u_dut.u_local.state_reg[slot];
      wire [ALLOC_W-1:0] unit_alloc = u_dut.u_local.alloc_reg[slot];
      wire [ROWS-1:0] unit_rows = u_dut.u_local.row_mask_reg[slot];
      wire [ROWS-1:0] unit_done = u_dut.u_local.row_done_reg[slot];
      wire [LANE_W-1:0] unit_lanes = u_dut.u_local.lanes_reg[slot];
      wire [3:0] unit_drain = u_dut.u_local.drain_reg[slot];
      wire unit_full = u_dut.u_local.full_reg[slot];
      wire unit_poison = u_dut.u_local.poison_reg[slot];
      wire unit_kind = u_dut.u_local.kind_reg[slot];
      wire unit_force = u_dut.u_local.force_reg[slot];
      wire unit_want = u_dut.u_local.want_reg[slot];

      wire picked = u_dut.u_request.pick_valid_reg && (u_dut.u_request.pick_slot_reg == INDEX);
      wire offered = u_dut.u_request.rep_valid_reg && (u_dut.u_request.rep_slot_reg == INDEX);
      wire unit_out = u_dut.u_local.out_reg[slot];
      wire free_wanted = u_dut.u_local.free_want_reg[slot];
      wire free_offered = u_dut.u_finish.free_valid_reg && (u_dut.u_finish.free_slot_reg == INDEX);
      wire outstanding = u_dut.u_completion_props.g_slot[slot].outstanding_reg;
      wire last_seq = u_dut.u_completion_props.g_slot[slot].seq_reg;
      wire unit_seq = u_dut.u_local.seq_reg[slot];
      wire freed = u_dut.u_completion_props.g_slot[slot].freed_reg;
      wire closed = u_dut.u_completion_props.g_slot[slot].closed_reg;
      wire resulted = u_dut.u_completion_props.g_slot[slot].resulted_reg;
      wire asked = u_dut.abreq_valid_reg && (u_dut.abreq_slot_reg == INDEX);
      wire skid_asked = u_dut.skid_valid_reg && (u_dut.skid_slot_reg == INDEX);
      wire finished = (unit_state == ST_READY) || (unit_state == ST_SENT);
      wire               result_ready = full_reg && !aborted_reg && !unit_force &&
                                        !g_slot[slot].forced_reg && ((done_reg & rows_reg) == rows_reg);
      wire abort_ready = aborted_reg && (lanes_reg == '0) && (quiet_reg >= QUIET_DRAINED);

      always_comb begin
        if (rst_n) begin
          assert (unit_state <= ST_SENT);
          assert ((unit_state == ST_IDLE) == !live_reg);
          assert ((unit_alloc == number_reg) && (unit_lanes == lanes_reg));

          if (unit_state == ST_OPEN) begin
            assert ((unit_rows == rows_reg) && (unit_done == done_reg) && (unit_full == full_reg));
            assert (!aborted_reg && !sent_reg && (unit_drain == '0));
          end
          if (unit_state == ST_ABORTED) begin
            assert (aborted_reg && !sent_reg && (unit_drain <= DRAIN_LAST));
            assert ({1'b0, unit_drain} <= quiet_reg);
          end
          if (finished) begin
            assert ((unit_kind == `KAY_WORK_RESULT) ? result_ready : abort_ready);
          end
          if (unit_state == ST_READY) begin
            assert (!sent_reg && !sent && !picked && !offered);
          end
          if (unit_state == ST_SENT) begin
            assert ((picked || offered || sent || sent_reg) && !(picked && offered));
          end
          if (sent) begin
            assert (unit_state == ST_SENT);
          end

          // Requests in flight match the slot
          if (picked) begin
            assert ((unit_state == ST_SENT) && !sent &&
                    (u_dut.u_request.pick_alloc_reg == unit_alloc) &&
                    (u_dut.u_request.pick_kind_reg == {2'b00, unit_kind}));
          end
          if (offered) begin
            assert ((unit_state == ST_SENT) && !sent &&
                    (u_dut.u_request.rep_alloc_reg == unit_alloc) &&
                    (u_dut.u_request.rep_kind_reg == {2'b00, unit_kind}));
          end

          // Copies and frees: a flat slot sends one request, and its free
          // follows the copies
          assert (unit_out == (picked || offered || outstanding));
          assert (sent == (closed || resulted));
          if (outstanding || freed) begin
            assert (sent && (unit_state == ST_SENT));
          end
          if (freed) begin
            assert (!outstanding && !free_wanted && !free_offered);
          end
          if (free_wanted) begin
            assert ((unit_state == ST_SENT) && sent && !outstanding && !unit_out && !free_offered);
            assert (u_dut.u_local.free_done_reg[slot] == (unit_kind == `KAY_WORK_RESULT));
          end
          if (free_offered) begin
            assert ((unit_state == ST_SENT) && sent && !outstanding && !unit_out);
            assert ((u_dut.u_finish.free_alloc_reg == unit_alloc) &&
                    (u_dut.u_finish.free_completed_reg == (unit_kind == `KAY_WORK_RESULT)));
          end

          // The unit's sequence bit is that of its request in flight, or of
          // the last one handed. No partial is ever voided.
          if (picked) begin
            assert (u_dut.u_request.pick_seq_reg == unit_seq);
          end
          if (offered) begin
            assert (u_dut.u_request.rep_seq_reg == unit_seq);
          end
          if (!picked && !offered) begin
            assert (last_seq == unit_seq);
          end
          assert (!u_dut.u_completion_props.g_slot[slot].passed_reg &&
                  !u_dut.u_local.out_partial_reg[slot] && !u_dut.u_local.void_reg[slot] &&
                  !u_dut.in_partial_owed_reg[slot]);

          // No tree state in a flat slot
          assert (u_dut.u_tree.phase_reg[slot] == 2'd0);
          assert (!u_dut.u_tree.uplink_reg[slot] && !u_dut.u_tree.children_reg[slot] &&
                  !u_dut.u_tree.parent_reg[slot]);
          assert (!u_dut.u_tree.again_reg[slot] && !u_dut.u_tree.armed_reg[slot] &&
                  !u_dut.u_tree.tree_error_reg[slot]);
          if (asked) begin
            assert ((u_dut.abreq_alloc_reg == unit_alloc) && (!u_dut.abreq_force_reg || unit_force));
          end
          if (skid_asked) begin
            assert ((u_dut.skid_alloc_reg == unit_alloc) && (!u_dut.skid_force_reg || unit_force));
          end

          // Timeout and poison requests
          if (unit_want) begin
            assert ((unit_state == ST_OPEN) && (unit_force || !unit_full));
          end
          if (unit_force) begin
            assert (unit_poison && ((unit_state != ST_OPEN) || unit_full));
          end
          if (g_slot[slot].forced_reg) begin
            assert (unit_force);
          end
        end
      end
    end
  endgenerate

`endif

  // ==========================================================================
  // Abort request slice
  // ==========================================================================
  // The bound properties keep a queue of the arbiter's picks. These helpers
  // tie it to the output and skid registers.

  always_comb begin
    if (rst_n) begin
      assert (u_dut.u_completion_props.slice_count_reg ==
              {1'b0, u_dut.abreq_valid_reg} + {1'b0, u_dut.skid_valid_reg});
      if (u_dut.u_completion_props.slice_count_reg == 2'd2) begin
        assert ({u_dut.skid_slot_reg, u_dut.skid_alloc_reg, u_dut.skid_force_reg} ==
                u_dut.u_completion_props.slice_tail_reg);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // Checked by the cover task. The first abort reaches the replicator 23
  // cycles after reset.

  c_result_out :
  cover property (@(posedge clk) rst_n && rep_valid && (rep_kind == `KAY_WORK_RESULT));

  c_abort_out :
  cover property (@(posedge clk) rst_n && rep_valid && (rep_kind == `KAY_WORK_ABORT));

  c_free_out :
  cover property (@(posedge clk) rst_n && free_valid && free_ready);

endmodule
