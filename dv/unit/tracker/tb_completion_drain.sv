// ============================================================================
// tb_completion_drain.sv
// Abort drain timing of the completion unit
// ============================================================================

`include "kay_defs.vh"

module tb_completion_drain #(
    parameter int PORTS = 8,
    parameter int LANES = 128,
    parameter int SLOTS = 64
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int BANK_DRAIN = 12 + `KAY_CONV_LAT;
  localparam int ROUNDS = 400;
  localparam int MAX_PACKETS = 12;
  localparam int MAX_REPORTS = 20;
  localparam int RETIRE_LAG = 4;

  // Input and state registers, the replication pick and margin. The reference
  // is the later of the abort and the last retirement, both as sampled.
  localparam int REP_SLACK = 8;

  localparam int FREE_LIMIT = 8;

  localparam int CYCLE_LIMIT = ROUNDS * (MAX_PACKETS + 80) + 1000;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                         alloc_valid = 1'b0;
  logic [      `KAY_SLOT_W-1:0] alloc_slot = '0;
  logic [     `KAY_ALLOC_W-1:0] alloc_alloc = '0;
  logic                         abort_valid = 1'b0;
  logic [      `KAY_SLOT_W-1:0] abort_slot = '0;
  logic [     `KAY_ALLOC_W-1:0] abort_alloc = '0;
  logic                         dec_valid = 1'b0;
  logic [    `KAY_REASON_W-1:0] dec_outcome = '0;
  logic [      `KAY_SLOT_W-1:0] dec_slot = '0;
  logic [     `KAY_ALLOC_W-1:0] dec_alloc = '0;
  logic [            PORTS-1:0] retire_valid = '0;
  logic [PORTS*`KAY_SLOT_W-1:0] retire_slot = '0;

  wire                          abreq_valid;
  wire  [      `KAY_SLOT_W-1:0] abreq_slot;
  wire  [     `KAY_ALLOC_W-1:0] abreq_alloc;
  wire                          abreq_force;
  wire                          rep_valid;
  logic                         copied_valid = 1'b0;
  logic [      `KAY_SLOT_W-1:0] copied_slot = '0;
  logic                         copied_seq = 1'b0;
  wire                          rep_seq;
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
  wire  [                 63:0] rep_members;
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

  kay_completion #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_slot      (alloc_slot),
      .alloc_alloc     (alloc_alloc),
      .alloc_group     ('0),
      .alloc_chunk     ('0),
      .alloc_count     (`KAY_COUNT_W'(LANES)),
      .alloc_timeout   ({`KAY_TIMEOUT_W{1'b1}}),
      .alloc_out_fmt   ({`KAY_FMT_W{1'b0}}),
      .alloc_out_scale ('0),
      .alloc_sat_policy(1'b0),
      .alloc_role       (`KAY_ROLE_ROOT),
      .alloc_children   ('0),
      .alloc_ptimeout   ('0),
      .alloc_retry_limit('0),
      .alloc_retry_delay('0),
      .alloc_owner      ('0),
      .alloc_parent_port('0),
      .alloc_parent2_port('0),
      .alloc_parent2_en (1'b0),
      .full_valid      (1'b0),
      .full_slot       ('0),
      .full_alloc      ('0),
      .abort_valid     (abort_valid),
      .abort_slot      (abort_slot),
      .abort_alloc     (abort_alloc),
      .abort_ranks     ('0),
      .dec_valid       (dec_valid),
      .dec_outcome     (dec_outcome),
      .dec_opcode      (`KAY_OP_CONTRIB),
      .dec_slot        (dec_slot),
      .dec_alloc       (dec_alloc),
      .dec_rank        ('0),
      .dec_ecc_flag    (1'b0),
      .dec_held        (1'b0),
      .link_valid      (1'b0),
      .link_group      ('0),
      .link_load       (1'b0),
      .link_value      (1'b0),
      .link_current    (),
      .link_gen        (),
      .tog_valid       (),
      .tog_group       (),
      .tog_port        (),
      .retire_valid    (retire_valid),
      .retire_slot     (retire_slot),
      .row_valid       ('0),
      .row_slot        ('0),
      .row_alloc       ('0),
      .row_index       ('0),
      .row_saturated   ('0),
      .row_range       ('0),
      .poison_valid    ('0),
      .poison_slot     ('0),
      .poison_alloc    ('0),
      .abreq_valid     (abreq_valid),
      .abreq_ready     (1'b1),
      .abreq_slot      (abreq_slot),
      .abreq_alloc     (abreq_alloc),
      .abreq_force     (abreq_force),
      .rep_valid       (rep_valid),
      .rep_ready       (1'b1),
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
      .rep_members     (rep_members),
      .rep_owner       (rep_owner),
      .rep_link        (),
      .rep_link_gen    (),
      .rep_ranks       (),
      .rep_seq         (rep_seq),
      .copied_valid    (copied_valid),
      .copied_slot     (copied_slot),
      .copied_ecc      (1'b0),
      .copied_seq      (copied_seq),
      .partial_void    (),
      .partial_owed    ('0),
      .phase_valid     (phase_valid),
      .phase_slot      (phase_slot),
      .phase_alloc     (phase_alloc),
      .phase_state     (phase_state),
      .free_valid      (free_valid),
      .free_ready      (1'b1),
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

  // Every request is copied in the cycle after its hand-off
  always @(posedge clk) begin
    copied_valid <= rst_n && rep_valid;
    copied_slot  <= rep_slot;
    copied_seq   <= rep_seq;
  end

  // ==========================================================================
  // Reporting
  // ==========================================================================

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Replication monitor
  // ==========================================================================

  int expect_slot = -1;
  int expect_alloc = 0;
  int window_first = 0;
  int window_last = 0;
  bit seen = 1'b0;
  int replicated = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int reference = 0;
  bit freed = 1'b0;

  always @(posedge clk) begin
    if (rst_n && free_valid) begin
      if (free_completed) fail($sformatf("aborted slot %0d freed as completed", free_slot));
      freed = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && rep_valid) begin
      if (expect_slot < 0 || seen) begin
        fail($sformatf("replication of slot %0d with no abort waiting", rep_slot));
      end else if (rep_slot != expect_slot || rep_alloc != expect_alloc[`KAY_ALLOC_W-1:0]) begin
        fail($sformatf(
             "replication of slot %0d alloc %0d, expected slot %0d alloc %0d",
             rep_slot,
             rep_alloc,
             expect_slot,
             expect_alloc
             ));
      end else if (rep_kind != `KAY_WORK_ABORT) begin
        fail($sformatf("slot %0d replicated as a result", rep_slot));
      end else begin
        seen = 1'b1;
        replicated++;
        if (cycle - reference < latency_min) latency_min = cycle - reference;
        if (cycle - reference > latency_max) latency_max = cycle - reference;
        if (cycle < window_first || cycle > window_last)
          fail($sformatf(
               "slot %0d replicated %0d cycles after its abort and last retirement, window %0d to %0d",
               rep_slot,
               cycle - reference,
               window_first - reference,
               window_last - reference
               ));
      end
    end
    if (rst_n && abreq_valid)
      fail($sformatf("abort request for slot %0d without a timeout", abreq_slot));
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // One slot at a time: allocation, accepted and refused decisions, the
  // abort after the last decision, and retirements on random lanes before
  // and after the abort.

  int next_alloc[SLOTS];
  int retire_at[MAX_PACKETS];
  int retire_port[MAX_PACKETS];

  task automatic idle();
    alloc_valid  <= 1'b0;
    abort_valid  <= 1'b0;
    dec_valid    <= 1'b0;
    retire_valid <= '0;
    @(posedge clk);
  endtask

  task automatic round(int index);
    int slot = $urandom_range(SLOTS - 1);
    int alloc = next_alloc[slot];
    int packets = (index % 8 == 0) ? 0 : $urandom_range(MAX_PACKETS);
    int abort_cycle;
    int last_retire;
    int done;
    bit burst = ($urandom_range(3) == 0);

    next_alloc[slot] = (alloc + 1) % (1 << `KAY_ALLOC_W);

    // Allocation
    alloc_valid <= 1'b1;
    alloc_slot  <= slot[`KAY_SLOT_W-1:0];
    alloc_alloc <= alloc[`KAY_ALLOC_W-1:0];
    @(posedge clk);
    alloc_valid <= 1'b0;

    // Decisions, one per cycle, some refused
    for (int packet = 0; packet < packets; packet++) begin
      while ($urandom % 5 == 0) begin
        dec_valid   <= 1'b1;
        dec_outcome <= `KAY_RSN_BUSY;
        dec_slot    <= slot[`KAY_SLOT_W-1:0];
        dec_alloc   <= alloc[`KAY_ALLOC_W-1:0];
        @(posedge clk);
      end
      dec_valid   <= 1'b1;
      dec_outcome <= `KAY_RSN_ACCEPTED;
      dec_slot    <= slot[`KAY_SLOT_W-1:0];
      dec_alloc   <= alloc[`KAY_ALLOC_W-1:0];
      @(posedge clk);
      retire_at[packet]   = cycle + RETIRE_LAG + (burst ? 0 : $urandom_range(30));
      retire_port[packet] = $urandom_range(PORTS - 1);
    end
    dec_valid <= 1'b0;

    // A burst retires every packet in a few cycles, several lanes at once
    if (burst) begin
      int last = (packets > 0) ? retire_at[packets-1] : 0;
      for (int packet = 0; packet < packets; packet++) retire_at[packet] = last;
    end

    // Abort at a random point of the retirements
    abort_cycle = cycle + 1 + $urandom_range(20);
    last_retire = 0;
    done = 0;
    while (done < packets || cycle <= abort_cycle) begin
      logic [PORTS-1:0] valid;
      logic [PORTS*`KAY_SLOT_W-1:0] slots;
      valid = '0;
      slots = '0;
      for (int packet = 0; packet < packets; packet++) begin
        if (retire_at[packet] <= cycle + 1 && retire_at[packet] >= 0) begin
          if (!valid[retire_port[packet]]) begin
            valid[retire_port[packet]] = 1'b1;
            slots[retire_port[packet]*`KAY_SLOT_W+:`KAY_SLOT_W] = slot[`KAY_SLOT_W-1:0];
            retire_at[packet] = -1;
            done++;
          end else begin
            retire_port[packet] = (retire_port[packet] + 1) % PORTS;
          end
        end
      end
      retire_valid <= valid;
      retire_slot  <= slots;
      abort_valid  <= (cycle + 1 == abort_cycle);
      abort_slot   <= slot[`KAY_SLOT_W-1:0];
      abort_alloc  <= alloc[`KAY_ALLOC_W-1:0];
      @(posedge clk);
      if (|valid) last_retire = cycle;
    end
    retire_valid <= '0;
    abort_valid  <= 1'b0;

    // The slot drains for BANK_DRAIN cycles after both events
    reference = (last_retire > abort_cycle) ? last_retire : abort_cycle;
    expect_slot = slot;
    expect_alloc = alloc;
    window_first = reference + BANK_DRAIN;
    window_last = reference + BANK_DRAIN + REP_SLACK;
    seen = 1'b0;
    while (!seen && cycle <= window_last + 1) @(posedge clk);
    if (!seen)
      fail($sformatf(
           "slot %0d not replicated within %0d cycles of its abort and last retirement",
           slot,
           BANK_DRAIN + REP_SLACK
           ));
    expect_slot = -1;

    // The slot is allocated again only after its free
    freed = 1'b0;
    for (int wait_cycles = 0; wait_cycles < FREE_LIMIT && !freed; wait_cycles++) @(posedge clk);
    if (!freed) fail($sformatf("slot %0d not freed within %0d cycles of its abort", slot, FREE_LIMIT));
    repeat ($urandom_range(3)) @(posedge clk);
  endtask

  initial begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      next_alloc[slot] = $urandom_range((1 << `KAY_ALLOC_W) - 1);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int index = 0; index < ROUNDS; index++) round(index);
    repeat (BANK_DRAIN + REP_SLACK) idle();

    $display("%0d aborts replicated, latency %0d to %0d cycles after the later event", replicated,
             latency_min, latency_max);
    if (replicated != ROUNDS) fail($sformatf("%0d of %0d aborts replicated", replicated, ROUNDS));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: no end after %0d cycles", CYCLE_LIMIT);
      $finish;
    end
  end

endmodule
