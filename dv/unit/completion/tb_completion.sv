// ============================================================================
// tb_completion.sv
// Completion unit: tree exchanges, frees, events and abort bursts
// ============================================================================

`include "kay_defs.vh"

module tb_completion #(
    parameter int PORTS = 2,
    parameter int LANES = 32,
    parameter int SLOTS = 8,
    parameter int MAX_MEMBERS = 8
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int MM = MAX_MEMBERS;
  localparam int BANK_DRAIN = 12;
  localparam int MAX_REPORTS = 30;

  // Tracker model: cycles from taking an abort request to its abort event
  localparam int TRACKER_LAT = 4;

  // Worst tracker service of one abort request: seen one cycle after it is
  // offered, PORTS descriptors of the same chunk first, then a free and a
  // control request, each after a descriptor
  localparam int ABORT_SERVICE = PORTS + 7;

  // Reaction margin of the unit after an event: input register, state,
  // pick, record read and output register, plus a busy replicator
  localparam int MARGIN = 12;

  // Tree timers are checked once per scan of SLOTS cycles
  localparam int SCAN = SLOTS;

  localparam int CYCLE_LIMIT = 400000;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                         alloc_valid;
  logic [      `KAY_SLOT_W-1:0] alloc_slot = '0;
  logic [     `KAY_ALLOC_W-1:0] alloc_alloc = '0;
  logic [     `KAY_GROUP_W-1:0] alloc_group = '0;
  logic [     `KAY_CHUNK_W-1:0] alloc_chunk = '0;
  logic [     `KAY_COUNT_W-1:0] alloc_count = '0;
  logic [   `KAY_TIMEOUT_W-1:0] alloc_timeout = '0;
  logic [       `KAY_FMT_W-1:0] alloc_out_fmt = '0;
  logic [     `KAY_SCALE_W-1:0] alloc_out_scale = '0;
  logic                         alloc_sat_policy = 1'b0;
  logic [                  1:0] alloc_role = '0;
  logic [               MM-1:0] alloc_children = '0;
  logic [   `KAY_TIMEOUT_W-1:0] alloc_ptimeout = '0;
  logic [     `KAY_RETRY_W-1:0] alloc_retry_limit = '0;
  logic [     `KAY_DELAY_W-1:0] alloc_retry_delay = '0;
  logic [      `KAY_RANK_W-1:0] alloc_owner = '0;
  logic                         full_valid;
  logic [      `KAY_SLOT_W-1:0] full_slot = '0;
  logic [     `KAY_ALLOC_W-1:0] full_alloc = '0;
  logic                         abort_valid = 1'b0;
  logic [      `KAY_SLOT_W-1:0] abort_slot = '0;
  logic [     `KAY_ALLOC_W-1:0] abort_alloc = '0;
  logic                         dec_valid;
  logic [    `KAY_REASON_W-1:0] dec_outcome = '0;
  logic [                  3:0] dec_opcode = '0;
  logic [      `KAY_SLOT_W-1:0] dec_slot = '0;
  logic [     `KAY_ALLOC_W-1:0] dec_alloc = '0;
  logic [      `KAY_RANK_W-1:0] dec_rank = '0;
  logic                         dec_ecc_flag = 1'b0;
  logic [            PORTS-1:0] retire_valid = '0;
  logic [PORTS*`KAY_SLOT_W-1:0] retire_slot = '0;
  logic [            PORTS-1:0] row_valid;
  logic [PORTS*`KAY_SLOT_W-1:0] row_slot = '0;
  logic [PORTS*`KAY_ALLOC_W-1:0] row_alloc = '0;
  logic [ PORTS*`KAY_ROW_W-1:0] row_index = '0;
  logic [            PORTS-1:0] row_saturated = '0;
  logic [            PORTS-1:0] row_range = '0;
  logic [            PORTS-1:0] poison_valid;
  logic [PORTS*`KAY_SLOT_W-1:0] poison_slot = '0;
  logic [PORTS*`KAY_ALLOC_W-1:0] poison_alloc = '0;
  logic                         abreq_ready;
  logic                         rep_ready = 1'b1;
  logic                         copied_valid = 1'b0;
  logic [      `KAY_SLOT_W-1:0] copied_slot = '0;
  logic                         copied_ecc = 1'b0;
  logic                         copied_seq = 1'b0;
  logic [            SLOTS-1:0] partial_owed = '0;
  logic                         free_ready = 1'b1;
  logic [                  2:0] alloc_parent_port = '0;
  logic [                  2:0] alloc_parent2_port = '0;
  logic                         alloc_parent2_en = 1'b0;
  logic [               MM-1:0] abort_ranks = '0;
  logic                         dec_held = 1'b0;
  logic                         link_valid;
  logic [     `KAY_GROUP_W-1:0] link_group = '0;
  logic                         link_load = 1'b0;
  logic                         link_value = 1'b0;

  wire                          abreq_valid;
  wire  [      `KAY_SLOT_W-1:0] abreq_slot;
  wire  [     `KAY_ALLOC_W-1:0] abreq_alloc;
  wire                          abreq_force;
  wire                          rep_valid;
  wire  [      `KAY_SLOT_W-1:0] rep_slot;
  wire  [     `KAY_ALLOC_W-1:0] rep_alloc;
  wire  [      `KAY_WORK_W-1:0] rep_kind;
  wire  [     `KAY_GROUP_W-1:0] rep_group;
  wire  [     `KAY_CHUNK_W-1:0] rep_chunk;
  wire  [     `KAY_COUNT_W-1:0] rep_count;
  wire  [       `KAY_FMT_W-1:0] rep_out_fmt;
  wire  [     `KAY_SCALE_W-1:0] rep_out_scale;
  wire                          rep_sat_policy;
  wire  [                  7:0] rep_flags;
  wire  [               MM-1:0] rep_members;
  wire  [      `KAY_RANK_W-1:0] rep_owner;
  wire                          phase_valid;
  wire  [      `KAY_SLOT_W-1:0] phase_slot;
  wire  [     `KAY_ALLOC_W-1:0] phase_alloc;
  wire  [                  1:0] phase_state;
  wire                          free_valid;
  wire  [      `KAY_SLOT_W-1:0] free_slot;
  wire  [     `KAY_ALLOC_W-1:0] free_alloc;
  wire                          free_completed;
  wire                          gev_valid;
  wire  [     `KAY_GROUP_W-1:0] gev_group;
  wire  [     `KAY_CHUNK_W-1:0] gev_chunk;
  wire                          gev_completed;
  wire                          gev_aborted;
  wire                          gev_saturated;
  wire                          gev_range;
  wire                          gev_ecc;
  wire                          gev_tree_error;
  wire                          rep_link;
  wire  [  `KAY_LINK_GEN_W-1:0] rep_link_gen;
  wire  [               MM-1:0] rep_ranks;
  wire                          rep_seq;
  wire  [            SLOTS-1:0] partial_void;
  wire  [                255:0] link_current;
  wire  [                511:0] link_gen;
  wire                          tog_valid;
  wire  [     `KAY_GROUP_W-1:0] tog_group;
  wire  [                  2:0] tog_port;

  kay_completion #(
      .PORTS      (PORTS),
      .LANES      (LANES),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) dut (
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
      .alloc_role       (alloc_role),
      .alloc_children   (alloc_children),
      .alloc_ptimeout   (alloc_ptimeout),
      .alloc_retry_limit(alloc_retry_limit),
      .alloc_retry_delay(alloc_retry_delay),
      .alloc_owner      (alloc_owner),
      .alloc_parent_port (alloc_parent_port),
      .alloc_parent2_port(alloc_parent2_port),
      .alloc_parent2_en (alloc_parent2_en),
      .full_valid       (full_valid),
      .full_slot        (full_slot),
      .full_alloc       (full_alloc),
      .abort_valid      (abort_valid),
      .abort_slot       (abort_slot),
      .abort_alloc      (abort_alloc),
      .abort_ranks      (abort_ranks),
      .dec_valid        (dec_valid),
      .dec_outcome      (dec_outcome),
      .dec_opcode       (dec_opcode),
      .dec_slot         (dec_slot),
      .dec_alloc        (dec_alloc),
      .dec_rank         (dec_rank),
      .dec_ecc_flag     (dec_ecc_flag),
      .dec_held         (dec_held),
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
      .abreq_valid      (abreq_valid),
      .abreq_ready      (abreq_ready),
      .abreq_slot       (abreq_slot),
      .abreq_alloc      (abreq_alloc),
      .abreq_force      (abreq_force),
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
      .rep_link         (rep_link),
      .rep_link_gen     (rep_link_gen),
      .rep_ranks        (rep_ranks),
      .rep_seq          (rep_seq),
      .copied_valid     (copied_valid),
      .copied_slot      (copied_slot),
      .copied_ecc       (copied_ecc),
      .copied_seq       (copied_seq),
      .partial_void     (partial_void),
      .partial_owed     (partial_owed),
      .phase_valid      (phase_valid),
      .phase_slot       (phase_slot),
      .phase_alloc      (phase_alloc),
      .phase_state      (phase_state),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free_slot        (free_slot),
      .free_alloc       (free_alloc),
      .free_completed   (free_completed),
      .gev_valid        (gev_valid),
      .gev_group        (gev_group),
      .gev_chunk        (gev_chunk),
      .gev_completed    (gev_completed),
      .gev_aborted      (gev_aborted),
      .gev_saturated    (gev_saturated),
      .gev_range        (gev_range),
      .gev_ecc          (gev_ecc),
      .gev_tree_error   (gev_tree_error),
      .link_valid       (link_valid),
      .link_group       (link_group),
      .link_load        (link_load),
      .link_value       (link_value),
      .link_current     (link_current),
      .link_gen         (link_gen),
      .tog_valid        (tog_valid),
      .tog_group        (tog_group),
      .tog_port         (tog_port)
  );

  // ==========================================================================
  // Reporting
  // ==========================================================================

  int cycle = 0;
  int errors = 0;
  string test_name = "";

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("cycle %0d %s: %s", cycle, test_name, text);
  endfunction

  // ==========================================================================
  // Logs of the unit's outputs
  // ==========================================================================

  typedef struct {
    int cycle;
    int slot;
    int alloc;
    int kind;
    int group;
    int chunk;
    int count;
    bit [7:0] flags;
    bit [MM-1:0] members;
    int owner;
    int phase;
    bit link;
    int link_gen;
    bit [MM-1:0] ranks;
    bit seq;
    bit owed;
  } request_t;

  typedef struct {
    int cycle;
    int slot;
    int alloc;
    bit completed;
  } free_t;

  typedef struct {
    int cycle;
    int group;
    int chunk;
    bit completed;
    bit aborted;
    bit saturated;
    bit range;
    bit ecc;
    bit tree_error;
  } event_t;

  typedef struct {
    int cycle;
    int offered_at;
    int slot;
    int alloc;
    bit force_abort;
    bit [MM-1:0] ranks;
  } abreq_t;

  request_t requests[$];
  free_t frees[$];
  event_t events[$];
  abreq_t abreqs[$];

  // Replicator model: copies taken after a delay, one report per cycle. A
  // request handed while a voided partial of its slot is still at the
  // replicator passes it. At the later request's stage, STAGE cycles after
  // its take, the copies the partial still owes move aside: they are taken
  // without a report, and partial_owed is set until then. A report of the
  // partial granted in or before the stage goes out alone with its own seq.
  // Copies of partials wait while the uplink is held, those of other
  // requests while copies_held is set.
  localparam int STAGE = 2;

  // Cycles from the owed copies' last take to the free of a ready tracker:
  // the unit's input register, the pick and the free register
  localparam int FREE_LAG = 4;

  typedef struct {
    int due;
    int slot;
    bit ecc;
    bit seq;
    bit partial;
    bit owed;
  } copy_t;

  copy_t copies[$];
  bit outstanding[SLOTS];
  bit last_partial[SLOTS];
  bit last_seq[SLOTS];
  int stage_at[SLOTS];
  int passes = 0;
  int rep_low = 0;
  int free_low = 0;
  bit copy_ecc_next[SLOTS];
  int copy_delay_min = 3;
  int copy_delay_max = 12;
  int owed_delay_extra = 0;
  int rep_ready_percent = 100;
  int free_ready_percent = 100;
  bit copies_held = 1'b0;
  bit uplink_held = 1'b0;
  bit alone_at_stage = 1'b0;

  initial foreach (stage_at[s]) stage_at[s] = -1;

  function automatic bit copy_held(copy_t c);
    return c.partial ? uplink_held : copies_held;
  endfunction

  always @(posedge clk) begin
    bit reported;
    if (rst_n && rep_valid && rep_ready) begin
      request_t r;
      copy_t c;
      r.cycle = cycle;
      r.slot = rep_slot;
      r.alloc = rep_alloc;
      r.kind = rep_kind;
      r.group = rep_group;
      r.chunk = rep_chunk;
      r.count = rep_count;
      r.flags = rep_flags;
      r.members = rep_members;
      r.owner = rep_owner;
      r.phase = phase_valid ? phase_state : 0;
      r.link = rep_link;
      r.link_gen = rep_link_gen;
      r.ranks = rep_ranks;
      r.seq = rep_seq;
      r.owed = partial_owed[rep_slot];
      requests.push_back(r);
      if (rep_seq == last_seq[rep_slot])
        fail($sformatf("slot %0d request with the seq %0d of the one before", rep_slot, rep_seq));
      c.due = cycle + $urandom_range(copy_delay_max, copy_delay_min);
      c.slot = rep_slot;
      c.ecc = copy_ecc_next[rep_slot];
      c.seq = rep_seq;
      c.partial = (rep_kind == `KAY_WORK_PARTIAL);
      c.owed = 1'b0;
      copy_ecc_next[rep_slot] = 1'b0;
      if (outstanding[rep_slot]) begin
        if (!last_partial[rep_slot] || !partial_void[rep_slot] || rep_kind == `KAY_WORK_PARTIAL)
          fail($sformatf("slot %0d request while its copies are taken", rep_slot));
        stage_at[rep_slot] = cycle + STAGE;
        if (c.due <= stage_at[rep_slot]) c.due = stage_at[rep_slot] + 1;
        passes++;
      end
      copies.push_back(c);
      outstanding[rep_slot] = 1'b1;
      last_partial[rep_slot] = c.partial;
      last_seq[rep_slot] = rep_seq;
    end
    if (rst_n && phase_valid && !(rep_valid && rep_ready && phase_slot == rep_slot &&
        phase_alloc == rep_alloc))
      fail("phase change without the hand-off of its slot");

    copied_valid <= 1'b0;
    if (!rst_n) copies.delete();
    reported = 1'b0;
    if (rst_n) begin
      for (int i = 0; i < copies.size(); i++) begin
        if (copies[i].due <= cycle && !copy_held(copies[i]) && !copies[i].owed) begin
          copied_valid <= 1'b1;
          copied_slot  <= copies[i].slot[`KAY_SLOT_W-1:0];
          copied_ecc   <= copies[i].ecc;
          copied_seq   <= copies[i].seq;
          if (copies[i].seq == last_seq[copies[i].slot]) outstanding[copies[i].slot] = 1'b0;
          copies.delete(i);
          reported = 1'b1;
          break;
        end
      end

      // Stage of a request that passed a voided partial. The error of a
      // copy set aside never reaches the report.
      for (int i = 0; i < copies.size(); i++) begin
        automatic int s = copies[i].slot;
        if (stage_at[s] == cycle && copies[i].partial && !copies[i].owed &&
            copies[i].seq != last_seq[s]) begin
          if (alone_at_stage && !reported) begin
            copied_valid <= 1'b1;
            copied_slot  <= s[`KAY_SLOT_W-1:0];
            copied_ecc   <= copies[i].ecc;
            copied_seq   <= copies[i].seq;
            copies.delete(i);
            reported = 1'b1;
            break;
          end
          copies[i].owed = 1'b1;
          copies[i].ecc  = 1'b0;
          copies[i].due += $urandom_range(owed_delay_extra);
        end
      end

      // Copies set aside are taken without a report
      copies = copies.find(x) with (!(x.owed && x.due <= cycle && !uplink_held));
    end
    for (int s = 0; s < SLOTS; s++) begin
      automatic bit owed = 1'b0;
      foreach (copies[i]) if (copies[i].slot == s && copies[i].owed) owed = 1'b1;
      partial_owed[s] <= rst_n && owed;
    end

    // The replicator holds rep_ready low for at most two cycles in a row
    if (rep_low < 2 && $urandom_range(99) >= rep_ready_percent) begin
      rep_ready <= 1'b0;
      rep_low++;
    end else begin
      rep_ready <= 1'b1;
      rep_low = 0;
    end
    // The tracker holds free_ready low for at most four cycles in a row
    if (free_low < 4 && $urandom_range(99) >= free_ready_percent) begin
      free_ready <= 1'b0;
      free_low++;
    end else begin
      free_ready <= 1'b1;
      free_low = 0;
    end
  end

  // Group and chunk of each slot's allocation, and whether its event left
  int slot_group[SLOTS];
  int slot_chunk[SLOTS];
  bit event_left[SLOTS];

  always @(posedge clk) begin
    if (alloc_valid) begin
      slot_group[alloc_slot] = alloc_group;
      slot_chunk[alloc_slot] = alloc_chunk;
      event_left[alloc_slot] = 1'b0;
    end
    if (rst_n && gev_valid) begin
      for (int s = 0; s < SLOTS; s++)
        if (slot_group[s] == gev_group && slot_chunk[s] == gev_chunk) event_left[s] = 1'b1;
    end
    if (rst_n && free_valid && free_ready) begin
      free_t f;
      f.cycle = cycle;
      f.slot = free_slot;
      f.alloc = free_alloc;
      f.completed = free_completed;
      frees.push_back(f);
      if (outstanding[free_slot]) fail($sformatf("slot %0d freed before its copies", free_slot));
      if (partial_owed[free_slot])
        fail($sformatf("slot %0d freed while its voided partial owes copies", free_slot));
      if (!event_left[free_slot])
        fail($sformatf("slot %0d freed before its group event", free_slot));
    end
    if (rst_n && gev_valid) begin
      event_t e;
      e.cycle = cycle;
      e.group = gev_group;
      e.chunk = gev_chunk;
      e.completed = gev_completed;
      e.aborted = gev_aborted;
      e.saturated = gev_saturated;
      e.range = gev_range;
      e.ecc = gev_ecc;
      e.tree_error = gev_tree_error;
      events.push_back(e);
    end
  end

  // Uplink toggles
  typedef struct {
    int cycle;
    int group;
    int port;
  } toggle_t;

  toggle_t toggles[$];

  always @(posedge clk) begin
    if (rst_n && tog_valid) begin
      toggle_t t;
      t.cycle = cycle;
      t.group = tog_group;
      t.port  = tog_port;
      toggles.push_back(t);
    end
  end

  // Cycles of each slot's last allocation, last accepted parent's result and
  // last rise of partial_void. The bit rises only in the cycle after a
  // result, and is clear from the second cycle after an allocation until the
  // next result.
  int alloc_at[SLOTS];
  int result_at[SLOTS];
  int void_at[SLOTS];
  bit void_previous[SLOTS];

  initial begin
    foreach (alloc_at[s]) begin
      alloc_at[s]  = -1;
      result_at[s] = -1;
      void_at[s]   = -1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (alloc_valid) alloc_at[alloc_slot] = cycle;
      if (dec_valid && dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode == `KAY_OP_RESULT)
        result_at[dec_slot] = cycle;
      for (int s = 0; s < SLOTS; s++) begin
        if (partial_void[s] && !void_previous[s]) begin
          void_at[s] = cycle;
          if (result_at[s] != cycle - 1)
            fail($sformatf("slot %0d: partial_void rose %0d cycles after the parent's result", s,
                           cycle - result_at[s]));
        end
        if (partial_void[s] && alloc_at[s] >= 0 && cycle >= alloc_at[s] + 2 &&
            result_at[s] < alloc_at[s])
          fail($sformatf("slot %0d: partial_void kept after the allocation", s));
      end
    end
    for (int s = 0; s < SLOTS; s++) void_previous[s] = rst_n && partial_void[s];
  end

  // ==========================================================================
  // Tracker model for abort requests
  // ==========================================================================
  // A request is taken after it has been offered for abort_wait cycles, and
  // the abort lands TRACKER_LAT cycles later. A forced abort that finds the
  // parent's result of its allocation already accepted is dropped, and so
  // never lands.

  int abort_wait = 1;
  bit [MM-1:0] ranks_landed[SLOTS];
  int offered = 0;
  abreq_t landing[$];

  // Allocation of each slot whose parent's result was accepted, and of each
  // slot's last landed abort, or -1
  int result_alloc[SLOTS];
  int landed_alloc[SLOTS];
  int aborts_dropped = 0;

  initial begin
    foreach (result_alloc[s]) begin
      result_alloc[s] = -1;
      landed_alloc[s] = -1;
    end
  end

  assign abreq_ready = rst_n && abreq_valid && (offered >= abort_wait);

  always @(posedge clk) begin
    offered <= (abreq_valid && !abreq_ready) ? offered + 1 : 0;
    if (rst_n && abreq_valid && abreq_ready) begin
      abreq_t a;
      a.cycle = cycle;
      a.offered_at = cycle - offered;
      a.slot = abreq_slot;
      a.alloc = abreq_alloc;
      a.force_abort = abreq_force;
      a.ranks = MM'({$urandom, $urandom});
      abreqs.push_back(a);
      a.cycle = cycle + TRACKER_LAT;
      landing.push_back(a);
    end
    abort_valid <= 1'b0;
    if (!rst_n) landing.delete();
    if (landing.size() != 0 && landing[0].cycle <= cycle + 1) begin
      if (landing[0].force_abort && result_alloc[landing[0].slot] == landing[0].alloc) begin
        aborts_dropped++;
      end else begin
        abort_valid <= 1'b1;
        abort_slot  <= landing[0].slot[`KAY_SLOT_W-1:0];
        abort_alloc <= landing[0].alloc[`KAY_ALLOC_W-1:0];
        abort_ranks <= landing[0].ranks;
        ranks_landed[landing[0].slot] = landing[0].ranks;
        landed_alloc[landing[0].slot] = landing[0].alloc;
      end
      void'(landing.pop_front());
    end
  end

  // ==========================================================================
  // Lane model: every accepted packet retires a few cycles later
  // ==========================================================================

  int retire_due[$];
  int retire_at_slot[$];

  always @(posedge clk) begin
    logic [PORTS-1:0] valid;
    logic [PORTS*`KAY_SLOT_W-1:0] slots;
    valid = '0;
    slots = '0;
    if (!rst_n) begin
      retire_due.delete();
      retire_at_slot.delete();
    end
    for (int i = 0; i < retire_due.size(); i++) begin
      if (retire_due[i] <= cycle + 1) begin
        for (int p = 0; p < PORTS; p++) begin
          if (!valid[p]) begin
            valid[p] = 1'b1;
            slots[p*`KAY_SLOT_W+:`KAY_SLOT_W] = retire_at_slot[i][`KAY_SLOT_W-1:0];
            retire_due[i] = -1;
            break;
          end
        end
      end
    end
    for (int i = retire_due.size() - 1; i >= 0; i--) begin
      if (retire_due[i] < 0) begin
        retire_due.delete(i);
        retire_at_slot.delete(i);
      end
    end
    retire_valid <= valid;
    retire_slot  <= slots;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int next_alloc[SLOTS];

  // Range reported by the row events of each slot's allocation
  bit slot_range[SLOTS];

  typedef struct {
    int slot;
    int alloc;
    int group;
    int chunk;
    int rows;
    int role;
    bit [MM-1:0] children;
    int timeout;
    int ptimeout;
    int limit;
    int delay;
    int owner;
    bit dual;
    int parent;
    int parent2;
  } chunk_t;

  function automatic chunk_t make_chunk(int slot, int role, bit [MM-1:0] children, int timeout,
                                        int ptimeout, int limit, int delay);
    chunk_t c;
    c.slot = slot;
    c.alloc = next_alloc[slot];
    next_alloc[slot] = (next_alloc[slot] + 1) % (1 << `KAY_ALLOC_W);
    c.group = $urandom_range(255);
    c.chunk = $urandom_range(65535);
    c.rows = $urandom_range(16, 1);
    c.role = role;
    c.children = children;
    c.timeout = timeout;
    c.ptimeout = ptimeout;
    c.limit = limit;
    c.delay = delay;
    c.owner = c.chunk % MM;
    c.dual = 1'b0;
    c.parent = $urandom_range(7);
    c.parent2 = $urandom_range(7);
    return c;
  endfunction

  // Drivers hold the bus for the cycle they drive, so that concurrent
  // chunks take turns. A waiting chunk only counts edges.
  semaphore bus = new(1);

  // Input pulses
  // A driver writes the cycle in which its pulse is valid, and nothing clears
  // it at the next edge. Verilator drops a nonblocking write made after a
  // wait on the semaphore when an earlier write to the same variable in that
  // time step is pending, so a clear followed by the next drive would lose
  // the drive.
  int alloc_cycle = -1;
  int full_cycle = -1;
  int dec_cycle = -1;
  int row_cycle = -1;
  int poison_cycle = -1;
  int link_cycle = -1;
  logic [PORTS-1:0] row_ports = '0;
  logic [PORTS-1:0] poison_ports = '0;

  assign alloc_valid  = (alloc_cycle == cycle);
  assign full_valid   = (full_cycle == cycle);
  assign dec_valid    = (dec_cycle == cycle);
  assign row_valid    = (row_cycle == cycle) ? row_ports : '0;
  assign poison_valid = (poison_cycle == cycle) ? poison_ports : '0;
  assign link_valid   = (link_cycle == cycle);

  task automatic idle();
    @(posedge clk);
  endtask

  task automatic decide(chunk_t c, int outcome, int opcode, int rank, bit ecc, bit held = 1'b0);
    bus.get(1);
    drive_decision(c, outcome, opcode, rank, ecc, held);
    bus.put(1);
  endtask

  task automatic drive_decision(chunk_t c, int outcome, int opcode, int rank, bit ecc,
                                bit held = 1'b0);
    dec_cycle    <= cycle + 1;
    dec_outcome  <= outcome[`KAY_REASON_W-1:0];
    dec_opcode   <= opcode[3:0];
    dec_slot     <= c.slot[`KAY_SLOT_W-1:0];
    dec_alloc    <= c.alloc[`KAY_ALLOC_W-1:0];
    dec_rank     <= rank[`KAY_RANK_W-1:0];
    dec_ecc_flag <= ecc;
    dec_held     <= held;
    if (outcome == `KAY_RSN_ACCEPTED && opcode == `KAY_OP_RESULT) result_alloc[c.slot] = c.alloc;
    if (outcome == `KAY_RSN_ACCEPTED && opcode != `KAY_OP_ACK) begin
      retire_due.push_back(cycle + 3 + $urandom_range(6));
      retire_at_slot.push_back(c.slot);
    end
    idle();
  endtask

  // Allocation with the first member, then the others, the last one full
  task automatic open_chunk(chunk_t c, int members, bit last = 1'b1);
    bus.get(1);
    slot_range[c.slot] = 1'b0;
    result_alloc[c.slot] = -1;
    landed_alloc[c.slot] = -1;
    alloc_cycle       <= cycle + 1;
    alloc_slot        <= c.slot[`KAY_SLOT_W-1:0];
    alloc_alloc       <= c.alloc[`KAY_ALLOC_W-1:0];
    alloc_group       <= c.group[`KAY_GROUP_W-1:0];
    alloc_chunk       <= c.chunk[`KAY_CHUNK_W-1:0];
    alloc_count       <= `KAY_COUNT_W'(c.rows * LANES - $urandom_range(LANES - 1));
    alloc_timeout     <= c.timeout[`KAY_TIMEOUT_W-1:0];
    alloc_out_fmt     <= 2'($urandom_range(3));
    alloc_out_scale   <= '0;
    alloc_sat_policy  <= 1'b0;
    alloc_role        <= c.role[1:0];
    alloc_children    <= c.children;
    alloc_ptimeout    <= c.ptimeout[`KAY_TIMEOUT_W-1:0];
    alloc_retry_limit <= c.limit[`KAY_RETRY_W-1:0];
    alloc_retry_delay <= c.delay[`KAY_DELAY_W-1:0];
    alloc_owner       <= c.owner[`KAY_RANK_W-1:0];
    alloc_parent_port  <= c.parent[2:0];
    alloc_parent2_port <= c.parent2[2:0];
    alloc_parent2_en   <= c.dual;
    for (int m = 0; m < members; m++) begin
      if (m > 0) bus.get(1);
      if (last && m == members - 1) begin
        full_cycle <= cycle + 1;
        full_slot  <= c.slot[`KAY_SLOT_W-1:0];
        full_alloc <= c.alloc[`KAY_ALLOC_W-1:0];
      end
      drive_decision(c, `KAY_RSN_ACCEPTED, `KAY_OP_CONTRIB, m, 1'b0);
      bus.put(1);
    end
  endtask

  // Final row events, at most one per bank per cycle. With range_mode 1 one
  // row reports range, with -1 one row or none at random.
  task automatic finish_rows(chunk_t c, bit saturate, int range_mode = -1);
    int range_row = -1;
    if (range_mode > 0 || (range_mode < 0 && $urandom_range(1)))
      range_row = $urandom_range(c.rows - 1);
    if (range_row >= 0) slot_range[c.slot] = 1'b1;
    repeat (4) idle();
    for (int first = 0; first < c.rows; first += PORTS) begin
      logic [PORTS-1:0] valid = '0;
      bus.get(1);
      for (int p = 0; p < PORTS; p++) begin
        if (first + p < c.rows) begin
          valid[p] = 1'b1;
          row_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W] <= c.slot[`KAY_SLOT_W-1:0];
          row_alloc[p*`KAY_ALLOC_W+:`KAY_ALLOC_W] <= c.alloc[`KAY_ALLOC_W-1:0];
          row_index[p*`KAY_ROW_W+:`KAY_ROW_W] <= `KAY_ROW_W'(first + p);
          row_saturated[p] <= saturate && (first + p == c.rows - 1);
          row_range[p] <= (first + p == range_row);
        end
      end
      row_ports <= valid;
      row_cycle <= cycle + 1;
      idle();
      bus.put(1);
    end
  endtask

  // ==========================================================================
  // Expectations
  // ==========================================================================

  function automatic string kind_name(int kind);
    case (kind)
      `KAY_WORK_RESULT:  return "result";
      `KAY_WORK_ABORT:   return "abort";
      `KAY_WORK_PARTIAL: return "partial";
      `KAY_WORK_REPLAY:  return "replay";
      default:           return $sformatf("kind %0d", kind);
    endcase
  endfunction

  // Next request of a chunk, within the given number of cycles
  task automatic expect_request(chunk_t c, int kind, int span, output request_t r);
    int start = cycle;
    int index;
    r.cycle = -1;
    while (cycle <= start + span) begin
      index = -1;
      for (int i = 0; i < requests.size(); i++) begin
        if (requests[i].slot == c.slot) begin
          index = i;
          break;
        end
      end
      if (index >= 0) begin
        r = requests[index];
        requests.delete(index);
        if (r.kind != kind)
          fail($sformatf("slot %0d: %s request, expected %s", c.slot, kind_name(r.kind), kind_name(
               kind)));
        if (r.alloc != c.alloc || r.group != c.group || r.chunk != c.chunk)
          fail($sformatf("slot %0d: request names alloc %0d group %0d chunk %0d", c.slot, r.alloc,
                         r.group, r.chunk));
        // The owner comes with every kind of request
        if (r.owner != c.owner)
          fail($sformatf("slot %0d: %s request with owner %0d, allocated with %0d", c.slot,
                         kind_name(r.kind), r.owner, c.owner));
        // An abort carries the rank bitmap of the tracker's abort, and only a
        // second-tree partial an uplink or generation
        if (r.ranks != (r.kind == `KAY_WORK_ABORT ? ranks_landed[c.slot] : '0))
          fail($sformatf("slot %0d: %s request with ranks %h", c.slot, kind_name(r.kind), r.ranks));
        if ((r.kind != `KAY_WORK_PARTIAL || !c.dual) && (r.link || r.link_gen != 0))
          fail($sformatf("slot %0d: %s request on uplink %0d generation %0d", c.slot, kind_name(
               r.kind), r.link, r.link_gen));
        return;
      end
      idle();
    end
    fail($sformatf("slot %0d: no %s request within %0d cycles", c.slot, kind_name(kind), span));
  endtask

  task automatic expect_no_request(chunk_t c, int cycles);
    repeat (cycles) idle();
    foreach (requests[i]) begin
      if (requests[i].slot == c.slot)
        fail($sformatf("slot %0d: unexpected %s request", c.slot, kind_name(requests[i].kind)));
    end
    requests = requests.find(x) with (x.slot != c.slot);
  endtask

  // Cycle of the last free that a test expected
  int freed_at = -1;

  task automatic expect_free(chunk_t c, bit completed, int span);
    int start = cycle;
    while (cycle <= start + span) begin
      foreach (frees[i]) begin
        if (frees[i].slot == c.slot) begin
          freed_at = frees[i].cycle;
          if (frees[i].alloc != c.alloc || frees[i].completed != completed)
            fail($sformatf("slot %0d: free alloc %0d completed %0d, expected alloc %0d completed %0d",
                           c.slot, frees[i].alloc, frees[i].completed, c.alloc, completed));
          frees.delete(i);
          return;
        end
      end
      idle();
    end
    fail($sformatf("slot %0d: no free within %0d cycles", c.slot, span));
  endtask

  // A completed event carries the range of the slot's rows, other events none
  task automatic expect_event(chunk_t c, bit completed, bit aborted, bit saturated, bit ecc,
                              bit tree_error, int span);
    int start = cycle;
    bit range = completed && slot_range[c.slot];
    while (cycle <= start + span) begin
      foreach (events[i]) begin
        if (events[i].group == c.group && events[i].chunk == c.chunk) begin
          if (events[i].range != range)
            fail($sformatf("slot %0d: event range %0d, expected %0d", c.slot, events[i].range,
                           range));
          if ({events[i].completed, events[i].aborted, events[i].saturated, events[i].ecc,
               events[i].tree_error} != {completed, aborted, saturated, ecc, tree_error})
            fail($sformatf(
                 "slot %0d: event completed %0d aborted %0d saturated %0d ecc %0d tree %0d, expected %0d %0d %0d %0d %0d",
                 c.slot,
                 events[i].completed,
                 events[i].aborted,
                 events[i].saturated,
                 events[i].ecc,
                 events[i].tree_error,
                 completed,
                 aborted,
                 saturated,
                 ecc,
                 tree_error
                 ));
          events.delete(i);
          return;
        end
      end
      idle();
    end
    fail($sformatf("slot %0d: no group event within %0d cycles", c.slot, span));
  endtask

  task automatic expect_abreq(chunk_t c, bit force_abort, int span);
    int start = cycle;
    while (cycle <= start + span) begin
      foreach (abreqs[i]) begin
        if (abreqs[i].slot == c.slot) begin
          if (abreqs[i].alloc != c.alloc || abreqs[i].force_abort != force_abort)
            fail($sformatf("slot %0d: abort request alloc %0d force %0d", c.slot, abreqs[i].alloc,
                           abreqs[i].force_abort));
          abreqs.delete(i);
          return;
        end
      end
      idle();
    end
    fail($sformatf("slot %0d: no abort request within %0d cycles", c.slot, span));
  endtask

  task automatic expect_quiet(string what);
    if (requests.size() != 0) fail($sformatf("%s: %0d requests left", what, requests.size()));
    if (frees.size() != 0) fail($sformatf("%s: %0d frees left", what, frees.size()));
    if (events.size() != 0) fail($sformatf("%s: %0d events left", what, events.size()));
    if (abreqs.size() != 0) fail($sformatf("%s: %0d abort requests left", what, abreqs.size()));
    requests.delete();
    frees.delete();
    events.delete();
    abreqs.delete();
  endtask

  task automatic check_window(string what, int seen, int low, int high);
    if (seen < low || seen > high)
      fail($sformatf("%s after %0d cycles, expected %0d to %0d", what, seen, low, high));
  endtask

  // Flags of a request, with the range of the slot's rows
  function automatic bit [7:0] request_flags(chunk_t c, bit ecc, bit sat);
    bit [7:0] flags = '0;
    flags[`KAY_FLAG_SATURATED] = sat;
    flags[`KAY_FLAG_ECC_ERROR] = ecc;
    flags[`KAY_FLAG_RANGE] = slot_range[c.slot];
    return flags;
  endfunction

  // A partial, checked field by field, and its phase
  task automatic expect_partial(chunk_t c, bit first, int span, output request_t r);
    expect_request(c, `KAY_WORK_PARTIAL, span, r);
    if (r.flags != request_flags(c, 1'b0, 1'b0) || r.members != '0)
      fail($sformatf("slot %0d: partial with flags %h members %h", c.slot, r.flags, r.members));
    if (r.phase != (first ? `KAY_PHASE_WAITING : 0))
      fail($sformatf("slot %0d: partial with phase %0d", c.slot, r.phase));
  endtask

  // The bit of a chunk's slot after the parent's result hit it in waiting.
  // The task is called in the cycle of the decision, and the monitor takes
  // the cycle after it at the second edge, so the check waits for the third.
  task automatic check_void(chunk_t c, string what);
    repeat (3) idle();
    if (!partial_void[c.slot] || void_at[c.slot] != result_at[c.slot] + 1)
      fail($sformatf("slot %0d %s: partial_void %0d, risen at %0d after a result at %0d", c.slot,
                     what, partial_void[c.slot], void_at[c.slot], result_at[c.slot]));
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  localparam int T_TIMEOUT = 300;
  localparam int T_PTIMEOUT = 120;
  localparam int T_DELAY = 40;

  function automatic bit [MM-1:0] some_children();
    bit [MM-1:0] bits = '0;
    int count = $urandom_range(MM > 4 ? 4 : MM, 1);
    while ($countones(bits) < count) bits[$urandom_range(MM - 1)] = 1'b1;
    return bits;
  endfunction

  // Flat: result, free as completed, event with the saturated flag
  task automatic test_flat();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, '0, T_TIMEOUT, 0, 0, 0);
    request_t r;
    bit sat = $urandom_range(1);
    test_name = "flat";
    open_chunk(c, $urandom_range(MM, 1));
    finish_rows(c, sat);
    expect_request(c, `KAY_WORK_RESULT, MARGIN, r);
    if (r.flags != request_flags(c, 1'b0, sat) || r.members != '0 || r.phase != 0)
      fail($sformatf("flat result flags %h members %h phase %0d", r.flags, r.members, r.phase));
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, sat, 1'b0, 1'b0, MARGIN);

    // Timeout abort
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, '0, 60, 0, 0, 0);
    open_chunk(c, 1, 1'b0);
    expect_abreq(c, 1'b0, 60 + SCAN + MARGIN);
    expect_request(c, `KAY_WORK_ABORT, TRACKER_LAT + BANK_DRAIN + 2 * MARGIN, r);
    expect_free(c, 1'b0, copy_delay_max + MARGIN);
    expect_event(c, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, MARGIN);
    expect_quiet("flat");
  endtask

  // Leaf or intermediate up to the waiting partial
  task automatic run_to_partial(chunk_t c, output request_t r);
    open_chunk(c, $urandom_range(MM, 1));
    finish_rows(c, 1'b1);
    expect_partial(c, 1'b1, MARGIN, r);
  endtask

  // Parent's result, its rows, and the result request
  task automatic accept_result(chunk_t c, bit ecc, bit sat, output request_t r,
                               input int range_mode = -1);
    decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, ecc);
    check_void(c, "after the parent's result");
    finish_rows(c, sat, range_mode);
    expect_request(c, `KAY_WORK_RESULT, 2 * MARGIN + copy_delay_max, r);
    if (r.flags != request_flags(c, ecc, sat))
      fail($sformatf("slot %0d: result flags %h, expected ecc %0d saturated %0d", c.slot, r.flags,
                     ecc, sat));
    if (r.phase != (c.children != '0 ? `KAY_PHASE_RETAINED : 0))
      fail($sformatf("slot %0d: result with phase %0d", c.slot, r.phase));
  endtask

  task automatic test_leaf();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           3, T_DELAY);
    request_t r;
    bit ecc = $urandom_range(1);
    bit sat = $urandom_range(1);
    test_name = "leaf";
    run_to_partial(c, r);
    repeat ($urandom_range(20, 1)) idle();
    accept_result(c, ecc, sat, r);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, sat, ecc, 1'b0, MARGIN);
    expect_quiet("leaf");
  endtask

  // Busy: resend RETRY.delay later; abort: resend at once; timeout after each
  task automatic test_parent_nacks();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           4, T_DELAY);
    request_t r;
    int start;
    test_name = "parent_nacks";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();

    start = cycle;
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_BUSY, 0, 1'b0);
    expect_partial(c, 1'b0, T_DELAY + SCAN + MARGIN, r);
    check_window("busy resend", r.cycle - start, T_DELAY, T_DELAY + SCAN + MARGIN);
    repeat (copy_delay_max + 2) idle();

    start = cycle;
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN, r);
    check_window("abort resend", r.cycle - start, 1, MARGIN);

    // Parent timeout from the last hand-off
    start = r.cycle;
    expect_partial(c, 1'b0, T_PTIMEOUT + SCAN + MARGIN, r);
    check_window("timeout resend", r.cycle - start, T_PTIMEOUT, T_PTIMEOUT + SCAN + MARGIN);

    accept_result(c, 1'b0, 1'b0, r);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    expect_quiet("parent_nacks");
  endtask

  // Local aborts: draining NACK, retry limit, error in the partial's copy
  task automatic local_abort_tail(chunk_t c, bit ecc, int span = MARGIN + copy_delay_max);
    request_t r;
    expect_abreq(c, 1'b1, span);
    expect_request(c, `KAY_WORK_ABORT, TRACKER_LAT + BANK_DRAIN + 2 * MARGIN + copy_delay_max, r);
    expect_free(c, 1'b0, copy_delay_max + MARGIN);
    expect_event(c, 1'b0, 1'b1, 1'b0, ecc, 1'b1, MARGIN);
  endtask

  task automatic test_local_aborts();
    chunk_t c;
    request_t r;
    int limit;
    int start;
    test_name = "drain_nack";
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_INTER, some_children(), T_TIMEOUT,
                   T_PTIMEOUT, 2, T_DELAY);
    run_to_partial(c, r);
    repeat ($urandom_range(20, 1)) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_DRAIN, 0, 1'b0);
    local_abort_tail(c, 1'b0);
    expect_quiet("drain_nack");

    test_name = "retry_limit";
    limit = $urandom_range(3, 1);
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT, limit,
                   T_DELAY);
    run_to_partial(c, r);
    for (int i = 0; i < limit; i++) begin
      start = r.cycle;
      expect_partial(c, 1'b0, T_PTIMEOUT + SCAN + MARGIN, r);
      check_window("timeout resend", r.cycle - start, T_PTIMEOUT, T_PTIMEOUT + SCAN + MARGIN);
    end
    start = r.cycle;
    local_abort_tail(c, 1'b0, T_PTIMEOUT + SCAN + MARGIN);
    check_window("abort at the retry limit", cycle - start, T_PTIMEOUT, T_PTIMEOUT + SCAN + 3 * MARGIN +
                 BANK_DRAIN + 2 * copy_delay_max);
    expect_quiet("retry_limit");

    // The retry limit also counts NACK resends, with or without the held
    // flag in a group without a second parent port
    test_name = "retry_limit_nacks";
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT, 1,
                   T_DELAY);
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0, 1'(cycle));
    expect_partial(c, 1'b0, MARGIN, r);
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_BUSY, 0, 1'b0);
    local_abort_tail(c, 1'b0);
    expect_quiet("retry_limit_nacks");

    test_name = "partial_ecc";
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT, 3,
                   T_DELAY);
    copy_ecc_next[c.slot] = 1'b1;
    run_to_partial(c, r);
    local_abort_tail(c, 1'b1);
    expect_quiet("partial_ecc");
  endtask

  // Acknowledgements, replays, their merging and the acknowledgement timer
  task automatic test_root_children();
    chunk_t c;
    request_t r;
    bit [MM-1:0] left;
    int start;
    int ranks[$];

    test_name = "root_acks";
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, some_children(), T_TIMEOUT, 0, 3, 0);
    open_chunk(c, MM);
    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, MARGIN, r);
    if (r.phase != `KAY_PHASE_RETAINED) fail($sformatf("root result with phase %0d", r.phase));
    left = c.children;
    for (int m = 0; m < MM; m++) if (left[m]) ranks.push_back(m);
    ranks.shuffle();
    foreach (ranks[i]) begin
      decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_ACK, ranks[i], 1'b0);
      left[ranks[i]] = 1'b0;
      if (left != '0) begin
        repeat (copy_delay_max + 2) idle();
        if (frees.size() != 0) fail("root freed before every child acknowledged");
        // A child's resend hits the retained slot
        decide(c, `KAY_RSN_REPLAY, `KAY_OP_CONTRIB, ranks[i], 1'b0);
        expect_request(c, `KAY_WORK_REPLAY, MARGIN, r);
        if (r.members != left)
          fail($sformatf("replay to %h, expected the children %h", r.members, left));
        repeat (copy_delay_max + 2) idle();
      end
    end
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    expect_quiet("root_acks");

    // Replays merge while one waits
    test_name = "replay_merge";
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, some_children(), T_TIMEOUT, 0, 3, 0);
    open_chunk(c, MM);
    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, MARGIN, r);
    copies_held = 1'b1;
    repeat (3) decide(c, `KAY_RSN_REPLAY, `KAY_OP_CONTRIB, 0, 1'b0);
    repeat (20) idle();
    copies_held = 1'b0;
    expect_request(c, `KAY_WORK_REPLAY, copy_delay_max + MARGIN, r);
    expect_no_request(c, copy_delay_max + MARGIN);
    for (int m = 0; m < MM; m++) if (c.children[m]) decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_ACK, m, 1'b0);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    expect_quiet("replay_merge");

    // Acknowledgement timer up to the retry limit
    test_name = "ack_timer";
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, some_children(), 150, 0, 2, 0);
    open_chunk(c, MM);
    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, MARGIN, r);
    for (int i = 0; i < 2; i++) begin
      start = r.cycle;
      expect_request(c, `KAY_WORK_REPLAY, 150 + SCAN + MARGIN, r);
      check_window("acknowledgement timer", r.cycle - start, 150, 150 + SCAN + MARGIN);
      if (r.members != c.children) fail($sformatf("timer replay to %h", r.members));
    end
    expect_free(c, 1'b1, 150 + SCAN + MARGIN + copy_delay_max);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    expect_event(c, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, MARGIN);
    expect_quiet("ack_timer");
  endtask

  // Intermediate: partial up, result down to members and children
  task automatic test_intermediate();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_INTER, some_children(), T_TIMEOUT,
                           T_PTIMEOUT, 3, T_DELAY);
    request_t r;
    bit ecc = $urandom_range(1);
    test_name = "intermediate";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_BUSY, 0, 1'b0);
    expect_partial(c, 1'b0, T_DELAY + SCAN + MARGIN, r);
    copy_ecc_next[c.slot] = 1'b0;
    accept_result(c, ecc, 1'b0, r);
    repeat (copy_delay_max + 2) idle();
    expect_event(c, 1'b1, 1'b0, 1'b0, ecc, 1'b0, MARGIN);
    for (int m = 0; m < MM; m++) if (c.children[m]) decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_ACK, m, 1'b0);
    expect_free(c, 1'b1, MARGIN);
    expect_quiet("intermediate");
  endtask

  // An intermediate's replays to its children have their own retry budget
  task automatic test_intermediate_budget();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_INTER, some_children(), 150,
                           T_PTIMEOUT, 1, T_DELAY);
    request_t r;
    int start;
    test_name = "intermediate_budget";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN, r);
    accept_result(c, 1'b0, 1'b0, r);
    start = r.cycle;
    expect_request(c, `KAY_WORK_REPLAY, 150 + SCAN + MARGIN, r);
    check_window("acknowledgement timer", r.cycle - start, 150, 150 + SCAN + MARGIN);
    expect_free(c, 1'b1, 150 + SCAN + MARGIN + copy_delay_max);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    expect_event(c, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, MARGIN);
    expect_quiet("intermediate_budget");
  endtask

  // Every slot times out together, with the tracker serving aborts at its
  // slowest. Each abort must land within the bound of the specification.
  task automatic test_abort_burst();
    chunk_t chunks[SLOTS];
    int allocated[SLOTS];
    int landed[SLOTS];
    int timeout = 200;
    int bound = timeout + SLOTS + 16 + (SLOTS - 1) * ABORT_SERVICE;
    int worst = 0;
    test_name = "abort_burst";
    abort_wait = ABORT_SERVICE - 1;
    for (int s = 0; s < SLOTS; s++) begin
      chunks[s] = make_chunk(s, `KAY_ROLE_ROOT, '0, timeout, 0, 0, 0);
      allocated[s] = cycle;
      open_chunk(chunks[s], 1, 1'b0);
      landed[s] = -1;
    end
    while (cycle < allocated[SLOTS-1] + bound + 50) begin
      if (abort_valid) landed[abort_slot] = cycle;
      idle();
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (landed[s] < 0) begin
        fail($sformatf("slot %0d: abort never landed", s));
      end else begin
        if (landed[s] - allocated[s] < timeout)
          fail($sformatf("slot %0d aborted %0d cycles after allocation, before its timeout", s,
                         landed[s] - allocated[s]));
        if (landed[s] - allocated[s] > bound)
          fail($sformatf("slot %0d aborted %0d cycles after allocation, bound %0d", s,
                         landed[s] - allocated[s], bound));
        if (landed[s] - allocated[s] > worst) worst = landed[s] - allocated[s];
      end
    end
    $display("abort burst: %0d slots, last abort %0d cycles after its allocation, bound %0d",
             SLOTS, worst, bound);
    abort_wait = 1;
    repeat (BANK_DRAIN + 4 * MARGIN + copy_delay_max) idle();
    if (frees.size() != SLOTS) fail($sformatf("%0d of %0d aborted slots freed", frees.size(), SLOTS));
    if (events.size() != SLOTS) fail($sformatf("%0d of %0d abort events", events.size(), SLOTS));
    foreach (events[i]) if (!events[i].aborted || events[i].completed) fail("abort event flags");
    requests.delete();
    frees.delete();
    events.delete();
    abreqs.delete();
  endtask

  // A lone abort, with the tracker at its fastest, never lands early
  task automatic test_abort_alone();
    int timeout = $urandom_range(300, 40);
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, '0, timeout, 0, 0, 0);
    int allocated;
    int landed = -1;
    test_name = "abort_alone";
    allocated = cycle;
    open_chunk(c, 1, 1'b0);
    while (cycle < allocated + timeout + SLOTS + 40 && landed < 0) begin
      if (abort_valid) landed = cycle;
      idle();
    end
    if (landed < 0) fail("lone abort never landed");
    else check_window("lone abort", landed - allocated, timeout, timeout + SLOTS + 16);
    repeat (BANK_DRAIN + 3 * MARGIN + copy_delay_max) idle();
    requests.delete();
    frees.delete();
    events.delete();
    abreqs.delete();
  endtask

  // Flat chunk with an uncorrectable operand: forced abort with the ecc flag
  task automatic test_poison();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, '0, T_TIMEOUT, 0, 0, 0);
    request_t r;
    int bank = $urandom_range(PORTS - 1);
    test_name = "poison";
    open_chunk(c, $urandom_range(MM, 1));
    bus.get(1);
    poison_ports <= PORTS'(1) << bank;
    poison_cycle <= cycle + 1;
    poison_slot[bank*`KAY_SLOT_W+:`KAY_SLOT_W] <= c.slot[`KAY_SLOT_W-1:0];
    poison_alloc[bank*`KAY_ALLOC_W+:`KAY_ALLOC_W] <= c.alloc[`KAY_ALLOC_W-1:0];
    idle();
    bus.put(1);
    finish_rows(c, 1'b0);
    expect_abreq(c, 1'b1, MARGIN);
    expect_request(c, `KAY_WORK_ABORT, TRACKER_LAT + BANK_DRAIN + 2 * MARGIN, r);
    expect_free(c, 1'b0, copy_delay_max + MARGIN);
    expect_event(c, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, MARGIN);
    expect_quiet("poison");
  endtask

  // An error in the copy of a leaf's result reaches the event, not an abort
  task automatic test_result_ecc();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           3, T_DELAY);
    request_t r;
    test_name = "result_ecc";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    copy_ecc_next[c.slot] = 1'b1;
    accept_result(c, 1'b0, 1'b0, r);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, MARGIN);
    expect_quiet("result_ecc");
  endtask

  // Once a copy of a retained result has found an uncorrectable error, every
  // later replay carries the ecc_error flag. The error comes with the result's
  // own copy or with the first replay, on one slot, so the second chunk also
  // shows that a new allocation starts clean.
  task automatic test_retained_ecc();
    chunk_t c;
    request_t r;
    int slot = $urandom_range(SLOTS - 1);
    int rank;
    bit known;
    for (int bad_copy = 0; bad_copy < 2; bad_copy++) begin
      test_name = $sformatf("retained_ecc_%0d", bad_copy);
      c = make_chunk(slot, `KAY_ROLE_ROOT, some_children(), T_TIMEOUT, 0, 3, 0);
      rank = 0;
      while (!c.children[rank]) rank++;
      open_chunk(c, MM);
      copy_ecc_next[c.slot] = (bad_copy == 0);
      finish_rows(c, 1'b0);
      expect_request(c, `KAY_WORK_RESULT, MARGIN, r);
      if (r.flags != request_flags(c, 1'b0, 1'b0))
        fail($sformatf("retained result flags %h", r.flags));
      known = (bad_copy == 0);

      for (int copy = 1; copy <= 3; copy++) begin
        repeat (copy_delay_max + 2) idle();
        copy_ecc_next[c.slot] = (copy == bad_copy);
        decide(c, `KAY_RSN_REPLAY, `KAY_OP_CONTRIB, rank, 1'b0);
        expect_request(c, `KAY_WORK_REPLAY, MARGIN, r);
        if (r.flags != request_flags(c, known, 1'b0))
          fail($sformatf("replay %0d flags %h, expected ecc %0d", copy, r.flags, known));
        known = known || (copy == bad_copy);
      end

      repeat (copy_delay_max + 2) idle();
      for (int m = 0; m < MM; m++)
        if (c.children[m]) decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_ACK, m, 1'b0);
      expect_free(c, 1'b1, copy_delay_max + MARGIN);
      expect_event(c, 1'b1, 1'b0, 1'b0, bad_copy == 0, 1'b0, 0);
      expect_quiet(test_name);
    end
  endtask

  // The range flag of the rows reaches the result, partial and replays of its
  // allocation, and the completed event. The parent's flag joins the own
  // sum's, an abort drops it, and the next allocation of the slot starts clear.
  task automatic check_range(string what, request_t r, bit want);
    if (r.flags[`KAY_FLAG_RANGE] != want)
      fail($sformatf("%s: flags %h, expected range %0d", what, r.flags, want));
  endtask

  // Flat chunk on the given slot, with or without a row that reports range
  task automatic flat_range(int slot, bit range, string what);
    chunk_t c = make_chunk(slot, `KAY_ROLE_ROOT, '0, T_TIMEOUT, 0, 0, 0);
    request_t r;
    open_chunk(c, $urandom_range(MM, 1));
    finish_rows(c, 1'b0, range);
    expect_request(c, `KAY_WORK_RESULT, MARGIN, r);
    check_range(what, r, range);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
  endtask

  task automatic test_range();
    chunk_t c;
    request_t r;
    int slot = $urandom_range(SLOTS - 1);
    int rank;

    test_name = "range_flat";
    flat_range(slot, 1'b1, "flat result");
    flat_range(slot, 1'b0, "result after reallocation");
    expect_quiet(test_name);

    test_name = "range_parent";
    c = make_chunk(slot, `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT, 3, T_DELAY);
    open_chunk(c, $urandom_range(MM, 1));
    finish_rows(c, 1'b1, 0);
    expect_partial(c, 1'b1, MARGIN, r);
    check_range("partial of a clear sum", r, 1'b0);
    repeat (copy_delay_max + 2) idle();
    accept_result(c, 1'b0, 1'b0, r, 1);
    check_range("result from a parent with range", r, 1'b1);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    expect_quiet(test_name);

    test_name = "range_own";
    c = make_chunk(slot, `KAY_ROLE_INTER, some_children(), T_TIMEOUT, T_PTIMEOUT, 3, T_DELAY);
    open_chunk(c, $urandom_range(MM, 1));
    finish_rows(c, 1'b1, 1);
    expect_partial(c, 1'b1, MARGIN, r);
    check_range("partial", r, 1'b1);
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN, r);
    check_range("resent partial", r, 1'b1);
    accept_result(c, 1'b0, 1'b0, r, 0);
    check_range("result from a parent without range", r, 1'b1);
    rank = 0;
    while (!c.children[rank]) rank++;
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_REPLAY, `KAY_OP_CONTRIB, rank, 1'b0);
    expect_request(c, `KAY_WORK_REPLAY, MARGIN, r);
    check_range("replay", r, 1'b1);
    repeat (copy_delay_max + 2) idle();
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    for (int m = 0; m < MM; m++) if (c.children[m]) decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_ACK, m, 1'b0);
    expect_free(c, 1'b1, MARGIN);
    expect_quiet(test_name);

    test_name = "range_abort";
    c = make_chunk(slot, `KAY_ROLE_ROOT, '0, 80, 0, 0, 0);
    open_chunk(c, 1, 1'b0);
    finish_rows(c, 1'b0, 1);
    expect_abreq(c, 1'b0, 80 + SCAN + MARGIN);
    expect_request(c, `KAY_WORK_ABORT, TRACKER_LAT + BANK_DRAIN + 2 * MARGIN, r);
    check_range("abort", r, 1'b0);
    expect_free(c, 1'b0, copy_delay_max + MARGIN);
    expect_event(c, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, MARGIN);
    flat_range(slot, 1'b0, "result after an abort");
    expect_quiet(test_name);
  endtask

  // One chunk of a random role with random parent NACKs, replays and
  // acknowledgements, on its own slot
  task automatic random_chunk(int slot);
    int role = $urandom_range(3);
    bit [MM-1:0] children = (role == 1 || role == 3) ? some_children() : '0;
    int ranks[$];
    chunk_t c;
    request_t r;
    bit ecc = 1'b0;
    bit sat = $urandom_range(1);
    int slack = 6 * MARGIN + 2 * copy_delay_max;
    if (role >= 2) ecc = $urandom_range(1);
    c = make_chunk(slot, role == 2 ? `KAY_ROLE_LEAF : (role == 3 ? `KAY_ROLE_INTER : `KAY_ROLE_ROOT),
                   children, 20000, 20000, 4, T_DELAY);
    open_chunk(c, $urandom_range(MM, 1));
    if (role >= 2) begin
      finish_rows(c, 1'b1);
      expect_partial(c, 1'b1, slack, r);
      repeat ($urandom_range(2)) begin
        repeat (copy_delay_max + 2) idle();
        decide(c, `KAY_RSN_PARENT_NACK,
               $urandom_range(1) ? `KAY_OP_NACK_BUSY : `KAY_OP_NACK_ABORT, 0, 1'b0);
        expect_partial(c, 1'b0, T_DELAY + SCAN + slack, r);
      end
      decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, ecc);
    end
    finish_rows(c, sat);
    expect_request(c, `KAY_WORK_RESULT, slack, r);
    if (r.flags != request_flags(c, ecc, sat)) fail($sformatf("random result flags %h", r.flags));
    if (children != '0) begin
      for (int m = 0; m < MM; m++) if (children[m]) ranks.push_back(m);
      ranks.shuffle();
      if ($urandom_range(1)) begin
        repeat (copy_delay_max + 2) idle();
        decide(c, `KAY_RSN_REPLAY, `KAY_OP_CONTRIB, ranks[0], 1'b0);
        expect_request(c, `KAY_WORK_REPLAY, slack, r);
        if (r.members != children) fail($sformatf("random replay to %h", r.members));
        if (r.flags != request_flags(c, ecc, sat)) fail($sformatf("random replay flags %h", r.flags));
      end
      foreach (ranks[i]) decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_ACK, ranks[i], 1'b0);
    end
    expect_free(c, 1'b1, slack);
    expect_event(c, 1'b1, 1'b0, sat, ecc, 1'b0, slack);
  endtask

  task automatic test_random(int chunks);
    int lanes = (SLOTS < 6) ? SLOTS : 6;
    test_name = "random";
    // Set-aside copies of voided partials may be slow, as behind a held uplink
    owed_delay_extra = 2 * copy_delay_max;
    for (int lane = 0; lane < lanes; lane++) begin
      fork
        automatic int slot = lane * (SLOTS / lanes);
        begin
          repeat (chunks) random_chunk(slot);
        end
      join_none
    end
    wait fork;
    owed_delay_extra = 0;
    expect_quiet("random");
  endtask

  // Reset in mid-traffic, then a chunk allocated in the first cycle after it
  task automatic test_reset();
    chunk_t c;
    request_t r;
    test_name = "reset";
    for (int lane = 0; lane < 3; lane++) begin
      fork
        automatic int slot = lane;
        random_chunk(slot);
      join_none
    end
    repeat ($urandom_range(120, 20)) idle();
    disable fork;
    rst_n <= 1'b0;
    alloc_cycle <= -1;
    full_cycle <= -1;
    dec_cycle <= -1;
    row_cycle <= -1;
    poison_cycle <= -1;
    // The unit takes the reset at the first edge, and until then its outputs
    // still belong to the cycle before, in which a request may be valid. They
    // are checked at the two edges after it.
    @(posedge clk);
    repeat (2) begin
      @(posedge clk);
      if (rep_valid || abreq_valid || free_valid || gev_valid || phase_valid)
        fail("request or event while in reset");
    end
    bus = new(1);
    requests.delete();
    frees.delete();
    events.delete();
    abreqs.delete();
    copies.delete();
    landing.delete();
    retire_due.delete();
    retire_at_slot.delete();
    foreach (outstanding[s]) outstanding[s] = 1'b0;
    foreach (last_partial[s]) last_partial[s] = 1'b0;
    foreach (last_seq[s]) last_seq[s] = 1'b0;
    foreach (stage_at[s]) stage_at[s] = -1;
    foreach (copy_ecc_next[s]) copy_ecc_next[s] = 1'b0;
    rst_n <= 1'b1;

    // Allocation in the first cycle after reset
    c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_ROOT, '0, T_TIMEOUT, 0, 0, 0);
    open_chunk(c, $urandom_range(MM, 1));
    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, MARGIN, r);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    expect_quiet("reset");
  endtask

  // ==========================================================================
  // Second tree
  // ==========================================================================
  // Leaf or intermediate chunks of groups with a second parent port. A resend
  // after a link decision leaves a few cycles later than a plain one.

  localparam int LANE = 6;

  function automatic chunk_t make_dual(int slot, int group, int role, int timeout, int ptimeout,
                                       int limit);
    chunk_t c = make_chunk(slot, role, role == `KAY_ROLE_INTER ? some_children() : '0, timeout,
                           ptimeout, limit, T_DELAY);
    c.group = group;
    c.dual = 1'b1;
    c.parent = $urandom_range(7);
    c.parent2 = (c.parent + $urandom_range(7, 1)) % 8;
    return c;
  endfunction

  // LOAD (load set) or LINK command
  task automatic link_command(int group, bit load, bit value);
    bus.get(1);
    link_cycle <= cycle + 1;
    link_group <= group[`KAY_GROUP_W-1:0];
    link_load  <= load;
    link_value <= value;
    idle();
    bus.put(1);
    repeat (LANE) idle();
  endtask

  task automatic check_link(chunk_t c, request_t r, bit link, int generation, string what);
    if (r.link != link || r.link_gen != generation)
      fail($sformatf("slot %0d %s: uplink %0d generation %0d, expected %0d %0d", c.slot, what,
                     r.link, r.link_gen, link, generation));
  endtask

  task automatic check_group(chunk_t c, bit link, int generation, string what);
    if (link_current[c.group] != link || link_gen[2*c.group+:2] != 2'(generation))
      fail($sformatf("group %0d %s: uplink %0d generation %0d, expected %0d %0d", c.group, what,
                     link_current[c.group], link_gen[2*c.group+:2], link, generation));
  endtask

  task automatic expect_toggle(chunk_t c, int port, int span);
    int start = cycle;
    while (cycle <= start + span) begin
      if (toggles.size() != 0) begin
        toggle_t t = toggles.pop_front();
        if (t.group != c.group || t.port != port)
          fail($sformatf("toggle of group %0d off port %0d, expected group %0d port %0d", t.group,
                         t.port, c.group, port));
        return;
      end
      idle();
    end
    fail($sformatf("group %0d: no toggle within %0d cycles", c.group, span));
  endtask

  task automatic expect_no_toggle(string what);
    if (toggles.size() != 0)
      fail($sformatf("%s: %0d toggles, the first of group %0d", what, toggles.size(),
                     toggles[0].group));
    toggles.delete();
  endtask

  task automatic complete_dual(chunk_t c);
    request_t r;
    repeat (copy_delay_max + 2) idle();
    accept_result(c, 1'b0, 1'b0, r);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
  endtask

  // Parent timeouts toggle the group each time once the hold-off is over,
  // and count against the retry limit
  task automatic test_dual_timeout();
    chunk_t c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_LEAF,
                          T_TIMEOUT, T_PTIMEOUT, 2);
    request_t r;
    int start;
    test_name = "dual_timeout";
    link_command(c.group, 1'b1, 1'b0);
    run_to_partial(c, r);
    check_link(c, r, 1'b0, 0, "first partial");
    for (int i = 1; i <= 2; i++) begin
      start = r.cycle;
      expect_partial(c, 1'b0, T_PTIMEOUT + SCAN + MARGIN + LANE, r);
      check_window("timeout resend", r.cycle - start, T_PTIMEOUT, T_PTIMEOUT + SCAN + MARGIN + LANE);
      check_link(c, r, i % 2, i, "resend after a timeout");
      expect_toggle(c, i % 2 ? c.parent : c.parent2, 0);
      check_group(c, i % 2, i, "after a timeout");
    end
    // The time bound and the third timeout, beyond the retry limit, fall
    // together. Either ends the chunk, and the timeout also toggles.
    local_abort_tail(c, 1'b0, T_PTIMEOUT + SCAN + MARGIN + LANE);
    toggles.delete();
    expect_quiet("dual_timeout");
  endtask

  // An abort with the held flag clear toggles, one within the hold-off does
  // not, and an abort with the held flag set neither toggles nor counts
  task automatic test_dual_abort();
    chunk_t c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_INTER,
                          T_TIMEOUT, 400, 2);
    request_t r;
    int start;
    test_name = "dual_abort";
    link_command(c.group, 1'b1, 1'b0);
    run_to_partial(c, r);
    repeat (3) begin
      repeat (copy_delay_max + 2) idle();
      start = cycle;
      decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0, 1'b1);
      expect_partial(c, 1'b0, MARGIN, r);
      check_link(c, r, 1'b0, 0, "resend after a held abort");
    end
    expect_no_toggle("held aborts");

    repeat (copy_delay_max + 2) idle();
    start = cycle;
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN + LANE, r);
    check_window("abort resend", r.cycle - start, LANE, MARGIN + LANE);
    check_link(c, r, 1'b1, 1, "resend after an abort");
    expect_toggle(c, c.parent, 0);

    // Within the hold-off
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN + LANE, r);
    check_link(c, r, 1'b1, 1, "resend after an abort in the hold-off");
    expect_no_toggle("abort in the hold-off");
    check_group(c, 1'b1, 1, "after an abort in the hold-off");

    // The retry limit counts the two aborts with the held flag clear
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    local_abort_tail(c, 1'b0, MARGIN + LANE + copy_delay_max);
    expect_no_toggle("abort beyond the retry limit");
    expect_quiet("dual_abort");
  endtask

  // Busy NACKs resend after the delay, without a count or a toggle
  task automatic test_dual_busy();
    chunk_t c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_LEAF,
                          T_TIMEOUT, 400, 2);
    request_t r;
    int start;
    test_name = "dual_busy";
    link_command(c.group, 1'b1, 1'b0);
    run_to_partial(c, r);
    repeat (4) begin
      repeat (copy_delay_max + 2) idle();
      start = cycle;
      decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_BUSY, 0, 1'b0);
      expect_partial(c, 1'b0, T_DELAY + SCAN + MARGIN, r);
      check_window("busy resend", r.cycle - start, T_DELAY, T_DELAY + SCAN + MARGIN);
      check_link(c, r, 1'b0, 0, "resend after a busy NACK");
    end
    expect_no_toggle("busy NACKs");
    complete_dual(c);
    expect_quiet("dual_busy");
  endtask

  // Two slots of one group: aborts of both in a burst toggle the group once,
  // and a slot last sent on the old uplink is resent at the scanner's visit
  task automatic test_dual_group();
    int group = $urandom_range(255);
    int first = $urandom_range(SLOTS - 1);
    int second = (first + $urandom_range(SLOTS - 1, 1)) % SLOTS;
    chunk_t a = make_dual(first, group, `KAY_ROLE_LEAF, T_TIMEOUT, 600, 2);
    chunk_t b = make_dual(second, group, `KAY_ROLE_LEAF, T_TIMEOUT, 600, 2);
    chunk_t c = make_dual((second + $urandom_range(SLOTS - 1, 1)) % SLOTS, group, `KAY_ROLE_LEAF,
                          T_TIMEOUT, 600, 2);
    request_t r;
    int start;
    test_name = "dual_group";
    a.parent = 1;
    a.parent2 = 5;
    b.parent = 1;
    b.parent2 = 5;
    link_command(group, 1'b1, 1'b0);
    run_to_partial(a, r);
    run_to_partial(b, r);
    repeat (copy_delay_max + 2) idle();
    decide(a, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    decide(b, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(a, 1'b0, MARGIN + LANE, r);
    check_link(a, r, 1'b1, 1, "resend after a burst of aborts");
    expect_partial(b, 1'b0, MARGIN + LANE, r);
    check_link(b, r, 1'b1, 1, "resend after a burst of aborts");
    expect_toggle(a, 1, 0);
    expect_no_toggle("second abort of the burst");

    // Every slot last sent on the old uplink is resent at once after a LINK,
    // a third one sent just before it as well
    if (c.slot != a.slot) begin
      run_to_partial(c, r);
      check_link(c, r, 1'b1, 1, "first partial");
      repeat (copy_delay_max + 2) idle();
    end
    start = cycle;
    link_command(group, 1'b0, 1'b0);
    check_group(a, 1'b0, 2, "after LINK");
    if (c.slot != a.slot) begin
      expect_partial(c, 1'b0, SCAN + MARGIN + LANE, r);
      check_window("resend on the new uplink", r.cycle - start, 1, SCAN + MARGIN + LANE);
      check_link(c, r, 1'b0, 2, "resend at the scanner's visit");
    end
    expect_partial(a, 1'b0, SCAN + MARGIN + LANE, r);
    check_link(a, r, 1'b0, 2, "resend at the scanner's visit");
    expect_partial(b, 1'b0, SCAN + MARGIN + LANE, r);
    check_link(b, r, 1'b0, 2, "resend at the scanner's visit");
    expect_no_toggle("LINK");
    complete_dual(a);
    complete_dual(b);
    if (c.slot != a.slot) complete_dual(c);
    expect_quiet("dual_group");
  endtask

  // A slot is bounded by (retries + 1) parent timeouts from its first send,
  // however often uncounted events resend it
  task automatic test_dual_bound();
    int ptimeout = 100;
    int limit = $urandom_range(3, 2);
    chunk_t c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_LEAF,
                          T_TIMEOUT, ptimeout, limit);
    request_t r;
    int start;
    int ended = -1;
    test_name = "dual_bound";
    link_command(c.group, 1'b1, 1'b0);
    run_to_partial(c, r);
    start = r.cycle;
    // Held aborts keep resending the partial until shortly before the bound
    while (cycle < start + limit * ptimeout) begin
      repeat (ptimeout / 2) idle();
      decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0, 1'b1);
      expect_partial(c, 1'b0, MARGIN, r);
      check_link(c, r, 1'b0, 0, "resend after a held abort");
    end
    while (abreqs.size() == 0 && cycle < start + (limit + 2) * ptimeout + SCAN) idle();
    if (abreqs.size() != 0) ended = abreqs[0].cycle;
    if (ended < 0) fail("no local abort at the time bound");
    else check_window("time bound", ended - start, (limit + 1) * ptimeout,
                      (limit + 1) * ptimeout + SCAN + MARGIN + LANE);
    // The last resend's timeout may fall in the scanner's visit of the bound
    // and toggle, but with no count taken only the bound ends the chunk
    local_abort_tail(c, 1'b0);
    toggles.delete();
    expect_quiet("dual_bound");
  endtask

  // A LINK starts the hold-off, a LINK to the current uplink changes
  // nothing, and LOAD clears the group
  task automatic test_link_command();
    chunk_t c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_LEAF,
                          T_TIMEOUT, 400, 2);
    request_t r;
    test_name = "link_command";
    link_command(c.group, 1'b1, 1'b0);
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    link_command(c.group, 1'b0, 1'b1);
    check_group(c, 1'b1, 1, "after LINK");
    expect_partial(c, 1'b0, SCAN + MARGIN + LANE, r);
    check_link(c, r, 1'b1, 1, "resend after LINK");
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN + LANE, r);
    check_link(c, r, 1'b1, 1, "resend after an abort in the hold-off of LINK");
    link_command(c.group, 1'b0, 1'b1);
    check_group(c, 1'b1, 1, "after LINK to the current uplink");
    expect_no_toggle("LINK");
    complete_dual(c);
    link_command(c.group, 1'b1, 1'b0);
    check_group(c, 1'b0, 0, "after LOAD");
    expect_quiet("link_command");
  endtask

  // The hold-off at the largest parent timeout, across the wrap of the
  // 24-bit time of the last toggle: an abort just inside it does not toggle,
  // and one just after it does
  task automatic test_dual_wrap();
    int ptimeout = (1 << `KAY_TIMEOUT_W) - 1;
    chunk_t c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_LEAF,
                          T_TIMEOUT, ptimeout, 3);
    request_t r;
    int toggled;
    test_name = "dual_wrap";
    link_command(c.group, 1'b1, 1'b0);
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_toggle(c, c.parent, MARGIN + LANE);
    toggled = cycle;
    expect_partial(c, 1'b0, MARGIN + LANE, r);
    check_link(c, r, 1'b1, 1, "resend after an abort");

    repeat (toggled + ptimeout - 2000 - cycle) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN + LANE, r);
    check_link(c, r, 1'b1, 1, "resend after an abort at the end of the hold-off");
    expect_no_toggle("abort at the end of the hold-off");

    repeat (toggled + ptimeout + 2000 - cycle) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_toggle(c, c.parent2, MARGIN + LANE);
    expect_partial(c, 1'b0, MARGIN + LANE, r);
    check_link(c, r, 1'b0, 2, "resend after an abort past the hold-off");
    complete_dual(c);
    expect_quiet("dual_wrap");
  endtask

  // ==========================================================================
  // Partials voided by the parent's result
  // ==========================================================================

  // Cycles at which partial_owed of each slot last rose and fell
  int owed_rose_at[SLOTS];
  int owed_fell_at[SLOTS];
  bit owed_previous[SLOTS];

  initial begin
    foreach (owed_rose_at[s]) begin
      owed_rose_at[s] = -1;
      owed_fell_at[s] = -1;
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (partial_owed[s] && !owed_previous[s]) owed_rose_at[s] = cycle;
      if (!partial_owed[s] && owed_previous[s]) owed_fell_at[s] = cycle;
      owed_previous[s] = partial_owed[s];
    end
  end

  task automatic expect_owed(chunk_t c, int span);
    int start = cycle;
    while (!partial_owed[c.slot] && cycle <= start + span) idle();
    if (!partial_owed[c.slot])
      fail($sformatf("slot %0d: voided partial not set aside within %0d cycles", c.slot, span));
  endtask

  // A resend still at the replicator when the parent's result arrives: a
  // leaf, an intermediate, and a second-tree leaf resent at the scanner's
  // visit after a LINK. The uplink stays held. The result request is handed
  // and reported, the copies the resend still owes are set aside, and the
  // slot is freed only once they are taken. A retained slot's replays go on
  // meanwhile.
  task automatic test_void_passed(int variant);
    chunk_t c;
    request_t partial;
    request_t r;
    int passed;
    int ranks[$];
    int start;
    int ready_percent;
    test_name = $sformatf("void_passed_%0d", variant);
    case (variant)
      0: c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT, 3,
                        T_DELAY);
      1: c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_INTER, some_children(), T_TIMEOUT,
                        T_PTIMEOUT, 3, T_DELAY);
      default: c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_LEAF,
                             T_TIMEOUT, 400, 2);
    endcase
    if (c.dual) link_command(c.group, 1'b1, 1'b0);
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();

    uplink_held = 1'b1;
    if (c.dual) begin
      link_command(c.group, 1'b0, 1'b1);
      expect_partial(c, 1'b0, SCAN + MARGIN + LANE, partial);
      check_link(c, partial, 1'b1, 1, "resend after LINK");
    end else begin
      decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
      expect_partial(c, 1'b0, MARGIN, partial);
      // A resend due while the partial is at the replicator waits for its
      // copies as before
      decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
      expect_no_request(c, MARGIN);
    end
    passed = passes;
    decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, 1'b0);
    check_void(c, "after the result over a resend");

    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, 2 * MARGIN, r);
    if (r.flags != request_flags(c, 1'b0, 1'b0))
      fail($sformatf("slot %0d: result flags %h after a voided resend", c.slot, r.flags));
    if (r.phase != (c.children != '0 ? `KAY_PHASE_RETAINED : 0))
      fail($sformatf("slot %0d: result with phase %0d after a voided resend", c.slot, r.phase));
    if (passes != passed + 1) fail("result request did not pass the voided resend");
    expect_owed(c, STAGE + 2);

    // The result's copies end the chunk, but the free waits
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, copy_delay_max + MARGIN);
    if (c.children != '0) begin
      for (int m = 0; m < MM; m++) if (c.children[m]) ranks.push_back(m);
      ranks.shuffle();
      repeat (copy_delay_max + 2) idle();
      decide(c, `KAY_RSN_REPLAY, `KAY_OP_CONTRIB, ranks[0], 1'b0);
      expect_request(c, `KAY_WORK_REPLAY, MARGIN, r);
      if (!r.owed) fail("replay handed after the voided resend's copies");
      if (r.members != c.children) fail($sformatf("replay to %h", r.members));
      repeat (copy_delay_max + 2) idle();
      foreach (ranks[i]) decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_ACK, ranks[i], 1'b0);
    end
    repeat (3 * MARGIN) idle();
    expect_no_request(c, 0);
    if (frees.size() != 0) fail("slot freed while the voided resend owes copies");
    if (!partial_owed[c.slot]) fail("voided resend's copies taken while the uplink is held");

    // Freed at once when the copies are taken
    ready_percent = free_ready_percent;
    free_ready_percent = 100;
    uplink_held = 1'b0;
    start = cycle;
    while (partial_owed[c.slot] && cycle <= start + copy_delay_max + 2) idle();
    if (partial_owed[c.slot]) fail("voided resend's copies never taken");
    expect_free(c, 1'b1, MARGIN);
    check_window("free after the owed copies", freed_at - owed_fell_at[c.slot], 1, FREE_LAG);
    free_ready_percent = ready_percent;
    expect_no_toggle(test_name);
    expect_quiet(test_name);
  endtask

  // The resend's last copy is taken at the stage of the result request,
  // whose report is held. The resend's report alone carries its own seq and
  // ends nothing, and nothing is left owed.
  task automatic test_void_alone();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           3, T_DELAY);
    request_t partial;
    request_t r;
    test_name = "void_alone";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    uplink_held = 1'b1;
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN, partial);
    decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, 1'b0);
    check_void(c, "after the result over a resend");
    copies_held = 1'b1;
    alone_at_stage = 1'b1;
    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, 2 * MARGIN, r);
    repeat (copy_delay_max + MARGIN) idle();
    alone_at_stage = 1'b0;
    uplink_held = 1'b0;
    if (frees.size() != 0 || events.size() != 0)
      fail("chunk ended on the report of the voided resend alone");
    if (partial_owed[c.slot] || owed_rose_at[c.slot] > r.cycle)
      fail("copies left owed by a resend reported alone");
    copies_held = 1'b0;
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    expect_quiet(test_name);
  endtask

  // The resend's copies are reported before the result request is picked,
  // which then goes alone
  task automatic test_void_normal();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           3, T_DELAY);
    request_t partial;
    request_t r;
    int passed;
    int start;
    test_name = "void_normal";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    uplink_held = 1'b1;
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN, partial);
    passed = passes;
    decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, 1'b0);
    check_void(c, "after the result over a resend");
    uplink_held = 1'b0;
    start = cycle;
    while (outstanding[c.slot] && cycle < start + copy_delay_max + MARGIN) idle();
    if (outstanding[c.slot]) fail("voided resend never reported");
    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, 2 * MARGIN, r);
    if (passes != passed) fail("result request passed a partial already reported");
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    expect_quiet(test_name);
  endtask

  // A resend that falls due in the cycle before the parent's result is not
  // sent, and the result request follows
  task automatic test_void_crossing();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           3, T_DELAY);
    request_t r;
    test_name = "void_crossing";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, 1'b0);
    check_void(c, "after the result");
    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, 2 * MARGIN, r);
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    expect_quiet(test_name);
  endtask

  // No request at the replicator when the result arrives: only partial_void
  // is new, and the next allocation of the slot clears it
  task automatic test_void_idle();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           3, T_DELAY);
    request_t r;
    int passed;
    test_name = "void_idle";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    passed = passes;
    accept_result(c, 1'b0, 1'b0, r);
    if (passes != passed) fail("result request passed with no partial at the replicator");
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, MARGIN);
    flat_range(c.slot, 1'b0, "flat result after a voided partial");
    if (partial_void[c.slot]) fail("partial_void kept by the next allocation");
    expect_quiet(test_name);
  endtask

  // A slot that asked for a local abort while a resend is at the replicator
  // takes the parent's result when the tracker accepts it first. The tracker
  // drops the abort, the result request passes the resend, and the free
  // waits for the resend's copies.
  task automatic test_void_abort();
    chunk_t c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT,
                           3, T_DELAY);
    request_t partial;
    request_t r;
    int passed;
    int dropped;
    test_name = "void_abort";
    run_to_partial(c, r);
    repeat (copy_delay_max + 2) idle();
    uplink_held = 1'b1;
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
    expect_partial(c, 1'b0, MARGIN, partial);
    decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_DRAIN, 0, 1'b0);
    expect_abreq(c, 1'b1, MARGIN);
    passed = passes;
    dropped = aborts_dropped;
    decide(c, `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, 1'b0);
    check_void(c, "after the result over a local abort");

    finish_rows(c, 1'b0);
    expect_request(c, `KAY_WORK_RESULT, 2 * MARGIN, r);
    if (passes != passed + 1) fail("result request did not pass the voided resend");
    if (aborts_dropped != dropped + 1) fail("local abort not dropped after the accepted result");
    expect_owed(c, STAGE + 2);
    expect_event(c, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, copy_delay_max + MARGIN);
    repeat (2 * MARGIN) idle();
    if (frees.size() != 0) fail("slot freed while the voided resend owes copies");
    uplink_held = 1'b0;
    expect_free(c, 1'b1, copy_delay_max + MARGIN);
    expect_quiet(test_name);
  endtask

  // ==========================================================================
  // Local aborts against the parent's result
  // ==========================================================================
  // A waiting slot at the end of its retries asks for a local abort while the
  // parent's result is on its way. Each cause is run once for every offset of
  // the result's decision across the cycle in which the abort falls due and
  // the landing of the abort. The tracker model accepts the result while the
  // abort has not landed, and then drops the abort. A result that comes after
  // the abort is refused as another result, and the slot aborts.

  localparam int RACE_TIMEOUT = 0;
  localparam int RACE_ABORT_NACK = 1;
  localparam int RACE_BUSY_NACK = 2;
  localparam int RACE_DRAIN = 3;
  localparam int RACE_ECC = 4;
  localparam int RACE_BOUND = 5;
  localparam int RACE_CAUSES = 6;

  localparam int BOUND_PTIMEOUT = 100;
  localparam int BOUND_LIMIT = 2;

  // Runs of each cause that kept the result with no abort request, kept it
  // over a request that the tracker dropped, and aborted
  int race_kept[RACE_CAUSES];
  int race_dropped[RACE_CAUSES];
  int race_aborted[RACE_CAUSES];

  // Meetings in one cycle: the tree's local abort with the accepted result,
  // and the abort request with the result's match in the local state
  int race_slot = -1;
  int race_tree_same = 0;
  int race_local_same = 0;
  logic [SLOTS-1:0] race_due;

  always_comb begin
    race_due = dut.u_tree.expire_hit |
        (dut.u_tree.copied_hit & ~dut.u_tree.parent_reg & {SLOTS{dut.u_tree.copied_ecc}});
    if (dut.u_tree.expire_bound && dut.u_tree.bound_watch[dut.u_tree.expire_slot])
      race_due[dut.u_tree.expire_slot] = 1'b1;
  end

  wire race_tree_meet = (race_slot >= 0) && dut.u_tree.dec_result &&
      dut.u_tree.dec_hit[race_slot] && race_due[race_slot];
  wire race_local_meet = (race_slot >= 0) && dut.u_local.void_hit[race_slot] &&
      dut.abort_ask[race_slot];

  always @(posedge clk) begin
    if (rst_n && race_tree_meet) race_tree_same++;
    if (rst_n && race_local_meet) race_local_same++;
  end

  c_race_tree_same :
  cover property (@(posedge clk) disable iff (!rst_n) race_tree_meet);

  c_race_local_same :
  cover property (@(posedge clk) disable iff (!rst_n) race_local_meet);

  c_race_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) aborts_dropped != $past(aborts_dropped));

  c_race_abort_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_valid && race_slot >= 0 && abort_slot == race_slot);

  function automatic string race_name(int cause);
    case (cause)
      RACE_TIMEOUT:    return "timeout";
      RACE_ABORT_NACK: return "abort_nack";
      RACE_BUSY_NACK:  return "busy_nack";
      RACE_DRAIN:      return "drain_nack";
      RACE_ECC:        return "partial_ecc";
      default:         return "bound";
    endcase
  endfunction

  // Whether the tracker has applied the abort of a chunk by the next cycle
  function automatic bit abort_first(chunk_t c);
    if (landed_alloc[c.slot] == c.alloc) return 1'b1;
    foreach (landing[i])
      if (landing[i].slot == c.slot && landing[i].alloc == c.alloc && landing[i].cycle <= cycle + 1)
        return 1'b1;
    return 1'b0;
  endfunction

  // Offsets of the result's decision from the anchor of each cause: the
  // hand-off of the last resend for a timeout, the decision of a NACK, the
  // release of the partial's copy, and the first send for the time bound
  function automatic int race_first(int cause);
    case (cause)
      RACE_TIMEOUT: return T_PTIMEOUT - 4;
      RACE_ECC:     return -3;
      RACE_BOUND:   return (BOUND_LIMIT + 1) * BOUND_PTIMEOUT - 4;
      default:      return 1;
    endcase
  endfunction

  function automatic int race_last(int cause);
    case (cause)
      RACE_TIMEOUT: return T_PTIMEOUT + SCAN + 16;
      RACE_ECC:     return 12;
      RACE_BOUND:   return (BOUND_LIMIT + 1) * BOUND_PTIMEOUT + SCAN + 16;
      default:      return 12;
    endcase
  endfunction

  task automatic race_run(int cause, int offset);
    chunk_t c;
    request_t r;
    int anchor;
    int count;
    bit ecc = $urandom_range(1);
    bit first;
    test_name = $sformatf("race_%s_%0d", race_name(cause), offset);
    if (cause == RACE_BOUND) begin
      c = make_dual($urandom_range(SLOTS - 1), $urandom_range(255), `KAY_ROLE_LEAF, T_TIMEOUT,
                    BOUND_PTIMEOUT, BOUND_LIMIT);
      link_command(c.group, 1'b1, 1'b0);
    end else begin
      c = make_chunk($urandom_range(SLOTS - 1), `KAY_ROLE_LEAF, '0, T_TIMEOUT, T_PTIMEOUT, 1,
                     T_DELAY);
    end
    race_slot = c.slot;

    // Up to the anchor
    case (cause)
      RACE_TIMEOUT: begin
        run_to_partial(c, r);
        expect_partial(c, 1'b0, T_PTIMEOUT + SCAN + MARGIN, r);
        anchor = r.cycle;
      end
      RACE_ABORT_NACK, RACE_BUSY_NACK: begin
        run_to_partial(c, r);
        repeat (copy_delay_max + 2) idle();
        decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0);
        expect_partial(c, 1'b0, MARGIN, r);
        repeat (copy_delay_max + 2) idle();
        anchor = cycle;
        decide(c, `KAY_RSN_PARENT_NACK,
               cause == RACE_BUSY_NACK ? `KAY_OP_NACK_BUSY : `KAY_OP_NACK_ABORT, 0, 1'b0);
      end
      RACE_DRAIN: begin
        run_to_partial(c, r);
        repeat (copy_delay_max + 2) idle();
        anchor = cycle;
        decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_DRAIN, 0, 1'b0);
      end
      RACE_ECC: begin
        copy_ecc_next[c.slot] = 1'b1;
        uplink_held = 1'b1;
        run_to_partial(c, r);
        repeat (copy_delay_max + 2) idle();
        anchor = cycle + 4;
      end
      default: begin
        // The first send starts at one phase of the scan, so that the time
        // bound falls due at the same offset in every run. Held aborts keep
        // the partial going without a count until shortly before the bound.
        c.rows = PORTS;
        open_chunk(c, $urandom_range(MM, 1));
        while (cycle % SCAN != 0) idle();
        finish_rows(c, 1'b0);
        expect_partial(c, 1'b1, MARGIN, r);
        anchor = r.cycle;
        while (cycle < anchor + (BOUND_LIMIT + 1) * BOUND_PTIMEOUT - 50) begin
          repeat (40) idle();
          decide(c, `KAY_RSN_PARENT_NACK, `KAY_OP_NACK_ABORT, 0, 1'b0, 1'b1);
          expect_partial(c, 1'b0, MARGIN, r);
        end
      end
    endcase

    // The result's decision, and the release of the partial's copy
    while (cycle < anchor + offset) begin
      if (cause == RACE_ECC && cycle >= anchor) uplink_held = 1'b0;
      idle();
    end
    if (cause == RACE_ECC && cycle >= anchor) uplink_held = 1'b0;
    bus.get(1);
    first = abort_first(c);
    drive_decision(c, first ? `KAY_RSN_PROTOCOL : `KAY_RSN_ACCEPTED, `KAY_OP_RESULT, 0, ecc);
    bus.put(1);
    while (cause == RACE_ECC && cycle < anchor) idle();
    uplink_held = 1'b0;

    if (first) begin
      expect_abreq(c, 1'b1, 0);
      expect_request(c, `KAY_WORK_ABORT, TRACKER_LAT + BANK_DRAIN + 2 * MARGIN + copy_delay_max, r);
      expect_free(c, 1'b0, copy_delay_max + MARGIN);
      expect_event(c, 1'b0, 1'b1, 1'b0, cause == RACE_ECC, 1'b1, MARGIN);
      race_aborted[cause]++;
    end else begin
      finish_rows(c, 1'b0, 0);
      expect_request(c, `KAY_WORK_RESULT, 2 * MARGIN + copy_delay_max, r);
      if (r.flags != request_flags(c, ecc, 1'b0) || r.phase != 0)
        fail($sformatf("slot %0d: result flags %h phase %0d, expected ecc %0d", c.slot, r.flags,
                       r.phase, ecc));
      expect_free(c, 1'b1, copy_delay_max + MARGIN);
      expect_event(c, 1'b1, 1'b0, 1'b0, ecc, 1'b0, MARGIN);

      // A request may only have left before the result's match withdrew it
      count = 0;
      foreach (abreqs[i]) begin
        if (abreqs[i].slot == c.slot) begin
          count++;
          if (abreqs[i].offered_at > result_at[c.slot] + 1)
            fail($sformatf("slot %0d: abort request offered %0d cycles after the accepted result",
                           c.slot, abreqs[i].offered_at - result_at[c.slot]));
        end
      end
      abreqs = abreqs.find(x) with (x.slot != c.slot);
      if (landed_alloc[c.slot] == c.alloc) fail("abort landed after the accepted result");
      if (count == 0) race_kept[cause]++;
      else race_dropped[cause]++;
    end
    toggles.delete();
    expect_quiet(test_name);
    race_slot = -1;
  endtask

  task automatic test_race();
    for (int cause = 0; cause < RACE_CAUSES; cause++) begin
      int tree_same = race_tree_same;
      int local_same = race_local_same;
      for (int offset = race_first(cause); offset <= race_last(cause); offset++)
        race_run(cause, offset);
      $display("race %s: %0d kept, %0d kept over a dropped abort, %0d aborted, %0d tree and %0d local meetings",
               race_name(cause), race_kept[cause], race_dropped[cause], race_aborted[cause],
               race_tree_same - tree_same, race_local_same - local_same);
      if (race_kept[cause] == 0 || race_dropped[cause] == 0 || race_aborted[cause] == 0)
        fail($sformatf("race %s: an order of the result and the abort never met",
                       race_name(cause)));
    end
    $display("race: %0d tree and %0d local meetings in one cycle", race_tree_same, race_local_same);
    if (race_tree_same == 0 || race_local_same == 0)
      fail("race: no local abort met the result in one cycle");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  string only;

  initial begin
    for (int s = 0; s < SLOTS; s++) next_alloc[s] = $urandom_range((1 << `KAY_ALLOC_W) - 1);
    if (!$value$plusargs("test=%s", only)) only = "all";
    if ($test$plusargs("busy")) begin
      rep_ready_percent  = 60;
      free_ready_percent = 50;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int round = 0; round < 3; round++) begin
      if (only == "all" || only == "flat") test_flat();
      if (only == "all" || only == "leaf") test_leaf();
      if (only == "all" || only == "nacks") test_parent_nacks();
      if (only == "all" || only == "local") test_local_aborts();
      if (only == "all" || only == "root") test_root_children();
      if (only == "all" || only == "intermediate") test_intermediate();
      if (only == "all" || only == "intermediate") test_intermediate_budget();
      if (only == "all" || only == "alone") test_abort_alone();
      if (only == "all" || only == "poison") test_poison();
      if (only == "all" || only == "result_ecc") test_result_ecc();
      if (only == "all" || only == "retained_ecc") test_retained_ecc();
      if (only == "all" || only == "void") begin
        for (int variant = 0; variant < 3; variant++) test_void_passed(variant);
        test_void_alone();
        test_void_normal();
        test_void_crossing();
        test_void_idle();
        test_void_abort();
      end
      if (only == "all" || only == "range") test_range();
      if (only == "all" || only == "dual") test_dual_timeout();
      if (only == "all" || only == "dual") test_dual_abort();
      if (only == "all" || only == "dual") test_dual_busy();
      if (only == "all" || only == "dual") test_dual_group();
      if (only == "all" || only == "dual") test_dual_bound();
      if (only == "all" || only == "dual") test_link_command();
    end
    if (only == "all" || only == "random") test_random(12);
    if (only == "all" || only == "race") test_race();
    if (only == "all" || only == "reset") test_reset();
    if (only == "all" || only == "burst") test_abort_burst();
    if (only == "wrap") test_dual_wrap();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT && only != "wrap") begin
      $display("TEST FAILED: no end after %0d cycles", CYCLE_LIMIT);
      $finish;
    end
  end

endmodule
