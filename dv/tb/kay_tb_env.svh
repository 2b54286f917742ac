// ============================================================================
// kay_tb_env.svh
// Environment: devices, model, scoreboard and end-of-test checks
// ============================================================================

class kay_env;
  int                 ports;
  int                 lanes;
  int                 slots;
  int                 max_members;
  virtual kay_axil_if axil;
  string              folder;

  kay_scenario        scenario;
  kay_model           model;
  kay_scoreboard      sb;
  kay_host            host;
  kay_port_driver     drivers[MAX_PORTS];
  kay_egress_sink     sinks[MAX_PORTS];
  kay_member          members[$];
  kay_member          member_of[int];

  int                 errors;

  // Watchdogs: total cycles, and cycles without any transfer while members wait
  longint             cycle_limit = 400000;
  longint             stall_limit = 20000;

  // Set by tests that never repeat a packet, so that duplicate and late
  // counters must stay at zero
  bit                 calm = 1;

  // Set by tests that inject memory errors, and by tests that clear the
  // first-error capture or its interrupt cause themselves
  bit                 ecc_expected;
  bit                 capture_touched;

  function new(int ports, int lanes, int slots, int max_members, virtual kay_axil_if axil, string folder);
    string problem;
    this.ports = ports;
    this.lanes = lanes;
    this.slots = slots;
    this.max_members = max_members;
    this.axil = axil;
    this.folder = folder;
    void'($value$plusargs("CYCLES=%d", cycle_limit));

    scenario = new(ports, lanes, slots, max_members);
    model = new(ports, lanes, slots, max_members);
    sb = new(this);
    host = new(axil, this);
    for (int port = 0; port < ports; port++) begin
      drivers[port] = new(port, ingress_ports[port], this);
      sinks[port] = new(port, egress_ports[port], this);
    end
    problem = scenario.load(folder);
    if (problem != "") fail(problem);
    sb.scenario = scenario;
    foreach (scenario.groups[index]) begin
      kay_group_cfg cfg = scenario.groups[index];
      foreach (cfg.ranks[slot]) begin
        kay_member member = new(cfg, cfg.ranks[slot], drivers[cfg.port_of[cfg.ranks[slot]]]);
        members.push_back(member);
        member_of[cfg.gid*256+cfg.ranks[slot]] = member;
      end
    end
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 40) $display("check failed at cycle %0d: %s", now, text);
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at cycle %0d", now);
      $finish;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Start and reset
  // --------------------------------------------------------------------------

  task start();
    host.idle();
    for (int port = 0; port < ports; port++) begin
      automatic int index = port;
      fork
        drivers[index].run();
        sinks[index].run();
      join_none
    end
    fork
      watchdog();
    join_none
  endtask

  task watchdog();
    forever begin
      @(posedge axil.clk);
      if (now > cycle_limit) begin
        fail($sformatf("watchdog: still running after %0d cycles", cycle_limit));
        finish();
      end
      if (now % 64 == 0) foreach (members[index]) members[index].poll();
      if (!members_done() && now - last_activity() > stall_limit) begin
        fail($sformatf("watchdog: no transfer for %0d cycles while members wait", stall_limit));
        report_waiting();
        finish();
      end
    end
  endtask

  function longint last_activity();
    longint latest = 0;
    for (int port = 0; port < ports; port++) begin
      if (drivers[port].last_activity > latest) latest = drivers[port].last_activity;
      if (sinks[port].last_activity > latest) latest = sinks[port].last_activity;
    end
    return latest;
  endfunction

  // Everything the engine and the testbench know is dropped; the groups must
  // be loaded again
  task reset(int cycles);
    axil.rst_n <= 1'b0;
    @(posedge axil.clk);
    host.idle();
    for (int port = 0; port < ports; port++) drivers[port].flush();
    foreach (members[index]) members[index].reset();
    model.reset();
    sb.reset();
    repeat (cycles - 1) @(posedge axil.clk);
    axil.rst_n <= 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------

  task load_all();
    foreach (scenario.groups[index]) host.load(scenario.groups[index]);
  endtask

  function kay_member member(int group, int rank);
    return member_of[group*256+rank];
  endfunction

  // Queue every chunk of every group in chunk order, interleaving the members
  // of each port; each member starts after its own skew
  function void plan_all(int skew_max, int first = 0, int last = -1);
    int longest = 0;
    foreach (scenario.groups[index]) if (scenario.groups[index].chunks > longest) longest = scenario.groups[index].chunks;
    if (last < 0 || last >= longest) last = longest - 1;
    foreach (members[index]) members[index].skew = now + $urandom_range(skew_max, 0);
    for (int chunk_index = first; chunk_index <= last; chunk_index++)
      foreach (members[index]) begin
        kay_member member = members[index];
        if (chunk_index < member.cfg.chunks) member.plan(member.cfg.chunk_at(chunk_index), member.skew);
      end
  endfunction

  function bit ports_sending();
    for (int port = 0; port < ports; port++) if (drivers[port].sending) return 1;
    return 0;
  endfunction

  function bit members_done();
    foreach (members[index]) if (!members[index].finished()) return 0;
    return 1;
  endfunction

  task wait_members(longint limit);
    longint start = now;
    while (!members_done()) begin
      @(posedge axil.clk);
      if (now - start > limit) begin
        fail($sformatf("members not finished %0d cycles after the start of traffic", limit));
        report_waiting();
        return;
      end
    end
  endtask

  function void report_waiting();
    int shown = 0;
    foreach (members[index]) begin
      kay_member member = members[index];
      foreach (member.state[chunk_index])
        if (member.state[chunk_index] == kay_member::PENDING && shown++ < 10)
          $display("  waiting: group %0d rank %0d chunk %0d", member.cfg.gid, member.rank,
                   member.cfg.chunk_at(chunk_index));
    end
  endfunction

  // Quiet egress for a while, and nothing left to send
  task drain(int quiet = 300);
    int idle_cycles = 0;
    longint start = now;
    while (idle_cycles < quiet) begin
      bit active = 0;
      @(posedge axil.clk);
      for (int port = 0; port < ports; port++)
        active |= sinks[port].in_packet || egress_ports[port].tvalid || drivers[port].queued() > 0 ||
            now - drivers[port].last_activity < 2;
      idle_cycles = active ? 0 : idle_cycles + 1;
      if (now - start > stall_limit * 2) begin
        fail("egress never went quiet");
        return;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------

  task read_all_counters(output int counters[MAX_PORTS][COUNTERS]);
    int values[COUNTERS];
    for (int port = 0; port < ports; port++) begin
      host.read_counters(port, values);
      for (int index = 0; index < COUNTERS; index++) counters[port][index] = values[index];
    end
  endtask

  task check_end();
    int counters[MAX_PORTS][COUNTERS];
    int values[COUNTERS];
    int accepted = 0;
    read_all_counters(counters);
    for (int port = 0; port < ports; port++) begin
      for (int index = 0; index < COUNTERS; index++) values[index] = counters[port][index];
      model.check_counters(port, values, calm);
      for (int index = 0; index < COUNTERS; index++) if (values[index] > 0) sb.cover_counters.sample(index);
      accepted += values[`KAY_RSN_ACCEPTED];
      $display("port %0d counters: %0d accepted, %0d err %0d len %0d keep %0d prot %0d unk %0d rank %0d fmt, %0d dup %0d late %0d busy %0d drain, sent %0d abort %0d result %0d nack",
               port, values[0], values[1], values[2], values[3], values[4], values[5], values[6], values[7],
               values[8], values[9], values[10], values[11], values[12], values[13], values[14]);
    end
    model.check_chunks();
    model.check_totals(accepted);
    check_statistics(counters);
    if (!members_done()) report_waiting();
  endtask

  // Second set of port counters, per-group counters against the per-port
  // ones, completion records, ECC counters and the first-error capture
  task check_statistics(int counters[MAX_PORTS][COUNTERS]);
    int values[COUNTERS];
    int group_values[GROUP_COUNTERS];
    int port_sum[4] = '{0, 0, 0, 0};
    int group_sum[4] = '{0, 0, 0, 0};
    int drops = 0;
    int groups_read = 0;
    bit [31:0] flags;
    bit [31:0] done;
    bit [31:0] aborted;
    bit [31:0] corrected;
    bit [31:0] uncorrected;

    for (int port = 0; port < ports; port++) begin
      host.read_counters2(port, values);
      model.check_counters2(port, values);
      port_sum[0] += counters[port][`KAY_RSN_ACCEPTED];
      for (int index = `KAY_RSN_ERRORED; index <= `KAY_RSN_FORMAT; index++) port_sum[1] += counters[port][index];
      port_sum[2] += counters[port][`KAY_RSN_DUPLICATE] + counters[port][`KAY_RSN_LATE];
      port_sum[3] += counters[port][`KAY_RSN_BUSY] + counters[port][`KAY_RSN_DRAINING];
      for (int index = `KAY_RSN_ERRORED; index <= `KAY_RSN_LATE; index++) drops += counters[port][index];
    end

    for (int group = 0; group < GROUPS; group++) begin
      if (!model.touched[group] && !scenario.by_id.exists(group)) continue;
      host.read_group_counters(group, group_values);
      model.check_group_counters(group, group_values, calm);
      groups_read++;
      group_sum[0] += group_values[`KAY_GCNT_ACCEPTED];
      group_sum[1] += group_values[`KAY_GCNT_FAULT];
      group_sum[2] += group_values[`KAY_GCNT_REDUNDANT];
      group_sum[3] += group_values[`KAY_GCNT_NACKED];
    end
    foreach (port_sum[index])
      if (port_sum[index] != group_sum[index])
        fail($sformatf("per-group %s counters add up to %0d over %0d groups, per-port counters to %0d",
                       index == 0 ? "accepted" : index == 1 ? "fault" : index == 2 ? "redundant" : "nacked",
                       group_sum[index], groups_read, port_sum[index]));
    $display("group counters: %0d groups read, %0d accepted, %0d faults, %0d redundant, %0d nacked", groups_read,
             group_sum[0], group_sum[1], group_sum[2], group_sum[3]);

    foreach (scenario.groups[index]) begin
      int group = scenario.groups[index].gid;
      if (!model.groups[group].loaded_once) continue;
      host.read_record(group, flags, done, aborted);
      model.check_record(group, flags, done, aborted);
      model.check_status(group);
    end

    host.read_ok(`KAY_REG_ECC_CORR, corrected);
    host.read_ok(`KAY_REG_ECC_UNCORR, uncorrected);
    if (!ecc_expected && (corrected != 0 || uncorrected != 0))
      fail($sformatf("ECC counters %0d corrected, %0d uncorrectable in a run without injected errors", corrected,
                     uncorrected));
    if (!capture_touched) check_capture(counters, drops + uncorrected);
  endtask

  // The capture holds one of the errors counted since reset, and more is set
  // when there was another
  task check_capture(int counters[MAX_PORTS][COUNTERS], int errors_seen);
    bit [31:0] info;
    bit [31:0] chunk;
    bit [31:0] causes;
    int reason;
    int kind;
    int port;
    host.read_ok(`KAY_REG_ERR_INFO, info);
    host.read_ok(`KAY_REG_ERR_CHUNK, chunk);
    host.read_ok(`KAY_REG_INT_STATUS, causes);
    reason = info[3:0];
    kind = info[5:4];
    port = info[10:8];
    if (info[7] != (errors_seen > 0))
      fail($sformatf("ERR_INFO %08h with %0d errors counted", info, errors_seen));
    if (causes[`KAY_INT_FIRST_ERROR] != (errors_seen > 0))
      fail($sformatf("first_error cause %0d with %0d errors counted", causes[`KAY_INT_FIRST_ERROR], errors_seen));
    if (causes[`KAY_INT_TREE_ERROR]) fail("tree_error cause set in flat mode");
    if (errors_seen == 0) return;
    if (info[6] != (errors_seen > 1))
      fail($sformatf("ERR_INFO more bit %0d with %0d errors counted", info[6], errors_seen));
    if (kind == 0) begin
      if (reason < `KAY_RSN_ERRORED || reason > `KAY_RSN_LATE || port >= ports || counters[port][reason] == 0)
        fail($sformatf("ERR_INFO %08h names a drop that no counter holds", info));
      else if (!model.touched[info[23:16]])
        fail($sformatf("ERR_INFO %08h names group %0d, which no packet carried", info, info[23:16]));
    end else if (kind != 1 || !ecc_expected) begin
      fail($sformatf("ERR_INFO %08h has kind %0d", info, kind));
    end
    $display("first error: ERR_INFO %08h ERR_CHUNK %04h", info, chunk);
  endtask

  function void finish();
    sb.report();
    errors += model.error_count;
    if (errors == 0) $display("TEST PASSED at cycle %0d", now);
    else $display("TEST FAILED: %0d errors by cycle %0d", errors, now);
    $finish;
  endfunction
endclass
