// ============================================================================
// tb_tracker.sv
// Unit testbench for the chunk tracker and completion unit
// ============================================================================

`include "kay_defs.vh"

module tb_tracker #(
    parameter int PORTS       = 8,
    parameter int LANES       = 128,
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int LATENCY = 4;
  localparam int BANK_DRAIN = 12 + `KAY_CONV_LAT;
  localparam int WINDOW = 64;
  localparam int ROWS_MAX = 16;
  localparam int ABORT_LIMIT = SLOTS + 16;
  localparam int MAX_REPORTS = 40;

  localparam int ST_ACCEPTING = 0;
  localparam int ST_FULL = 1;
  localparam int ST_ABORTING = 2;
  localparam int ST_WAITING = 3;
  localparam int ST_HOLDING = 4;
  localparam int ST_RETAINED = 5;

  localparam int EV_DESC = 0;
  localparam int EV_CTL = 1;
  localparam int EV_ABORT = 2;
  localparam int EV_FREE = 3;

  localparam int JOB_ACTIVE = 0;
  localparam int JOB_DONE = 1;
  localparam int JOB_CANCELED = 2;

  localparam int ANY = -1;

  // Coverage points
  localparam int CP_RULE = 0;  // 1 to 10, decision rows
  localparam int CP_LATE_BEFORE = 11;
  localparam int CP_LATE_DONE = 12;
  localparam int CP_BUSY_WINDOW = 13;
  localparam int CP_BUSY_QUOTA = 14;
  localparam int CP_BUSY_SLOTS = 15;
  localparam int CP_BASE_ADVANCE = 16;
  localparam int CP_BASE_WRAP = 17;
  localparam int CP_FREED_DRAIN = 18;
  localparam int CP_FREED_TEARDOWN = 19;
  localparam int CP_STALE_FREE = 20;
  localparam int CP_STALE_ABORT = 21;
  localparam int CP_IGNORED_FULL = 22;
  localparam int CP_TIMEOUT_ABORT = 23;
  localparam int CP_POISON_ABORT = 24;
  localparam int CP_RETRY_ALLOC = 25;
  localparam int CP_REUSED_SLOT = 26;
  localparam int CP_SAME_CYCLE = 27;
  localparam int CP_STALE_ROW = 28;
  localparam int CP_STALE_POISON = 29;
  localparam int CP_ABORT_IN_LANES = 30;
  localparam int CP_ALL_PORTS = 31;
  localparam int CP_STRESS_FREE = 32;
  localparam int CP_STRESS_TIMEOUT = 33;
  localparam int CP_ONE_MEMBER = 34;
  localparam int CP_SATURATED = 35;
  localparam int CP_ROOT_PROTOCOL = 36;
  localparam int CP_RESULT_ACCEPT = 37;
  localparam int CP_REACK_HELD = 38;
  localparam int CP_REACK_MISS = 39;
  localparam int CP_RESULT_PROTOCOL = 40;
  localparam int CP_PARENT_NACK = 41;
  localparam int CP_NACK_LATE = 42;
  localparam int CP_ACK_ACCEPT = 43;
  localparam int CP_ACK_LATE = 44;
  localparam int CP_REPLAY = 45;
  localparam int CP_BEYOND_QUOTA = 46;
  localparam int CP_PHASE_APPLIED = 47;
  localparam int CP_PHASE_STALE = 48;
  localparam int CP_PHASE_MET = 49;
  localparam int CP_FORCED_WAITING = 50;
  localparam int CP_RESULT_AFTER_ACCEPT = 51;
  localparam int CP_PHASE_FIRST_CYCLE = 52;
  localparam int CP_TREE_RETAINED_LATE = 53;
  localparam int CP_PHASE_LAST_MISS = 54;
  localparam int CP_BASE_NO_SLOT = 55;
  localparam int CP_REACK_BEFORE = 56;
  localparam int CP_ORPHAN_WINDOW = 57;
  localparam int CP_ORPHAN_BEYOND = 58;
  localparam int CP_PAIR_ALLOC = 59;
  localparam int CP_PAIR_WITH_HALF = 60;
  localparam int CP_HALF_PREFERRED = 61;
  localparam int CP_PAIR_SLOT_TAKEN = 62;
  localparam int CP_BUSY_PAIR_SLOTS = 63;
  localparam int CP_BUSY_PAIR_QUOTA = 64;
  localparam int CP_PAIR_BEYOND_QUOTA = 65;
  localparam int CP_PAIR_FREED = 66;
  localparam int CP_PAIR_REUSED = 67;
  localparam int CP_HALF_OF_PAIR = 68;
  localparam int CP_RESERVED_IGNORED = 69;
  localparam int CP_PAIR_ABORT = 70;
  localparam int CP_FAULT = 71;
  localparam int CP_FAULT_ON_SLOT = 72;
  localparam int CP_FAULT_UNCREDITED = 73;
  localparam int CP_FAULT_IN_ORDER = 74;
  localparam int CP_GATHER_FULL = 75;
  localparam int CP_GATHER_LATE = 76;
  localparam int CP_GATHER_BUSY = 77;
  localparam int CP_LINK_TO_ALT = 78;
  localparam int CP_LINK_BACK = 79;
  localparam int CP_LINK_STALE = 80;
  localparam int CP_LINK_WRAP = 81;
  localparam int CP_LINK_NEXT = 82;
  localparam int CP_LINK_AFTER_NEXT = 83;
  localparam int CP_ACK_MOVED = 84;
  localparam int CP_ACK_CURRENT = 85;
  localparam int CP_ACK_BOTH = 86;
  localparam int CP_ABORT_RANKS = 87;
  localparam int CP_LINK_UNKNOWN = 88;
  localparam int CP_FORCED_HOLDING = 89;
  localparam int CP_COUNT = 90;

  // ==========================================================================
  // Clock, reset and DUT connections
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [PORTS-1:0] desc_valid = '0;
  wire [PORTS-1:0] desc_ready;
  logic [PORTS*4-1:0] desc_opcode = '0;
  logic [PORTS*`KAY_GROUP_W-1:0] desc_group = '0;
  logic [PORTS*`KAY_CHUNK_W-1:0] desc_chunk = '0;
  logic [PORTS*`KAY_RANK_W-1:0] desc_rank = '0;
  logic [PORTS*`KAY_COUNT_W-1:0] desc_count = '0;
  logic [PORTS*`KAY_GEN_W-1:0] desc_generation = '0;
  logic [PORTS*MAX_MEMBERS-1:0] desc_members = '0;
  logic [PORTS*`KAY_QUOTA_W-1:0] desc_quota = '0;
  logic [PORTS*`KAY_TIMEOUT_W-1:0] desc_timeout = '0;
  logic [PORTS*`KAY_FMT_W-1:0] desc_out_fmt = '0;
  logic [PORTS*`KAY_SCALE_W-1:0] desc_out_scale = '0;
  logic [PORTS-1:0] desc_sat_policy = '0;
  logic [PORTS-1:0] desc_credited = '0;
  logic [PORTS*`KAY_GROUP_W-1:0] desc_wire_group = '0;
  logic [PORTS*`KAY_EPOCH_W-1:0] desc_epoch = '0;
  logic [PORTS*`KAY_REDUCE_W-1:0] desc_reduce = '0;
  logic [PORTS*`KAY_COLL_W-1:0] desc_coll = '0;
  logic [PORTS*`KAY_RANK_W-1:0] desc_owner = '0;
  logic [PORTS*`KAY_REASON_W-1:0] desc_fault = '0;
  logic [PORTS-1:0] desc_child = '0;
  logic [PORTS-1:0] desc_ecc_flag = '0;
  logic [PORTS*2-1:0] desc_role = '0;
  logic [PORTS*MAX_MEMBERS-1:0] desc_children = '0;
  logic [PORTS*`KAY_TIMEOUT_W-1:0] desc_ptimeout = '0;
  logic [PORTS*`KAY_RETRY_W-1:0] desc_retry_limit = '0;
  logic [PORTS*`KAY_DELAY_W-1:0] desc_retry_delay = '0;
  logic [PORTS*`KAY_PORT_W-1:0] desc_parent_port = '0;
  logic [PORTS*`KAY_PORT_W-1:0] desc_parent2_port = '0;
  logic [PORTS-1:0] desc_parent2_en = '0;
  logic [PORTS-1:0] desc_held = '0;
  logic [PORTS*`KAY_LINK_GEN_W-1:0] desc_link_gen = '0;
  logic [PORTS-1:0] desc_link = '0;
  logic [PORTS*`KAY_PORT_W-1:0] desc_link_port = '0;

  // Current uplinks, driven by the testbench in place of completion
  logic [`KAY_GROUPS-1:0] link_current = '0;

  // Slot phases, driven by the testbench in place of completion
  logic phase_valid = 1'b0;
  logic [`KAY_SLOT_W-1:0] phase_slot = '0;
  logic [`KAY_ALLOC_W-1:0] phase_alloc = '0;
  logic [1:0] phase_state = '0;

  logic ctl_valid = 1'b0;
  wire ctl_ready;
  logic ctl_op = 1'b0;
  logic [`KAY_GROUP_W-1:0] ctl_group = '0;
  logic [`KAY_GEN_W-1:0] ctl_generation = '0;
  logic [`KAY_CHUNK_W-1:0] ctl_base = '0;
  wire ctl_done_valid;
  wire [`KAY_GROUP_W-1:0] ctl_done_group;
  wire freed_valid;
  wire [`KAY_GROUP_W-1:0] freed_group;

  // Abort requests pass through an injection point for stale requests
  wire cmp_abreq_valid;
  wire cmp_abreq_ready;
  wire [`KAY_SLOT_W-1:0] cmp_abreq_slot;
  wire [`KAY_ALLOC_W-1:0] cmp_abreq_alloc;
  wire cmp_abreq_force;
  logic inj_valid = 1'b0;
  logic [`KAY_SLOT_W-1:0] inj_slot = '0;
  logic [`KAY_ALLOC_W-1:0] inj_alloc = '0;
  logic inj_force = 1'b0;
  wire abreq_valid = inj_valid || cmp_abreq_valid;
  wire abreq_ready;
  wire [`KAY_SLOT_W-1:0] abreq_slot = inj_valid ? inj_slot : cmp_abreq_slot;
  wire [`KAY_ALLOC_W-1:0] abreq_alloc = inj_valid ? inj_alloc : cmp_abreq_alloc;
  wire abreq_force = inj_valid ? inj_force : cmp_abreq_force;
  assign cmp_abreq_ready = abreq_ready && !inj_valid;

  // Frees come from completion, with an injection point for stale and
  // repeated frees
  wire cmp_free_valid;
  wire cmp_free_ready;
  wire [`KAY_SLOT_W-1:0] cmp_free_slot;
  wire [`KAY_ALLOC_W-1:0] cmp_free_alloc;
  wire cmp_free_completed;
  logic fin_valid = 1'b0;
  logic [`KAY_SLOT_W-1:0] fin_slot = '0;
  logic [`KAY_ALLOC_W-1:0] fin_alloc = '0;
  logic fin_completed = 1'b0;
  wire free_valid = fin_valid || cmp_free_valid;
  wire free_ready;
  wire [`KAY_SLOT_W-1:0] free_slot = fin_valid ? fin_slot : cmp_free_slot;
  wire [`KAY_ALLOC_W-1:0] free_alloc = fin_valid ? fin_alloc : cmp_free_alloc;
  wire free_completed = fin_valid ? fin_completed : cmp_free_completed;
  assign cmp_free_ready = free_ready && !fin_valid;

  // Copies reported by the replicator model
  logic copied_valid = 1'b0;
  logic [`KAY_SLOT_W-1:0] copied_slot = '0;
  logic copied_seq = 1'b0;
  wire rep_seq;

  wire dec_valid;
  wire [`KAY_PORT_W-1:0] dec_port;
  wire [`KAY_REASON_W-1:0] dec_outcome;
  wire [`KAY_SLOT_W-1:0] dec_slot;
  wire [`KAY_ALLOC_W-1:0] dec_alloc;
  wire [`KAY_GROUP_W-1:0] dec_group;
  wire [`KAY_CHUNK_W-1:0] dec_chunk;
  wire [`KAY_RANK_W-1:0] dec_rank;
  wire dec_credited;
  wire [3:0] dec_opcode;
  wire [`KAY_GROUP_W-1:0] dec_wire_group;
  wire [`KAY_EPOCH_W-1:0] dec_epoch;
  wire [`KAY_REDUCE_W-1:0] dec_reduce;
  wire [`KAY_COLL_W-1:0] dec_coll;
  wire dec_fault;
  wire dec_ecc_flag;
  wire alloc_valid;
  wire [`KAY_SLOT_W-1:0] alloc_slot;
  wire [`KAY_ALLOC_W-1:0] alloc_alloc;
  wire [`KAY_GROUP_W-1:0] alloc_group;
  wire [`KAY_CHUNK_W-1:0] alloc_chunk;
  wire [`KAY_COUNT_W-1:0] alloc_count;
  wire [`KAY_TIMEOUT_W-1:0] alloc_timeout;
  wire [`KAY_FMT_W-1:0] alloc_out_fmt;
  wire [`KAY_SCALE_W-1:0] alloc_out_scale;
  wire alloc_sat_policy;
  wire [1:0] alloc_role;
  wire [MAX_MEMBERS-1:0] alloc_children;
  wire [`KAY_TIMEOUT_W-1:0] alloc_ptimeout;
  wire [`KAY_RETRY_W-1:0] alloc_retry_limit;
  wire [`KAY_DELAY_W-1:0] alloc_retry_delay;
  wire [`KAY_RANK_W-1:0] alloc_owner;
  wire [`KAY_PORT_W-1:0] alloc_parent_port;
  wire [`KAY_PORT_W-1:0] alloc_parent2_port;
  wire alloc_parent2_en;
  wire dec_held;
  wire dec_ack_mirror;
  wire dec_ack_moved;
  wire [`KAY_PORT_W-1:0] dec_ack_port;
  wire [MAX_MEMBERS-1:0] abort_ranks;
  wire pbit_wr_valid;
  wire [`KAY_GROUP_W-1:0] pbit_wr_group;
  wire [PORTS-1:0] pbit_wr_bits;
  wire [PORTS*`KAY_LINK_GEN_W-1:0] pbit_wr_gens;

  // Completion sees every slot as a flat one and contributions only, so that
  // the testbench stands in for its tree phases
  wire cmp_dec_valid = dec_valid && (dec_opcode == `KAY_OP_CONTRIB);
  wire full_valid;
  wire [`KAY_SLOT_W-1:0] full_slot;
  wire [`KAY_ALLOC_W-1:0] full_alloc;
  wire abort_valid;
  wire [`KAY_SLOT_W-1:0] abort_slot;
  wire [`KAY_ALLOC_W-1:0] abort_alloc;

  logic [PORTS-1:0] retire_valid = '0;
  logic [PORTS*`KAY_SLOT_W-1:0] retire_slot = '0;
  logic [PORTS-1:0] row_valid = '0;
  logic [PORTS*`KAY_SLOT_W-1:0] row_slot = '0;
  logic [PORTS*`KAY_ALLOC_W-1:0] row_alloc = '0;
  logic [PORTS*`KAY_ROW_W-1:0] row_index = '0;
  logic [PORTS-1:0] row_saturated = '0;
  logic [PORTS-1:0] row_range = '0;
  logic [PORTS-1:0] poison_valid = '0;
  logic [PORTS*`KAY_SLOT_W-1:0] poison_slot = '0;
  logic [PORTS*`KAY_ALLOC_W-1:0] poison_alloc = '0;

  wire rep_valid;
  logic rep_ready = 1'b0;
  wire [`KAY_SLOT_W-1:0] rep_slot;
  wire [`KAY_ALLOC_W-1:0] rep_alloc;
  wire [`KAY_WORK_W-1:0] rep_kind;
  wire [`KAY_GROUP_W-1:0] rep_group;
  wire [`KAY_CHUNK_W-1:0] rep_chunk;
  wire [`KAY_COUNT_W-1:0] rep_count;
  wire [`KAY_FMT_W-1:0] rep_out_fmt;
  wire [`KAY_SCALE_W-1:0] rep_out_scale;
  wire rep_sat_policy;
  wire [7:0] rep_flags;
  wire [MAX_MEMBERS-1:0] rep_members;
  wire [`KAY_RANK_W-1:0] rep_owner;
  wire cmp_phase_valid;
  wire [`KAY_SLOT_W-1:0] cmp_phase_slot;
  wire [`KAY_ALLOC_W-1:0] cmp_phase_alloc;
  wire [1:0] cmp_phase_state;
  wire gev_valid;
  wire [`KAY_GROUP_W-1:0] gev_group;
  wire [`KAY_CHUNK_W-1:0] gev_chunk;
  wire gev_completed;
  wire gev_aborted;
  wire gev_saturated;
  wire gev_range;
  wire gev_ecc;
  wire gev_tree_error;

  kay_chunk_tracker #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_tracker (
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

  kay_completion #(
      .PORTS      (PORTS),
      .LANES      (LANES),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_completion (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .alloc_role       (`KAY_ROLE_ROOT),
      .alloc_children   ({MAX_MEMBERS{1'b0}}),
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
      .dec_valid        (cmp_dec_valid),
      .dec_outcome      (dec_outcome),
      .dec_opcode       (dec_opcode),
      .dec_slot         (dec_slot),
      .dec_alloc        (dec_alloc),
      .dec_rank         (dec_rank),
      .dec_ecc_flag     (dec_ecc_flag),
      .dec_held         (dec_held),
      .link_valid       (1'b0),
      .link_group       ({`KAY_GROUP_W{1'b0}}),
      .link_load        (1'b0),
      .link_value       (1'b0),
      .link_current     (),
      .link_gen         (),
      .tog_valid        (),
      .tog_group        (),
      .tog_port         (),
      .retire_valid     (retire_valid),
      .retire_slot      (retire_slot),
      .row_valid        (row_valid),
      .row_slot         (row_slot),
      .row_alloc        (row_alloc),
      .row_index        (row_index),
      .row_saturated    (row_saturated),
      .row_range        (row_range),
      .poison_valid     (poison_valid),
      .poison_slot      (poison_slot),
      .poison_alloc     (poison_alloc),
      .abreq_valid      (cmp_abreq_valid),
      .abreq_ready      (cmp_abreq_ready),
      .abreq_slot       (cmp_abreq_slot),
      .abreq_alloc      (cmp_abreq_alloc),
      .abreq_force      (cmp_abreq_force),
      .rep_valid        (rep_valid),
      .rep_ready        (rep_ready),
      .rep_slot         (rep_slot),
      .rep_alloc        (rep_alloc),
      .rep_kind         (rep_kind),
      .rep_group        (rep_group),
      .rep_chunk        (rep_chunk),
      .rep_count        (rep_count),
      .rep_out_fmt      (rep_out_fmt),
      .rep_out_scale    (rep_out_scale),
      .rep_sat_policy   (rep_sat_policy),
      .rep_flags        (rep_flags),
      .rep_members      (rep_members),
      .rep_owner        (rep_owner),
      .rep_link         (),
      .rep_link_gen     (),
      .rep_ranks        (),
      .rep_seq          (rep_seq),
      .copied_valid     (copied_valid),
      .copied_slot      (copied_slot),
      .copied_ecc       (1'b0),
      .copied_seq       (copied_seq),
      .partial_void     (),
      .partial_owed     ('0),
      .phase_valid      (cmp_phase_valid),
      .phase_slot       (cmp_phase_slot),
      .phase_alloc      (cmp_phase_alloc),
      .phase_state      (cmp_phase_state),
      .free_valid       (cmp_free_valid),
      .free_ready       (cmp_free_ready),
      .free_slot        (cmp_free_slot),
      .free_alloc       (cmp_free_alloc),
      .free_completed   (cmp_free_completed),
      .gev_valid        (gev_valid),
      .gev_group        (gev_group),
      .gev_chunk        (gev_chunk),
      .gev_completed    (gev_completed),
      .gev_aborted      (gev_aborted),
      .gev_saturated    (gev_saturated),
      .gev_range        (gev_range),
      .gev_ecc          (gev_ecc),
      .gev_tree_error   (gev_tree_error)
  );

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef struct {
    bit [3:0]  opcode;
    bit [7:0]  group;
    bit [15:0] chunk;
    bit [5:0]  rank;
    bit [11:0] count;
    bit [7:0]  generation;
    bit [63:0] members;
    bit [6:0]  quota;
    bit [23:0] timeout;
    bit [`KAY_FMT_W-1:0] out_fmt;
    bit [6:0]  out_scale;
    bit        sat_policy;
    bit        credited;
    bit [7:0]  wire_group;
    bit [7:0]  epoch;
    bit [2:0]  reduce;
    bit [1:0]  coll;
    bit [5:0]  owner;
    bit [3:0]  fault;
    bit        child;
    bit        ecc_flag;
    bit [1:0]  role;
    bit [63:0] children;
    bit [23:0] ptimeout;
    bit [3:0]  retry_limit;
    bit [15:0] retry_delay;
    bit [2:0]  parent_port;
    bit [2:0]  parent2_port;
    bit        parent2_en;
    bit        held;
    bit [1:0]  link_gen;
    bit        link;
    bit [2:0]  link_port;
    int        expect_outcome;
    int        expect_slot;
    int        job;
  } desc_t;

  typedef struct {
    int    due;
    int    port;
    desc_t d;
  } send_t;

  typedef struct {
    int        cycle;
    int        kind;
    int        port;
    desc_t     d;
    bit        ctl_op;
    bit [7:0]  group;
    bit [7:0]  generation;
    bit [15:0] base;
    int        slot;
    bit [3:0]  alloc;
    bit        force_abort;
    bit        completed;
  } event_t;

  // Host view of a group
  typedef struct {
    bit [7:0]  generation;
    bit [63:0] members;
    int        quota;
    int        timeout;
    bit [`KAY_FMT_W-1:0] out_fmt;
    bit [6:0]  out_scale;
    bit        sat_policy;
    bit [1:0]  role;
    bit [63:0] children;
    bit [7:0]  epoch;
    bit [7:0]  uplink;
    bit [23:0] ptimeout;
    bit [3:0]  retry_limit;
    bit [15:0] retry_delay;
    bit        exact;
    bit [1:0]  coll;
    bit [2:0]  parent_port;
    bit [2:0]  parent2_port;
    bit        parent2_en;
  } host_group_t;

  // Phase event from completion, as driven and as seen by the tracker
  typedef struct {
    int       due;
    int       cycle;
    int       slot;
    bit [3:0] alloc;
    int       state;
  } phase_t;

  // Reference model of the tracker state
  typedef struct {
    int        status;
    bit [7:0]  generation;
    bit [15:0] base;
    bit [63:0] done;
    int        slots;
  } model_group_t;

  typedef struct {
    bit        in_use;
    bit        cam;
    int        state;
    bit [3:0]  alloc;
    bit [7:0]  group;
    bit [15:0] chunk;
    bit [11:0] count;
    bit [63:0] bitmap;
    int        job;
    int        uses;
    bit        pair;
    bit        reserved;
  } model_slot_t;

  // One allocation as seen by the completion checks
  typedef struct {
    bit        live;
    bit [3:0]  alloc;
    bit [7:0]  group;
    bit [15:0] chunk;
    bit [11:0] count;
    bit [`KAY_FMT_W-1:0] out_fmt;
    bit [6:0]  out_scale;
    bit        sat_policy;
    int        timeout;
    int        alloc_cycle;
    int        members;
    bit        full;
    bit        aborted;
    int        abort_cycle;
    bit        poisoned;
    bit        forced;
    bit        rep_result;
    bit [15:0] rows_need;
    bit [15:0] rows_done;
    bit        saturated;
    int        lanes;
    int        last_retire;
    bit        replicated;
    int        job;
    bit [5:0]  owner;
  } allocation_t;

  typedef struct {
    int        slot;
    bit [3:0]  alloc;
    bit [15:0] rows_left;
    int        members;
  } packet_t;

  typedef struct {
    int       arrive;
    int       bank;
    int       slot;
    bit [3:0] alloc;
    int       row;
    int       members;
  } op_t;

  typedef struct {
    int       visible;
    int       bank;
    int       slot;
    bit [3:0] alloc;
    int       row;
    bit       saturated;
  } pulse_t;

  typedef struct {
    int       due;
    int       slot;
    bit [3:0] alloc;
    bit       completed;
    bit       seq;
  } free_t;

  typedef struct {
    bit        op;
    bit [7:0]  group;
    bit [7:0]  generation;
    bit [15:0] base;
  } ctl_t;

  typedef struct {
    int        group;
    bit [15:0] chunk;
    int        count;
    int        state;
    int        attempts;
    int        results;
    int        aborts;
    int        slow_rank;
    int        slow_delay;
    int        skew;
    bit        resend;
    bit        poison;
    bit        lane_hold;
  } job_t;

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  int cycle = 0;
  int errors = 0;
  int coverage[CP_COUNT];

  host_group_t host[256];
  model_group_t mgroup[256];
  model_slot_t mslot[SLOTS];
  allocation_t track[SLOTS];

  desc_t port_queue[PORTS][$];
  bit port_busy[PORTS];
  send_t pending_sends[$];
  event_t event_log[$];
  ctl_t ctl_queue[$];
  bit ctl_busy = 0;
  int ctl_done_count[256];
  int freed_count[256];

  packet_t lane_queue[PORTS][$];
  int lane_stall[PORTS];
  op_t ops[$];
  pulse_t row_pulses[$];
  pulse_t poison_pulses[$];
  int bank_count[SLOTS][ROWS_MAX];
  bit [3:0] bank_alloc[SLOTS];

  free_t copied_queue[$];
  free_t stale_free_queue[$];
  int rep_ready_percent = 80;
  int free_delay_max = 20;
  int double_free_percent = 0;

  job_t jobs[$];
  int active_job[bit [23:0]];
  int decisions = 0;
  int stress_mode = 0;
  int junk_group = 255;
  int sat_percent = 20;

  // Same-cycle timeout arming
  bit armed = 0;
  int armed_delay = 0;
  int armed_countdown = -1;
  int armed_slot;
  int armed_port;
  desc_t armed_desc;
  int armed_fire_cycle = -1;
  bit abreq_held = 0;

  // Stale injections
  int stale_abort_percent = 0;
  int stale_free_percent = 0;
  int stale_row_percent = 0;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at cycle %0d", cycle);
      $finish;
    end
  endfunction

  function automatic string outcome_name(input int outcome);
    case (outcome)
      `KAY_RSN_ACCEPTED:  return "accepted";
      `KAY_RSN_ERRORED:   return "errored";
      `KAY_RSN_LENGTH:    return "length";
      `KAY_RSN_KEEP:      return "keep";
      `KAY_RSN_PROTOCOL:  return "protocol";
      `KAY_RSN_UNKNOWN:   return "unknown";
      `KAY_RSN_DUPLICATE: return "duplicate";
      `KAY_RSN_LATE:      return "late";
      `KAY_RSN_BUSY:      return "busy";
      `KAY_RSN_DRAINING:  return "draining";
      default:            return $sformatf("code %0d", outcome);
    endcase
  endfunction

  function automatic int random_below(input int limit);
    if (limit <= 1) return 0;
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic int popcount(input bit [63:0] value);
    int total = 0;
    for (int i = 0; i < 64; i++) total += value[i];
    return total;
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic int member_port(input int group, input int rank);
    return (rank + group) % PORTS;
  endfunction

  // Owner of a chunk: its 16-bit number modulo the member count
  function automatic int owner_of(input int group, input bit [15:0] chunk);
    int count = popcount(host[group].members);
    if (count == 0) return 0;
    return int'(chunk) % count;
  endfunction

  // Every fourth descriptor comes without a NACK credit, which the tracker
  // only carries to the decision. A counter keeps the random stream as it was.
  int desc_serial = 0;

  function automatic desc_t make_desc(input int group, input bit [15:0] chunk, input int rank,
                                      input int count);
    desc_t d;
    d.opcode     = `KAY_OP_CONTRIB;
    d.group      = group[7:0];
    d.chunk      = chunk;
    d.rank       = rank[5:0];
    d.count      = count[11:0];
    d.generation = host[group].generation;
    d.members    = host[group].members;
    d.quota      = host[group].quota[6:0];
    d.timeout    = host[group].timeout[23:0];
    d.out_fmt    = host[group].out_fmt;
    d.out_scale  = host[group].out_scale;
    d.sat_policy = host[group].sat_policy;
    d.credited   = (desc_serial % 4 != 3);
    desc_serial++;
    d.wire_group     = host[group].uplink;
    d.epoch          = host[group].epoch;
    // Operator from the group and its generation, so that it changes with
    // every reload without drawing on the random stream
    d.reduce         = host[group].exact ? `KAY_REDUCE_EXACT :
                                           3'((group + host[group].generation) % 3);
    d.child          = host[group].children[rank];
    d.ecc_flag       = 1'b0;
    d.role           = host[group].role;
    d.children       = host[group].children;
    d.ptimeout       = host[group].ptimeout;
    d.retry_limit    = host[group].retry_limit;
    d.retry_delay    = host[group].retry_delay;
    // Second tree fields: a first-link partial of generation 0 from the
    // member's own port
    d.parent_port    = host[group].parent_port;
    d.parent2_port   = host[group].parent2_port;
    d.parent2_en     = host[group].parent2_en;
    d.held           = 1'b0;
    d.link_gen       = 2'd0;
    d.link           = 1'b0;
    d.link_port      = 3'(member_port(group, rank));
    // The ingress gives an all-gather contribution the owner's bit as its
    // member bitmap
    d.coll           = host[group].coll;
    d.owner          = 6'(owner_of(group, chunk));
    d.fault          = '0;
    if (d.coll == `KAY_COLL_GATHER) d.members = 64'd1 << d.owner;
    d.expect_outcome = ANY;
    d.expect_slot    = ANY;
    d.job            = -1;
    return d;
  endfunction

  function automatic void send_at(input int port, input desc_t d, input int delay);
    send_t s;
    s.due  = cycle + delay;
    s.port = port;
    s.d    = d;
    pending_sends.push_back(s);
  endfunction

  function automatic void send(input desc_t d, input int expect_outcome);
    d.expect_outcome = expect_outcome;
    send_at(member_port(d.group, d.rank), d, 0);
  endfunction

  // A packet from the parent, an acknowledgement or a child's partial. Only
  // contributions and results carry a count.
  function automatic desc_t tree_desc(input int group, input bit [15:0] chunk,
                                      input bit [3:0] opcode, input int rank, input int count);
    desc_t d = make_desc(group, chunk, rank, count);
    d.opcode = opcode;
    if (opcode != `KAY_OP_CONTRIB && opcode != `KAY_OP_RESULT) d.count = '0;
    return d;
  endfunction

  function automatic void tree_send(input desc_t d, input int port, input int delay,
                                    input int expect_outcome);
    d.expect_outcome = expect_outcome;
    send_at(port, d, delay);
  endfunction

  function automatic void member_send(input int job, input int rank, input int delay);
    desc_t d;
    d = make_desc(jobs[job].group, jobs[job].chunk, rank, jobs[job].count);
    d.job = job;
    send_at(member_port(jobs[job].group, rank), d, delay);
  endfunction

  function automatic int new_job(input int group, input bit [15:0] chunk, input int count);
    job_t j;
    j.group      = group;
    j.chunk      = chunk;
    j.count      = count;
    j.state      = JOB_ACTIVE;
    j.attempts   = 1;
    j.results    = 0;
    j.aborts     = 0;
    j.slow_rank  = -1;
    j.slow_delay = 0;
    j.skew       = 4;
    j.resend     = 1;
    j.poison     = 0;
    j.lane_hold  = 0;
    jobs.push_back(j);
    active_job[{group[7:0], chunk}] = jobs.size() - 1;
    return jobs.size() - 1;
  endfunction

  // Every member of the job sends, each after its own skew. Only the owner
  // sends an all-gather chunk, at times after a copy that the ingress
  // dropped after its header.
  int gather_fault_percent = 0;

  function automatic void job_send_all(input int job);
    int group = jobs[job].group;
    bit [63:0] members = host[group].members;
    if (host[group].coll == `KAY_COLL_GATHER) members = 64'd1 << owner_of(group, jobs[job].chunk);
    for (int rank = 0; rank < MAX_MEMBERS; rank++) begin
      if (members[rank]) begin
        int delay = random_below(jobs[job].skew + 1);
        if (rank == jobs[job].slow_rank) delay += random_below(jobs[job].slow_delay + 1);
        if (host[group].coll == `KAY_COLL_GATHER && random_below(100) < gather_fault_percent)
          send_at(member_port(group, rank), fault_desc(group, jobs[job].chunk, jobs[job].count),
                  delay);
        member_send(job, rank, delay);
      end
    end
  endfunction

  // The owner's contribution dropped by the ingress after a clean header
  function automatic desc_t fault_desc(input int group, input bit [15:0] chunk, input int count);
    bit [3:0] reasons[3] = '{`KAY_RSN_ERRORED, `KAY_RSN_LENGTH, `KAY_RSN_KEEP};
    desc_t d = make_desc(group, chunk, owner_of(group, chunk), count);
    d.fault = reasons[random_below(3)];
    d.expect_outcome = d.fault;
    return d;
  endfunction

  function automatic void ctl_request(input bit op, input int group, input bit [15:0] base);
    ctl_t c;
    c.op         = op;
    c.group      = group[7:0];
    c.generation = host[group].generation;
    c.base       = base;
    ctl_queue.push_back(c);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  function automatic int model_find(input bit [7:0] group, input bit [15:0] chunk);
    for (int s = 0; s < SLOTS; s++) begin
      if (mslot[s].cam && mslot[s].group == group && mslot[s].chunk == chunk) return s;
    end
    return -1;
  endfunction

  function automatic int random_used_slot();
    int used[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (mslot[s].in_use) used.push_back(s);
    end
    if (used.size() == 0) return -1;
    return used[random_below(used.size())];
  endfunction

  function automatic int model_free_slots();
    int total = 0;
    for (int s = 0; s < SLOTS; s++) total += !mslot[s].in_use;
    return total;
  endfunction

  // Pairs of slots 2i and 2i + 1 that are both free
  function automatic int model_free_pairs();
    int total = 0;
    for (int s = 0; s < SLOTS; s += 2) total += !mslot[s].in_use && !mslot[s+1].in_use;
    return total;
  endfunction

  // Free slots whose partner is in use
  function automatic int model_half_slots();
    int total = 0;
    for (int s = 0; s < SLOTS; s++) total += !mslot[s].in_use && mslot[s^1].in_use;
    return total;
  endfunction

  // A slot that holds a chunk of its own, as frees, aborts and phases see it
  function automatic bit model_owned(input int s, input bit [3:0] alloc);
    return s < SLOTS && mslot[s].in_use && !mslot[s].reserved && mslot[s].alloc == alloc;
  endfunction

  function automatic void model_complete_chunk(input bit [7:0] group, input bit [15:0] chunk);
    bit [15:0] offset = chunk - mgroup[group].base;
    bit [15:0] previous = mgroup[group].base;
    if (offset >= WINDOW) begin
      fail($sformatf("completed chunk %0d of group %0d outside the window", chunk, group));
      return;
    end
    mgroup[group].done[chunk[5:0]] = 1'b1;
    while (mgroup[group].done[mgroup[group].base[5:0]]) begin
      mgroup[group].done[mgroup[group].base[5:0]] = 1'b0;
      mgroup[group].base++;
    end
    if (mgroup[group].base != previous) coverage[CP_BASE_ADVANCE]++;
    if (mgroup[group].base < previous) coverage[CP_BASE_WRAP]++;
  endfunction

  // A chunk before the base or marked done in the window
  function automatic bit model_chunk_done(input bit [7:0] group, input bit [15:0] chunk);
    bit [15:0] offset = chunk - mgroup[group].base;
    return offset[15] || (offset < WINDOW && mgroup[group].done[chunk[5:0]]);
  endfunction

  // Slot written by the event decided in this cycle, which a phase event
  // meeting it gives way to
  int model_wrote_slot;

  // Phase events driven, and seen by the tracker
  phase_t phase_queue[$];
  phase_t phase_log[$];
  phase_t forced_queue[$];
  bit tree_random = 0;
  bit eager = 0;
  int phase_first_slot = -1;
  int phase_first_cycle = -1;
  int last_result_slot = -1;
  int last_result_cycle = -1;

  // Expected outputs of one event, compared with the DUT in the same cycle
  bit exp_dec;
  bit exp_alloc;
  bit exp_full;
  bit exp_abort;
  bit exp_ctl_done;
  bit exp_freed;
  bit exp_pbit;
  bit [7:0] exp_pbit_group;
  bit [MAX_MEMBERS-1:0] exp_ranks;
  int exp_slot;
  bit [3:0] exp_alloc_number;
  bit [7:0] exp_group;

  // Kinds of the last two decisions of each port, fault or not, to see a
  // fault decided between two ordinary ones
  bit [1:0] port_faults[PORTS];

  // Port bits of the second tree, and the uplinks the decision sampled
  bit [7:0] mbits[256];
  bit [15:0] mgens[256];
  bit [`KAY_GROUPS-1:0] link_seen = '0;
  int last_pbit_cycle[256];

  function automatic void model_descriptor(input event_t e);
    desc_t d = e.d;
    model_group_t g = mgroup[d.group];
    bit [15:0] offset = d.chunk - g.base;
    bit in_window = (offset < WINDOW);
    int hit = model_find(d.group, d.chunk);
    bit [63:0] rank_bit = 64'd1 << d.rank;
    int outcome;
    int rule;
    int slot = 0;
    bit [3:0] alloc_number = 0;
    bit is_result = (d.opcode == `KAY_OP_RESULT);
    bit is_nack = (d.opcode == `KAY_OP_NACK_BUSY || d.opcode == `KAY_OP_NACK_ABORT ||
                   d.opcode == `KAY_OP_NACK_DRAIN);
    bit is_ack = (d.opcode == `KAY_OP_ACK);
    bit tree = (d.role != `KAY_ROLE_ROOT || d.children != 0);
    int state = (hit >= 0) ? mslot[hit].state : -1;
    // An exact chunk takes a free pair and counts two slots against the quota
    bit exact = d.reduce[`KAY_REDUCE_EXACT_BIT];
    int need = exact ? 2 : 1;
    bit over_quota = (g.slots + need > d.quota);
    bit beyond_quota = over_quota && !(tree && offset == 0);
    bit no_room = exact ? (model_free_pairs() == 0) : (model_free_slots() == 0);
    bit finished = offset[15] || (in_window && g.done[d.chunk[5:0]]);

    // Rows 11 to 19 are the tree rows, in the order of the specification.
    // A fault descriptor is decided with its reason ahead of every row.
    if (d.fault != 0) begin
      outcome = d.fault;
      rule = 20;
      coverage[CP_FAULT]++;
      if (hit >= 0) coverage[CP_FAULT_ON_SLOT]++;
      if (!d.credited) coverage[CP_FAULT_UNCREDITED]++;
    end else if (g.status == `KAY_GSTAT_FREE || d.generation != g.generation) begin
      outcome = `KAY_RSN_UNKNOWN;
      rule = 1;
    end else if ((is_result || is_nack) && d.role == `KAY_ROLE_ROOT) begin
      outcome = `KAY_RSN_PROTOCOL;
      rule = 2;
      if (tree || is_nack) coverage[CP_ROOT_PROTOCOL]++;
    end else if (is_result && state == ST_WAITING) begin
      outcome = `KAY_RSN_ACCEPTED;
      rule = 11;
      coverage[CP_RESULT_ACCEPT]++;
    end else if (is_result && (state == ST_HOLDING || state == ST_RETAINED ||
                               (hit < 0 && finished))) begin
      outcome = `KAY_RSN_REACK;
      rule = 12;
      if (hit >= 0) coverage[CP_REACK_HELD]++;
      else if (offset[15]) coverage[CP_REACK_BEFORE]++;
      else coverage[CP_REACK_MISS]++;
    end else if (is_result) begin
      outcome = `KAY_RSN_PROTOCOL;
      rule = 13;
      if (hit >= 0) coverage[CP_RESULT_PROTOCOL]++;
      else if (in_window) coverage[CP_ORPHAN_WINDOW]++;
      else coverage[CP_ORPHAN_BEYOND]++;
    end else if (is_nack && state == ST_WAITING) begin
      outcome = `KAY_RSN_PARENT_NACK;
      rule = 14;
      coverage[CP_PARENT_NACK]++;
    end else if (is_nack) begin
      outcome = `KAY_RSN_LATE;
      rule = 15;
      coverage[CP_NACK_LATE]++;
    end else if (is_ack && state == ST_RETAINED) begin
      outcome = `KAY_RSN_ACCEPTED;
      rule = 16;
      coverage[CP_ACK_ACCEPT]++;
    end else if (is_ack) begin
      outcome = `KAY_RSN_LATE;
      rule = 17;
      coverage[CP_ACK_LATE]++;
    end else if (d.child && state == ST_RETAINED) begin
      outcome = `KAY_RSN_REPLAY;
      rule = 18;
      coverage[CP_REPLAY]++;
    end else if (finished) begin
      outcome = `KAY_RSN_LATE;
      rule = 3;
      if (offset[15]) coverage[CP_LATE_BEFORE]++;
      else coverage[CP_LATE_DONE]++;
    end else if (hit >= 0 && mslot[hit].state != ST_ACCEPTING) begin
      outcome = `KAY_RSN_LATE;
      rule = 4;
      if (state == ST_RETAINED) coverage[CP_TREE_RETAINED_LATE]++;
    end else if (hit >= 0 && (mslot[hit].bitmap & rank_bit) != 0) begin
      outcome = `KAY_RSN_DUPLICATE;
      rule = 5;
    end else if (hit >= 0 && mslot[hit].count != d.count) begin
      outcome = `KAY_RSN_LENGTH;
      rule = 6;
    end else if (hit >= 0) begin
      outcome = `KAY_RSN_ACCEPTED;
      rule = 7;
    end else if (g.status == `KAY_GSTAT_DRAINING) begin
      outcome = `KAY_RSN_DRAINING;
      rule = 8;
    end else if (beyond_quota || no_room || !in_window) begin
      outcome = `KAY_RSN_BUSY;
      rule = 9;
      if (tree && offset == 0 && no_room) coverage[CP_BASE_NO_SLOT]++;
      if (!in_window) coverage[CP_BUSY_WINDOW]++;
      else if (beyond_quota) coverage[(g.slots >= d.quota) ? CP_BUSY_QUOTA : CP_BUSY_PAIR_QUOTA]++;
      else if (model_free_slots() != 0) coverage[CP_BUSY_PAIR_SLOTS]++;
      else coverage[CP_BUSY_SLOTS]++;
    end else begin
      outcome = `KAY_RSN_ACCEPTED;
      rule = 10;
      if (over_quota) coverage[exact ? CP_PAIR_BEYOND_QUOTA : CP_BEYOND_QUOTA]++;
    end
    if (rule <= 10) coverage[CP_RULE+rule]++;
    if (d.coll == `KAY_COLL_GATHER && outcome == `KAY_RSN_LATE && d.rank == d.owner)
      coverage[CP_GATHER_LATE]++;
    if (d.coll == `KAY_COLL_GATHER && outcome == `KAY_RSN_BUSY) coverage[CP_GATHER_BUSY]++;
    model_links(e, outcome);
    if (port_faults[e.port] == 2'b01 && d.fault == 0) coverage[CP_FAULT_IN_ORDER]++;
    port_faults[e.port] = {port_faults[e.port][0], d.fault != 0};
    decisions++;

    if (d.expect_outcome != ANY && d.expect_outcome != outcome) begin
      fail($sformatf(
           "scenario expected %s for group %0d chunk %0d rank %0d, model gives %s",
           outcome_name(
               d.expect_outcome
           ),
           d.group,
           d.chunk,
           d.rank,
           outcome_name(
               outcome
           )
           ));
    end

    // Decision bus
    if (!dec_valid) begin
      fail($sformatf(
           "no decision for port %0d group %0d chunk %0d rank %0d", e.port, d.group, d.chunk, d.rank
           ));
      return;
    end
    if (dec_port != e.port || dec_group != d.group || dec_chunk != d.chunk || dec_rank != d.rank)
      fail($sformatf(
           "decision names port %0d group %0d chunk %0d rank %0d, expected %0d %0d %0d %0d",
           dec_port,
           dec_group,
           dec_chunk,
           dec_rank,
           e.port,
           d.group,
           d.chunk,
           d.rank
           ));
    if (dec_credited != d.credited)
      fail($sformatf(
           "group %0d chunk %0d rank %0d port %0d: decision credited %0d, descriptor %0d",
           d.group,
           d.chunk,
           d.rank,
           e.port,
           dec_credited,
           d.credited
           ));
    if (dec_outcome != outcome)
      fail($sformatf(
           "group %0d chunk %0d rank %0d port %0d: outcome %s, expected %s (rule %0d)",
           d.group,
           d.chunk,
           d.rank,
           e.port,
           outcome_name(
               dec_outcome
           ),
           outcome_name(
               outcome
           ),
           rule
           ));
    if (dec_fault != (d.fault != 0) || dec_coll != d.coll)
      fail($sformatf(
           "group %0d chunk %0d rank %0d: decision fault %0d collective %0d, expected %0d %0d",
           d.group,
           d.chunk,
           d.rank,
           dec_fault,
           dec_coll,
           d.fault != 0,
           d.coll
           ));
    if (dec_opcode != d.opcode || dec_wire_group != d.wire_group || dec_epoch != d.epoch ||
        dec_ecc_flag != d.ecc_flag || dec_reduce != d.reduce)
      fail($sformatf(
           "group %0d chunk %0d: decision opcode %0d wire group %0d epoch %0d ecc %0d operator %0d, expected %0d %0d %0d %0d %0d",
           d.group,
           d.chunk,
           dec_opcode,
           dec_wire_group,
           dec_epoch,
           dec_ecc_flag,
           dec_reduce,
           d.opcode,
           d.wire_group,
           d.epoch,
           d.ecc_flag,
           d.reduce
           ));
    if (last_result_slot >= 0 && hit == last_result_slot && is_result && e.cycle == last_result_cycle + 1)
      coverage[CP_RESULT_AFTER_ACCEPT]++;
    if (hit >= 0 && phase_first_slot == hit && e.cycle == phase_first_cycle)
      coverage[CP_PHASE_FIRST_CYCLE]++;
    foreach (phase_log[i]) begin
      if (hit >= 0 && phase_log[i].slot == hit && phase_log[i].cycle == e.cycle + 2 &&
          phase_log[i].alloc == mslot[hit].alloc)
        coverage[CP_PHASE_LAST_MISS]++;
    end

    // State update
    if (rule == 11 || rule == 14 || rule == 16 || rule == 18) begin
      slot = hit;
      alloc_number = mslot[hit].alloc;
      if (dec_slot != slot || dec_alloc != alloc_number)
        fail($sformatf(
             "%s of opcode %0d names slot %0d allocation %0d, expected %0d %0d",
             outcome_name(
                 outcome
             ),
             d.opcode,
             dec_slot,
             dec_alloc,
             slot,
             alloc_number
             ));
      if (rule == 11) begin
        mslot[hit].state  = ST_HOLDING;
        model_wrote_slot  = hit;
        last_result_slot  = hit;
        last_result_cycle = e.cycle;
      end
    end else if (rule == 7) begin
      slot = hit;
      alloc_number = mslot[hit].alloc;
      mslot[hit].bitmap |= rank_bit;
      if (mslot[hit].bitmap == d.members) mslot[hit].state = ST_FULL;
      exp_full = (mslot[hit].state == ST_FULL);
    end else if (rule == 10) begin
      exp_alloc = 1;
      if (!alloc_valid) begin
        fail("allocation expected, alloc_valid low");
        return;
      end
      slot = alloc_slot;
      if (slot >= SLOTS || mslot[slot].in_use) begin
        fail($sformatf("allocated slot %0d is not free", slot));
        return;
      end
      if (exact) begin
        if (slot % 2 != 0 || mslot[slot+1].in_use) begin
          fail($sformatf("exact chunk allocated slot %0d, which is not a free pair", slot));
          return;
        end
        coverage[CP_PAIR_ALLOC]++;
        if (model_half_slots() != 0) coverage[CP_PAIR_WITH_HALF]++;
        if (mslot[slot].uses > 0 && !mslot[slot].pair && mslot[slot+1].uses > 0 &&
            !mslot[slot+1].reserved)
          coverage[CP_PAIR_REUSED]++;
      end else begin
        // A slot whose partner is in use goes first
        if (!mslot[slot^1].in_use && model_half_slots() != 0)
          fail($sformatf(
               "ordinary chunk took slot %0d of a free pair, %0d half-used slots free",
               slot,
               model_half_slots()
               ));
        if (mslot[slot^1].in_use && model_free_pairs() != 0) coverage[CP_HALF_PREFERRED]++;
        if (!mslot[slot^1].in_use) coverage[CP_PAIR_SLOT_TAKEN]++;
        if (mslot[slot].uses > 0 && (mslot[slot].pair || mslot[slot].reserved))
          coverage[CP_HALF_OF_PAIR]++;
      end
      if (d.expect_slot != ANY && slot != d.expect_slot)
        fail($sformatf(
             "group %0d chunk %0d allocated slot %0d, expected %0d",
             d.group,
             d.chunk,
             slot,
             d.expect_slot
             ));
      alloc_number = mslot[slot].alloc + 4'd1;
      if (mslot[slot].uses > 0) coverage[CP_REUSED_SLOT]++;
      mslot[slot].in_use = 1;
      mslot[slot].cam = 1;
      mslot[slot].alloc = alloc_number;
      mslot[slot].group = d.group;
      mslot[slot].chunk = d.chunk;
      mslot[slot].count = d.count;
      mslot[slot].bitmap = rank_bit;
      mslot[slot].state = (rank_bit == d.members) ? ST_FULL : ST_ACCEPTING;
      mslot[slot].job = d.job;
      mslot[slot].uses++;
      mslot[slot].pair = exact;
      mslot[slot].reserved = 0;
      if (exact) begin
        mslot[slot+1].in_use = 1;
        mslot[slot+1].cam = 0;
        mslot[slot+1].pair = 0;
        mslot[slot+1].reserved = 1;
        mslot[slot+1].group = d.group;
        mslot[slot+1].uses++;
      end
      mgroup[d.group].slots += need;
      exp_full = (mslot[slot].state == ST_FULL);
      if (exp_full) coverage[CP_ONE_MEMBER]++;
      if (d.coll == `KAY_COLL_GATHER) begin
        if (!exp_full) fail($sformatf("all-gather chunk %0d of group %0d not full at allocation",
                                      d.chunk, d.group));
        coverage[CP_GATHER_FULL]++;
      end
      if (alloc_group != d.group || alloc_chunk != d.chunk || alloc_count != d.count ||
          alloc_timeout != d.timeout || alloc_out_fmt != d.out_fmt ||
          alloc_out_scale != d.out_scale || alloc_sat_policy != d.sat_policy ||
          alloc_owner != d.owner)
        fail($sformatf("allocation fields of group %0d chunk %0d differ", d.group, d.chunk));
      if (alloc_parent_port != d.parent_port || alloc_parent2_port != d.parent2_port ||
          alloc_parent2_en != d.parent2_en)
        fail($sformatf("parent ports of group %0d chunk %0d differ at allocation", d.group,
                       d.chunk));
      if (alloc_role != d.role || alloc_children != d.children[MAX_MEMBERS-1:0] ||
          alloc_ptimeout != d.ptimeout || alloc_retry_limit != d.retry_limit ||
          alloc_retry_delay != d.retry_delay)
        fail($sformatf("tree allocation fields of group %0d chunk %0d differ", d.group, d.chunk));
      if (d.job >= 0 && jobs[d.job].attempts > 1) coverage[CP_RETRY_ALLOC]++;
    end else if (hit >= 0) begin
      slot = hit;
      alloc_number = mslot[hit].alloc;
    end

    if (rule == 7 || rule == 10) begin
      if (dec_slot != slot || dec_alloc != alloc_number)
        fail($sformatf(
             "accepted into slot %0d allocation %0d, expected %0d %0d",
             dec_slot,
             dec_alloc,
             slot,
             alloc_number
             ));
      if (alloc_valid && (alloc_slot != slot || alloc_alloc != alloc_number))
        fail("allocation event names another slot");
      if (full_valid && (full_slot != slot || full_alloc != alloc_number))
        fail("last-member event names another slot");
      if (exp_full) coverage[CP_RULE+0]++;
      accept_packet(e.port, slot, alloc_number, d);
      model_wrote_slot = slot;
    end

    // Member reaction
    if (d.job >= 0) begin
      if (outcome == `KAY_RSN_BUSY) begin
        member_send(d.job, d.rank, 2 + random_below(stress_mode ? 60 : 12));
      end else if (outcome == `KAY_RSN_DRAINING) begin
        jobs[d.job].state = JOB_CANCELED;
      end
    end
  endfunction

  // Port bit of the child's port and acknowledgement routing of a decision.
  // A child's contribution to a loaded group moves the bit of its port to
  // the link it came by unless its generation is exactly one behind.
  function automatic void model_links(input event_t e, input int outcome);
    desc_t d = e.d;
    int p = d.link_port;
    bit [1:0] stored = mgens[d.group][2*p+:2];
    bit stale = ((stored - d.link_gen) == 2'd1);
    bit uplink = link_seen[d.group];
    bit [2:0] uplink_port = uplink ? d.parent2_port : d.parent_port;
    bit moved;
    bit both;
    bit [2:0] ack_port;

    if (d.fault == 0 && d.opcode == `KAY_OP_CONTRIB && d.child) begin
      if (outcome == `KAY_RSN_UNKNOWN) begin
        coverage[CP_LINK_UNKNOWN]++;
      end else begin
        exp_pbit = 1;
        exp_pbit_group = d.group;
        if (stale) begin
          coverage[CP_LINK_STALE]++;
        end else begin
          if (d.link && !mbits[d.group][p]) coverage[CP_LINK_TO_ALT]++;
          if (!d.link && mbits[d.group][p]) coverage[CP_LINK_BACK]++;
          if (stored == 2'd3 && d.link_gen == 2'd0) coverage[CP_LINK_WRAP]++;
          mbits[d.group][p] = d.link;
          mgens[d.group][2*p+:2] = d.link_gen;
        end
      end
    end

    moved = d.parent2_en && outcome == `KAY_RSN_ACCEPTED && d.opcode == `KAY_OP_RESULT &&
        e.port != uplink_port;
    both = d.parent2_en && outcome == `KAY_RSN_REACK;
    ack_port = both ? ((e.port == d.parent_port) ? d.parent2_port : d.parent_port) : uplink_port;
    if (moved) coverage[CP_ACK_MOVED]++;
    if (both) coverage[CP_ACK_BOTH]++;
    if (d.parent2_en && outcome == `KAY_RSN_ACCEPTED && d.opcode == `KAY_OP_RESULT && !moved)
      coverage[CP_ACK_CURRENT]++;
    if (dec_held != d.held)
      fail($sformatf("group %0d chunk %0d: decision held flag %0d, descriptor %0d", d.group,
                     d.chunk, dec_held, d.held));
    if (dec_ack_mirror != (moved || both) || dec_ack_moved != moved ||
        ((moved || both) && dec_ack_port != ack_port))
      fail($sformatf(
           "group %0d chunk %0d port %0d: ack mirror %0d moved %0d port %0d, expected %0d %0d %0d",
           d.group, d.chunk, e.port, dec_ack_mirror, dec_ack_moved, dec_ack_port, moved || both,
           moved, ack_port));
  endfunction

  function automatic void model_control(input event_t e);
    exp_ctl_done = 1;
    exp_group = e.group;
    if (e.ctl_op == `KAY_CTL_LOAD) begin
      if (mgroup[e.group].status != `KAY_GSTAT_FREE) begin
        fail($sformatf("load of group %0d that is not free", e.group));
      end else begin
        mgroup[e.group].status = `KAY_GSTAT_ACTIVE;
        mgroup[e.group].generation = e.generation;
        mgroup[e.group].base = e.base;
        mgroup[e.group].done = '0;
        mgroup[e.group].slots = 0;
        mbits[e.group] = '0;
        mgens[e.group] = '0;
        exp_pbit = 1;
        exp_pbit_group = e.group;
      end
    end else if (mgroup[e.group].status == `KAY_GSTAT_ACTIVE) begin
      if (mgroup[e.group].slots == 0) begin
        mgroup[e.group].status = `KAY_GSTAT_FREE;
        exp_freed = 1;
        coverage[CP_FREED_TEARDOWN]++;
      end else begin
        mgroup[e.group].status = `KAY_GSTAT_DRAINING;
      end
    end
  endfunction

  function automatic void model_abort(input event_t e);
    int s = e.slot;
    if (model_owned(s, e.alloc) &&
        (mslot[s].state == ST_ACCEPTING || (e.force_abort && (mslot[s].state == ST_FULL ||
                                                               mslot[s].state == ST_WAITING)))) begin
      if (mslot[s].state == ST_WAITING) coverage[CP_FORCED_WAITING]++;
      model_wrote_slot = s;
      mslot[s].cam = 0;
      mslot[s].state = ST_ABORTING;
      exp_abort = 1;
      exp_slot = s;
      exp_alloc_number = e.alloc;
      exp_ranks = mslot[s].bitmap[MAX_MEMBERS-1:0];
      if (exp_ranks != 0) coverage[CP_ABORT_RANKS]++;
      if (mslot[s].pair) coverage[CP_PAIR_ABORT]++;
    end else if (model_owned(s, e.alloc) && e.force_abort && mslot[s].state == ST_HOLDING) begin
      // The parent's result was taken first, so the slot completes with it
      coverage[CP_FORCED_HOLDING]++;
    end else if (model_owned(s, e.alloc)) begin
      coverage[CP_IGNORED_FULL]++;
    end else if (s < SLOTS && mslot[s].in_use && mslot[s].reserved) begin
      coverage[CP_RESERVED_IGNORED]++;
    end else begin
      coverage[CP_STALE_ABORT]++;
    end
  endfunction

  function automatic void model_free(input event_t e);
    int s = e.slot;
    bit [7:0] group;
    if (model_owned(s, e.alloc)) begin
      group = mslot[s].group;
      model_wrote_slot = s;
      mslot[s].in_use = 0;
      mslot[s].cam = 0;
      mgroup[group].slots--;
      // An exact chunk gives back both slots of its pair
      if (mslot[s].pair) begin
        mslot[s+1].in_use = 0;
        mgroup[group].slots--;
        coverage[CP_PAIR_FREED]++;
      end
      if (e.completed) model_complete_chunk(group, mslot[s].chunk);
      if (mgroup[group].status == `KAY_GSTAT_DRAINING && mgroup[group].slots == 0) begin
        mgroup[group].status = `KAY_GSTAT_FREE;
        exp_freed = 1;
        exp_group = group;
        coverage[CP_FREED_DRAIN]++;
      end
      if (stress_mode) coverage[CP_STRESS_FREE]++;
    end else begin
      if (s < SLOTS && mslot[s].in_use && mslot[s].reserved) coverage[CP_RESERVED_IGNORED]++;
      coverage[CP_STALE_FREE]++;
    end
  endfunction

  function automatic void model_phase(input phase_t ph);
    int s = ph.slot;
    if (s == model_wrote_slot) begin
      coverage[CP_PHASE_MET]++;
    end else if (model_owned(s, ph.alloc) &&
                 mslot[s].state != ST_ACCEPTING && mslot[s].state != ST_ABORTING) begin
      mslot[s].state = ph.state;
      coverage[CP_PHASE_APPLIED]++;
      phase_first_slot  = s;
      phase_first_cycle = ph.cycle - 1;
    end else begin
      coverage[CP_PHASE_STALE]++;
    end
  endfunction

  // Take the event decided in this cycle and compare every tracker output
  task automatic model_step();
    event_t e;
    bit have = 0;
    exp_dec = 0;
    exp_alloc = 0;
    exp_full = 0;
    exp_abort = 0;
    exp_ctl_done = 0;
    exp_freed = 0;
    exp_pbit = 0;
    exp_group = 0;
    model_wrote_slot = -1;
    if (event_log.size() != 0 && event_log[0].cycle == cycle - LATENCY) begin
      e = event_log.pop_front();
      have = 1;
    end else if (event_log.size() != 0 && event_log[0].cycle < cycle - LATENCY) begin
      fail("event log out of step");
      void'(event_log.pop_front());
    end
    if (have) begin
      case (e.kind)
        EV_DESC: begin
          exp_dec = 1;
          model_descriptor(e);
        end
        EV_CTL:   model_control(e);
        EV_ABORT: model_abort(e);
        default:  model_free(e);
      endcase
    end

    // A phase event seen by the tracker in cycle t is written after the
    // event taken in cycle t - 2, and every later event sees it
    while (phase_log.size() != 0 && phase_log[0].cycle <= cycle - 2) begin
      phase_t ph = phase_log.pop_front();
      model_phase(ph);
    end

    if (dec_valid != exp_dec) fail($sformatf("dec_valid %0d, expected %0d", dec_valid, exp_dec));
    if (alloc_valid != exp_alloc)
      fail($sformatf("alloc_valid %0d, expected %0d", alloc_valid, exp_alloc));
    if (full_valid != exp_full)
      fail($sformatf("full_valid %0d, expected %0d", full_valid, exp_full));
    if (abort_valid != exp_abort) begin
      fail($sformatf("abort_valid %0d, expected %0d", abort_valid, exp_abort));
    end else if (abort_valid && (abort_slot != exp_slot || abort_alloc != exp_alloc_number)) begin
      fail("abort event names another slot");
    end else if (abort_valid && abort_ranks != exp_ranks) begin
      fail($sformatf("abort of slot %0d hands on ranks %h, expected %h", abort_slot, abort_ranks,
                     exp_ranks));
    end
    if (pbit_wr_valid != exp_pbit) begin
      fail($sformatf("pbit_wr_valid %0d, expected %0d", pbit_wr_valid, exp_pbit));
    end else if (pbit_wr_valid && (pbit_wr_group != exp_pbit_group ||
                                   pbit_wr_bits != mbits[exp_pbit_group][PORTS-1:0] ||
                                   pbit_wr_gens != mgens[exp_pbit_group][2*PORTS-1:0])) begin
      fail($sformatf("port bits of group %0d written %b gens %b, expected group %0d %b gens %b",
                     pbit_wr_group, pbit_wr_bits, pbit_wr_gens, exp_pbit_group,
                     mbits[exp_pbit_group][PORTS-1:0], mgens[exp_pbit_group][2*PORTS-1:0]));
    end
    if (pbit_wr_valid) begin
      if (last_pbit_cycle[pbit_wr_group] == cycle - 1) coverage[CP_LINK_NEXT]++;
      if (last_pbit_cycle[pbit_wr_group] == cycle - 2) coverage[CP_LINK_AFTER_NEXT]++;
      last_pbit_cycle[pbit_wr_group] = cycle;
    end
    if (ctl_done_valid != exp_ctl_done) begin
      fail($sformatf("ctl_done_valid %0d, expected %0d", ctl_done_valid, exp_ctl_done));
    end else if (ctl_done_valid && ctl_done_group != exp_group) begin
      fail("control done names another group");
    end
    if (freed_valid != exp_freed) begin
      fail($sformatf("freed_valid %0d, expected %0d", freed_valid, exp_freed));
    end else if (freed_valid && freed_group != exp_group) begin
      fail("freed event names another group");
    end
  endtask

  // ==========================================================================
  // Completion checks
  // ==========================================================================

  function automatic bit [15:0] rows_of(input int count);
    bit [15:0] mask = '0;
    for (int r = 0; r < ROWS_MAX; r++) mask[r] = (count > r * LANES);
    return mask;
  endfunction

  function automatic void track_allocation();
    int s = alloc_slot;
    allocation_t a;
    if (track[s].live && !track[s].replicated)
      fail($sformatf("slot %0d allocated again before its replication", s));
    a = '{default: 0};
    a.live = 1;
    a.alloc = alloc_alloc;
    a.group = alloc_group;
    a.chunk = alloc_chunk;
    a.count = alloc_count;
    a.out_fmt = alloc_out_fmt;
    a.out_scale = alloc_out_scale;
    a.sat_policy = alloc_sat_policy;
    a.timeout = alloc_timeout;
    a.alloc_cycle = cycle;
    a.members = popcount(host[alloc_group].members);
    a.rows_need = rows_of(alloc_count);
    a.job = mslot[s].job;
    a.owner = alloc_owner;
    a.last_retire = -1;
    track[s] = a;
    bank_alloc[s] = alloc_alloc;
    for (int r = 0; r < ROWS_MAX; r++) bank_count[s][r] = 0;
  endfunction

  function automatic void accept_packet(input int port, input int slot, input bit [3:0] alloc,
                                        input desc_t d);
    packet_t p;
    p.slot = slot;
    p.alloc = alloc;
    p.rows_left = rows_of(d.count);
    p.members = popcount(d.members);
    lane_queue[port].push_back(p);
  endfunction

  function automatic void check_abort_event();
    int s = abort_slot;
    int age = cycle - track[s].alloc_cycle;
    if (!track[s].live || track[s].alloc != abort_alloc) begin
      fail("abort of an allocation the testbench does not hold");
      return;
    end
    track[s].aborted = 1;
    track[s].abort_cycle = cycle;
    if (track[s].forced) begin
      // Forced tree abort injected by the testbench
    end else if (track[s].full) begin
      if (!(track[s].poisoned && track[s].rows_done == track[s].rows_need))
        fail($sformatf("slot %0d aborted after its last member without poison", s));
      coverage[CP_POISON_ABORT]++;
    end else begin
      if (age < track[s].timeout)
        fail($sformatf(
             "slot %0d aborted %0d cycles after allocation, timeout %0d", s, age, track[s].timeout
             ));
      if (age > track[s].timeout + ABORT_LIMIT)
        fail($sformatf(
             "slot %0d aborted %0d cycles after allocation, timeout %0d, limit %0d",
             s,
             age,
             track[s].timeout,
             ABORT_LIMIT
             ));
      coverage[CP_TIMEOUT_ABORT]++;
      if (stress_mode) coverage[CP_STRESS_TIMEOUT]++;
      if (track[s].lanes > 0) coverage[CP_ABORT_IN_LANES]++;
    end
  endfunction

  function automatic void check_replication();
    int s = rep_slot;
    allocation_t a = track[s];
    bit [23:0] key;
    int job;
    if (!a.live || a.alloc != rep_alloc || a.replicated) begin
      fail($sformatf("replication of slot %0d allocation %0d not expected", s, rep_alloc));
      return;
    end
    track[s].replicated = 1;
    track[s].rep_result = (rep_kind == `KAY_WORK_RESULT);
    if (rep_kind != `KAY_WORK_RESULT && rep_kind != `KAY_WORK_ABORT)
      fail($sformatf("slot %0d replicated with work kind %0d", s, rep_kind));
    if (rep_group != a.group || rep_chunk != a.chunk || rep_count != a.count ||
        rep_out_fmt != a.out_fmt || rep_out_scale != a.out_scale ||
        rep_sat_policy != a.sat_policy)
      fail($sformatf("replication fields of slot %0d differ", s));
    if (rep_owner != a.owner)
      fail($sformatf(
           "slot %0d %s request with owner %0d, allocated with %0d",
           s,
           (rep_kind == `KAY_WORK_RESULT) ? "result" : "abort",
           rep_owner,
           a.owner
           ));
    if (rep_kind == `KAY_WORK_RESULT) begin
      if (!a.full || a.aborted || a.poisoned || a.rows_done != a.rows_need)
        fail($sformatf(
             "slot %0d completed early (full %0d aborted %0d poisoned %0d rows %h/%h)",
             s,
             a.full,
             a.aborted,
             a.poisoned,
             a.rows_done,
             a.rows_need
             ));
      if (rep_flags != {7'd0, a.saturated})
        fail($sformatf("slot %0d flags %h, expected saturated %0d", s, rep_flags, a.saturated));
      if (a.saturated) coverage[CP_SATURATED]++;
    end else begin
      if (!a.aborted) fail($sformatf("slot %0d replicated as abort without an abort", s));
      if (a.lanes != 0)
        fail($sformatf("slot %0d replicated with %0d packets in lanes", s, a.lanes));
      // The lane count reads zero two cycles after the retire pulse, because
      // the unit registers its inputs, and the drain time starts there
      if (a.last_retire >= 0 && cycle - a.last_retire < BANK_DRAIN + 2)
        fail($sformatf(
             "slot %0d replicated %0d cycles after its last retirement", s, cycle - a.last_retire));
    end

    // Every port takes its copy later, and completion frees the slot
    begin
      free_t f;
      f.due = cycle + 1 + random_below(free_delay_max);
      f.slot = s;
      f.alloc = rep_alloc;
      f.completed = (rep_kind == `KAY_WORK_RESULT);
      f.seq = rep_seq;
      copied_queue.push_back(f);
    end

    key = {a.group, a.chunk};
    if (!active_job.exists(key)) return;
    job = active_job[key];
    if (rep_kind == `KAY_WORK_RESULT) begin
      jobs[job].results++;
      if (jobs[job].state == JOB_ACTIVE) jobs[job].state = JOB_DONE;
    end else begin
      jobs[job].aborts++;
      if (jobs[job].resend && jobs[job].state == JOB_ACTIVE) begin
        jobs[job].attempts++;
        jobs[job].poison = 0;
        job_send_all(job);
      end
    end
  endfunction

  // A free from completion names a replicated allocation, completed when its
  // request was a result. Some are sent again later as stale frees.
  function automatic void check_free();
    int s = free_slot;
    if (!track[s].live || track[s].alloc != free_alloc || !track[s].replicated) begin
      fail($sformatf("free of slot %0d allocation %0d not expected", s, free_alloc));
      return;
    end
    if (free_completed != track[s].rep_result)
      fail($sformatf("slot %0d freed with completed %0d", s, free_completed));
    if (random_below(100) < double_free_percent) begin
      free_t f;
      f.due = cycle + 2;
      f.slot = s;
      f.alloc = free_alloc;
      f.completed = free_completed;
      stale_free_queue.push_back(f);
    end
  endfunction

  // ==========================================================================
  // Lanes and banks
  // ==========================================================================

  bit [PORTS-1:0] retire_next;
  bit [PORTS*`KAY_SLOT_W-1:0] retire_slot_next;

  task automatic lane_step();
    retire_next = '0;
    retire_slot_next = '0;
    for (int p = 0; p < PORTS; p++) begin
      int bank;
      int row;
      packet_t head;
      if (lane_queue[p].size() == 0) continue;
      if (random_below(100) < lane_stall[p]) continue;
      head = lane_queue[p][0];
      if (track[head.slot].job >= 0 && jobs[track[head.slot].job].lane_hold) continue;
      bank = (p + cycle + 1) % PORTS;
      row  = -1;
      for (int r = 0; r < ROWS_MAX; r++) begin
        if (head.rows_left[r] && (r % PORTS) == bank) begin
          row = r;
          break;
        end
      end
      if (row < 0) continue;
      begin
        op_t op;
        op.arrive = cycle + 4;
        op.bank = bank;
        op.slot = head.slot;
        op.alloc = head.alloc;
        op.row = row;
        op.members = head.members;
        ops.push_back(op);
      end
      head.rows_left[row] = 1'b0;
      lane_queue[p][0] = head;
      if (head.rows_left == 0) begin
        void'(lane_queue[p].pop_front());
        retire_next[p] = 1'b1;
        retire_slot_next[p*`KAY_SLOT_W+:`KAY_SLOT_W] = head.slot[`KAY_SLOT_W-1:0];
        if (track[head.slot].live && track[head.slot].alloc == head.alloc) begin
          track[head.slot].lanes--;
          track[head.slot].last_retire = cycle + 1;
        end
      end
    end
  endtask

  function automatic void bank_step();
    int keep = 0;
    for (int i = 0; i < ops.size(); i++) begin
      op_t op = ops[i];
      if (op.arrive != cycle) begin
        ops[keep++] = op;
        continue;
      end
      if (bank_alloc[op.slot] != op.alloc) begin
        fail($sformatf(
             "op of slot %0d allocation %0d reached bank %0d after reallocation",
             op.slot,
             op.alloc,
             op.bank
             ));
        continue;
      end
      bank_count[op.slot][op.row]++;
      if (bank_count[op.slot][op.row] > 1 && track[op.slot].job >= 0 &&
          jobs[track[op.slot].job].poison) begin
        pulse_t poison;
        poison.visible = cycle + 2;
        poison.bank = op.bank;
        poison.slot = op.slot;
        poison.alloc = op.alloc;
        poison.row = op.row;
        poison.saturated = 0;
        poison_pulses.push_back(poison);
        track[op.slot].poisoned = 1;
        jobs[track[op.slot].job].poison = 0;
      end
      if (bank_count[op.slot][op.row] > op.members)
        fail($sformatf(
             "row %0d of slot %0d counted %0d times for %0d members",
             op.row,
             op.slot,
             bank_count[op.slot][op.row],
             op.members
             ));
      if (bank_count[op.slot][op.row] == op.members) begin
        pulse_t row;
        row.visible = cycle + 6;
        row.bank = op.bank;
        row.slot = op.slot;
        row.alloc = op.alloc;
        row.row = op.row;
        row.saturated = (random_below(100) < sat_percent);
        row_pulses.push_back(row);
      end
    end
    while (ops.size() > keep) void'(ops.pop_back());
  endfunction

  // Drive the pulses due in the next cycle and note what they report
  task automatic drive_pulses();
    bit [PORTS-1:0] valid = '0;
    bit [PORTS*`KAY_SLOT_W-1:0] slot = '0;
    bit [PORTS*`KAY_ALLOC_W-1:0] alloc = '0;
    bit [PORTS*`KAY_ROW_W-1:0] index = '0;
    bit [PORTS-1:0] saturated = '0;
    bit [PORTS-1:0] pvalid = '0;
    bit [PORTS*`KAY_SLOT_W-1:0] pslot = '0;
    bit [PORTS*`KAY_ALLOC_W-1:0] palloc = '0;
    int keep = 0;

    for (int i = 0; i < row_pulses.size(); i++) begin
      pulse_t r = row_pulses[i];
      if (r.visible != cycle + 1) begin
        row_pulses[keep++] = r;
        continue;
      end
      if (valid[r.bank]) fail("two row events on one bank in one cycle");
      valid[r.bank] = 1'b1;
      slot[r.bank*`KAY_SLOT_W+:`KAY_SLOT_W] = r.slot[`KAY_SLOT_W-1:0];
      alloc[r.bank*`KAY_ALLOC_W+:`KAY_ALLOC_W] = r.alloc;
      index[r.bank*`KAY_ROW_W+:`KAY_ROW_W] = r.row[`KAY_ROW_W-1:0];
      saturated[r.bank] = r.saturated;
      if (track[r.slot].live && track[r.slot].alloc == r.alloc && !track[r.slot].aborted) begin
        track[r.slot].rows_done[r.row] = 1'b1;
        track[r.slot].saturated |= r.saturated;
      end
    end
    while (row_pulses.size() > keep) void'(row_pulses.pop_back());

    keep = 0;
    for (int i = 0; i < poison_pulses.size(); i++) begin
      pulse_t r = poison_pulses[i];
      if (r.visible != cycle + 1) begin
        poison_pulses[keep++] = r;
        continue;
      end
      pvalid[r.bank] = 1'b1;
      pslot[r.bank*`KAY_SLOT_W+:`KAY_SLOT_W] = r.slot[`KAY_SLOT_W-1:0];
      palloc[r.bank*`KAY_ALLOC_W+:`KAY_ALLOC_W] = r.alloc;
    end
    while (poison_pulses.size() > keep) void'(poison_pulses.pop_back());

    // Stale row and poison events on banks that are idle in the next cycle
    if (random_below(100) < stale_row_percent) begin
      int open[$];
      int s;
      int b = random_below(PORTS);
      for (int i = 0; i < SLOTS; i++) begin
        if (track[i].live && !track[i].replicated) open.push_back(i);
      end
      s = (open.size() != 0) ? open[random_below(open.size())] : 0;
      if (open.size() != 0 && !valid[b] && !pvalid[b]) begin
        int row = -1;
        for (int r = 0; r < ROWS_MAX; r++) begin
          if (track[s].rows_need[r] && !track[s].rows_done[r]) row = r;
        end
        if (row >= 0 && random_below(2) == 0) begin
          valid[b] = 1'b1;
          slot[b*`KAY_SLOT_W+:`KAY_SLOT_W] = s[`KAY_SLOT_W-1:0];
          alloc[b*`KAY_ALLOC_W+:`KAY_ALLOC_W] = track[s].alloc - 4'd1;
          index[b*`KAY_ROW_W+:`KAY_ROW_W] = row[`KAY_ROW_W-1:0];
          coverage[CP_STALE_ROW]++;
        end else if (!track[s].aborted) begin
          pvalid[b] = 1'b1;
          pslot[b*`KAY_SLOT_W+:`KAY_SLOT_W] = s[`KAY_SLOT_W-1:0];
          palloc[b*`KAY_ALLOC_W+:`KAY_ALLOC_W] = track[s].alloc + 4'd1;
          coverage[CP_STALE_POISON]++;
        end
      end
    end

    row_valid <= valid;
    row_slot <= slot;
    row_alloc <= alloc;
    row_index <= index;
    row_saturated <= saturated;
    poison_valid <= pvalid;
    poison_slot <= pslot;
    poison_alloc <= palloc;
  endtask

  // ==========================================================================
  // Per-cycle machinery
  // ==========================================================================

  task automatic cycle_step();
    int handshakes = 0;
    bit fire_now;
    event_t e;
    begin

      // Handshakes seen in this cycle
      for (int p = 0; p < PORTS; p++) begin
        if (desc_valid[p] && desc_ready[p]) begin
          desc_t d = port_queue[p].pop_front();
          e = '{default: 0};
          e.cycle = cycle;
          e.kind = EV_DESC;
          e.port = p;
          e.d = d;
          if ($test$plusargs("trace"))
            $display("trace %0d desc port %0d chunk %0d", cycle, p, d.chunk);
          event_log.push_back(e);
          port_busy[p] = 0;
          handshakes++;
        end
      end
      if (ctl_valid && ctl_ready) begin
        ctl_t c = ctl_queue.pop_front();
        e = '{default: 0};
        e.cycle = cycle;
        e.kind = EV_CTL;
        e.ctl_op = c.op;
        e.group = c.group;
        e.generation = c.generation;
        e.base = c.base;
        event_log.push_back(e);
        ctl_busy = 0;
        handshakes++;
      end
      if (abreq_valid && abreq_ready) begin
        e = '{default: 0};
        e.cycle = cycle;
        e.kind = EV_ABORT;
        e.slot = abreq_slot;
        e.alloc = abreq_alloc;
        e.force_abort = abreq_force;
        if ($test$plusargs("trace")) $display("trace %0d abort slot %0d", cycle, abreq_slot);
        event_log.push_back(e);
        handshakes++;
      end
      if (free_valid && free_ready) begin
        e = '{default: 0};
        e.cycle = cycle;
        e.kind = EV_FREE;
        e.slot = free_slot;
        e.alloc = free_alloc;
        e.completed = free_completed;
        event_log.push_back(e);
        handshakes++;
        if (!fin_valid) check_free();
      end
      if (handshakes > 1) fail($sformatf("%0d tracker events in one cycle", handshakes));
      if (phase_valid) begin
        phase_t ph;
        ph.due   = cycle;
        ph.cycle = cycle;
        ph.slot  = phase_slot;
        ph.alloc = phase_alloc;
        ph.state = (phase_state == `KAY_PHASE_RETAINED) ? ST_RETAINED : ST_WAITING;
        phase_log.push_back(ph);
      end
      // An abort request spends its first cycle taking its snapshot
      if (handshakes == 0 && (|desc_valid || ctl_valid || free_valid ||
                              (abreq_valid && abreq_held)))
        fail("requests waiting and no tracker event taken");
      abreq_held = abreq_valid && !abreq_ready;
      if (&desc_valid) coverage[CP_ALL_PORTS]++;

      // Same-cycle check for the armed last member
      if (armed_fire_cycle >= 0 && armed_fire_cycle == cycle - 1) begin
        if (!(abreq_valid && desc_valid[armed_port]))
          fail("armed member and abort request were not raised together");
        else coverage[CP_SAME_CYCLE]++;
        armed_fire_cycle = -1;
      end

      // Tracker outputs against the model
      model_step();
      link_seen = link_current;

      // Completion-side events
      if (alloc_valid) track_allocation();
      if (full_valid && track[full_slot].live && track[full_slot].alloc == full_alloc)
        track[full_slot].full = 1;
      if (full_valid && tree_random && mslot[full_slot].in_use) tree_react(full_slot);
      if (abort_valid) check_abort_event();
      if (dec_valid && dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode == `KAY_OP_CONTRIB &&
          track[dec_slot].alloc == dec_alloc)
        track[dec_slot].lanes++;
      if (rep_valid && rep_ready) check_replication();

      // Lanes and banks
      lane_step();
      retire_valid <= retire_next;
      retire_slot  <= retire_slot_next;
      bank_step();
      drive_pulses();

      // Watch for a timeout the testbench misses
      for (int s = 0; s < SLOTS; s++) begin
        if (track[s].live && !track[s].full && !track[s].aborted && !track[s].replicated &&
            cycle - track[s].alloc_cycle > track[s].timeout + ABORT_LIMIT) begin
          fail($sformatf(
               "slot %0d not aborted %0d cycles after allocation (timeout %0d)",
               s,
               cycle - track[s].alloc_cycle,
               track[s].timeout
               ));
          track[s].aborted = 1;
        end
      end

      // Scheduled sends
      begin
        int keep = 0;
        for (int i = 0; i < pending_sends.size(); i++) begin
          send_t s = pending_sends[i];
          if (s.due <= cycle) port_queue[s.port].push_back(s.d);
          else pending_sends[keep++] = s;
        end
        while (pending_sends.size() > keep) void'(pending_sends.pop_back());
      end

      // Junk keeps every port busy in the stress phase
      if (stress_mode) begin
        for (int p = 0; p < PORTS; p++) begin
          if (port_queue[p].size() == 0) begin
            desc_t d = make_desc(junk_group, 16'(random_below(65536)), 0, LANES);
            d.generation = 8'(random_below(256));
            if (random_below(4) == 0) d.opcode = `KAY_OP_RESULT;
            port_queue[p].push_back(d);
          end
        end
      end

      // Armed member: raised together with the abort request, or a few cycles
      // after it
      if (armed && armed_countdown < 0 && u_completion.abort_load &&
          u_completion.abort_grant[armed_slot]) begin
        armed_countdown = armed_delay;
      end
      fire_now = armed && armed_countdown == 0 && !port_busy[armed_port];
      if (armed_countdown > 0) armed_countdown--;

      // Descriptor drivers
      for (int p = 0; p < PORTS; p++) begin
        bit go;
        desc_t d;
        if (fire_now && p == armed_port) begin
          port_queue[p].push_front(armed_desc);
          armed = 0;
          armed_countdown = -1;
          if (armed_delay == 0) armed_fire_cycle = cycle;
          go = 1;
        end else begin
          go = !port_busy[p] && port_queue[p].size() != 0 &&
              (stress_mode || eager || random_below(100) < 70);
        end
        if (port_busy[p] || go) begin
          d = port_queue[p][0];
          port_busy[p] = 1;
          drive_port(p, d);
        end else begin
          desc_valid[p] <= 1'b0;
        end
      end

      // Control driver
      if (!ctl_busy && ctl_queue.size() != 0) begin
        ctl_busy = 1;
        ctl_valid <= 1'b1;
        ctl_op <= ctl_queue[0].op;
        ctl_group <= ctl_queue[0].group;
        ctl_generation <= ctl_queue[0].generation;
        ctl_base <= ctl_queue[0].base;
      end else if (!ctl_busy) begin
        ctl_valid <= 1'b0;
      end
      if (ctl_done_valid) ctl_done_count[ctl_done_group]++;
      if (freed_valid) freed_count[freed_group]++;

      // Replicator: copies taken in order
      if (copied_queue.size() != 0 && copied_queue[0].due <= cycle && random_below(100) < 80) begin
        copied_valid <= 1'b1;
        copied_slot  <= copied_queue[0].slot[`KAY_SLOT_W-1:0];
        copied_seq   <= copied_queue[0].seq;
        void'(copied_queue.pop_front());
      end else begin
        copied_valid <= 1'b0;
      end

      // Stale and repeated frees, only between frees of the completion unit
      if (fin_valid && free_ready) begin
        fin_valid <= 1'b0;
      end else if (!fin_valid && !cmp_free_valid && stale_free_queue.size() != 0 &&
                   stale_free_queue[0].due <= cycle) begin
        free_t f = stale_free_queue.pop_front();
        fin_valid <= 1'b1;
        fin_slot <= f.slot[`KAY_SLOT_W-1:0];
        fin_alloc <= f.alloc;
        fin_completed <= f.completed;
      end else if (!fin_valid && !cmp_free_valid && random_below(100) < stale_free_percent) begin
        int s = random_used_slot();
        if (s >= 0) begin
          fin_valid <= 1'b1;
          fin_slot <= s[`KAY_SLOT_W-1:0];
          fin_alloc <= mslot[s].alloc - 4'd1;
          fin_completed <= random_below(2);
        end
      end
      if (cmp_phase_valid) fail("completion reported a phase for a flat slot");
      rep_ready <= (random_below(100) < rep_ready_percent);

      // Phase events, one per cycle
      begin
        int pick = -1;
        for (int i = 0; i < phase_queue.size(); i++) begin
          if (phase_queue[i].due <= cycle) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0) begin
          phase_valid <= 1'b1;
          phase_slot <= phase_queue[pick].slot[`KAY_SLOT_W-1:0];
          phase_alloc <= phase_queue[pick].alloc;
          phase_state <= (phase_queue[pick].state == ST_RETAINED) ?
              `KAY_PHASE_RETAINED : `KAY_PHASE_WAITING;
          phase_queue.delete(pick);
        end else begin
          phase_valid <= 1'b0;
        end
      end

      // Forced aborts first, then stale abort requests, only between requests
      // of the completion unit
      if (inj_valid && abreq_ready) begin
        inj_valid <= 1'b0;
      end else if (!inj_valid && !cmp_abreq_valid && !u_completion.abort_load &&
                   forced_queue.size() != 0) begin
        phase_t f = forced_queue.pop_front();
        inj_valid <= 1'b1;
        inj_slot  <= f.slot[`KAY_SLOT_W-1:0];
        inj_alloc <= f.alloc;
        inj_force <= 1'b1;
        if (track[f.slot].live && track[f.slot].alloc == f.alloc) track[f.slot].forced = 1;
      end else if (!inj_valid && !cmp_abreq_valid && !u_completion.abort_load && !armed &&
                   random_below(
              100
          ) < stale_abort_percent) begin
        int s = random_used_slot();
        if (s >= 0) begin
          inj_valid <= 1'b1;
          inj_slot  <= s[`KAY_SLOT_W-1:0];
          inj_alloc <= mslot[s].alloc - 4'd1;
          inj_force <= random_below(2);
        end
      end

    end
  endtask

  task automatic drive_port(input int p, input desc_t d);
    desc_valid[p] <= 1'b1;
    desc_opcode[p*4+:4] <= d.opcode;
    desc_group[p*`KAY_GROUP_W+:`KAY_GROUP_W] <= d.group;
    desc_chunk[p*`KAY_CHUNK_W+:`KAY_CHUNK_W] <= d.chunk;
    desc_rank[p*`KAY_RANK_W+:`KAY_RANK_W] <= d.rank;
    desc_count[p*`KAY_COUNT_W+:`KAY_COUNT_W] <= d.count;
    desc_generation[p*`KAY_GEN_W+:`KAY_GEN_W] <= d.generation;
    desc_members[p*MAX_MEMBERS+:MAX_MEMBERS] <= d.members[MAX_MEMBERS-1:0];
    desc_quota[p*`KAY_QUOTA_W+:`KAY_QUOTA_W] <= d.quota;
    desc_timeout[p*`KAY_TIMEOUT_W+:`KAY_TIMEOUT_W] <= d.timeout;
    desc_out_fmt[p*`KAY_FMT_W+:`KAY_FMT_W] <= d.out_fmt;
    desc_out_scale[p*`KAY_SCALE_W+:`KAY_SCALE_W] <= d.out_scale;
    desc_sat_policy[p] <= d.sat_policy;
    desc_credited[p] <= d.credited;
    desc_wire_group[p*`KAY_GROUP_W+:`KAY_GROUP_W] <= d.wire_group;
    desc_epoch[p*`KAY_EPOCH_W+:`KAY_EPOCH_W] <= d.epoch;
    desc_reduce[p*`KAY_REDUCE_W+:`KAY_REDUCE_W] <= d.reduce;
    desc_coll[p*`KAY_COLL_W+:`KAY_COLL_W] <= d.coll;
    desc_owner[p*`KAY_RANK_W+:`KAY_RANK_W] <= d.owner;
    desc_fault[p*`KAY_REASON_W+:`KAY_REASON_W] <= d.fault;
    desc_child[p] <= d.child;
    desc_ecc_flag[p] <= d.ecc_flag;
    desc_role[p*2+:2] <= d.role;
    desc_children[p*MAX_MEMBERS+:MAX_MEMBERS] <= d.children[MAX_MEMBERS-1:0];
    desc_ptimeout[p*`KAY_TIMEOUT_W+:`KAY_TIMEOUT_W] <= d.ptimeout;
    desc_retry_limit[p*`KAY_RETRY_W+:`KAY_RETRY_W] <= d.retry_limit;
    desc_retry_delay[p*`KAY_DELAY_W+:`KAY_DELAY_W] <= d.retry_delay;
    desc_parent_port[p*`KAY_PORT_W+:`KAY_PORT_W] <= d.parent_port;
    desc_parent2_port[p*`KAY_PORT_W+:`KAY_PORT_W] <= d.parent2_port;
    desc_parent2_en[p] <= d.parent2_en;
    desc_held[p] <= d.held;
    desc_link_gen[p*`KAY_LINK_GEN_W+:`KAY_LINK_GEN_W] <= d.link_gen;
    desc_link[p] <= d.link;
    desc_link_port[p*`KAY_PORT_W+:`KAY_PORT_W] <= d.link_port;
  endtask

  always @(posedge clk) begin
    if (rst_n) cycle_step();
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================

  task automatic step(input int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit quiet();
    if (pending_sends.size() != 0 || event_log.size() != 0 || ctl_queue.size() != 0) return 0;
    if (phase_queue.size() != 0 || phase_log.size() != 0 || forced_queue.size() != 0) return 0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_queue[p].size() != 0 || port_busy[p]) return 0;
    end
    return 1;
  endfunction

  function automatic bit idle();
    if (!quiet() || ops.size() != 0 || row_pulses.size() != 0 || copied_queue.size() != 0) return 0;
    if (stale_free_queue.size() != 0 || fin_valid || free_valid || copied_valid) return 0;
    if (inj_valid || rep_valid || abreq_valid) return 0;
    for (int p = 0; p < PORTS; p++) begin
      if (lane_queue[p].size() != 0) return 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (mslot[s].in_use) return 0;
    end
    return 1;
  endfunction

  task automatic wait_quiet(input string name);
    int limit = 20000;
    step(2);
    while (!quiet() && limit > 0) begin
      step(1);
      limit--;
    end
    if (limit == 0) fail($sformatf("%s: descriptors still waiting", name));
    step(LATENCY + 2);
  endtask

  task automatic wait_idle(input string name, input int limit);
    step(2);
    while (!idle() && limit > 0) begin
      step(1);
      limit--;
    end
    if (limit == 0) begin
      fail($sformatf("%s: engine not idle (slots in use %0d)", name, SLOTS - model_free_slots()));
    end
  endtask

  task automatic load_group(input int group, input bit [63:0] members, input bit [15:0] base,
                            input int quota, input int timeout);
    int previous = ctl_done_count[group];
    host[group].generation = host[group].generation + 8'd1;
    host[group].members = members;
    host[group].quota = quota;
    host[group].timeout = timeout;
    host[group].out_fmt = 2'(random_below(4));
    host[group].out_scale = 7'(random_below(128));
    host[group].sat_policy = random_below(2);
    host[group].role = `KAY_ROLE_ROOT;
    host[group].children = '0;
    host[group].exact = 1'b0;
    host[group].coll = `KAY_COLL_ALLREDUCE;
    ctl_request(`KAY_CTL_LOAD, group, base);
    while (ctl_done_count[group] == previous) step(1);
  endtask

  // The tracker takes the tree fields from each descriptor, so they are set
  // in the host view only
  task automatic load_tree_group(input int group, input bit [63:0] members, input bit [15:0] base,
                                 input int quota, input bit [1:0] role, input bit [63:0] children);
    load_group(group, members, base, quota, 100000);
    host[group].role = role;
    host[group].children = children;
    host[group].epoch = 8'(random_below(256));
    host[group].uplink = 8'(random_below(256));
    host[group].ptimeout = 24'(1 + random_below(5000));
    host[group].retry_limit = 4'(1 + random_below(15));
    host[group].retry_delay = 16'(random_below(65536));
  endtask

  function automatic void queue_phase(input int slot, input bit [3:0] alloc, input int state,
                                      input int delay);
    phase_t ph;
    ph.due   = cycle + delay;
    ph.cycle = 0;
    ph.slot  = slot;
    ph.alloc = alloc;
    ph.state = state;
    phase_queue.push_back(ph);
  endfunction

  function automatic void queue_forced_abort(input int slot, input bit [3:0] alloc);
    phase_t f;
    f.due   = cycle;
    f.cycle = 0;
    f.slot  = slot;
    f.alloc = alloc;
    f.state = 0;
    forced_queue.push_back(f);
  endfunction

  // Phases and tree packets for a chunk that became full in the random mix
  function automatic void tree_react(input int s);
    bit [7:0] g = mslot[s].group;
    bit [15:0] c = mslot[s].chunk;
    bit [3:0] a = mslot[s].alloc;
    int first = 1 + random_below(20);
    int span = 120;
    desc_t d;
    if (host[g].role == `KAY_ROLE_ROOT && host[g].children == 0) return;
    if (host[g].role != `KAY_ROLE_ROOT) begin
      queue_phase(s, a, ST_WAITING, first);
      if (host[g].children != 0) queue_phase(s, a, ST_RETAINED, first + 5 + random_below(60));
    end else begin
      queue_phase(s, a, ST_RETAINED, first);
    end
    if (random_below(4) == 0)
      queue_phase(random_below(SLOTS), a - 4'd1, random_below(2) ? ST_WAITING : ST_RETAINED,
                  random_below(span));
    for (int i = 0; i < 1 + random_below(3); i++) begin
      d = tree_desc(g, c, `KAY_OP_RESULT, 0, mslot[s].count);
      d.ecc_flag = (random_below(4) == 0);
      tree_send(d, random_below(PORTS), random_below(span), ANY);
    end
    for (int i = 0; i < random_below(3); i++) begin
      d = tree_desc(g, c, 4'(`KAY_OP_NACK_BUSY + random_below(3)), 0, 0);
      tree_send(d, random_below(PORTS), random_below(span), ANY);
    end
    for (int r = 0; r < MAX_MEMBERS; r++) begin
      if (!host[g].children[r]) continue;
      if (random_below(2) == 0)
        tree_send(tree_desc(g, c, `KAY_OP_ACK, r, 0), member_port(g, r), random_below(span), ANY);
      if (random_below(2) == 0)
        tree_send(tree_desc(g, c, `KAY_OP_CONTRIB, r, mslot[s].count), member_port(g, r),
                  random_below(span), ANY);
    end
    // A member's late copy
    if (random_below(3) == 0)
      tree_send(tree_desc(g, c, `KAY_OP_CONTRIB, 0, mslot[s].count), member_port(g, 0),
                random_below(span), ANY);
  endfunction

  task automatic teardown_group(input int group);
    int previous = ctl_done_count[group];
    ctl_request(`KAY_CTL_TEARDOWN, group, 16'd0);
    while (ctl_done_count[group] == previous) step(1);
  endtask

  function automatic bit [63:0] first_ranks(input int count);
    bit [63:0] members = '0;
    for (int r = 0; r < count && r < MAX_MEMBERS; r++) members[r] = 1'b1;
    return members;
  endfunction

  task automatic wait_job(input int job, input string name, input int limit);
    while (jobs[job].state == JOB_ACTIVE && limit > 0) begin
      step(1);
      limit--;
    end
    if (jobs[job].state == JOB_ACTIVE) fail($sformatf("%s: job %0d did not finish", name, job));
  endtask

  // Waits until the forced aborts queued are taken and decided
  task automatic wait_forced(input string name);
    int limit = 2000;
    while ((forced_queue.size() != 0 || inj_valid) && limit > 0) begin
      step(1);
      limit--;
    end
    if (limit == 0) fail($sformatf("%s: forced abort not taken", name));
    wait_quiet(name);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Every row of the decision order once
  task automatic scenario_rules();
    int g = 1;
    int job;
    desc_t d;
    load_group(g, first_ranks(3), 16'd100, 4, 100000);

    // Unknown: old generation, then a group that is not loaded
    d = make_desc(g, 16'd100, 0, LANES);
    d.generation = host[g].generation - 8'd1;
    send(d, `KAY_RSN_UNKNOWN);
    send(make_desc(7, 16'd100, 0, LANES), `KAY_RSN_UNKNOWN);

    // Protocol
    d = make_desc(g, 16'd100, 0, LANES);
    d.opcode = `KAY_OP_RESULT;
    send(d, `KAY_RSN_PROTOCOL);
    wait_quiet("rules start");

    // Allocate, hit, duplicate, length, last member, late on full
    job = new_job(g, 16'd100, 2 * LANES + 5);
    jobs[job].lane_hold = 1;
    d = make_desc(g, 16'd100, 0, 2 * LANES + 5);
    d.job = job;
    send(d, `KAY_RSN_ACCEPTED);
    wait_quiet("rules allocate");
    d.rank = 1;
    send(d, `KAY_RSN_ACCEPTED);
    wait_quiet("rules hit");
    send(d, `KAY_RSN_DUPLICATE);
    d.rank  = 2;
    d.count = LANES;
    send(d, `KAY_RSN_LENGTH);
    wait_quiet("rules length");
    d.count = 2 * LANES + 5;
    send(d, `KAY_RSN_ACCEPTED);
    wait_quiet("rules last");
    d.rank = 0;
    send(d, `KAY_RSN_LATE);
    wait_quiet("rules late");
    jobs[job].lane_hold = 0;
    wait_job(job, "rules", 2000);
    wait_idle("rules", 2000);

    // The chunk is done and behind the base now
    send(make_desc(g, 16'd100, 1, 2 * LANES + 5), `KAY_RSN_LATE);
    wait_quiet("rules done");

    // A one-member group is full at allocation
    load_group(12, first_ranks(1), 16'd0, 2, 100000);
    job = new_job(12, 16'd0, 5 * LANES);
    job_send_all(job);
    wait_job(job, "one member", 2000);
    wait_idle("one member", 2000);
  endtask

  // Window: before the base, done inside, beyond the end, base advance
  task automatic scenario_window();
    int g = 2;
    int first;
    int second;
    load_group(g, first_ranks(2), 16'd1000, 8, 100000);

    send(make_desc(g, 16'd999, 0, LANES), `KAY_RSN_LATE);
    send(make_desc(g, 16'd1000 + 64, 0, LANES), `KAY_RSN_BUSY);
    send(make_desc(g, 16'd1000 + 32768, 0, LANES), `KAY_RSN_LATE);
    send(make_desc(g, 16'd1000 + 32767, 0, LANES), `KAY_RSN_BUSY);
    wait_quiet("window edges");

    // Complete 1001 before 1000, so the base stays and 1001 is done in the window
    second = new_job(g, 16'd1001, LANES);
    job_send_all(second);
    wait_job(second, "window second", 3000);
    wait_idle("window second", 3000);
    send(make_desc(g, 16'd1001, 1, LANES), `KAY_RSN_LATE);
    send(make_desc(g, 16'd1000 + 63, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("window done bit");
    send(make_desc(g, 16'd1000 + 63, 1, LANES), `KAY_RSN_ACCEPTED);
    wait_idle("window end", 3000);

    // Completing 1000 moves the base past 1001 to 1002
    first = new_job(g, 16'd1000, LANES);
    job_send_all(first);
    wait_job(first, "window first", 3000);
    wait_idle("window first", 3000);
    send(make_desc(g, 16'd1001, 0, LANES), `KAY_RSN_LATE);
    send(make_desc(g, 16'd1002 + 64, 0, LANES), `KAY_RSN_BUSY);
    send(make_desc(g, 16'd1000 + 63, 0, LANES), `KAY_RSN_LATE);
    wait_quiet("window advanced");
  endtask

  // Serial arithmetic across the 16-bit wrap
  task automatic scenario_wrap();
    int g = 3;
    int job;
    load_group(g, first_ranks(2), 16'd65530, 16, 100000);
    for (int c = 0; c < 12; c++) begin
      job = new_job(g, 16'(65530 + c), LANES + c);
      job_send_all(job);
    end
    wait_idle("wrap", 6000);
    send(make_desc(g, 16'd65535, 0, LANES), `KAY_RSN_LATE);
    send(make_desc(g, 16'd5, 0, LANES + 11), `KAY_RSN_LATE);
    send(make_desc(g, 16'd6 + 64, 0, LANES), `KAY_RSN_BUSY);
    send(make_desc(g, 16'd6 + 63, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("wrap edges");
    send(make_desc(g, 16'd6 + 63, 1, LANES), `KAY_RSN_ACCEPTED);
    wait_idle("wrap end", 3000);
  endtask

  // Quota, then every slot taken: busy at once, nobody waits
  task automatic scenario_slots();
    int g = 4;
    int h = 5;
    load_group(g, first_ranks(2), 16'd0, 2, 100000);
    load_group(h, first_ranks(2), 16'd0, SLOTS, 100000);

    send(make_desc(g, 16'd0, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(g, 16'd1, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("quota fill");
    send(make_desc(g, 16'd2, 0, LANES), `KAY_RSN_BUSY);
    wait_quiet("quota busy");

    // Group h takes every other slot
    for (int c = 0; c < SLOTS - 2; c++) begin
      send(make_desc(h, 16'(c), 0, LANES), `KAY_RSN_ACCEPTED);
      step(1);
    end
    wait_quiet("slots fill");
    send(make_desc(h, 16'(SLOTS - 2), 0, LANES), `KAY_RSN_BUSY);
    send(make_desc(g, 16'd2, 1, LANES), `KAY_RSN_BUSY);
    send(make_desc(h, 16'd0, 1, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("slots busy");

    // Finish everything
    send(make_desc(g, 16'd0, 1, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(g, 16'd1, 1, LANES), `KAY_RSN_ACCEPTED);
    for (int c = 1; c < SLOTS - 2; c++) begin
      send(make_desc(h, 16'(c), 1, LANES), `KAY_RSN_ACCEPTED);
      step(1);
    end
    wait_idle("slots", 20000);
  endtask

  // Teardown with chunks in flight
  task automatic scenario_teardown();
    int g = 6;
    int freed_before;
    desc_t d;
    load_group(g, first_ranks(3), 16'd50, 8, 100000);
    send(make_desc(g, 16'd50, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(g, 16'd51, 0, 3 * LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("teardown fill");

    freed_before = freed_count[g];
    teardown_group(g);
    send(make_desc(g, 16'd52, 0, LANES), `KAY_RSN_DRAINING);
    send(make_desc(g, 16'd50, 1, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("teardown hits");
    send(make_desc(g, 16'd50, 2, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(g, 16'd51, 1, 3 * LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(g, 16'd51, 2, 3 * LANES), `KAY_RSN_ACCEPTED);
    wait_idle("teardown", 4000);
    if (freed_count[g] != freed_before + 1) fail("teardown: group not freed once");
    send(make_desc(g, 16'd53, 0, LANES), `KAY_RSN_UNKNOWN);
    wait_quiet("teardown free");

    // Teardown of an empty group frees it at once, and a new load starts over
    load_group(g, first_ranks(2), 16'd7, 8, 100000);
    d = make_desc(g, 16'd7, 0, LANES);
    d.generation = host[g].generation - 8'd1;
    send(d, `KAY_RSN_UNKNOWN);
    wait_quiet("reload");
    freed_before = freed_count[g];
    teardown_group(g);
    step(2);
    if (freed_count[g] != freed_before + 1) fail("teardown of an empty group did not free it");
  endtask

  // Timeout with accepted packets in the lanes, then resends
  task automatic scenario_abort();
    int g = 8;
    int job;
    load_group(g, first_ranks(4), 16'd300, 8, 150);
    job = new_job(g, 16'd300, 3 * LANES);
    jobs[job].lane_hold = 1;
    member_send(job, 0, 0);
    member_send(job, 1, 0);
    begin
      int previous = coverage[CP_TIMEOUT_ABORT];
      int limit = 1000;
      while (coverage[CP_TIMEOUT_ABORT] == previous && limit > 0) begin
        step(1);
        limit--;
      end
    end
    jobs[job].lane_hold = 0;
    for (int p = 0; p < PORTS; p++) lane_stall[p] = 50;
    wait_job(job, "abort", 4000);
    for (int p = 0; p < PORTS; p++) lane_stall[p] = 0;
    if (jobs[job].aborts == 0) fail("abort: no abort happened");
    wait_idle("abort", 4000);

    // A slow member makes every attempt but the last time out
    job = new_job(g, 16'd301, LANES);
    jobs[job].slow_rank = 3;
    jobs[job].slow_delay = 300;
    job_send_all(job);
    wait_job(job, "abort slow", 20000);
    wait_idle("abort slow", 4000);
  endtask

  // The last member reaches the tracker in the cycle the timeout is raised
  task automatic scenario_same_cycle();
    int g = 9;
    int job;
    int s;
    load_group(g, first_ranks(2), 16'd400, 8, 120);
    for (int round = 0; round < 3; round++) begin
      job = new_job(g, 16'(400 + round), 2 * LANES);
      member_send(job, 0, 0);
      wait_quiet("same cycle first");
      s = model_find(8'(g), 16'(400 + round));
      if (s < 0) begin
        fail("same cycle: first member did not allocate");
        return;
      end
      armed_desc = make_desc(g, 16'(400 + round), 1, 2 * LANES);
      armed_desc.job = job;
      armed_desc.expect_outcome = `KAY_RSN_ACCEPTED;
      armed_port = member_port(g, 1);
      armed_slot = s;
      armed = 1;
      jobs[job].resend = 0;
      wait_job(job, "same cycle", 2000);
      if (jobs[job].results != 1 || jobs[job].aborts != 0)
        fail("same cycle: chunk did not complete");
      wait_idle("same cycle", 2000);
    end
  endtask

  // A member that arrives just after the abort misses and allocates again
  task automatic scenario_after_abort();
    int g = 13;
    int job;
    int s;
    load_group(g, first_ranks(3), 16'd700, 8, 100);
    for (int delay = 1; delay <= 4; delay++) begin
      job = new_job(g, 16'(700 + delay), LANES);
      member_send(job, 0, 0);
      wait_quiet("after abort first");
      s = model_find(8'(g), 16'(700 + delay));
      if (s < 0) begin
        fail("after abort: first member did not allocate");
        return;
      end
      armed_desc = make_desc(g, 16'(700 + delay), 1, LANES);
      armed_desc.job = job;
      armed_desc.expect_outcome = `KAY_RSN_ACCEPTED;
      armed_port = member_port(g, 1);
      armed_slot = s;
      armed_delay = delay;
      armed = 1;
      while (armed) step(1);
      step(LATENCY + 4);
      if (model_find(8'(g), 16'(700 + delay)) == s)
        fail("after abort: the late member found the aborted slot");
      wait_job(job, "after abort", 4000);
      wait_idle("after abort", 4000);
    end
    armed_delay = 0;
  endtask

  // An uncorrectable operand turns completion into an abort
  task automatic scenario_poison();
    int g = 10;
    int job;
    load_group(g, first_ranks(3), 16'd500, 8, 100000);
    job = new_job(g, 16'd500, 4 * LANES);
    jobs[job].poison = 1;
    job_send_all(job);
    wait_job(job, "poison", 4000);
    if (jobs[job].aborts != 1 || jobs[job].results != 1) fail("poison: expected one abort");
    wait_idle("poison", 4000);
  endtask

  // Stale frees, aborts, rows and poison are ignored
  task automatic scenario_stale();
    int g = 11;
    int job[$];
    load_group(g, first_ranks(3), 16'd600, 16, 100000);
    stale_abort_percent = 20;
    stale_free_percent  = 20;
    stale_row_percent   = 30;
    double_free_percent = 50;
    for (int c = 0; c < 12; c++) begin
      job.push_back(new_job(g, 16'(600 + c), (1 + c % 4) * LANES));
      jobs[job[c]].skew = 40;
      job_send_all(job[c]);
    end
    foreach (job[i]) wait_job(job[i], "stale", 6000);
    stale_abort_percent = 0;
    stale_free_percent  = 0;
    stale_row_percent   = 0;
    double_free_percent = 0;
    wait_idle("stale", 4000);
    foreach (job[i]) begin
      if (jobs[job[i]].aborts != 0) fail("stale: a stale event aborted a chunk");
    end
  endtask

  // Descriptors on every port every cycle, with frees and timeouts going on
  task automatic scenario_stress(input int rounds);
    int groups = (PORTS > 4) ? 6 : 4;
    int next_chunk[256];
    int started = 0;
    int limit = 200000;
    int members = (MAX_MEMBERS < PORTS) ? MAX_MEMBERS : PORTS;
    stress_mode = 1;
    gather_fault_percent = 15;
    rep_ready_percent = 90;
    for (int i = 0; i < groups; i++) begin
      load_group(20 + i, first_ranks(2 + i % (members - 1)), 16'(i * 1000), 1 + SLOTS / groups,
                 300 + 40 * i);
      // Every third group exact, so that pairs and single slots mix, with
      // one all-gather and one reduce-scatter group
      host[20+i].exact = (i % 3 == 2);
      if (i == 1) host[20+i].coll = `KAY_COLL_GATHER;
      if (i == 3) host[20+i].coll = `KAY_COLL_SCATTER;
      next_chunk[20+i] = i * 1000;
    end
    while (started < rounds && limit > 0) begin
      int active = 0;
      foreach (jobs[j]) active += (jobs[j].state == JOB_ACTIVE);
      if (active < SLOTS + 8) begin
        int g = 20 + random_below(groups);
        int job = new_job(g, 16'(next_chunk[g]), 1 + random_below(LANES));
        next_chunk[g]++;
        jobs[job].skew = 30;
        if (random_below(6) == 0) begin
          jobs[job].slow_rank  = 0;
          jobs[job].slow_delay = host[g].timeout + 200;
        end
        job_send_all(job);
        started++;
      end
      step(1);
      limit--;
    end
    limit = 100000;
    while (limit > 0) begin
      int active = 0;
      foreach (jobs[j]) active += (jobs[j].state == JOB_ACTIVE);
      if (active == 0) break;
      step(1);
      limit--;
    end
    stress_mode = 0;
    gather_fault_percent = 0;
    if (limit == 0) fail("stress: jobs did not finish");
    wait_idle("stress", 20000);
  endtask

  // Holds a job's packets in the lanes, so that completion keeps the slot
  // full while the tree rows are tried on it
  task automatic tree_hold_chunk(input int group, input bit [15:0] chunk, input int count,
                                 output int job, output int slot, output bit [3:0] alloc);
    job = new_job(group, chunk, count);
    jobs[job].lane_hold = 1;
    job_send_all(job);
    wait_quiet("tree fill");
    slot  = model_find(8'(group), chunk);
    alloc = (slot >= 0) ? mslot[slot].alloc : 4'd0;
    if (slot < 0 || mslot[slot].state != ST_FULL)
      fail($sformatf("tree: group %0d chunk %0d not full", group, chunk));
  endtask

  task automatic tree_release(input int job, input string name);
    jobs[job].lane_hold = 0;
    wait_job(job, name, 4000);
    wait_idle(name, 4000);
  endtask

  // Every tree row on leaf, intermediate and root groups
  task automatic scenario_tree();
    int leaf = 30;
    int inter = 31;
    int root = 32;
    int job;
    int s;
    bit [3:0] a;
    int parent_port = 0;
    int other_port = PORTS - 1;
    int count = 2 * LANES;
    int members = (MAX_MEMBERS < 4) ? MAX_MEMBERS : 4;
    int dropped;
    bit [63:0] child = 64'd1 << (members - 1);
    desc_t d;

    load_tree_group(leaf, first_ranks(3), 16'd200, 4, `KAY_ROLE_LEAF, '0);
    load_tree_group(inter, first_ranks(members), 16'd10, 4, `KAY_ROLE_INTER, child);
    load_tree_group(root, first_ranks(members), 16'd500, 4, `KAY_ROLE_ROOT, child);

    // Leaf: full, then a stale phase, then waiting
    tree_hold_chunk(leaf, 16'd200, count, job, s, a);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_RESULT, 0, count), parent_port, 0,
              `KAY_RSN_PROTOCOL);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_NACK_BUSY, 0, 0), parent_port, 1, `KAY_RSN_LATE);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_ACK, 0, 0), parent_port, 2, `KAY_RSN_LATE);
    queue_phase(s, a - 4'd1, ST_WAITING, 0);
    wait_quiet("tree full");
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_NACK_ABORT, 0, 0), parent_port, 0, `KAY_RSN_LATE);
    wait_quiet("tree stale phase");
    queue_phase(s, a, ST_WAITING, 0);
    wait_quiet("tree waiting");
    send(make_desc(leaf, 16'd200, 1, count), `KAY_RSN_LATE);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_NACK_BUSY, 0, 0), parent_port, 0,
              `KAY_RSN_PARENT_NACK);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_NACK_ABORT, 0, 0), parent_port, 1,
              `KAY_RSN_PARENT_NACK);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_NACK_DRAIN, 0, 0), parent_port, 2,
              `KAY_RSN_PARENT_NACK);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_ACK, 0, 0), parent_port, 3, `KAY_RSN_LATE);
    wait_quiet("tree parent NACKs");

    // The result is taken once; a copy one cycle behind it is acknowledged again
    d = tree_desc(leaf, 16'd200, `KAY_OP_RESULT, 0, count);
    d.ecc_flag = 1'b1;
    eager = 1;
    tree_send(d, parent_port, 0, `KAY_RSN_ACCEPTED);
    d.ecc_flag = 1'b0;
    tree_send(d, parent_port, 0, `KAY_RSN_REACK);
    wait_quiet("tree result");
    eager = 0;
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_NACK_DRAIN, 0, 0), parent_port, 0, `KAY_RSN_LATE);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_ACK, 0, 0), parent_port, 0, `KAY_RSN_LATE);
    send(make_desc(leaf, 16'd200, 2, count), `KAY_RSN_LATE);
    tree_send(tree_desc(leaf, 16'd203, `KAY_OP_RESULT, 0, count), parent_port, 0,
              `KAY_RSN_PROTOCOL);
    tree_send(tree_desc(leaf, 16'd199, `KAY_OP_RESULT, 0, count), parent_port, 1, `KAY_RSN_REACK);
    tree_send(tree_desc(leaf, 16'd264, `KAY_OP_RESULT, 0, count), parent_port, 3,
              `KAY_RSN_PROTOCOL);
    tree_send(tree_desc(leaf, 16'd203, `KAY_OP_NACK_BUSY, 0, 0), parent_port, 2, `KAY_RSN_LATE);
    wait_quiet("tree holding");
    tree_release(job, "tree leaf");
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_RESULT, 0, count), parent_port, 0, `KAY_RSN_REACK);
    tree_send(tree_desc(leaf, 16'd200, `KAY_OP_NACK_BUSY, 0, 0), parent_port, 1, `KAY_RSN_LATE);
    wait_quiet("tree leaf done");

    // A result taken one cycle before the phase is seen already sees it; one
    // taken two cycles before does not
    eager = 1;
    tree_hold_chunk(leaf, 16'd201, count, job, s, a);
    tree_send(tree_desc(leaf, 16'd201, `KAY_OP_RESULT, 0, count), parent_port, 0,
              `KAY_RSN_ACCEPTED);
    queue_phase(s, a, ST_WAITING, 1);
    wait_quiet("tree phase race");
    tree_release(job, "tree phase race");
    tree_hold_chunk(leaf, 16'd202, count, job, s, a);
    tree_send(tree_desc(leaf, 16'd202, `KAY_OP_RESULT, 0, count), parent_port, 0, ANY);
    queue_phase(s, a, ST_WAITING, 2);
    wait_quiet("tree phase race late");
    tree_send(tree_desc(leaf, 16'd202, `KAY_OP_RESULT, 0, count), parent_port, 0, ANY);
    wait_quiet("tree phase race late result");
    eager = 0;
    tree_release(job, "tree phase race late");

    // Forced aborts of a waiting and of a holding slot. The waiting slot is
    // aborted and its members resend. The holding slot took the parent's
    // result first, so its abort is dropped and it completes with the result.
    tree_hold_chunk(leaf, 16'd204, count, job, s, a);
    queue_phase(s, a, ST_WAITING, 0);
    wait_quiet("tree abort waiting");
    queue_forced_abort(s, a);
    wait_forced("tree abort");
    jobs[job].lane_hold = 0;
    wait_job(job, "tree abort waiting", 6000);
    wait_idle("tree abort waiting", 4000);
    if (jobs[job].aborts != 1) fail("tree: forced abort of a waiting slot not applied");

    tree_hold_chunk(leaf, 16'd205, count, job, s, a);
    queue_forced_abort(s, a - 4'd1);
    queue_phase(s, a, ST_WAITING, 0);
    wait_quiet("tree stale abort");
    tree_send(tree_desc(leaf, 16'd205, `KAY_OP_RESULT, 0, count), parent_port, 0,
              `KAY_RSN_ACCEPTED);
    wait_quiet("tree abort holding result");
    dropped = coverage[CP_FORCED_HOLDING];
    queue_forced_abort(s, a);
    wait_forced("tree abort holding");
    if (coverage[CP_FORCED_HOLDING] != dropped + 1 || track[s].aborted ||
        mslot[s].state != ST_HOLDING)
      fail("tree: forced abort of a holding slot not dropped");
    tree_send(tree_desc(leaf, 16'd205, `KAY_OP_RESULT, 0, count), parent_port, 0, `KAY_RSN_REACK);
    jobs[job].lane_hold = 0;
    wait_job(job, "tree abort holding", 6000);
    wait_idle("tree abort holding", 4000);
    if (jobs[job].results != 1 || jobs[job].aborts != 0 || jobs[job].attempts != 1)
      fail($sformatf(
           "tree: holding slot ended with %0d results, %0d aborts and %0d attempts, expected one result",
           jobs[job].results,
           jobs[job].aborts,
           jobs[job].attempts
           ));
    if (!model_chunk_done(8'(leaf), 16'd205))
      fail("tree: chunk 205 not done after its holding slot was freed");

    // Misses with the base left at 203: a done chunk above it is acknowledged
    // again, the open base and a chunk beyond the window get no reply
    tree_send(tree_desc(leaf, 16'd204, `KAY_OP_RESULT, 0, count), parent_port, 0, `KAY_RSN_REACK);
    tree_send(tree_desc(leaf, 16'd203, `KAY_OP_RESULT, 0, count), parent_port, 1,
              `KAY_RSN_PROTOCOL);
    tree_send(tree_desc(leaf, 16'd267, `KAY_OP_RESULT, 0, count), parent_port, 2,
              `KAY_RSN_PROTOCOL);
    tree_send(tree_desc(leaf, 16'd150, `KAY_OP_RESULT, 0, count), parent_port, 3, `KAY_RSN_REACK);
    wait_quiet("tree orphan results");

    // Intermediate: waiting, holding, then retained until the children answer
    tree_hold_chunk(inter, 16'd10, LANES, job, s, a);
    queue_phase(s, a, ST_WAITING, 0);
    wait_quiet("inter waiting");
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_RESULT, 0, LANES), parent_port, 0,
              `KAY_RSN_ACCEPTED);
    wait_quiet("inter holding");
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_ACK, members - 1, 0), other_port, 0, `KAY_RSN_LATE);
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_CONTRIB, members - 1, LANES), other_port, 1,
              `KAY_RSN_LATE);
    wait_quiet("inter holding rows");
    queue_phase(s, a, ST_RETAINED, 0);
    wait_quiet("inter retained");
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_CONTRIB, members - 1, LANES), other_port, 0,
              `KAY_RSN_REPLAY);
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_ACK, members - 1, 0), other_port, 1,
              `KAY_RSN_ACCEPTED);
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_ACK, members - 1, 0), parent_port, 1,
              `KAY_RSN_ACCEPTED);
    send(make_desc(inter, 16'd10, 0, LANES), `KAY_RSN_LATE);
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_RESULT, 0, LANES), parent_port, 2, `KAY_RSN_REACK);
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_NACK_ABORT, 0, 0), parent_port, 3, `KAY_RSN_LATE);
    wait_quiet("inter replay");
    queue_forced_abort(s, a);
    wait_quiet("inter retained kept");
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_ACK, members - 1, 0), other_port, 0,
              `KAY_RSN_ACCEPTED);
    wait_quiet("inter retained checked");
    tree_release(job, "tree inter");
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_ACK, members - 1, 0), other_port, 0, `KAY_RSN_LATE);
    tree_send(tree_desc(inter, 16'd10, `KAY_OP_CONTRIB, members - 1, LANES), other_port, 1,
              `KAY_RSN_LATE);
    wait_quiet("inter done");

    // Root with children: retained from full; results and NACKs are protocol
    tree_hold_chunk(root, 16'd500, LANES, job, s, a);
    tree_send(tree_desc(root, 16'd500, `KAY_OP_RESULT, 0, LANES), parent_port, 0,
              `KAY_RSN_PROTOCOL);
    tree_send(tree_desc(root, 16'd500, `KAY_OP_NACK_BUSY, 0, 0), parent_port, 1, `KAY_RSN_PROTOCOL);
    tree_send(tree_desc(root, 16'd500, `KAY_OP_CONTRIB, members - 1, LANES), other_port, 2,
              `KAY_RSN_LATE);
    wait_quiet("root full");
    queue_phase(s, a, ST_RETAINED, 0);
    wait_quiet("root retained");
    tree_send(tree_desc(root, 16'd500, `KAY_OP_CONTRIB, members - 1, LANES), other_port, 0,
              `KAY_RSN_REPLAY);
    tree_send(tree_desc(root, 16'd500, `KAY_OP_ACK, members - 1, 0), other_port, 1,
              `KAY_RSN_ACCEPTED);
    send(make_desc(root, 16'd500, 0, LANES), `KAY_RSN_LATE);
    wait_quiet("root replay");
    tree_release(job, "tree root");
  endtask

  // The window's base chunk of a tree group may go beyond the quota
  task automatic scenario_tree_quota();
    int leaf = 33;
    int flat = 34;
    int root = 35;
    bit [63:0] child = 64'd1 << 1;

    load_tree_group(leaf, first_ranks(2), 16'd50, 1, `KAY_ROLE_LEAF, '0);
    load_group(flat, first_ranks(2), 16'd50, 1, 100000);
    load_tree_group(root, first_ranks(2), 16'd50, 1, `KAY_ROLE_ROOT, child);
    send(make_desc(leaf, 16'd51, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(flat, 16'd51, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(root, 16'd51, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("quota first");
    send(make_desc(leaf, 16'd52, 0, LANES), `KAY_RSN_BUSY);
    send(make_desc(flat, 16'd50, 0, LANES), `KAY_RSN_BUSY);
    send(make_desc(leaf, 16'd50, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(root, 16'd50, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("quota base");
    send(make_desc(leaf, 16'd53, 0, LANES), `KAY_RSN_BUSY);
    send(make_desc(root, 16'd52, 0, LANES), `KAY_RSN_BUSY);
    wait_quiet("quota after base");

    // Finish; the base then moves past both chunks
    send(make_desc(leaf, 16'd51, 1, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(flat, 16'd51, 1, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(root, 16'd51, 1, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(leaf, 16'd50, 1, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(root, 16'd50, 1, LANES), `KAY_RSN_ACCEPTED);
    wait_idle("quota", 6000);
    send(make_desc(leaf, 16'd50, 0, LANES), `KAY_RSN_LATE);
    send(make_desc(leaf, 16'd51, 0, LANES), `KAY_RSN_LATE);
    wait_quiet("quota done");

    // With no free slot the base chunk is refused as well
    load_group(36, first_ranks(2), 16'd0, SLOTS, 100000);
    load_tree_group(37, first_ranks(2), 16'd70, 1, `KAY_ROLE_LEAF, '0);
    for (int c = 0; c < SLOTS; c++) begin
      send(make_desc(36, 16'(c), 0, LANES), `KAY_RSN_ACCEPTED);
      step(1);
    end
    wait_quiet("quota fill");
    send(make_desc(37, 16'd70, 0, LANES), `KAY_RSN_BUSY);
    wait_quiet("quota no slot");
    for (int c = 0; c < SLOTS; c++) begin
      send(make_desc(36, 16'(c), 1, LANES), `KAY_RSN_ACCEPTED);
      step(1);
    end
    wait_idle("quota no slot", 20000);
  endtask

  // Random tree events against the model, on every kind of tree group
  task automatic scenario_tree_random(input int rounds);
    int groups[4] = '{40, 41, 42, 43};
    int next_chunk[256];
    int started = 0;
    int limit = 200000;
    int members = (MAX_MEMBERS < 4) ? MAX_MEMBERS : 4;
    tree_random = 1;
    free_delay_max = 120;
    for (int p = 0; p < PORTS; p++) lane_stall[p] = 40;
    load_tree_group(40, first_ranks(3), 16'd100, 3, `KAY_ROLE_LEAF, '0);
    load_tree_group(41, first_ranks(members), 16'd200, 2, `KAY_ROLE_INTER, 64'd3 << (members - 2));
    load_tree_group(42, first_ranks(3), 16'd300, 2, `KAY_ROLE_ROOT, 64'd1);
    load_tree_group(43, first_ranks(2), 16'd400, 1, `KAY_ROLE_LEAF, '0);
    for (int i = 0; i < 4; i++) next_chunk[groups[i]] = 100 * (i + 1);
    while (started < rounds && limit > 0) begin
      int active = 0;
      foreach (jobs[j]) active += (jobs[j].state == JOB_ACTIVE);
      if (active < SLOTS / 2 + 2 && random_below(8) == 0) begin
        int g = groups[random_below(4)];
        int job = new_job(g, 16'(next_chunk[g]), 1 + random_below(3 * LANES));
        next_chunk[g]++;
        jobs[job].skew = 20;
        job_send_all(job);
        started++;
      end
      step(1);
      limit--;
    end
    limit = 100000;
    while (limit > 0) begin
      int active = 0;
      foreach (jobs[j]) active += (jobs[j].state == JOB_ACTIVE);
      if (active == 0) break;
      step(1);
      limit--;
    end
    if (limit == 0) fail("tree random: jobs did not finish");
    wait_idle("tree random", 20000);
    tree_random = 0;
    free_delay_max = 20;
    for (int p = 0; p < PORTS; p++) lane_stall[p] = 0;
  endtask

  // The reset clears the tracker and completion, so the model and every
  // request of the testbench start over
  task automatic reset_testbench();
    foreach (jobs[j]) begin
      if (jobs[j].state == JOB_ACTIVE) jobs[j].state = JOB_CANCELED;
    end
    active_job.delete();
    pending_sends.delete();
    event_log.delete();
    ctl_queue.delete();
    ctl_busy = 0;
    for (int p = 0; p < PORTS; p++) begin
      port_queue[p].delete();
      port_busy[p] = 0;
      lane_queue[p].delete();
    end
    ops.delete();
    row_pulses.delete();
    poison_pulses.delete();
    copied_queue.delete();
    stale_free_queue.delete();
    phase_queue.delete();
    phase_log.delete();
    forced_queue.delete();
    armed = 0;
    armed_countdown = -1;
    armed_fire_cycle = -1;
    abreq_held = 0;
    last_result_slot = -1;
    phase_first_slot = -1;
    for (int g = 0; g < 256; g++) mgroup[g] = '{default: 0};
    for (int s = 0; s < SLOTS; s++) begin
      mslot[s] = '{default: 0};
      track[s] = '{default: 0};
      bank_alloc[s] = 0;
      for (int r = 0; r < ROWS_MAX; r++) bank_count[s][r] = 0;
    end
    retire_valid <= '0;
    row_valid <= '0;
    poison_valid <= '0;
    copied_valid <= 1'b0;
    phase_valid <= 1'b0;
    rep_ready <= 1'b0;
  endtask

  // Reset in mid-traffic: no request is taken while the reset is low, and a
  // descriptor and a load raised for the first cycle after it are taken
  task automatic scenario_reset();
    int g = 50;
    int job;
    desc_t d;
    ctl_t c;
    load_group(g, first_ranks(3), 16'd0, 8, 100000);
    for (int chunk = 0; chunk < 6; chunk++) begin
      job = new_job(g, 16'(chunk), 2 * LANES);
      jobs[job].skew = 30;
      job_send_all(job);
    end
    step(25);
    if (model_free_slots() == SLOTS) fail("reset: no slot in use before the reset");

    rst_n = 1'b0;
    reset_testbench();
    d = make_desc(g, 16'd7, 0, LANES);
    for (int p = 0; p < PORTS; p++) drive_port(p, d);
    ctl_valid <= 1'b1;
    inj_valid <= 1'b1;
    fin_valid <= 1'b1;
    repeat (4) begin
      step(1);
      if (desc_ready != '0 || ctl_ready || abreq_ready || free_ready)
        fail("reset: a request was taken while the reset is low");
    end

    // Requests for the first cycle after the reset
    inj_valid <= 1'b0;
    fin_valid <= 1'b0;
    for (int p = 0; p < PORTS; p++) desc_valid[p] <= 1'b0;
    d = make_desc(g, 16'd7, 0, LANES);
    d.expect_outcome = `KAY_RSN_UNKNOWN;
    port_queue[0].push_back(d);
    port_busy[0] = 1;
    drive_port(0, d);
    host[g].generation = host[g].generation + 8'd1;
    c.op = `KAY_CTL_LOAD;
    c.group = 8'(g);
    c.generation = host[g].generation;
    c.base = 16'd0;
    ctl_queue.push_back(c);
    ctl_busy = 1;
    ctl_valid <= 1'b1;
    ctl_op <= c.op;
    ctl_group <= c.group;
    ctl_generation <= c.generation;
    ctl_base <= c.base;
    step(1);
    rst_n = 1'b1;
    #1;
    if (!desc_ready[0]) fail("reset: descriptor not taken in the first cycle after the reset");
    wait_quiet("reset first cycle");
    if (mgroup[g].status != `KAY_GSTAT_ACTIVE) fail("reset: load after the reset not applied");

    // The group works again from its new base
    job = new_job(g, 16'd0, 2 * LANES);
    job_send_all(job);
    wait_job(job, "reset", 4000);
    wait_idle("reset", 4000);
  endtask

  // An abort request waits for a descriptor of its own chunk that waits when
  // it is raised, and for none of another chunk of the group
  task automatic scenario_abort_order();
    int g = 14;
    int filler = 7;
    int port = member_port(g, 1);
    int job;
    int s;
    int limit;
    int decided;
    bit same;
    bit member_decided;
    bit taken;
    bit [15:0] chunk;
    bit [15:0] waiting_chunk;
    desc_t d;
    load_group(g, first_ranks(2), 16'd800, 8, 100000);
    eager = 1;
    for (int round = 0; round < 2; round++) begin
      same = (round == 0);
      chunk = 16'(800 + round);
      waiting_chunk = same ? chunk : chunk - 16'd1;
      job = new_job(g, chunk, LANES);
      jobs[job].resend = !same;
      member_send(job, 0, 0);
      wait_quiet("abort order first");
      s = model_find(8'(g), chunk);
      if (s < 0) begin
        fail("abort order: first member did not allocate");
        eager = 0;
        return;
      end

      // Every port busy, and the waiting descriptor behind one filler on its
      // own port, so that it is not granted in its first cycle
      for (int p = 0; p < PORTS; p++) begin
        for (int i = 0; i < ((p == port) ? 1 : 4); i++) begin
          d = make_desc(filler, 16'(i), 0, LANES);
          d.expect_outcome = `KAY_RSN_UNKNOWN;
          send_at(p, d, 0);
        end
      end
      d = make_desc(g, waiting_chunk, 1, LANES);
      if (same) begin
        d.job = job;
        d.expect_outcome = `KAY_RSN_ACCEPTED;
      end else begin
        d.expect_outcome = `KAY_RSN_LATE;
      end
      send_at(port, d, 0);

      // Raise the request in a cycle in which the descriptor waits
      limit = 8 * PORTS + 20;
      #1;
      while (!(desc_valid[port] && !desc_ready[port] &&
               desc_group[port*`KAY_GROUP_W+:`KAY_GROUP_W] == g &&
               desc_chunk[port*`KAY_CHUNK_W+:`KAY_CHUNK_W] == waiting_chunk) && limit > 0) begin
        step(1);
        #1;
        limit--;
      end
      if (limit == 0) begin
        fail("abort order: the descriptor never waited");
        eager = 0;
        return;
      end
      inj_valid = 1'b1;
      inj_slot = s[`KAY_SLOT_W-1:0];
      inj_alloc = mslot[s].alloc;
      inj_force = 1'b0;
      // Stands in for a timeout, so the age check does not apply
      track[s].forced = 1;
      #1;

      // Follow the handshakes until the request is taken
      decided = 0;
      member_decided = 0;
      taken = 0;
      limit = 8 * PORTS + 20;
      while (!taken && limit > 0) begin
        if (abreq_valid && abreq_ready) begin
          taken = 1;
        end else begin
          if (desc_valid[port] && desc_ready[port]) member_decided = 1;
          decided += popcount(64'(desc_valid & desc_ready));
          step(1);
          #1;
          limit--;
        end
      end
      if (!taken) fail("abort order: abort request not taken");
      if (same && !member_decided)
        fail("abort order: abort taken before the waiting member of its chunk");
      // The cycle that first sees the request and one turn of the
      // alternation each let one descriptor through
      if (!same && decided > 2)
        fail($sformatf(
             "abort order: %0d descriptors decided before the abort, another chunk held it back",
             decided
             ));

      wait_job(job, "abort order", 4000);
      if (same && (jobs[job].results != 1 || jobs[job].aborts != 0))
        fail("abort order: chunk with its last member waiting did not complete");
      if (!same && (jobs[job].results != 1 || jobs[job].aborts != 1))
        fail("abort order: chunk not aborted once and completed on the resend");
      wait_idle("abort order", 4000);
    end
    eager = 0;
  endtask

  // The last member and a timeout's abort request of its slot, with the
  // request raised from four cycles before the member to six cycles after it.
  // The testbench stands in for the completion unit's timeout, so the request
  // lands exactly where each offset puts it.
  // A descriptor and an injected abort request raised at their own steps of
  // a meeting scenario
  task automatic raise_meeting(input int k, input int desc_at, input int abort_at, input int port,
                               input desc_t d, input int slot,
                               input bit [`KAY_ALLOC_W-1:0] alloc, input bit force_abort);
    if (k == desc_at) begin
      port_queue[port].push_back(d);
      port_busy[port] = 1;
      drive_port(port, d);
    end
    if (k == abort_at) begin
      inj_valid = 1'b1;
      inj_slot  = slot[`KAY_SLOT_W-1:0];
      inj_alloc = alloc;
      inj_force = force_abort;
      track[slot].forced = 1;
    end
  endtask

  task automatic scenario_abort_meets_last();
    int g = 15;
    int port = member_port(g, 1);
    int job;
    int s;
    int desc_at;
    int abort_at;
    int met;
    int met_total = 0;
    int dropped;
    bit [15:0] chunk;
    desc_t d;
    load_group(g, first_ranks(2), 16'd900, 8, 100000);
    eager = 1;
    for (int offset = -4; offset <= 6; offset++) begin
      chunk = 16'(904 + offset);
      job = new_job(g, chunk, LANES);
      member_send(job, 0, 0);
      wait_quiet("abort meets last first");
      s = model_find(8'(g), chunk);
      if (s < 0) begin
        fail("abort meets last: first member did not allocate");
        break;
      end
      d = make_desc(g, chunk, 1, LANES);
      d.job = job;
      d.expect_outcome = `KAY_RSN_ACCEPTED;
      dropped = coverage[CP_IGNORED_FULL] + coverage[CP_STALE_ABORT];

      // Both requests are raised at a falling edge and first seen at the
      // next rising edge
      desc_at  = (offset < 0) ? -offset : 0;
      abort_at = desc_at + offset;
      met = 0;
      for (int k = 0; k <= desc_at + LATENCY + 8; k++) begin
        raise_meeting(k, desc_at, abort_at, port, d, s, mslot[s].alloc, 1'b0);
        #1;
        if (abreq_valid && !abreq_force && full_valid && full_slot == abreq_slot) met++;
        step(1);
      end
      met_total += met;

      wait_job(job, "abort meets last", 4000);
      if ($test$plusargs("trace"))
        $display("abort meets last: offset %0d, waiting at the last member %0d, aborts %0d",
                 offset, met, jobs[job].aborts);
      if (offset >= 0) begin
        if (jobs[job].results != 1 || jobs[job].aborts != 0)
          fail($sformatf(
               "abort meets last: offset %0d, %0d results and %0d aborts, expected one result",
               offset,
               jobs[job].results,
               jobs[job].aborts
               ));
        if (coverage[CP_IGNORED_FULL] + coverage[CP_STALE_ABORT] == dropped)
          fail($sformatf("abort meets last: offset %0d, abort request was not dropped", offset));
      end else if (jobs[job].results != 1 || jobs[job].aborts > 1) begin
        fail($sformatf(
             "abort meets last: offset %0d, %0d results and %0d aborts",
             offset,
             jobs[job].results,
             jobs[job].aborts
             ));
      end
      wait_idle("abort meets last", 4000);
    end
    eager = 0;
    if (met_total == 0) fail("abort meets last: no abort request waited at the last member");
    $display("abort meets last: request waiting at the last member in %0d cycles", met_total);
  endtask

  // A forced abort of a waiting slot and the parent's result, raised from
  // three cycles apart in one order to three in the other. The event that the
  // tracker takes first decides. A result taken first is accepted and
  // acknowledged, and the abort is dropped. An abort taken first is applied,
  // and the result is dropped as a protocol error with no acknowledgement.
  task automatic scenario_abort_meets_result();
    int leaf = 38;
    int parent_port = 0;
    int job;
    int s;
    int desc_at;
    int abort_at;
    int result_cycle;
    int abort_cycle;
    int outcome;
    bit replied;
    bit aborted;
    bit result_first = 0;
    bit abort_first = 0;
    bit [3:0] a;
    bit [15:0] chunk;
    desc_t d;
    load_tree_group(leaf, first_ranks(2), 16'd600, 4, `KAY_ROLE_LEAF, '0);
    eager = 1;
    for (int offset = -3; offset <= 3; offset++) begin
      chunk = 16'(603 + offset);
      tree_hold_chunk(leaf, chunk, LANES, job, s, a);
      queue_phase(s, a, ST_WAITING, 0);
      wait_quiet("abort meets result waiting");
      if (mslot[s].state != ST_WAITING) fail("abort meets result: slot not waiting");
      d = tree_desc(leaf, chunk, `KAY_OP_RESULT, 0, LANES);
      d.expect_outcome = ANY;

      // Both are raised at a falling edge and first seen at the next rising
      // edge, and every handshake and output is sampled just after the
      // falling edge
      desc_at = (offset < 0) ? -offset : 0;
      abort_at = desc_at + offset;
      result_cycle = -1;
      abort_cycle = -1;
      outcome = -1;
      replied = 0;
      aborted = 0;
      for (int k = 0; k <= desc_at + 3 + LATENCY + 8; k++) begin
        raise_meeting(k, desc_at, abort_at, parent_port, d, s, a, 1'b1);
        #1;
        if (desc_valid[parent_port] && desc_ready[parent_port] &&
            desc_opcode[parent_port*4+:4] == `KAY_OP_RESULT)
          result_cycle = cycle;
        if (abreq_valid && abreq_ready && inj_valid) abort_cycle = cycle;
        if (dec_valid && dec_opcode == `KAY_OP_RESULT && dec_group == leaf && dec_chunk == chunk) begin
          outcome = dec_outcome;
          replied = `KAY_DEC_REPLIES(dec_outcome, dec_opcode, dec_fault);
        end
        if (abort_valid && abort_slot == s && abort_alloc == a) aborted = 1;
        step(1);
      end
      if ($test$plusargs("trace"))
        $display("abort meets result: offset %0d, result taken %0d, abort taken %0d, outcome %s",
                 offset, result_cycle, abort_cycle, outcome_name(outcome));

      if (result_cycle < 0 || abort_cycle < 0 || outcome < 0) begin
        fail($sformatf("abort meets result: offset %0d, result or abort not taken", offset));
      end else if (result_cycle < abort_cycle) begin
        if (abort_cycle == result_cycle + 1) result_first = 1;
        if (outcome != `KAY_RSN_ACCEPTED || !replied || aborted)
          fail($sformatf(
               "abort meets result: result first (offset %0d), outcome %s, acknowledged %0d, aborted %0d",
               offset,
               outcome_name(
                   outcome
               ),
               replied,
               aborted
               ));
      end else begin
        if (result_cycle == abort_cycle + 1) abort_first = 1;
        if (outcome != `KAY_RSN_PROTOCOL || replied || !aborted)
          fail($sformatf(
               "abort meets result: abort first (offset %0d), outcome %s, acknowledged %0d, aborted %0d",
               offset,
               outcome_name(
                   outcome
               ),
               replied,
               aborted
               ));
      end

      // Either way the chunk completes once, on the members' resend after an
      // abort
      jobs[job].lane_hold = 0;
      wait_job(job, "abort meets result", 6000);
      wait_idle("abort meets result", 4000);
      if (jobs[job].results != 1 || jobs[job].aborts != ((abort_cycle < result_cycle) ? 1 : 0))
        fail($sformatf(
             "abort meets result: offset %0d, %0d results and %0d aborts",
             offset,
             jobs[job].results,
             jobs[job].aborts
             ));
      if (!model_chunk_done(8'(leaf), chunk))
        fail($sformatf("abort meets result: offset %0d, chunk %0d not done", offset, chunk));
    end
    eager = 0;
    if (!result_first) fail("abort meets result: result never taken one cycle before the abort");
    if (!abort_first) fail("abort meets result: abort never taken one cycle before the result");
  endtask

  // ==========================================================================
  // Slot pairs of exact chunks
  // ==========================================================================

  // One member of a chunk, with the exact bit set or clear whatever its group
  task automatic pair_send(input int group, input bit [15:0] chunk, input int rank, input bit exact,
                           input int outcome, input int slot);
    desc_t d = make_desc(group, chunk, rank, LANES);
    d.reduce      = exact ? `KAY_REDUCE_EXACT : `KAY_REDUCE_SUM;
    d.expect_slot = slot;
    send(d, outcome);
    wait_quiet("pairs");
  endtask

  task automatic wait_group_slots(input int group, input int slots, input string name);
    int limit = 4000;
    while (mgroup[group].slots != slots && limit > 0) begin
      step(1);
      limit--;
    end
    if (mgroup[group].slots != slots)
      fail($sformatf("%s: group %0d holds %0d slots, expected %0d", name, group,
                     mgroup[group].slots, slots));
  endtask

  task automatic wait_slot_free(input int slot, input string name);
    int limit = 4000;
    while (mslot[slot].in_use && limit > 0) begin
      step(1);
      limit--;
    end
    if (mslot[slot].in_use) fail($sformatf("%s: slot %0d not freed", name, slot));
  endtask

  // The last member of every chunk of the group still held
  task automatic pair_finish(input int group, input string name);
    for (int s = 0; s < SLOTS; s++) begin
      if (mslot[s].in_use && mslot[s].cam && mslot[s].group == group)
        pair_send(group, mslot[s].chunk, 1, mslot[s].pair, `KAY_RSN_ACCEPTED, ANY);
    end
    wait_group_slots(group, 0, name);
  endtask

  // Placement, preference and reuse with every slot taken and given back
  task automatic scenario_pair_slots();
    int flat = 60;
    int other = 61;
    int exact = 62;
    int taken;
    int single;
    load_group(flat, first_ranks(2), 16'd0, SLOTS, 100000);
    load_group(other, first_ranks(2), 16'd0, SLOTS, 100000);
    load_group(exact, first_ranks(2), 16'd0, SLOTS, 100000);
    host[exact].exact = 1'b1;

    // Every slot taken by ordinary chunks, each pair filled before the next
    for (int c = 0; c < SLOTS; c++) pair_send(flat, 16'(c), 0, 0, `KAY_RSN_ACCEPTED, ANY);
    if (model_free_slots() != 0) fail("pairs: slots left after the fill");
    pair_send(exact, 16'd0, 0, 1, `KAY_RSN_BUSY, ANY);

    // The pair of two ordinary chunks is the only free pair
    pair_send(flat, mslot[0].chunk, 1, 0, `KAY_RSN_ACCEPTED, ANY);
    pair_send(flat, mslot[1].chunk, 1, 0, `KAY_RSN_ACCEPTED, ANY);
    wait_slot_free(0, "pairs reuse");
    wait_slot_free(1, "pairs reuse");
    pair_send(exact, 16'd0, 0, 1, `KAY_RSN_ACCEPTED, 0);

    // Two single slots free and no pair: busy for an exact miss only
    pair_send(flat, mslot[2].chunk, 1, 0, `KAY_RSN_ACCEPTED, ANY);
    pair_send(flat, mslot[5].chunk, 1, 0, `KAY_RSN_ACCEPTED, ANY);
    wait_slot_free(2, "pairs singles");
    wait_slot_free(5, "pairs singles");
    pair_send(exact, 16'd1, 0, 1, `KAY_RSN_BUSY, ANY);
    pair_send(other, 16'd0, 0, 0, `KAY_RSN_ACCEPTED, ANY);
    taken = model_find(8'(other), 16'd0);
    single = (taken == 2) ? 5 : 2;

    // The freed pair waits while a half-used slot is free, then both halves
    // go to ordinary chunks
    pair_send(exact, 16'd0, 1, 1, `KAY_RSN_ACCEPTED, ANY);
    wait_slot_free(0, "pairs free");
    if (mslot[1].in_use) fail("pairs: odd slot kept after the exact chunk was freed");
    pair_send(other, 16'd1, 0, 0, `KAY_RSN_ACCEPTED, single);
    pair_send(other, 16'd2, 0, 0, `KAY_RSN_ACCEPTED, ANY);
    taken = model_find(8'(other), 16'd2);
    if (taken > 1) fail($sformatf("pairs: ordinary chunk took slot %0d, the free pair is 0", taken));
    pair_send(other, 16'd3, 0, 0, `KAY_RSN_ACCEPTED, taken ^ 1);

    pair_finish(flat, "pairs flat");
    pair_finish(other, "pairs other");
    wait_idle("pairs", 4000);
  endtask

  // Two slots of the quota per exact chunk, and the window's base beyond it
  task automatic scenario_pair_quota();
    int at_two = 63;
    int at_three = 64;
    int mixed = 65;
    int leaf = 66;
    int timed = 70;

    // Exact group at quota 2
    load_group(at_two, first_ranks(2), 16'd0, 2, 100000);
    host[at_two].exact = 1'b1;
    pair_send(at_two, 16'd0, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    pair_send(at_two, 16'd1, 0, 1, `KAY_RSN_BUSY, ANY);
    pair_finish(at_two, "quota 2");
    pair_send(at_two, 16'd1, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    pair_finish(at_two, "quota 2 again");

    // Exact group at quota 3: a second pair would make four
    load_group(at_three, first_ranks(2), 16'd0, 3, 100000);
    host[at_three].exact = 1'b1;
    pair_send(at_three, 16'd0, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    pair_send(at_three, 16'd1, 0, 1, `KAY_RSN_BUSY, ANY);
    pair_finish(at_three, "quota 3");
    pair_send(at_three, 16'd1, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    pair_finish(at_three, "quota 3 again");

    // Exact and ordinary chunks of one group at quota 2
    load_group(mixed, first_ranks(2), 16'd0, 2, 100000);
    pair_send(mixed, 16'd0, 0, 0, `KAY_RSN_ACCEPTED, ANY);
    pair_send(mixed, 16'd1, 0, 1, `KAY_RSN_BUSY, ANY);
    pair_send(mixed, 16'd2, 0, 0, `KAY_RSN_ACCEPTED, ANY);
    pair_send(mixed, 16'd1, 0, 1, `KAY_RSN_BUSY, ANY);
    pair_send(mixed, 16'd0, 1, 0, `KAY_RSN_ACCEPTED, ANY);
    wait_group_slots(mixed, 1, "mixed one");
    pair_send(mixed, 16'd1, 0, 1, `KAY_RSN_BUSY, ANY);
    pair_send(mixed, 16'd2, 1, 0, `KAY_RSN_ACCEPTED, ANY);
    wait_group_slots(mixed, 0, "mixed none");
    pair_send(mixed, 16'd1, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    pair_send(mixed, 16'd3, 0, 0, `KAY_RSN_BUSY, ANY);
    pair_finish(mixed, "mixed exact");
    pair_send(mixed, 16'd3, 0, 0, `KAY_RSN_ACCEPTED, ANY);
    pair_finish(mixed, "mixed");

    // The base chunk of an exact leaf group takes a pair beyond the quota
    load_tree_group(leaf, first_ranks(2), 16'd50, 2, `KAY_ROLE_LEAF, '0);
    host[leaf].exact = 1'b1;
    pair_send(leaf, 16'd51, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    pair_send(leaf, 16'd52, 0, 1, `KAY_RSN_BUSY, ANY);
    pair_send(leaf, 16'd50, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    pair_send(leaf, 16'd53, 0, 1, `KAY_RSN_BUSY, ANY);
    if (mgroup[leaf].slots != 4) fail("pair quota: base pair not counted");
    pair_finish(leaf, "pair base");

    // An exact chunk that times out is aborted and gives back both slots
    load_group(timed, first_ranks(2), 16'd0, 2, 150);
    host[timed].exact = 1'b1;
    pair_send(timed, 16'd0, 0, 1, `KAY_RSN_ACCEPTED, ANY);
    wait_group_slots(timed, 0, "pair timeout");
    wait_idle("pair quota", 4000);
  endtask

  // Misses decided back to back, the last free pair, and requests that name
  // a reserved odd slot
  task automatic scenario_pair_races();
    int first = 67;
    int second = 68;
    int flat = 69;
    int even;
    load_group(first, first_ranks(2), 16'd0, SLOTS, 100000);
    load_group(second, first_ranks(2), 16'd0, SLOTS, 100000);
    load_group(flat, first_ranks(2), 16'd0, SLOTS, 100000);
    host[first].exact  = 1'b1;
    host[second].exact = 1'b1;
    eager = 1;

    // Two exact misses of different groups, then an ordinary miss next to
    // each, in consecutive cycles
    send(make_desc(first, 16'd0, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(second, 16'd0, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("pairs back to back");
    send(make_desc(flat, 16'd0, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(first, 16'd1, 0, LANES), `KAY_RSN_ACCEPTED);
    send(make_desc(flat, 16'd1, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("pairs mixed back to back");
    if (model_find(8'(first), 16'd0) == model_find(8'(second), 16'd0))
      fail("pairs: two exact chunks on one pair");
    pair_finish(first, "pairs first");
    pair_finish(second, "pairs second");
    pair_finish(flat, "pairs flat");

    // One free pair left and two exact misses for it
    for (int c = 0; c < SLOTS - 2; c++) pair_send(flat, 16'(2 + c), 0, 0, `KAY_RSN_ACCEPTED, ANY);
    if (model_free_pairs() != 1) fail($sformatf("pairs: %0d free pairs", model_free_pairs()));
    send(make_desc(first, 16'd2, 0, LANES), ANY);
    send(make_desc(second, 16'd2, 0, LANES), ANY);
    wait_quiet("pairs last pair");
    if ((model_find(8'(first), 16'd2) >= 0) == (model_find(8'(second), 16'd2) >= 0))
      fail("pairs: the last free pair went to both misses or to none");

    // Requests that name the reserved odd slot are ignored
    even = model_find(8'(first), 16'd2);
    if (even < 0) even = model_find(8'(second), 16'd2);
    if (even >= 0) begin
      free_t f;
      f.due = cycle;
      f.slot = even + 1;
      f.alloc = mslot[even+1].alloc;
      f.completed = 1'b1;
      stale_free_queue.push_back(f);
      queue_forced_abort(even + 1, mslot[even+1].alloc);
      queue_phase(even + 1, mslot[even+1].alloc, ST_WAITING, 0);
      wait_quiet("pairs reserved");
      step(20);
      if (!mslot[even+1].in_use || !mslot[even].cam) fail("pairs: reserved slot given up");
    end

    // The pair given back and an ordinary and an exact miss for it
    pair_finish(first, "pairs last first");
    pair_finish(second, "pairs last second");
    send(make_desc(second, 16'd3, 0, LANES), ANY);
    send(make_desc(flat, 16'(SLOTS), 0, LANES), ANY);
    wait_quiet("pairs last race");
    eager = 0;
    pair_finish(first, "pairs end first");
    pair_finish(second, "pairs end second");
    pair_finish(flat, "pairs end flat");
    wait_idle("pair races", 6000);
  endtask


  // ==========================================================================
  // All-gather chunks and fault descriptors
  // ==========================================================================

  // The owner's contribution allocates and is the last member at once, and a
  // second copy is late. Quota, window and draining refusals are as for any
  // group.
  task automatic scenario_gather();
    int g = 40;
    int n = (MAX_MEMBERS < 4) ? MAX_MEMBERS : 4;
    int job;
    int held[$];
    int owner;
    bit [15:0] chunk;
    desc_t d;
    load_group(g, first_ranks(n), 16'd900, 2, 100000);
    host[g].coll = `KAY_COLL_GATHER;

    // One contribution per chunk, and copies while the slot is full and
    // after the chunk is done
    for (int c = 0; c < 2 * n; c++) begin
      chunk = 16'(900 + c);
      owner = owner_of(g, chunk);
      job = new_job(g, chunk, LANES + c);
      jobs[job].lane_hold = 1;
      job_send_all(job);
      d = make_desc(g, chunk, owner, LANES + c);
      d.expect_outcome = `KAY_RSN_LATE;
      send_at(member_port(g, owner), d, jobs[job].skew + 1);
      wait_quiet("gather copy on a full slot");
      jobs[job].lane_hold = 0;
      wait_job(job, "gather", 3000);
      wait_idle("gather", 3000);
      send(make_desc(g, chunk, owner, LANES + c), `KAY_RSN_LATE);
      wait_quiet("gather copy after the chunk");
    end

    // Two chunks held fill the quota, so a third is refused busy
    for (int c = 0; c < 2; c++) begin
      job = new_job(g, 16'(900 + 2 * n + c), LANES);
      jobs[job].lane_hold = 1;
      job_send_all(job);
      held.push_back(job);
    end
    wait_quiet("gather quota fill");
    chunk = 16'(900 + 2 * n + 2);
    send(make_desc(g, chunk, owner_of(g, chunk), LANES), `KAY_RSN_BUSY);
    chunk = 16'(900 + 2 * n + 64);
    send(make_desc(g, chunk, owner_of(g, chunk), LANES), `KAY_RSN_BUSY);
    wait_quiet("gather busy");

    // Teardown with the chunks held
    teardown_group(g);
    chunk = 16'(900 + 2 * n + 2);
    send(make_desc(g, chunk, owner_of(g, chunk), LANES), `KAY_RSN_DRAINING);
    d = fault_desc(g, chunk, LANES);
    send(d, d.fault);
    wait_quiet("gather draining");
    foreach (held[i]) jobs[held[i]].lane_hold = 0;
    foreach (held[i]) wait_job(held[i], "gather held", 3000);
    wait_idle("gather teardown", 3000);
  endtask

  // A fault descriptor is decided with its reason and changes nothing,
  // whatever the group, slot, quota and window
  task automatic scenario_faults();
    int g = 41;
    int a = 42;
    int n = (MAX_MEMBERS < 4) ? MAX_MEMBERS : 4;
    int port;
    int job;
    bit [15:0] chunk;
    desc_t d;
    desc_t f;
    load_group(g, first_ranks(n), 16'd2000, 2, 100000);
    host[g].coll = `KAY_COLL_GATHER;
    load_group(a, first_ranks(2), 16'd3000, 1, 100000);

    // Before the allocation, credited or not: the owner's next copy still
    // allocates
    for (int c = 0; c < 4; c++) begin
      chunk = 16'(2000 + c);
      f = fault_desc(g, chunk, LANES);
      f.credited = c[0];
      send(f, f.fault);
      wait_quiet("fault first");
      job = new_job(g, chunk, LANES);
      job_send_all(job);
      wait_job(job, "fault then contribution", 3000);
      wait_idle("fault then contribution", 3000);
    end

    // Between ordinary descriptors of one port, on a full slot, and with
    // the quota taken
    chunk = 16'd2010;
    port = member_port(g, owner_of(g, chunk));
    job = new_job(g, chunk, LANES);
    jobs[job].lane_hold = 1;
    d = make_desc(g, chunk, owner_of(g, chunk), LANES);
    d.job = job;
    d.expect_outcome = `KAY_RSN_ACCEPTED;
    port_queue[port].push_back(d);
    f = fault_desc(g, chunk, LANES);
    port_queue[port].push_back(f);
    d.expect_outcome = `KAY_RSN_LATE;
    d.job = -1;
    port_queue[port].push_back(d);
    port_queue[port].push_back(f);
    for (int c = 0; c < 4; c++) begin
      // Chunks on the same port as 2010, so that its queue mixes them
      chunk = 16'(2011 + c);
      if (member_port(g, owner_of(g, chunk)) != port) continue;
      d = make_desc(g, chunk, owner_of(g, chunk), LANES);
      d.expect_outcome = ANY;
      port_queue[port].push_back(fault_desc(g, chunk, LANES));
      port_queue[port].push_back(d);
    end
    wait_quiet("fault in port order");
    jobs[job].lane_hold = 0;
    wait_job(job, "fault in port order", 3000);
    wait_idle("fault in port order", 3000);

    // An accepting slot keeps its bitmap, so the member is still accepted
    send(make_desc(a, 16'd3000, 0, LANES), `KAY_RSN_ACCEPTED);
    wait_quiet("fault on accepting slot");
    f = make_desc(a, 16'd3000, 1, LANES);
    f.fault = `KAY_RSN_KEEP;
    send(f, `KAY_RSN_KEEP);
    wait_quiet("fault on accepting slot");
    // Quota of one taken, window end and unknown generation
    f = make_desc(a, 16'd3001, 0, LANES);
    f.fault = `KAY_RSN_ERRORED;
    send(f, `KAY_RSN_ERRORED);
    f = make_desc(a, 16'd3000 + 64, 0, LANES);
    f.fault = `KAY_RSN_LENGTH;
    send(f, `KAY_RSN_LENGTH);
    f = make_desc(a, 16'd3000, 1, LANES);
    f.generation = host[a].generation - 8'd1;
    f.fault = `KAY_RSN_ERRORED;
    send(f, `KAY_RSN_ERRORED);
    wait_quiet("fault refusals");
    send(make_desc(a, 16'd3000, 1, LANES), `KAY_RSN_ACCEPTED);
    wait_idle("fault on accepting slot", 3000);

    // A done chunk stays done
    f = make_desc(a, 16'd3000, 1, LANES);
    f.fault = `KAY_RSN_ERRORED;
    send(f, `KAY_RSN_ERRORED);
    send(make_desc(a, 16'd3000, 1, LANES), `KAY_RSN_LATE);
    wait_quiet("fault on a done chunk");
  endtask

  // ==========================================================================
  // Second tree
  // ==========================================================================

  task automatic set_parents(input int group, input int parent, input int parent2, input bit en);
    host[group].parent_port = 3'(parent);
    host[group].parent2_port = 3'(parent2);
    host[group].parent2_en = en;
  endtask

  // A child's partial on the link named, for a chunk before the window so
  // that it takes no slot
  function automatic void link_send(input int group, input bit [15:0] chunk, input int rank,
                                    input bit link, input bit [1:0] gen, input int delay);
    desc_t d = tree_desc(group, chunk, `KAY_OP_CONTRIB, rank, LANES);
    int port = member_port(group, rank);
    d.link = link;
    d.link_gen = gen;
    tree_send(d, link ? (port + 1) % PORTS : port, delay, ANY);
  endfunction

  // Port bits in decision order, acknowledgement routing and the held flag
  task automatic scenario_links();
    int root = 90;
    int inter = 91;
    int leaf = 92;
    int members = (MAX_MEMBERS < 4) ? MAX_MEMBERS : 4;
    int first = members - 2;
    int second = members - 1;
    bit [63:0] kids = 64'd3 << first;
    int parent = 0;
    int parent2 = PORTS - 1;
    int count = LANES;
    int job;
    int s;
    bit [3:0] a;
    bit [15:0] old_chunk = 16'd699;
    bit [15:0] old_inter = 16'd599;
    int gens[8] = '{0, 1, 0, 2, 3, 0, 3, 2};
    bit links[8] = '{1, 0, 1, 1, 1, 0, 1, 1};
    desc_t d;

    load_tree_group(root, first_ranks(members), 16'd700, 4, `KAY_ROLE_ROOT, kids);
    load_tree_group(inter, first_ranks(members), 16'd600, 4, `KAY_ROLE_INTER, kids);
    set_parents(inter, parent, parent2, 1'b1);
    load_tree_group(leaf, first_ranks(3), 16'd800, 4, `KAY_ROLE_LEAF, '0);
    set_parents(leaf, parent, parent2, 1'b1);

    // One child through every generation case, one partial at a time: to
    // the second port, back, a stale partial, a wrap and a stale one across it
    foreach (gens[i]) begin
      link_send(root, old_chunk, first, links[i], 2'(gens[i]), 0);
      wait_quiet("links one child");
    end

    // Acknowledgements and a member's partial leave the bits alone, and so
    // does a partial of the group's last generation
    d = tree_desc(root, old_chunk, `KAY_OP_ACK, second, 0);
    d.link = 1'b1;
    tree_send(d, parent2, 0, `KAY_RSN_LATE);
    d = tree_desc(root, old_chunk, `KAY_OP_CONTRIB, 0, count);
    d.link = 1'b1;
    d.link_gen = 2'd2;
    tree_send(d, member_port(root, 0), 0, `KAY_RSN_LATE);
    d = tree_desc(root, old_chunk, `KAY_OP_CONTRIB, second, count);
    d.generation = host[root].generation - 8'd1;
    d.link = 1'b1;
    tree_send(d, member_port(root, second), 0, `KAY_RSN_UNKNOWN);
    wait_quiet("links unchanged");

    // Partials of one group decided back to back and one cycle apart, from
    // both children and both links
    eager = 1;
    for (int round = 0; round < 200; round++) begin
      int group = random_below(2) ? root : inter;
      int rank = random_below(2) ? first : second;
      link_send(group, (group == root) ? old_chunk : old_inter, rank, random_below(2),
                2'(random_below(4)), random_below(3));
      if (random_below(4) == 0) step(1);
    end
    wait_quiet("links burst");
    eager = 0;

    // A reload clears the bits
    link_send(inter, old_inter, first, 1'b1, 2'd1, 0);
    wait_quiet("links before reload");
    teardown_group(inter);
    load_tree_group(inter, first_ranks(members), 16'd600, 4, `KAY_ROLE_INTER, kids);
    set_parents(inter, parent, parent2, 1'b1);
    link_send(inter, old_inter, first, 1'b1, 2'd0, 0);
    wait_quiet("links after reload");

    // Results by each parent port with each uplink current, and results
    // acknowledged again
    for (int uplink = 0; uplink < 2; uplink++) begin
      link_current[leaf] = uplink[0];
      tree_hold_chunk(leaf, 16'(800 + 2 * uplink), count, job, s, a);
      queue_phase(s, a, ST_WAITING, 0);
      wait_quiet("links waiting");
      d = tree_desc(leaf, 16'(800 + 2 * uplink), `KAY_OP_NACK_ABORT, 0, 0);
      d.held = 1'b1;
      tree_send(d, parent2, 0, `KAY_RSN_PARENT_NACK);
      wait_quiet("links held abort");
      tree_send(tree_desc(leaf, 16'(800 + 2 * uplink), `KAY_OP_RESULT, 0, count), parent2, 0,
                `KAY_RSN_ACCEPTED);
      wait_quiet("links result on the second port");
      tree_send(tree_desc(leaf, 16'(800 + 2 * uplink), `KAY_OP_RESULT, 0, count), parent, 0,
                `KAY_RSN_REACK);
      tree_send(tree_desc(leaf, 16'(800 + 2 * uplink), `KAY_OP_RESULT, 0, count), parent2, 1,
                `KAY_RSN_REACK);
      wait_quiet("links acknowledged again");
      tree_release(job, "links second port");

      tree_hold_chunk(leaf, 16'(801 + 2 * uplink), count, job, s, a);
      queue_phase(s, a, ST_WAITING, 0);
      wait_quiet("links waiting first");
      tree_send(tree_desc(leaf, 16'(801 + 2 * uplink), `KAY_OP_RESULT, 0, count), parent, 0,
                `KAY_RSN_ACCEPTED);
      wait_quiet("links result on the parent port");
      tree_release(job, "links parent port");
    end
    link_current[leaf] = 1'b0;
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    int rounds;
    rounds = 400;
    if ($value$plusargs("rounds=%d", rounds)) begin
    end
    for (int i = 0; i < CP_COUNT; i++) coverage[i] = 0;
    for (int p = 0; p < PORTS; p++) begin
      lane_stall[p] = 0;
      port_busy[p]  = 0;
    end
    for (int g = 0; g < 256; g++) begin
      host[g] = '{default: 0};
      mgroup[g] = '{default: 0};
      ctl_done_count[g] = 0;
      freed_count[g] = 0;
      mbits[g] = '0;
      mgens[g] = '0;
      last_pbit_cycle[g] = -10;
    end
    for (int s = 0; s < SLOTS; s++) begin
      mslot[s] = '{default: 0};
      track[s] = '{default: 0};
      bank_alloc[s] = 0;
    end

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    step(2);

    // Single scenarios
    if ($test$plusargs("abort_meets_last")) begin
      scenario_abort_meets_last();
      step(20);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
    if ($test$plusargs("abort_meets_result")) begin
      scenario_abort_meets_result();
      step(20);
      check_covered(CP_FORCED_WAITING, "forced abort of a waiting slot");
      check_covered(CP_FORCED_HOLDING, "forced abort of a holding slot dropped");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    scenario_rules();
    scenario_window();
    scenario_wrap();
    scenario_slots();
    scenario_teardown();
    scenario_abort();
    scenario_same_cycle();
    scenario_after_abort();
    scenario_poison();
    scenario_stale();
    scenario_stress(rounds);
    scenario_tree();
    scenario_abort_meets_result();
    scenario_tree_quota();
    scenario_tree_random(rounds / 4);
    scenario_reset();
    scenario_abort_order();
    scenario_pair_slots();
    scenario_pair_quota();
    scenario_pair_races();
    scenario_gather();
    scenario_faults();
    scenario_links();
    step(20);

    // Every planned case must have happened
    for (int rule = 1; rule <= 10; rule++) begin
      if (coverage[CP_RULE+rule] == 0) fail($sformatf("decision row %0d never taken", rule));
    end
    if (coverage[CP_RULE+0] == 0) fail("no chunk became full");
    check_covered(CP_LATE_BEFORE, "late previous the base");
    check_covered(CP_LATE_DONE, "late on a done bit");
    check_covered(CP_BUSY_WINDOW, "busy beyond the window");
    check_covered(CP_BUSY_QUOTA, "busy at quota");
    check_covered(CP_BUSY_SLOTS, "busy with no free slot");
    check_covered(CP_BASE_ADVANCE, "base advance");
    check_covered(CP_BASE_WRAP, "base wrap");
    check_covered(CP_FREED_DRAIN, "group freed by its last slot");
    check_covered(CP_FREED_TEARDOWN, "group freed at teardown");
    check_covered(CP_STALE_FREE, "stale free");
    check_covered(CP_STALE_ABORT, "stale abort request");
    check_covered(CP_IGNORED_FULL, "abort request on a full slot");
    check_covered(CP_TIMEOUT_ABORT, "timeout abort");
    check_covered(CP_POISON_ABORT, "poison abort");
    check_covered(CP_RETRY_ALLOC, "retry allocating again");
    check_covered(CP_REUSED_SLOT, "slot reused with a new allocation number");
    check_covered(CP_SAME_CYCLE, "timeout in the cycle of the last member");
    check_covered(CP_STALE_ROW, "stale row event");
    check_covered(CP_STALE_POISON, "stale poison event");
    check_covered(CP_ABORT_IN_LANES, "abort with packets in the lanes");
    check_covered(CP_ALL_PORTS, "descriptors on every port");
    check_covered(CP_STRESS_FREE, "frees under full descriptor load");
    check_covered(CP_STRESS_TIMEOUT, "timeouts under full descriptor load");
    check_covered(CP_ONE_MEMBER, "full at allocation");
    check_covered(CP_SATURATED, "saturated flag");
    check_covered(CP_ROOT_PROTOCOL, "result or NACK for a root group");
    check_covered(CP_RESULT_ACCEPT, "result accepted into a waiting slot");
    check_covered(CP_REACK_HELD, "result on a holding or retained slot");
    check_covered(CP_REACK_MISS, "result that misses a done chunk");
    check_covered(CP_REACK_BEFORE, "result that misses before the base");
    check_covered(CP_ORPHAN_WINDOW, "result that misses a chunk not done");
    check_covered(CP_ORPHAN_BEYOND, "result that misses beyond the window");
    check_covered(CP_RESULT_PROTOCOL, "result on a full slot");
    check_covered(CP_PARENT_NACK, "parent NACK on a waiting slot");
    check_covered(CP_NACK_LATE, "parent NACK on another slot");
    check_covered(CP_ACK_ACCEPT, "acknowledgement on a retained slot");
    check_covered(CP_ACK_LATE, "acknowledgement on another slot");
    check_covered(CP_REPLAY, "child contribution on a retained slot");
    check_covered(CP_TREE_RETAINED_LATE, "member contribution on a retained slot");
    check_covered(CP_BEYOND_QUOTA, "base chunk beyond the quota");
    check_covered(CP_PHASE_APPLIED, "phase applied");
    check_covered(CP_PHASE_STALE, "stale phase ignored");
    check_covered(CP_FORCED_WAITING, "forced abort of a waiting slot");
    check_covered(CP_FORCED_HOLDING, "forced abort of a holding slot dropped");
    check_covered(CP_RESULT_AFTER_ACCEPT, "result one cycle after an accepted result");
    check_covered(CP_PHASE_FIRST_CYCLE, "decision in the first cycle a phase is seen");
    check_covered(CP_PHASE_LAST_MISS, "decision in the last cycle before a phase is seen");
    check_covered(CP_BASE_NO_SLOT, "base chunk of a tree group with no free slot");
    check_covered(CP_PAIR_ALLOC, "exact chunk on a pair");
    check_covered(CP_PAIR_WITH_HALF, "exact chunk on a pair while a half-used slot is free");
    check_covered(CP_HALF_PREFERRED, "ordinary chunk on a half-used slot while a pair is free");
    check_covered(CP_PAIR_SLOT_TAKEN, "ordinary chunk on a free pair with no half-used slot");
    check_covered(CP_BUSY_PAIR_SLOTS, "exact miss busy with single slots free");
    check_covered(CP_BUSY_PAIR_QUOTA, "exact miss busy with one slot of the quota left");
    check_covered(CP_PAIR_BEYOND_QUOTA, "base chunk's pair beyond the quota");
    check_covered(CP_PAIR_FREED, "exact chunk freeing both slots");
    check_covered(CP_PAIR_REUSED, "exact chunk on a pair last held by two ordinary chunks");
    check_covered(CP_HALF_OF_PAIR, "ordinary chunk on half of a freed pair");
    check_covered(CP_RESERVED_IGNORED, "request naming a reserved odd slot");
    check_covered(CP_PAIR_ABORT, "exact chunk aborted");
    check_covered(CP_FAULT, "fault descriptor");
    check_covered(CP_FAULT_ON_SLOT, "fault descriptor on a chunk with a slot");
    check_covered(CP_FAULT_UNCREDITED, "fault descriptor without a credit");
    check_covered(CP_FAULT_IN_ORDER, "fault decided between ordinary decisions of its port");
    check_covered(CP_GATHER_FULL, "all-gather chunk full at allocation");
    check_covered(CP_GATHER_LATE, "all-gather copy late");
    check_covered(CP_GATHER_BUSY, "all-gather chunk refused busy");
    check_covered(CP_LINK_TO_ALT, "port bit moved to the second port");
    check_covered(CP_LINK_BACK, "port bit moved back to the first port");
    check_covered(CP_LINK_STALE, "partial one generation behind left the bit");
    check_covered(CP_LINK_WRAP, "link generation wrap");
    check_covered(CP_LINK_NEXT, "port bits of one group written in consecutive cycles");
    check_covered(CP_LINK_AFTER_NEXT, "port bits of one group written two cycles apart");
    check_covered(CP_LINK_UNKNOWN, "child partial of an old generation left the bits");
    check_covered(CP_ACK_MOVED, "result acknowledged on the current uplink only");
    check_covered(CP_ACK_CURRENT, "result on the current uplink");
    check_covered(CP_ACK_BOTH, "acknowledgement sent again on both parent ports");
    check_covered(CP_ABORT_RANKS, "abort handing on accepted ranks");

    $display("decisions %0d, rows %0d..%0d taken %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             decisions, 1, 10, coverage[1], coverage[2], coverage[3], coverage[4], coverage[5],
             coverage[6], coverage[7], coverage[8], coverage[9], coverage[10]);
    $display(
        "timeouts %0d, poison aborts %0d, stale frees %0d, stale aborts %0d, all-port cycles %0d",
        coverage[CP_TIMEOUT_ABORT], coverage[CP_POISON_ABORT], coverage[CP_STALE_FREE],
        coverage[CP_STALE_ABORT], coverage[CP_ALL_PORTS]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  function automatic void check_covered(input int point, input string name);
    if (coverage[point] == 0) fail($sformatf("case not reached: %s", name));
  endfunction

  // Hang guard
  initial begin
    int limit;
    limit = 2000000;
    if ($value$plusargs("max_cycles=%d", limit)) begin
    end
    wait (cycle >= limit);
    $display("TEST FAILED: no end after %0d cycles", limit);
    $finish;
  end

endmodule
