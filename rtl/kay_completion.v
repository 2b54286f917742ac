// ============================================================================
// kay_completion.v
// Slot completion, tree exchanges, aborts and frees
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion #(
    parameter PORTS       = 8,
    parameter LANES       = 128,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Allocations
    input  wire                          alloc_valid,
    input  wire [       `KAY_SLOT_W-1:0] alloc_slot,
    input  wire [      `KAY_ALLOC_W-1:0] alloc_alloc,
    input  wire [      `KAY_GROUP_W-1:0] alloc_group,
    input  wire [      `KAY_CHUNK_W-1:0] alloc_chunk,
    input  wire [      `KAY_COUNT_W-1:0] alloc_count,
    input  wire [    `KAY_TIMEOUT_W-1:0] alloc_timeout,
    input  wire [        `KAY_FMT_W-1:0] alloc_out_fmt,
    input  wire [      `KAY_SCALE_W-1:0] alloc_out_scale,
    input  wire                          alloc_sat_policy,
    input  wire [                   1:0] alloc_role,
    input  wire [       MAX_MEMBERS-1:0] alloc_children,
    input  wire [    `KAY_TIMEOUT_W-1:0] alloc_ptimeout,
    input  wire [      `KAY_RETRY_W-1:0] alloc_retry_limit,
    input  wire [      `KAY_DELAY_W-1:0] alloc_retry_delay,
    input  wire [       `KAY_RANK_W-1:0] alloc_owner,
    input  wire [                   2:0] alloc_parent_port,
    input  wire [                   2:0] alloc_parent2_port,
    input  wire                          alloc_parent2_en,
    // Last member accepted
    input  wire                          full_valid,
    input  wire [       `KAY_SLOT_W-1:0] full_slot,
    input  wire [      `KAY_ALLOC_W-1:0] full_alloc,
    // Aborts applied by the tracker
    input  wire                          abort_valid,
    input  wire [       `KAY_SLOT_W-1:0] abort_slot,
    input  wire [      `KAY_ALLOC_W-1:0] abort_alloc,
    input  wire [       MAX_MEMBERS-1:0] abort_ranks,
    // Decisions
    input  wire                          dec_valid,
    input  wire [     `KAY_REASON_W-1:0] dec_outcome,
    input  wire [                   3:0] dec_opcode,
    input  wire [       `KAY_SLOT_W-1:0] dec_slot,
    input  wire [      `KAY_ALLOC_W-1:0] dec_alloc,
    input  wire [       `KAY_RANK_W-1:0] dec_rank,
    input  wire                          dec_ecc_flag,
    input  wire                          dec_held,
    // Lane retirements
    input  wire [             PORTS-1:0] retire_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] retire_slot,
    // Row events, one per bank
    input  wire [             PORTS-1:0] row_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] row_slot,
    input  wire [PORTS*`KAY_ALLOC_W-1:0] row_alloc,
    input  wire [  PORTS*`KAY_ROW_W-1:0] row_index,
    input  wire [             PORTS-1:0] row_saturated,
    input  wire [             PORTS-1:0] row_range,
    // Uncorrectable operands
    input  wire [             PORTS-1:0] poison_valid,
    input  wire [ PORTS*`KAY_SLOT_W-1:0] poison_slot,
    input  wire [PORTS*`KAY_ALLOC_W-1:0] poison_alloc,
    // Abort requests
    output wire                          abreq_valid,
    input  wire                          abreq_ready,
    output wire [       `KAY_SLOT_W-1:0] abreq_slot,
    output wire [      `KAY_ALLOC_W-1:0] abreq_alloc,
    output wire                          abreq_force,
    // Replication requests
    output wire                          rep_valid,
    input  wire                          rep_ready,
    output wire [       `KAY_SLOT_W-1:0] rep_slot,
    output wire [      `KAY_ALLOC_W-1:0] rep_alloc,
    output wire [       `KAY_WORK_W-1:0] rep_kind,
    output wire [      `KAY_GROUP_W-1:0] rep_group,
    output wire [      `KAY_CHUNK_W-1:0] rep_chunk,
    output wire [      `KAY_COUNT_W-1:0] rep_count,
    output wire [        `KAY_FMT_W-1:0] rep_out_fmt,
    output wire [      `KAY_SCALE_W-1:0] rep_out_scale,
    output wire                          rep_sat_policy,
    output wire [                   7:0] rep_flags,
    output wire [       MAX_MEMBERS-1:0] rep_members,
    output wire [       `KAY_RANK_W-1:0] rep_owner,
    output wire                          rep_link,
    output wire [   `KAY_LINK_GEN_W-1:0] rep_link_gen,
    output wire [       MAX_MEMBERS-1:0] rep_ranks,
    output wire                          rep_seq,
    // Copies taken by every port
    input  wire                          copied_valid,
    input  wire [       `KAY_SLOT_W-1:0] copied_slot,
    input  wire                          copied_ecc,
    input  wire                          copied_seq,
    // Voided partials, and those still owing copies
    output wire [             SLOTS-1:0] partial_void,
    input  wire [             SLOTS-1:0] partial_owed,
    // Slot phases
    output wire                          phase_valid,
    output wire [       `KAY_SLOT_W-1:0] phase_slot,
    output wire [      `KAY_ALLOC_W-1:0] phase_alloc,
    output wire [                   1:0] phase_state,
    // Frees
    output wire                          free_valid,
    input  wire                          free_ready,
    output wire [       `KAY_SLOT_W-1:0] free_slot,
    output wire [      `KAY_ALLOC_W-1:0] free_alloc,
    output wire                          free_completed,
    // Group events
    output wire                          gev_valid,
    output wire [      `KAY_GROUP_W-1:0] gev_group,
    output wire [      `KAY_CHUNK_W-1:0] gev_chunk,
    output wire                          gev_completed,
    output wire                          gev_aborted,
    output wire                          gev_saturated,
    output wire                          gev_range,
    output wire                          gev_ecc,
    output wire                          gev_tree_error,
    // LOAD and LINK commands
    input  wire                          link_valid,
    input  wire [      `KAY_GROUP_W-1:0] link_group,
    input  wire                          link_load,
    input  wire                          link_value,
    // Uplink and link generation of every group
    output wire [ (1<<`KAY_GROUP_W)-1:0] link_current,
    output wire [ (2<<`KAY_GROUP_W)-1:0] link_gen,
    // Uplink toggles
    output wire                          tog_valid,
    output wire [      `KAY_GROUP_W-1:0] tog_group,
    output wire [                   2:0] tog_port
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam COUNT_W = `KAY_COUNT_W;
  localparam TIMEOUT_W = `KAY_TIMEOUT_W;
  localparam SCALE_W = `KAY_SCALE_W;
  localparam ROW_W = `KAY_ROW_W;
  localparam RANK_W = `KAY_RANK_W;
  localparam RETRY_W = `KAY_RETRY_W;
  localparam DELAY_W = `KAY_DELAY_W;
  localparam KIND_W = `KAY_WORK_W;
  localparam MM = MAX_MEMBERS;
  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam GROUPS = 1 << GROUP_W;
  localparam LENGTH_W = TIMEOUT_W + RETRY_W;

  integer k;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  reg in_alloc_valid_reg;
  reg [SLOT_W-1:0] in_alloc_slot_reg;
  reg [ALLOC_W-1:0] in_alloc_alloc_reg;
  reg [GROUP_W-1:0] in_alloc_group_reg;
  reg [CHUNK_W-1:0] in_alloc_chunk_reg;
  reg [COUNT_W-1:0] in_alloc_count_reg;
  reg [TIMEOUT_W-1:0] in_alloc_timeout_reg;
  reg [`KAY_FMT_W-1:0] in_alloc_out_fmt_reg;
  reg [SCALE_W-1:0] in_alloc_out_scale_reg;
  reg in_alloc_sat_policy_reg;
  reg [1:0] in_alloc_role_reg;
  reg [MM-1:0] in_alloc_children_reg;
  reg [TIMEOUT_W-1:0] in_alloc_ptimeout_reg;
  reg [RETRY_W-1:0] in_alloc_retry_limit_reg;
  reg [DELAY_W-1:0] in_alloc_retry_delay_reg;
  reg [RANK_W-1:0] in_alloc_owner_reg;
  reg in_full_valid_reg;
  reg [SLOT_W-1:0] in_full_slot_reg;
  reg [ALLOC_W-1:0] in_full_alloc_reg;
  reg in_abort_valid_reg;
  reg [SLOT_W-1:0] in_abort_slot_reg;
  reg [ALLOC_W-1:0] in_abort_alloc_reg;
  reg in_accept_valid_reg;
  reg [SLOT_W-1:0] in_accept_slot_reg;
  reg [ALLOC_W-1:0] in_accept_alloc_reg;
  reg in_dec_valid_reg;
  reg [`KAY_REASON_W-1:0] in_dec_outcome_reg;
  reg [3:0] in_dec_opcode_reg;
  reg [RANK_W-1:0] in_dec_rank_reg;
  reg in_dec_ecc_reg;
  reg [PORTS-1:0] in_retire_valid_reg;
  reg [PORTS*SLOT_W-1:0] in_retire_slot_reg;
  reg [PORTS-1:0] in_row_valid_reg;
  reg [PORTS*SLOT_W-1:0] in_row_slot_reg;
  reg [PORTS*ALLOC_W-1:0] in_row_alloc_reg;
  reg [PORTS*ROW_W-1:0] in_row_index_reg;
  reg [PORTS-1:0] in_row_saturated_reg;
  reg [PORTS-1:0] in_row_range_reg;
  reg [PORTS-1:0] in_poison_valid_reg;
  reg [PORTS*SLOT_W-1:0] in_poison_slot_reg;
  reg [PORTS*ALLOC_W-1:0] in_poison_alloc_reg;
  reg [2:0] in_parent_port_reg;
  reg [2:0] in_parent2_port_reg;
  reg in_parent2_en_reg;
  reg [MM-1:0] in_abort_ranks_reg;
  reg in_dec_held_reg;
  reg in_link_valid_reg;
  reg [GROUP_W-1:0] in_link_group_reg;
  reg in_link_load_reg;
  reg in_link_value_reg;

  // A slot is not freed while a voided partial of it owes copies. The
  // registered bit is early enough, because the replicator raises it at the
  // stage of the request that passed the partial, before that request can be
  // reported copied.
  reg [SLOTS-1:0] in_partial_owed_reg;

  // Acknowledgements carry no payload and never reach a lane
  wire dec_lane = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) && (dec_opcode != `KAY_OP_ACK);

  // The parent's result is matched before the input register, so that
  // partial_void rises in the cycle after the decision
  wire dec_parent = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) &&
      (dec_opcode == `KAY_OP_RESULT);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_alloc_valid_reg  <= 1'b0;
      in_full_valid_reg   <= 1'b0;
      in_abort_valid_reg  <= 1'b0;
      in_accept_valid_reg <= 1'b0;
      in_dec_valid_reg    <= 1'b0;
      in_retire_valid_reg <= {PORTS{1'b0}};
      in_row_valid_reg    <= {PORTS{1'b0}};
      in_poison_valid_reg <= {PORTS{1'b0}};
      in_partial_owed_reg <= {SLOTS{1'b0}};
    end else begin
      in_alloc_valid_reg  <= alloc_valid;
      in_full_valid_reg   <= full_valid;
      in_abort_valid_reg  <= abort_valid;
      in_accept_valid_reg <= dec_lane;
      in_dec_valid_reg    <= dec_valid;
      in_retire_valid_reg <= retire_valid;
      in_row_valid_reg    <= row_valid;
      in_poison_valid_reg <= poison_valid;
      in_partial_owed_reg <= partial_owed;
    end
  end

  always @(posedge clk) begin
    in_alloc_slot_reg        <= alloc_slot;
    in_alloc_alloc_reg       <= alloc_alloc;
    in_alloc_group_reg       <= alloc_group;
    in_alloc_chunk_reg       <= alloc_chunk;
    in_alloc_count_reg       <= alloc_count;
    in_alloc_timeout_reg     <= alloc_timeout;
    in_alloc_out_fmt_reg     <= alloc_out_fmt;
    in_alloc_out_scale_reg   <= alloc_out_scale;
    in_alloc_sat_policy_reg  <= alloc_sat_policy;
    in_alloc_role_reg        <= alloc_role;
    in_alloc_children_reg    <= alloc_children;
    in_alloc_ptimeout_reg    <= alloc_ptimeout;
    in_alloc_retry_limit_reg <= alloc_retry_limit;
    in_alloc_retry_delay_reg <= alloc_retry_delay;
    in_alloc_owner_reg       <= alloc_owner;
    in_full_slot_reg         <= full_slot;
    in_full_alloc_reg        <= full_alloc;
    in_abort_slot_reg        <= abort_slot;
    in_abort_alloc_reg       <= abort_alloc;
    in_accept_slot_reg       <= dec_slot;
    in_accept_alloc_reg      <= dec_alloc;
    in_dec_outcome_reg       <= dec_outcome;
    in_dec_opcode_reg        <= dec_opcode;
    in_dec_rank_reg          <= dec_rank;
    in_dec_ecc_reg           <= dec_ecc_flag;
    in_retire_slot_reg       <= retire_slot;
    in_row_slot_reg          <= row_slot;
    in_row_alloc_reg         <= row_alloc;
    in_row_index_reg         <= row_index;
    in_row_saturated_reg     <= row_saturated;
    in_row_range_reg         <= row_range;
    in_poison_slot_reg       <= poison_slot;
    in_poison_alloc_reg      <= poison_alloc;
  end

  // Second tree
  always @(posedge clk) begin
    if (!rst_n) begin
      in_link_valid_reg <= 1'b0;
    end else begin
      in_link_valid_reg <= link_valid;
    end
  end

  always @(posedge clk) begin
    in_parent_port_reg  <= alloc_parent_port;
    in_parent2_port_reg <= alloc_parent2_port;
    in_parent2_en_reg   <= alloc_parent2_en;
    in_abort_ranks_reg  <= abort_ranks;
    in_dec_held_reg     <= dec_held;
    in_link_group_reg   <= link_group;
    in_link_load_reg    <= link_load;
    in_link_value_reg   <= link_value;
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================

  wire expire_valid;
  wire [SLOT_W-1:0] expire_slot;
  wire [SLOTS-1:0] abort_grant;
  wire abort_load;
  wire [SLOTS-1:0] rep_grant;
  wire rep_pick;
  wire [SLOTS-1:0] event_taken;
  wire [SLOTS-1:0] free_taken;
  wire handoff;
  wire [SLOT_W-1:0] handoff_slot;
  wire handoff_timed;

  wire [SLOTS-1:0] picked = {SLOTS{rep_pick}} & rep_grant;
  wire [SLOTS-1:0] abort_taken = {SLOTS{abort_load}} & abort_grant;

  wire [SLOTS-1:0] result_picked;
  wire [SLOTS-1:0] dec_hit;
  wire [SLOTS-1:0] abort_hit;
  wire [SLOTS-1:0] expire_hit;
  wire [SLOTS-1:0] copied_hit;
  wire [SLOTS-1:0] covered;
  wire [SLOTS*ALLOC_W-1:0] slot_alloc;
  wire [SLOTS-1:0] outstanding;
  wire [SLOTS-1:0] slot_seq;
  wire [SLOTS-1:0] saturated;
  wire [SLOTS-1:0] range;
  wire [SLOTS-1:0] watch;
  wire [SLOTS-1:0] ready;
  wire [SLOTS-1:0] first;
  wire [SLOTS*KIND_W-1:0] slot_kind;
  wire [SLOTS-1:0] abort_want;
  wire [SLOTS-1:0] abort_force;
  wire [SLOTS-1:0] free_want;
  wire [SLOTS-1:0] free_done;
  wire [SLOTS-1:0] ev_want;
  wire [SLOTS-1:0] ev_completed;
  wire [SLOTS-1:0] ev_aborted;
  wire [SLOTS-1:0] ev_saturated;
  wire [SLOTS-1:0] ev_range;
  wire [SLOTS-1:0] ev_ecc;
  wire [SLOTS-1:0] ev_tree_error;

  wire [2*SLOTS-1:0] tree_phase;
  wire [SLOTS-1:0] tree_partial;
  wire [SLOTS-1:0] tree_children;
  wire [SLOTS-1:0] tree_ecc;
  wire [SLOTS-1:0] tree_error;
  wire [SLOTS*MM-1:0] tree_pending;
  wire [SLOTS-1:0] tree_watch;
  wire [SLOTS-1:0] tree_resend;
  wire [SLOTS-1:0] delay_start;
  wire [SLOTS-1:0] hold_done;
  wire [SLOTS-1:0] abort_ask;
  wire [SLOTS-1:0] retain_count;
  wire [SLOTS-1:0] retain_free;
  wire [SLOTS-1:0] retain_error;

  // A leaf or intermediate group with a second parent port
  wire alloc_dual = in_parent2_en_reg && (in_alloc_role_reg != `KAY_ROLE_ROOT);

  wire expire_delay;
  wire expire_link;
  wire expire_bound;
  wire [TIMEOUT_W:0] now;
  wire [SLOTS-1:0] link_ask;
  wire [SLOTS-1:0] link_sent;
  wire [SLOTS-1:0] link_watch;
  wire [SLOTS-1:0] bound_watch;
  wire [SLOTS-1:0] link_busy;
  wire link_wr_valid;
  wire [SLOT_W-1:0] link_wr_slot;
  wire link_wr_value;
  wire bound_wr_en;
  wire [SLOT_W-1:0] bound_wr_slot;
  wire [LENGTH_W-1:0] bound_wr_length;
  wire [GROUPS-1:0] link_current_state;
  wire [2*GROUPS-1:0] link_gen_state;

  kay_completion_local #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_local (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (in_alloc_valid_reg),
      .alloc_slot      (in_alloc_slot_reg),
      .alloc_alloc     (in_alloc_alloc_reg),
      .alloc_count     (in_alloc_count_reg),
      .full_valid      (in_full_valid_reg),
      .full_slot       (in_full_slot_reg),
      .full_alloc      (in_full_alloc_reg),
      .abort_valid     (in_abort_valid_reg),
      .abort_slot      (in_abort_slot_reg),
      .abort_alloc     (in_abort_alloc_reg),
      .accept_valid    (in_accept_valid_reg),
      .accept_slot     (in_accept_slot_reg),
      .accept_alloc    (in_accept_alloc_reg),
      .parent_valid    (dec_parent),
      .parent_slot     (dec_slot),
      .parent_alloc    (dec_alloc),
      .retire_valid    (in_retire_valid_reg),
      .retire_slot     (in_retire_slot_reg),
      .row_valid       (in_row_valid_reg),
      .row_slot        (in_row_slot_reg),
      .row_alloc       (in_row_alloc_reg),
      .row_index       (in_row_index_reg),
      .row_saturated   (in_row_saturated_reg),
      .row_range       (in_row_range_reg),
      .poison_valid    (in_poison_valid_reg),
      .poison_slot     (in_poison_slot_reg),
      .poison_alloc    (in_poison_alloc_reg),
      .expire_valid    (expire_valid),
      .expire_slot     (expire_slot),
      .copied_valid    (copied_valid),
      .copied_slot     (copied_slot),
      .copied_ecc      (copied_ecc),
      .copied_seq      (copied_seq),
      .partial_owed    (in_partial_owed_reg),
      .picked          (picked),
      .abort_taken     (abort_taken),
      .event_taken     (event_taken),
      .free_taken      (free_taken),
      .tree_phase      (tree_phase),
      .tree_partial    (tree_partial),
      .tree_children   (tree_children),
      .tree_ecc        (tree_ecc),
      .tree_error      (tree_error),
      .tree_watch      (tree_watch),
      .tree_resend     (tree_resend),
      .hold_done       (hold_done),
      .abort_ask       (abort_ask),
      .retain_count    (retain_count),
      .retain_free     (retain_free),
      .retain_error    (retain_error),
      .result_picked   (result_picked),
      .dec_hit         (dec_hit),
      .abort_hit       (abort_hit),
      .expire_hit      (expire_hit),
      .copied_hit      (copied_hit),
      .covered         (covered),
      .slot_alloc      (slot_alloc),
      .outstanding     (outstanding),
      .partial_void    (partial_void),
      .slot_seq        (slot_seq),
      .saturated       (saturated),
      .range           (range),
      .watch           (watch),
      .ready           (ready),
      .first           (first),
      .slot_kind       (slot_kind),
      .abort_want      (abort_want),
      .abort_force     (abort_force),
      .free_want       (free_want),
      .free_done       (free_done),
      .event_want      (ev_want),
      .event_completed (ev_completed),
      .event_aborted   (ev_aborted),
      .event_saturated (ev_saturated),
      .event_range     (ev_range),
      .event_ecc       (ev_ecc),
      .event_tree_error(ev_tree_error)
  );

  // ==========================================================================
  // Tree exchange
  // ==========================================================================

  kay_completion_tree #(
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_tree (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (in_alloc_valid_reg),
      .alloc_slot       (in_alloc_slot_reg),
      .alloc_role       (in_alloc_role_reg),
      .alloc_children   (in_alloc_children_reg),
      .alloc_retry_limit(in_alloc_retry_limit_reg),
      .alloc_dual       (alloc_dual),
      .dec_valid        (in_dec_valid_reg),
      .dec_outcome      (in_dec_outcome_reg),
      .dec_opcode       (in_dec_opcode_reg),
      .dec_rank         (in_dec_rank_reg),
      .dec_ecc          (in_dec_ecc_reg),
      .dec_held         (in_dec_held_reg),
      .expire_delay     (expire_delay),
      .expire_link      (expire_link),
      .expire_bound     (expire_bound),
      .expire_slot      (expire_slot),
      .link_wr_valid    (link_wr_valid),
      .link_wr_slot     (link_wr_slot),
      .link_wr_value    (link_wr_value),
      .bound_start      (bound_wr_en),
      .bound_start_slot (bound_wr_slot),
      .link_busy        (link_busy),
      .result_picked    (result_picked),
      .picked           (picked),
      .dec_hit          (dec_hit),
      .abort_hit        (abort_hit),
      .expire_hit       (expire_hit),
      .copied_hit       (copied_hit),
      .copied_ecc       (copied_ecc),
      .covered          (covered),
      .outstanding      (outstanding),
      .handoff          (handoff),
      .handoff_slot     (handoff_slot),
      .handoff_timed    (handoff_timed),
      .phase            (tree_phase),
      .partial          (tree_partial),
      .children         (tree_children),
      .ecc              (tree_ecc),
      .tree_error       (tree_error),
      .pending          (tree_pending),
      .tree_watch       (tree_watch),
      .resend           (tree_resend),
      .delay_start      (delay_start),
      .hold_done        (hold_done),
      .abort_ask        (abort_ask),
      .retain_count     (retain_count),
      .retain_free      (retain_free),
      .retain_error     (retain_error),
      .link_ask         (link_ask),
      .link_sent        (link_sent),
      .link_watch       (link_watch),
      .bound_watch      (bound_watch)
  );

  // ==========================================================================
  // Uplink of each second-tree group
  // ==========================================================================

  kay_completion_link #(
      .SLOTS (SLOTS),
      .GROUPS(GROUPS)
  ) u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (in_alloc_valid_reg),
      .alloc_slot        (in_alloc_slot_reg),
      .alloc_group       (in_alloc_group_reg),
      .alloc_ptimeout    (in_alloc_ptimeout_reg),
      .alloc_parent_port (in_parent_port_reg),
      .alloc_parent2_port(in_parent2_port_reg),
      .ask               (link_ask),
      .sent_link         (link_sent),
      .busy              (link_busy),
      .cmd_valid         (in_link_valid_reg),
      .cmd_group         (in_link_group_reg),
      .cmd_load          (in_link_load_reg),
      .cmd_value         (in_link_value_reg),
      .now               (now),
      .link_current      (link_current_state),
      .link_gen          (link_gen_state),
      .tog_valid         (tog_valid),
      .tog_group         (tog_group),
      .tog_port          (tog_port)
  );

  assign link_current = link_current_state;
  assign link_gen     = link_gen_state;

  // ==========================================================================
  // Timeout scanner
  // ==========================================================================

  // Busy retry delay of each slot, read with the decision
  wire [DELAY_W-1:0] delay_word;
  reg delay_start_any;
  reg [SLOT_W-1:0] delay_start_slot;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(DELAY_W)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (in_alloc_valid_reg),
      .wr_addr(in_alloc_slot_reg[ADDR_W-1:0]),
      .wr_data(in_alloc_retry_delay_reg),
      .rd_en  (dec_valid),
      .rd_addr(dec_slot[ADDR_W-1:0]),
      .rd_data(delay_word)
  );

  always @* begin
    delay_start_any  = |delay_start;
    delay_start_slot = in_accept_slot_reg;
  end

  wire [TIMEOUT_W-1:0] handoff_timeout;

  kay_completion_timer #(
      .SLOTS (SLOTS),
      .GROUPS(GROUPS)
  ) u_timer (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (in_alloc_valid_reg),
      .wr_slot         (in_alloc_slot_reg),
      .wr_timeout      (in_alloc_timeout_reg),
      .wr_group        (in_alloc_group_reg),
      .tree_wr_en      (handoff && handoff_timed),
      .tree_wr_slot    (handoff_slot),
      .tree_wr_timeout (handoff_timeout),
      .delay_wr_en     (delay_start_any),
      .delay_wr_slot   (delay_start_slot),
      .delay_wr_timeout(delay_word),
      .bound_wr_en     (bound_wr_en),
      .bound_wr_slot   (bound_wr_slot),
      .bound_wr_length (bound_wr_length),
      .watch           (watch),
      .tree_watch      (tree_watch),
      .link_watch      (link_watch),
      .link_sent       (link_sent),
      .link_current    (link_current_state),
      .bound_watch     (bound_watch),
      .expire_valid    (expire_valid),
      .expire_slot     (expire_slot),
      .expire_delay    (expire_delay),
      .expire_link     (expire_link),
      .expire_bound    (expire_bound),
      .now             (now)
  );

  // ==========================================================================
  // Abort requests
  // ==========================================================================

  reg abreq_valid_reg;
  reg [SLOT_W-1:0] abreq_slot_reg;
  reg [ALLOC_W-1:0] abreq_alloc_reg;
  reg abreq_force_reg;
  reg skid_valid_reg;
  reg [SLOT_W-1:0] skid_slot_reg;
  reg [ALLOC_W-1:0] skid_alloc_reg;
  reg skid_force_reg;

  // The arbiter advances on registered state only. abreq_ready comes late
  // from the tracker's arbitration, so it enables just the output register
  // and a stalled pick waits in the skid register.
  assign abort_load = (|abort_want) && !skid_valid_reg;

  kay_rr_arb #(
      .N(SLOTS)
  ) u_abort_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(abort_want),
      .advance(abort_load),
      .grant  (abort_grant)
  );

  reg [ SLOT_W-1:0] abort_pick_slot;
  reg [ALLOC_W-1:0] abort_pick_alloc;

  always @* begin
    abort_pick_slot  = {SLOT_W{1'b0}};
    abort_pick_alloc = {ALLOC_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      abort_pick_slot = abort_pick_slot | ({SLOT_W{abort_grant[k]}} & k[SLOT_W-1:0]);
      abort_pick_alloc = abort_pick_alloc | ({ALLOC_W{abort_grant[k]}} & slot_alloc[k*ALLOC_W+:ALLOC_W]);
    end
  end

  wire abort_pick_force = |(abort_grant & abort_force);
  wire abreq_open = !abreq_valid_reg || abreq_ready;

  // Output and skid
  always @(posedge clk) begin
    if (!rst_n) begin
      abreq_valid_reg <= 1'b0;
      skid_valid_reg  <= 1'b0;
    end else if (abreq_open) begin
      abreq_valid_reg <= skid_valid_reg || abort_load;
      skid_valid_reg  <= 1'b0;
    end else if (abort_load) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (abort_load) begin
      skid_slot_reg  <= abort_pick_slot;
      skid_alloc_reg <= abort_pick_alloc;
      skid_force_reg <= abort_pick_force;
    end
  end

  // The skid entry is older than the pick, so it leaves first
  always @(posedge clk) begin
    if (abreq_open && skid_valid_reg) begin
      abreq_slot_reg  <= skid_slot_reg;
      abreq_alloc_reg <= skid_alloc_reg;
      abreq_force_reg <= skid_force_reg;
    end else if (abreq_open && abort_load) begin
      abreq_slot_reg  <= abort_pick_slot;
      abreq_alloc_reg <= abort_pick_alloc;
      abreq_force_reg <= abort_pick_force;
    end
  end

  assign abreq_valid = abreq_valid_reg;
  assign abreq_slot  = abreq_slot_reg;
  assign abreq_alloc = abreq_alloc_reg;
  assign abreq_force = abreq_force_reg;

  // ==========================================================================
  // Replication requests
  // ==========================================================================

  kay_completion_request #(
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS),
      .GROUPS     (GROUPS)
  ) u_request (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_en          (in_alloc_valid_reg),
      .wr_index       (in_alloc_slot_reg[ADDR_W-1:0]),
      .wr_ptimeout    (in_alloc_ptimeout_reg),
      .wr_timeout     (in_alloc_timeout_reg),
      .wr_group       (in_alloc_group_reg),
      .wr_chunk       (in_alloc_chunk_reg),
      .wr_count       (in_alloc_count_reg),
      .wr_out_fmt     (in_alloc_out_fmt_reg),
      .wr_out_scale   (in_alloc_out_scale_reg),
      .wr_sat_policy  (in_alloc_sat_policy_reg),
      .wr_owner       (in_alloc_owner_reg),
      .wr_retry_limit (in_alloc_retry_limit_reg),
      .wr_dual        (alloc_dual),
      .ranks_wr_en    (|abort_hit),
      .ranks_wr_index (in_abort_slot_reg[ADDR_W-1:0]),
      .ranks_wr_data  (in_abort_ranks_reg),
      .link_current   (link_current_state),
      .link_gen       (link_gen_state),
      .ready          (ready),
      .slot_kind      (slot_kind),
      .slot_first     (first),
      .slot_children  (tree_children),
      .slot_saturated (saturated),
      .slot_range     (range),
      .slot_ecc       (tree_ecc),
      .slot_alloc     (slot_alloc),
      .slot_pending   (tree_pending),
      .slot_seq       (slot_seq),
      .grant          (rep_grant),
      .pick           (rep_pick),
      .handoff        (handoff),
      .handoff_slot   (handoff_slot),
      .handoff_timed  (handoff_timed),
      .handoff_timeout(handoff_timeout),
      .rep_valid      (rep_valid),
      .rep_ready      (rep_ready),
      .rep_slot       (rep_slot),
      .rep_alloc      (rep_alloc),
      .rep_kind       (rep_kind),
      .rep_group      (rep_group),
      .rep_chunk      (rep_chunk),
      .rep_count      (rep_count),
      .rep_out_fmt    (rep_out_fmt),
      .rep_out_scale  (rep_out_scale),
      .rep_sat_policy (rep_sat_policy),
      .rep_flags      (rep_flags),
      .rep_members    (rep_members),
      .rep_owner      (rep_owner),
      .rep_link       (rep_link),
      .rep_link_gen   (rep_link_gen),
      .rep_ranks      (rep_ranks),
      .rep_seq        (rep_seq),
      .link_wr_valid  (link_wr_valid),
      .link_wr_slot   (link_wr_slot),
      .link_wr_value  (link_wr_value),
      .bound_wr_en    (bound_wr_en),
      .bound_wr_slot  (bound_wr_slot),
      .bound_wr_length(bound_wr_length),
      .phase_valid    (phase_valid),
      .phase_slot     (phase_slot),
      .phase_alloc    (phase_alloc),
      .phase_state    (phase_state)
  );

  // ==========================================================================
  // Frees and group events
  // ==========================================================================

  kay_completion_finish #(
      .SLOTS(SLOTS)
  ) u_finish (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (in_alloc_valid_reg),
      .wr_index        (in_alloc_slot_reg[ADDR_W-1:0]),
      .wr_group        (in_alloc_group_reg),
      .wr_chunk        (in_alloc_chunk_reg),
      .event_want      (ev_want),
      .event_completed (ev_completed),
      .event_aborted   (ev_aborted),
      .event_saturated (ev_saturated),
      .event_range     (ev_range),
      .event_ecc       (ev_ecc),
      .event_tree_error(ev_tree_error),
      .free_want       (free_want),
      .free_done       (free_done),
      .slot_alloc      (slot_alloc),
      .event_taken     (event_taken),
      .free_taken      (free_taken),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_slot       (free_slot),
      .free_alloc      (free_alloc),
      .free_completed  (free_completed),
      .gev_valid       (gev_valid),
      .gev_group       (gev_group),
      .gev_chunk       (gev_chunk),
      .gev_completed   (gev_completed),
      .gev_aborted     (gev_aborted),
      .gev_saturated   (gev_saturated),
      .gev_range       (gev_range),
      .gev_ecc         (gev_ecc),
      .gev_tree_error  (gev_tree_error)
  );

endmodule

`default_nettype wire
