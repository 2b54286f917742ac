// ============================================================================
// tb_completion_link.sv
// Uplink toggles, LINK commands and the hold-off
// ============================================================================

`include "kay_defs.vh"

module tb_completion_link #(
    parameter int SLOTS  = 8,
    parameter int GROUPS = 256
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int GEN_W = `KAY_LINK_GEN_W;
  localparam int TIME_W = `KAY_TIMEOUT_W + 1;
  localparam int MAX_REPORTS = 30;

  // Cycles a decision may take to reach the outputs after its slot's busy
  // bit falls
  localparam int SETTLE = 6;
  localparam int BUSY_LIMIT = 40;

  // Every decision is asked at least this far from the end of its group's
  // hold-off, so that the expected outcome does not depend on the latency
  // of the lane
  localparam int SLACK = 16;

  localparam int CYCLE_LIMIT = 20000;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                      alloc_valid;
  logic [   `KAY_SLOT_W-1:0] alloc_slot = '0;
  logic [  `KAY_GROUP_W-1:0] alloc_group = '0;
  logic [`KAY_TIMEOUT_W-1:0] alloc_ptimeout = '0;
  logic [               2:0] alloc_parent_port = '0;
  logic [               2:0] alloc_parent2_port = '0;
  logic [         SLOTS-1:0] ask;
  logic [         SLOTS-1:0] sent_link = '0;
  logic                      cmd_valid;
  logic [  `KAY_GROUP_W-1:0] cmd_group = '0;
  logic                      cmd_load = 1'b0;
  logic                      cmd_value = 1'b0;
  logic [        TIME_W-1:0] now = '0;

  wire  [         SLOTS-1:0] busy;
  wire  [        GROUPS-1:0] link_current;
  wire  [  GEN_W*GROUPS-1:0] link_gen;
  wire                       tog_valid;
  wire  [  `KAY_GROUP_W-1:0] tog_group;
  wire  [               2:0] tog_port;

  kay_completion_link #(
      .SLOTS (SLOTS),
      .GROUPS(GROUPS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_group       (alloc_group),
      .alloc_ptimeout    (alloc_ptimeout),
      .alloc_parent_port (alloc_parent_port),
      .alloc_parent2_port(alloc_parent2_port),
      .ask               (ask),
      .sent_link         (sent_link),
      .busy              (busy),
      .cmd_valid         (cmd_valid),
      .cmd_group         (cmd_group),
      .cmd_load          (cmd_load),
      .cmd_value         (cmd_value),
      .now               (now),
      .link_current      (link_current),
      .link_gen          (link_gen),
      .tog_valid         (tog_valid),
      .tog_group         (tog_group),
      .tog_port          (tog_port)
  );

  // The cycle count starts anywhere, its wrap included
  always @(posedge clk) now <= now + 1'b1;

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
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at cycle %0d", cycle);
      $finish;
    end
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // The child-side rules: a decision toggles when the slot's last send was
  // on the current uplink and the group is not in its hold-off, which a
  // toggle or a LINK that moves the uplink starts and a LOAD ends. Each
  // decision is taken at the cycle it is asked.

  typedef struct {
    int group;
    int port;
  } toggle_t;

  bit      model_current [GROUPS];
  int      model_gen     [GROUPS];
  int      model_changed [GROUPS];
  bit      model_timed   [GROUPS];

  int      group_ptimeout[GROUPS];
  int      group_parent  [GROUPS];
  int      group_parent2 [GROUPS];
  int      slot_group    [ SLOTS];

  toggle_t expected      [     $];
  int      toggles = 0;

  function automatic void model_reset();
    for (int g = 0; g < GROUPS; g++) begin
      model_current[g] = 1'b0;
      model_gen[g]     = 0;
      model_timed[g]   = 1'b0;
    end
    expected.delete();
  endfunction

  function automatic void model_load(int group);
    model_current[group] = 1'b0;
    model_gen[group]     = 0;
    model_timed[group]   = 1'b0;
  endfunction

  function automatic void model_change(int group, int when);
    model_current[group] = !model_current[group];
    model_gen[group]     = (model_gen[group] + 1) % (1 << GEN_W);
    model_changed[group] = when;
    model_timed[group]   = 1'b1;
  endfunction

  function automatic void model_link(int group, bit value, int when);
    if (value != model_current[group]) model_change(group, when);
  endfunction

  function automatic void model_decide(int slot, bit last, int when);
    int group = slot_group[slot];
    int age = when - model_changed[group];
    bit held = model_timed[group] && age < group_ptimeout[group];
    bit near = model_timed[group] && age > group_ptimeout[group] - SLACK &&
        age < group_ptimeout[group] + SLACK;
    toggle_t event_left;
    if (near)
      fail($sformatf(
           "stimulus: slot %0d asked %0d cycles after a change, too near the timeout %0d",
           slot,
           age,
           group_ptimeout[group]
           ));
    if (last == model_current[group] && !held) begin
      event_left.group = group;
      event_left.port  = model_current[group] ? group_parent2[group] : group_parent[group];
      expected.push_back(event_left);
      model_change(group, when);
    end
  endfunction

  // ==========================================================================
  // Toggle monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && tog_valid) begin
      toggles++;
      if (expected.size() == 0) begin
        fail($sformatf("toggle of group %0d leaving port %0d, none expected", tog_group, tog_port));
      end else begin
        if (int'(tog_group) != expected[0].group || int'(tog_port) != expected[0].port)
          fail($sformatf(
               "toggle of group %0d leaving port %0d, expected group %0d leaving port %0d",
               tog_group,
               tog_port,
               expected[0].group,
               expected[0].port
               ));
        void'(expected.pop_front());
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // A driver writes the cycle in which its pulse is valid, and nothing clears
  // it at the next edge. Verilator drops a nonblocking write when an earlier
  // write to the same variable in that time step is pending, so a clear
  // followed by the next drive would lose the drive.
  int alloc_cycle = -1;
  int cmd_cycle = -1;
  int ask_cycle[SLOTS];

  assign alloc_valid = (alloc_cycle == cycle);
  assign cmd_valid   = (cmd_cycle == cycle);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) ask[s] = (ask_cycle[s] == cycle);
  end

  task automatic idle();
    @(posedge clk);
  endtask

  task automatic allocate(int slot, int group);
    slot_group[slot] = group;
    alloc_cycle        <= cycle + 1;
    alloc_slot         <= slot[`KAY_SLOT_W-1:0];
    alloc_group        <= group[`KAY_GROUP_W-1:0];
    alloc_ptimeout     <= `KAY_TIMEOUT_W'(group_ptimeout[group]);
    alloc_parent_port  <= 3'(group_parent[group]);
    alloc_parent2_port <= 3'(group_parent2[group]);
    idle();
  endtask

  // One cycle of a command and a slot request with the link of the slot's
  // last send. A command is taken in the cycle it is presented and a request
  // waits for the lane, so a request presented with a command is decided
  // after it.
  task automatic drive(bit command, int group, bit load, bit value, int slot, bit last);
    if (command) begin
      cmd_cycle <= cycle + 1;
      cmd_group <= group[`KAY_GROUP_W-1:0];
      cmd_load  <= load;
      cmd_value <= value;
      if (load) model_load(group);
      else model_link(group, value, cycle + 1);
    end
    if (slot >= 0) begin
      ask_cycle[slot] <= cycle + 1;
      sent_link[slot] <= last;
      model_decide(slot, last, cycle + 1);
    end
    idle();
  endtask

  task automatic load(int group, int slot = -1, bit last = 1'b0);
    drive(1'b1, group, 1'b1, 1'b0, slot, last);
  endtask

  task automatic link(int group, bit value, int slot = -1, bit last = 1'b0);
    drive(1'b1, group, 1'b0, value, slot, last);
  endtask

  task automatic decide(int slot, bit last);
    drive(1'b0, 0, 1'b0, 1'b0, slot, last);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic settle(string what);
    int waited = 0;
    idle();
    while (busy != '0 && waited < BUSY_LIMIT) begin
      idle();
      waited++;
    end
    if (busy != '0) fail($sformatf("%s: slots %b still busy after %0d cycles", what, busy, waited));
    repeat (SETTLE) idle();
    if (expected.size() != 0)
      fail($sformatf(
           "%s: %0d toggles missing, the first of group %0d",
           what,
           expected.size(),
           expected[0].group
           ));
    expected.delete();
    for (int g = 0; g < GROUPS; g++) begin
      if (link_current[g] != model_current[g] || int'(link_gen[g*GEN_W+:GEN_W]) != model_gen[g])
        fail($sformatf(
             "%s: group %0d uplink %0d generation %0d, expected %0d %0d",
             what,
             g,
             link_current[g],
             link_gen[g*GEN_W+:GEN_W],
             model_current[g],
             model_gen[g]
             ));
    end
  endtask

  // Idle until a group's last change is the given number of cycles old
  task automatic age_to(int group, int age);
    while (cycle - model_changed[group] < age) idle();
  endtask

  // ==========================================================================
  // Setup
  // ==========================================================================
  // Two groups with their own parent ports and parent timeouts, four slots
  // each (A to D of the first group, E to H of the second)

  int group_a;
  int group_b;
  int slots_a [4];
  int slots_b [4];

  function automatic void pick_ports(int group);
    group_parent[group]   = $urandom_range(7);
    group_parent2[group]  = (group_parent[group] + 1 + $urandom_range(6)) % 8;
    group_ptimeout[group] = 6 * SLACK + $urandom_range(100);
  endfunction

  task automatic setup();
    int order[$];
    test_name = "setup";
    group_a   = $urandom_range(GROUPS - 1);
    group_b   = (group_a + 1 + $urandom_range(GROUPS - 2)) % GROUPS;
    pick_ports(group_a);
    pick_ports(group_b);
    for (int s = 0; s < SLOTS; s++) order.push_back(s);
    order.shuffle();
    for (int s = 0; s < 4; s++) begin
      slots_a[s] = order[s];
      slots_b[s] = order[s+4];
      allocate(slots_a[s], group_a);
      allocate(slots_b[s], group_b);
    end
    settle("after reset");
    load(group_a);
    load(group_b);
    settle("after LOAD");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // A toggle, then a decision of a slot already on the new uplink
  task automatic test_toggle_then_decision();
    test_name = "toggle_then_decision";
    for (int gap = 1; gap <= 4; gap++) begin
      load(group_a);
      settle("LOAD");
      decide(slots_a[0], 1'b0);
      repeat (gap - 1) idle();
      decide(slots_a[1], 1'b1);
      settle($sformatf("decision %0d cycles after a toggle", gap));
    end
  endtask

  // A LINK, then a decision of a slot on the uplink that it set
  task automatic test_link_then_decision();
    test_name = "link_then_decision";
    for (int gap = 0; gap <= 3; gap++) begin
      load(group_a);
      settle("LOAD");
      if (gap == 0) begin
        link(group_a, 1'b1, slots_a[2], 1'b1);
      end else begin
        link(group_a, 1'b1);
        repeat (gap - 1) idle();
        decide(slots_a[2], 1'b1);
      end
      settle($sformatf("decision %0d cycles after a LINK", gap));
    end

    // A LINK to the current uplink starts no hold-off
    load(group_a);
    settle("LOAD");
    link(group_a, 1'b0);
    decide(slots_a[2], 1'b0);
    settle("decision after a LINK to the current uplink");
  endtask

  // Decisions of two groups back to back, then one of the first group
  task automatic test_two_groups();
    test_name = "two_groups";
    load(group_a);
    load(group_b);
    settle("LOAD");
    decide(slots_a[0], 1'b0);
    decide(slots_b[0], 1'b0);
    decide(slots_a[1], 1'b1);
    settle("decisions of two groups back to back");
    decide(slots_b[1], 1'b0);
    decide(slots_a[3], 1'b0);
    settle("decisions on the old uplinks");
  endtask

  // Decisions inside and past the hold-off of a toggle
  task automatic test_after_hold_off();
    test_name = "after_hold_off";
    age_to(group_a, group_ptimeout[group_a] - 2 * SLACK);
    decide(slots_a[1], 1'b1);
    settle("decision inside the hold-off");
    age_to(group_a, group_ptimeout[group_a] + SLACK);
    decide(slots_a[1], 1'b1);
    decide(slots_a[0], 1'b0);
    settle("decision after the hold-off");
    age_to(group_b, group_ptimeout[group_b] + SLACK);
    decide(slots_b[2], 1'b0);
    decide(slots_b[3], 1'b1);
    settle("decisions of the second group after its hold-off");
    age_to(group_a, group_ptimeout[group_a] + SLACK);
    decide(slots_a[3], 1'b1);
    decide(slots_a[2], 1'b0);
    settle("decisions on the old and the current uplink after the hold-off");
  endtask

  // A LOAD in the hold-off, then a due decision
  task automatic test_load_then_decision();
    test_name = "load_then_decision";
    for (int gap = 0; gap <= 2; gap++) begin
      load(group_a);
      settle("LOAD");
      decide(slots_a[0], 1'b0);
      settle("toggle before the LOAD");
      if (gap == 0) begin
        load(group_a, slots_a[1], 1'b0);
      end else begin
        load(group_a);
        repeat (gap - 1) idle();
        decide(slots_a[1], 1'b0);
      end
      settle($sformatf("decision %0d cycles after a LOAD", gap));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    now = TIME_W'($urandom);
    for (int s = 0; s < SLOTS; s++) ask_cycle[s] = -1;
    model_reset();
    repeat (4) idle();
    rst_n <= 1'b1;
    repeat (2) idle();

    setup();
    test_toggle_then_decision();
    test_link_then_decision();
    test_two_groups();
    test_after_hold_off();
    test_load_then_decision();

    $display("%0d toggles seen", toggles);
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
