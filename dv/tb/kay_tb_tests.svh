// ============================================================================
// kay_tb_tests.svh
// Top-level tests
// ============================================================================

// ----------------------------------------------------------------------------
// Base test
// ----------------------------------------------------------------------------

class kay_test;
  kay_env env;
  int     reset_cycles = 16;

  function new(kay_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  task main();
    env.start();
    env.reset(reset_cycles);
    cycles(2);
    if (env.errors == 0) body();
    env.finish();
  endtask

  task cycles(int count);
    repeat (count) @(posedge env.axil.clk);
  endtask

  function int plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Common end: wait for the members, let the egress drain, check counters
  task finish_traffic(longint limit);
    env.wait_members(limit);
    env.drain();
    env.check_end();
  endtask

  task read_counter(int port, int index, output int value);
    bit [31:0] word;
    env.host.read_ok(`KAY_REG_PORT_CNT + 16'h40 * port + 4 * index, word);
    value = word;
  endtask

  task expect_counter(int port, int index, int value, string what);
    int seen;
    read_counter(port, index, seen);
    if (seen != value)
      env.fail($sformatf("%s: port %0d %s counter %0d, expected %0d", what, port, counter_name(index), seen, value));
  endtask

  task expect_register(bit [15:0] address, bit [31:0] value, bit [31:0] mask, string what);
    bit [31:0] seen;
    env.host.read_ok(address, seen);
    if ((seen & mask) != (value & mask))
      env.fail($sformatf("%s: register %04h reads %08h, expected %08h under mask %08h", what, address, seen, value,
                         mask));
  endtask

  // Wait until a member has settled a chunk
  task wait_chunk(kay_member member, int chunk, int limit);
    longint start = now;
    while (member.waiting(chunk)) begin
      cycles(1);
      if (now - start > limit) begin
        env.fail($sformatf("group %0d rank %0d chunk %0d not settled after %0d cycles", member.cfg.gid,
                           member.rank, chunk, limit));
        return;
      end
    end
  endtask

  task wait_group_chunk(kay_group_cfg cfg, int chunk, int limit);
    foreach (cfg.ranks[index]) wait_chunk(env.member(cfg.gid, cfg.ranks[index]), chunk, limit);
  endtask

  // Move a member's queued first send of a chunk to a later cycle
  function void delay_send(kay_member member, int chunk, longint ready_time);
    foreach (member.driver.requests[index])
      if (member.driver.requests[index].member == member && member.driver.requests[index].chunk == chunk)
        member.driver.requests[index].ready_time = ready_time;
  endfunction

  function void set_ready(kay_ready_e mode);
    for (int port = 0; port < env.ports; port++) env.sinks[port].mode = mode;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Traffic: every group's chunks with skew, faults and backpressure by plusarg
// ----------------------------------------------------------------------------

class kay_test_traffic extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    string ready;
    int skew = plusarg("SKEW", 100);
    int inject = plusarg("INJECT", 0);
    int late = plusarg("LATE", 0);
    int corrupt = plusarg("CORRUPT", 0);
    int expect_busy = plusarg("EXPECT_BUSY", 0);
    int expect_abort = plusarg("EXPECT_ABORT", 0);

    if (!$value$plusargs("READY=%s", ready)) ready = "open";
    env.scenario.short_header_permille = plusarg("SHORT_HEADER", 0);
    for (int port = 0; port < env.ports; port++) begin
      kay_egress_sink sink = env.sinks[port];
      if (ready == "random") sink.mode = READY_RANDOM;
      else if (ready == "long") sink.mode = READY_LONG;
      else if (ready == "mixed") sink.mode = kay_ready_e'(port % 3);
      env.drivers[port].beat_gap_permille = plusarg("GAPS", 0);
      env.drivers[port].packet_gap_max = plusarg("PACKET_GAP", 0);
      env.drivers[port].max_ahead = plusarg("AHEAD", 0);
      env.drivers[port].inject_permille = inject;
      env.drivers[port].corrupt_permille = corrupt;
      if (plusarg("REDUCE_FAULTS", 0) > 0) begin
        env.drivers[port].fault_mask |= REDUCE_FAULTS;
        env.drivers[port].corrupt_mask |= REDUCE_FAULTS;
      end
      if (plusarg("SCALE_FAULTS", 0) > 0) begin
        env.drivers[port].fault_mask |= SCALE_FAULTS;
        env.drivers[port].corrupt_mask |= SCALE_FAULTS;
      end
    end
    foreach (env.members[index]) begin
      env.members[index].late_permille = late;
      if (corrupt > 0 || plusarg("COUNT_FAULTS", 0) > 0)
        env.members[index].resend_after = 2 * env.members[index].cfg.timeout + 2000;
    end
    if (late > 0 || corrupt > 0 || plusarg("DUPLICATES", 0) > 0 || plusarg("COUNT_FAULTS", 0) > 0) env.calm = 0;
    if (plusarg("DUPLICATES", 0) > 0)
      for (int port = 0; port < env.ports; port++) env.drivers[port].fault_mask |= 1 << FAULT_DUPLICATE;

    // A copy with another count can take the slot first, and the chunk then
    // recovers through its timeout
    if (plusarg("COUNT_FAULTS", 0) > 0)
      for (int port = 0; port < env.ports; port++) env.drivers[port].fault_mask = 1 << FAULT_COUNT;

    env.load_all();
    env.plan_all(skew);
    finish_traffic(plusarg("LIMIT", 200000));

    if (expect_busy && env.sb.nacks[`KAY_OP_NACK_BUSY] == 0) env.fail("the run produced no busy NACK");
    if (expect_abort && env.sb.nacks[`KAY_OP_NACK_ABORT] == 0) env.fail("the run produced no abort NACK");
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// All members of a chunk in the same cycle
// ----------------------------------------------------------------------------

class kay_test_same_cycle extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    int together = 0;
    int total = 0;
    env.load_all();
    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      for (int index = 0; index < cfg.chunks; index++) begin
        int chunk = cfg.chunk_at(index);
        longint start = now + 4;
        foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, start);
        wait_group_chunk(cfg, chunk, 5000);
        total++;
        if (env.sb.same_arrival(cfg.gid * 65536 + chunk)) begin
          together++;
          env.sb.cover_events.sample(COVER_SAME_CYCLE);
        end
        cycles(8);
      end
    end
    $display("same cycle: %0d of %0d chunks had every member's last beat in one cycle", together, total);
    if (together == 0) env.fail("no chunk had its members arrive in one cycle");
    env.drain();
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// Every drop reason and tracker outcome in its own counter
// ----------------------------------------------------------------------------

class kay_test_drop_reasons extends kay_test;
  int counts[MAX_PORTS][COUNTERS];

  function new(kay_env env);
    super.new(env);
  endfunction

  task snapshot();
    int values[COUNTERS];
    for (int port = 0; port < env.ports; port++) begin
      env.host.read_counters(port, values);
      for (int index = 0; index < COUNTERS; index++) counts[port][index] = values[index];
    end
  endtask

  // Compare every drop counter with the last snapshot plus the given changes
  task expect_changes(string step, int port, int changes[COUNTERS]);
    int values[COUNTERS];
    env.host.read_counters(port, values);
    for (int index = `KAY_RSN_ERRORED; index <= `KAY_RSN_DRAINING; index++)
      if (values[index] != counts[port][index] + changes[index])
        env.fail($sformatf("%s: port %0d %s counter went from %0d to %0d, expected +%0d", step, port,
                           counter_name(index), counts[port][index], values[index], changes[index]));
  endtask

  task send_extra(kay_member member, int chunk, kay_fault_e fault);
    kay_request request = member.queue(chunk, now, fault, 0, 1);
    while (member.driver.requests.size() > 0) cycles(1);
    cycles(40);
  endtask

  virtual task body();
    kay_group_cfg all = env.scenario.groups[0];
    kay_group_cfg pair = env.scenario.groups[1];
    kay_group_cfg spare = env.scenario.groups[2];
    kay_member first = env.member(pair.gid, pair.ranks[0]);
    kay_member second = env.member(pair.gid, pair.ranks[1]);
    kay_member opener;
    kay_member closer;
    int changes[COUNTERS];
    int chunk;

    env.calm = 0;
    env.load_all();

    // Ingress faults on every port
    snapshot();
    for (int port = 0; port < env.ports; port++) begin
      kay_member member = null;
      foreach (all.ranks[slot]) if (all.port_of[all.ranks[slot]] == port) member = env.member(all.gid, all.ranks[slot]);
      if (member == null) continue;
      for (int fault = FAULT_ERRORED; fault <= FAULT_FORMAT; fault++)
        send_extra(member, all.chunk_at(0), kay_fault_e'(fault));
      foreach (changes[index]) changes[index] = 0;
      changes[`KAY_RSN_ERRORED] = 1;
      changes[`KAY_RSN_LENGTH] = 4;
      changes[`KAY_RSN_KEEP] = 3;
      changes[`KAY_RSN_PROTOCOL] = 1;
      changes[`KAY_RSN_UNKNOWN] = 1;
      changes[`KAY_RSN_RANK] = 3;
      changes[`KAY_RSN_FORMAT] = 1;
      expect_changes("ingress faults", port, changes);
    end

    // Duplicate while the slot accepts, then late after completion
    chunk = pair.chunk_at(0);
    snapshot();
    first.plan(chunk, now);
    cycles(200);
    send_extra(first, chunk, FAULT_DUPLICATE);
    second.plan(chunk, now);
    wait_group_chunk(pair, chunk, 3000);
    cycles(100);
    send_extra(first, chunk, FAULT_LATE);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_DUPLICATE] = 1;
    changes[`KAY_RSN_LATE] = 1;
    expect_changes("duplicate and late", first.port, changes);

    // Count that differs from the slot's count
    chunk = pair.chunk_at(1);
    snapshot();
    first.plan(chunk, now);
    cycles(200);
    send_extra(second, chunk, FAULT_COUNT);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_LENGTH] = 1;
    expect_changes("count mismatch", second.port, changes);
    second.plan(chunk, now);
    wait_group_chunk(pair, chunk, 3000);

    // Before the window base, and beyond the window
    snapshot();
    send_extra(first, (pair.base - 1) & 16'hFFFF, FAULT_LATE);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_LATE] = 1;
    expect_changes("before the window", first.port, changes);
    snapshot();
    send_extra(first, pair.chunk_at(2 + WINDOW), FAULT_NONE);
    send_extra(first, pair.chunk_at(2 + 32767), FAULT_NONE);
    cycles(100);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_BUSY] = 2;
    expect_changes("beyond the window", first.port, changes);
    snapshot();
    send_extra(first, pair.chunk_at(2 + 32768), FAULT_NONE);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_LATE] = 1;
    expect_changes("half the chunk space ahead", first.port, changes);
    env.sb.cover_events.sample(COVER_BUSY_WINDOW);

    // Quota: the second open chunk of a one-slot group is refused
    snapshot();
    first.busy_delay_min = 1500;
    first.busy_delay_max = 2000;
    first.plan(pair.chunk_at(2), now);
    first.plan(pair.chunk_at(3), now);
    cycles(300);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_BUSY] = 1;
    expect_changes("quota", first.port, changes);
    env.sb.cover_events.sample(COVER_BUSY_QUOTA);
    second.plan(pair.chunk_at(2), now);
    second.plan(pair.chunk_at(3), now);
    wait_group_chunk(pair, pair.chunk_at(3), 5000);

    // Draining while a chunk holds a slot, then unknown once the group is free
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h1);
    opener = env.member(spare.gid, spare.ranks[0]);
    closer = env.member(spare.gid, spare.ranks[1]);
    opener.plan(spare.chunk_at(0), now);
    cycles(200);
    env.host.teardown(spare.gid);
    snapshot();
    closer.plan(spare.chunk_at(1), now);
    wait_chunk(closer, spare.chunk_at(1), 3000);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_DRAINING] = 1;
    expect_changes("draining", closer.port, changes);
    closer.plan(spare.chunk_at(0), now);

    // Copies streamed across the free, so that some are looked up while the
    // group drains and reach the tracker after it is free
    repeat (plusarg("FREE_STREAM", 64)) void'(opener.queue(spare.chunk_at(1), now, FAULT_NONE, 0, 1));
    wait_group_chunk(spare, spare.chunk_at(0), 3000);
    env.host.wait_free(spare.gid, 5000);
    while (opener.driver.requests.size() > 0) cycles(1);
    cycles(40);
    cycles(4);
    if (!env.axil.irq) env.fail("irq low after a group was freed with the interrupt enabled");
    expect_register(`KAY_REG_INT_STATUS, 32'h1, 32'h1, "group_freed cause");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1);
    cycles(4);
    if (env.axil.irq) env.fail("irq still high after the cause was cleared");
    snapshot();
    send_extra(opener, spare.chunk_at(1), FAULT_NONE);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_RSN_UNKNOWN] = 1;
    expect_changes("freed group", opener.port, changes);

    // The remaining chunks run to the end
    foreach (env.members[index]) if (env.members[index].cfg.gid == spare.gid) env.members[index].abandon_all();
    first.busy_delay_min = 40;
    first.busy_delay_max = 300;
    env.plan_all(50);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// Timeout with retries
// ----------------------------------------------------------------------------

class kay_test_timeout extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    int late_sends = 0;
    env.calm = 0;
    env.load_all();
    env.plan_all(100);

    // Hold back one member of every third chunk until past its timeout
    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      for (int index = 1; index < cfg.chunks; index += 3) begin
        kay_member member = env.member(cfg.gid, cfg.ranks[$urandom_range(cfg.ranks.size() - 1, 0)]);
        delay_send(member, cfg.chunk_at(index), now + cfg.timeout + 600 + 400 * index);
        late_sends++;
      end
    end
    finish_traffic(400000);
    $display("timeout: %0d held-back sends, %0d abort NACKs", late_sends, env.sb.nacks[`KAY_OP_NACK_ABORT]);
    if (env.sb.nacks[`KAY_OP_NACK_ABORT] == 0) env.fail("no chunk was aborted");
  endtask
endclass

// ----------------------------------------------------------------------------
// Last member arriving at the timeout
// ----------------------------------------------------------------------------

class kay_test_timeout_race extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg cfg = env.scenario.groups[0];
    int completed_first = 0;
    int aborted = 0;
    int first_offset = cfg.timeout + plusarg("START", -24);
    int offset = first_offset;
    env.calm = 0;
    env.load_all();
    for (int index = 0; index < cfg.chunks; index++) begin
      int chunk = cfg.chunk_at(index);
      int aborts_before = env.sb.nacks[`KAY_OP_NACK_ABORT];
      longint start = now + 2;
      kay_member last = env.member(cfg.gid, cfg.ranks[cfg.ranks.size()-1]);
      foreach (cfg.ranks[slot]) if (cfg.ranks[slot] != last.rank) env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, start);
      last.plan(chunk, start + offset);
      wait_group_chunk(cfg, chunk, cfg.timeout * 4 + 4000);
      if (env.sb.nacks[`KAY_OP_NACK_ABORT] == aborts_before) begin
        completed_first++;
        env.sb.cover_events.sample(COVER_RACE_COMPLETED);
      end else begin
        aborted++;
        env.sb.cover_events.sample(COVER_RACE_ABORTED);
      end
      offset += plusarg("STEP", 2);
      if (offset > cfg.timeout + env.slots + 40) offset = first_offset;
      cycles(60);
    end
    $display("timeout race: %0d chunks completed at the first attempt, %0d aborted and resent", completed_first,
             aborted);
    env.drain();
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// A copy arriving while the slot's result is read
// ----------------------------------------------------------------------------

class kay_test_copy_race extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg cfg = env.scenario.groups[0];
    int spacing = cfg.in_beats() + 1;
    int counters[MAX_PORTS][COUNTERS];
    int repeats = 0;
    int duplicate = 0;
    int late = 0;
    env.calm = 0;
    env.load_all();
    for (int index = 0; index < cfg.chunks; index++) begin
      int chunk = cfg.chunk_at(index);
      longint start = now + 2;
      kay_member echo = env.member(cfg.gid, cfg.ranks[index % cfg.ranks.size()]);
      int lag = (index * spacing / 3) % (spacing * 3);

      // The repeat follows the echo's own packet; the others trail by a lag
      // that moves it from after the last member to before it
      foreach (cfg.ranks[slot])
        env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, cfg.ranks[slot] == echo.rank ? start : start + lag);
      void'(echo.queue(chunk, start, FAULT_DUPLICATE, 0, 1));
      repeats++;
      wait_group_chunk(cfg, chunk, 5000);
      cycles(50);
    end
    env.drain();
    env.read_all_counters(counters);
    for (int port = 0; port < env.ports; port++) begin
      duplicate += counters[port][`KAY_RSN_DUPLICATE];
      late += counters[port][`KAY_RSN_LATE];
    end
    $display("copy race: %0d repeated copies, %0d dropped as duplicate, %0d as late", repeats, duplicate, late);
    if (duplicate > 0) env.sb.cover_events.sample(COVER_COPY_DUPLICATE);
    if (late > 0) env.sb.cover_events.sample(COVER_COPY_LATE);
    if (duplicate + late != repeats)
      env.fail($sformatf("%0d repeated copies but %0d duplicate and late drops", repeats, duplicate + late));
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// Teardown with chunks in flight, then a new load of the group
// ----------------------------------------------------------------------------

class kay_test_teardown extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg torn[$];
    int status;
    int generation[2];
    int total_chunks = 0;
    env.calm = 0;
    env.model.decision_slack = 4000;
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h1);
    env.load_all();
    foreach (env.scenario.groups[index]) total_chunks += env.scenario.groups[index].chunks;
    env.plan_all(200);

    // Tear down two groups with chunks open
    while (env.sb.results < total_chunks) cycles(10);
    torn.push_back(env.scenario.groups[0]);
    torn.push_back(env.scenario.groups[1]);
    foreach (torn[index]) begin
      env.host.group_state(torn[index].gid, status, generation[index]);
      env.host.teardown(torn[index].gid);
    end
    foreach (torn[index]) begin
      env.host.wait_free(torn[index].gid, torn[index].timeout * 4 + 20000);
      foreach (env.members[slot]) if (env.members[slot].cfg == torn[index]) env.members[slot].abandon_all();
    end
    expect_register(`KAY_REG_INT_STATUS, 32'h1, 32'h1, "group_freed after teardown");
    env.sb.cover_events.sample(COVER_GROUP_FREED);
    if (!env.axil.irq) env.fail("irq low with group_freed set and enabled");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1);
    env.wait_members(200000);

    // Load the first group again at a new base and run it
    torn[0].base = (torn[0].base + 4000) & 16'hFFFF;
    env.host.load(torn[0]);
    env.host.group_state(torn[0].gid, status, generation[1]);
    if (status != STATUS_ACTIVE || generation[1] != ((generation[0] + 1) & 8'hFF))
      env.fail($sformatf("group %0d after its second load: status %0d generation %0d, first generation %0d",
                         torn[0].gid, status, generation[1], generation[0]));
    foreach (env.members[slot])
      if (env.members[slot].cfg == torn[0]) begin
        env.members[slot].reset();
        for (int index = 0; index < torn[0].chunks; index++) env.members[slot].plan(torn[0].chunk_at(index), now);
      end
    finish_traffic(200000);
  endtask
endclass

// ----------------------------------------------------------------------------
// One egress port held while its members are refused busy
// ----------------------------------------------------------------------------

class kay_test_held_port extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  function int open_completions();
    int total = 0;
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      if (cfg.port_mask[0] == 0 && env.sb.completed.exists(cfg.gid)) total += env.sb.completed[cfg.gid];
    end
    return total;
  endfunction

  function void plan_open(int first, int count, int period);
    longint start = now;
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      if (cfg.port_mask[0] != 0) continue;
      for (int step = 0; step < count && first + step < cfg.chunks; step++)
        foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(first + step), start + step * period);
    end
  endfunction

  virtual task body();
    kay_group_cfg held = env.scenario.groups[0];
    kay_group_cfg free_running = env.scenario.groups[1];
    int hold = plusarg("HOLD", 6000);
    int completed_before;
    int during;
    int stalled = 0;
    int worst_other = 0;
    int run[MAX_PORTS];

    int taken;
    int nacked_after;
    int all_chunks;
    longint release_time;
    kay_model_copy copies[$];
    int steps = plusarg("STEPS", 12);
    int period = hold / steps;
    int open_before;
    real open_rate;
    real held_rate;
    env.load_all();

    // Groups without members on port 0 are paced at one chunk per period,
    // first with every port open and then with port 0 held
    open_before = open_completions();
    plan_open(0, steps, period);
    cycles(steps * period);
    open_rate = 1000.0 * (open_completions() - open_before) / (steps * period);

    env.sinks[0].mode = READY_HELD;
    foreach (env.members[index])
      if (env.members[index].cfg.port_mask[0] != 0)
        for (int chunk_index = 0; chunk_index < env.members[index].cfg.chunks; chunk_index++)
          env.members[index].plan(env.members[index].cfg.chunk_at(chunk_index), now + $urandom_range(20, 0));
    plan_open(steps, steps, period);
    open_before = open_completions();
    taken = env.drivers[0].packets_sent;
    completed_before = env.sb.completed.exists(free_running.gid) ? env.sb.completed[free_running.gid] : 0;
    for (int port = 0; port < MAX_PORTS; port++) run[port] = 0;
    repeat (hold) begin
      cycles(1);
      for (int port = 0; port < env.ports; port++) begin
        virtual kay_axis_if vif = ingress_ports[port];
        run[port] = vif.tvalid && !vif.tready ? run[port] + 1 : 0;
        if (port == 0 && run[port] > stalled) stalled = run[port];
        if (port != 0 && run[port] > worst_other) worst_other = run[port];
      end
    end
    held_rate = 1000.0 * (open_completions() - open_before) / hold;
    $display("held port: open groups completed %.2f results per 1,000 cycles with port 0 held, %.2f with it open",
             held_rate, open_rate);
    if (held_rate < 0.95 * open_rate)
      env.fail($sformatf("open groups slowed to %.2f from %.2f results per 1,000 cycles while port 0 was held",
                         held_rate, open_rate));
    during = (env.sb.completed.exists(free_running.gid) ? env.sb.completed[free_running.gid] : 0) - completed_before;
    taken = env.drivers[0].packets_sent - taken;
    $display("held port: port 0 took %0d packets and stalled up to %0d cycles, other ports up to %0d; group %0d completed %0d chunks during the hold",
             taken, stalled, worst_other, free_running.gid, during);

    release_time = now;
    if (during == 0) env.fail("a group without members on the held port made no progress");
    else env.sb.cover_events.sample(COVER_HELD_PROGRESS);
    all_chunks = env.model.all_chunks[0];
    if (env.sb.nacks[`KAY_OP_NACK_BUSY] == 0) env.fail("no busy NACK while the port was held");
    env.sinks[0].mode = READY_OPEN;
    env.plan_all(20);
    finish_traffic(200000);

    // Refusals decided during the hold wait for the port and leave in a burst
    // at the release; at most eight may. Packets of the last cycles before
    // the release may still be in the tracker's pipeline, so they are left out.
    nacked_after = 0;
    copies = env.model.port_copies[0];
    foreach (copies[index]) begin
      kay_model_copy copy = copies[index];
      if (copy.refused && copy.last_time < release_time - plusarg("DECIDED_AFTER", 200) &&
          copy.answer_time >= release_time && copy.answer_time < release_time + plusarg("BURST", 64))
        nacked_after++;
    end
    all_chunks = env.model.all_chunks[0] - all_chunks;
    $display("held port: %0d refusals of port 0 waited for the release, %0d all-chunks busy NACKs after it",
             nacked_after, all_chunks);

    // Eight NACK credits per port; later refusals are answered together, and
    // no packet waits for a credit
    if (nacked_after > 8)
      env.fail($sformatf("%0d refusals waited on the held port, more than its eight NACK credits", nacked_after));
    if (all_chunks == 0) env.fail("no all-chunks busy NACK after the held port was released");
    else env.sb.cover_events.sample(COVER_HELD_ALL_CHUNKS);
    if (stalled > plusarg("OTHER_STALL", 200))
      env.fail($sformatf("port 0 stalled %0d cycles with its egress held", stalled));
    if (worst_other > plusarg("OTHER_STALL", 200))
      env.fail($sformatf("another port stalled %0d cycles while port 0 was held", worst_other));
  endtask
endclass

// ----------------------------------------------------------------------------
// Reset in mid-traffic, with accesses in the first cycle after it
// ----------------------------------------------------------------------------

class kay_test_reset extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  // Every statistic starts from zero after reset, and holds only the drops
  // of the packets taken in the first cycle after it
  task check_cleared(int round);
    int values[COUNTERS];
    int group_values[GROUP_COUNTERS];
    bit [31:0] flags;
    bit [31:0] done;
    bit [31:0] aborted;
    bit [31:0] word;
    for (int port = 0; port < env.ports; port++) begin
      env.host.read_counters2(port, values);
      env.model.check_counters2(port, values);
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (!env.model.touched[group] && !env.scenario.by_id.exists(group)) continue;
      env.host.read_group_counters(group, group_values);
      env.model.check_group_counters(group, group_values, 1);
    end
    foreach (env.scenario.groups[index]) begin
      env.host.read_record(env.scenario.groups[index].gid, flags, done, aborted);
      env.model.check_record(env.scenario.groups[index].gid, flags, done, aborted);
    end
    expect_register(`KAY_REG_ECC_CORR, 0, 32'hFFFF_FFFF, "ECC_CORR after reset");
    expect_register(`KAY_REG_ECC_UNCORR, 0, 32'hFFFF_FFFF, "ECC_UNCORR after reset");

    // The first packets are all dropped as unknown group
    env.host.read_ok(`KAY_REG_ERR_INFO, word);
    if (word[7:0] != {1'b1, 1'(env.ports > 1), 2'd0, 4'(`KAY_RSN_UNKNOWN)})
      env.fail($sformatf("ERR_INFO %08h after the first packets of reset round %0d", word, round));
    expect_register(`KAY_REG_INT_STATUS, 1 << `KAY_INT_FIRST_ERROR, 32'h3F, "INT_STATUS after the first packets");
    if (env.axil.irq != (round % 2 == 1))
      env.fail($sformatf("irq %0d with first_error %s", env.axil.irq, round % 2 ? "enabled" : "disabled"));
  endtask

  function bit wires_busy();
    for (int port = 0; port < env.ports; port++)
      if (ingress_ports[port].tvalid || egress_ports[port].tvalid) return 1;
    return 0;
  endfunction

  // Handshakes at the first edge with rst_n high. No result can exist yet,
  // so a master port is covered by its ready sink and idle tvalid.
  task watch_first_cycle(longint release_time);
    bit masters_ready = 1;
    while (now < release_time) cycles(1);
    if ((env.axil.arvalid && env.axil.arready) || (env.axil.awvalid && env.axil.awready && env.axil.wvalid &&
                                                   env.axil.wready))
      env.sb.cover_reset.sample(COVER_RESET_AXI_LITE);
    for (int port = 0; port < env.ports; port++)
      masters_ready &= egress_ports[port].tready && !egress_ports[port].tvalid;
    if (masters_ready) env.sb.cover_reset.sample(COVER_RESET_MASTER_STREAM);
  endtask

  virtual task body();
    int rounds = plusarg("ROUNDS", 3);
    for (int round = 0; round < rounds; round++) begin
      longint release_time;
      bit in_traffic;
      bit [31:0] status;
      bit [ 1:0] response;
      kay_packet first_packets[$];

      env.host.write_ok(`KAY_REG_INT_ENABLE, 32'hF);
      env.load_all();
      env.plan_all(100);

      // Reset while packets are on the wires: a random time after the first
      // beat, at a cycle with a beat on some port. The traffic of this test
      // lasts some hundreds of cycles, so a wait counted from the plan alone
      // can end after it.
      for (int wait_cycle = 0; wait_cycle < 1000 && !wires_busy(); wait_cycle++) cycles(1);
      cycles($urandom_range(200, 1));
      for (int wait_cycle = 0; wait_cycle < 1000 && !in_traffic; wait_cycle++) begin
        in_traffic = wires_busy();
        if (!in_traffic) cycles(1);
      end
      $display("reset: round %0d, rst_n low from cycle %0d", round, now + 1);
      env.axil.rst_n <= 1'b0;
      if (in_traffic) env.sb.cover_reset.sample(COVER_RESET_IN_TRAFFIC);

      // A packet may still finish at this edge; the testbench forgets the
      // engine's state once the design has sampled the reset
      cycles(1);
      env.host.idle();
      for (int port = 0; port < env.ports; port++) env.drivers[port].flush();
      foreach (env.members[index]) env.members[index].reset();
      env.model.reset();
      env.sb.reset();
      // The first reset is the shortest, a single edge with rst_n low
      cycles(round == 0 ? 0 : $urandom_range(19, 0));

      // One contribution per port waits for the first cycle after reset; every
      // group is free by then, so each lands in the unknown counter
      for (int port = 0; port < env.ports; port++) begin
        kay_request request = new();
        request.member = env.members[port % env.members.size()];
        request.chunk = request.member.cfg.chunk_at(0);
        request.extra = 1;
        env.drivers[port].push(request);
      end
      env.sb.watch_first = 1;
      env.sb.first_packets.delete();
      env.axil.rst_n <= 1'b1;
      release_time = now + 1;
      $display("reset: round %0d, rst_n high from cycle %0d", round, release_time);
      fork
        watch_first_cycle(release_time);
      join_none
      // A read in the first cycle after reset, or a write every other round
      if (round % 2 == 0) begin
        env.host.read(`KAY_REG_STATUS, status, response);
        if (response != 0 || status[0] != 1'b1)
          env.fail($sformatf("STATUS read in the first cycle after reset: %08h response %0d", status, response));
      end else begin
        env.host.write(`KAY_REG_INT_ENABLE, 1 << `KAY_INT_FIRST_ERROR, response);
        if (response != 0) env.fail($sformatf("INT_ENABLE write in the first cycle after reset answered %0d", response));
      end
      while (env.sb.first_packets.size() < env.ports && now < release_time + 200) cycles(1);
      env.sb.watch_first = 0;
      foreach (env.sb.first_packets[index])
        if (env.sb.first_packets[index].first_time == release_time)
          env.sb.cover_reset.sample(COVER_RESET_SLAVE_STREAM);
        else
          env.fail($sformatf("port %0d took its first beat at cycle %0d, reset ended at %0d",
                             env.sb.first_packets[index].port, env.sb.first_packets[index].first_time,
                             release_time));
      if (env.sb.first_packets.size() != env.ports)
        env.fail($sformatf("%0d of %0d ports took a packet after reset", env.sb.first_packets.size(), env.ports));
      cycles(100);
      for (int port = 0; port < env.ports; port++) expect_counter(port, `KAY_RSN_UNKNOWN, 1, "first packet");
      expect_register(`KAY_REG_INT_ENABLE, round % 2 == 0 ? 0 : 1 << `KAY_INT_FIRST_ERROR, 32'hFFFF_FFFF,
                      "INT_ENABLE after reset");
      check_cleared(round);
    end

    // A full run after the last reset
    env.load_all();
    env.plan_all(100);
    finish_traffic(200000);
  endtask
endclass

// ----------------------------------------------------------------------------
// Lost tlast on every port
// ----------------------------------------------------------------------------

class kay_test_lost_tlast extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg cfg = env.scenario.groups[0];
    int index = 0;
    env.load_all();
    for (int port = 0; port < env.ports; port++) begin
      kay_member member = null;
      foreach (cfg.ranks[slot]) if (cfg.port_of[cfg.ranks[slot]] == port) member = env.member(cfg.gid, cfg.ranks[slot]);
      if (member == null || index + 1 >= cfg.chunks) continue;

      // The member's packet loses tlast and swallows its next packet
      foreach (cfg.ranks[slot])
        if (cfg.ranks[slot] != member.rank) begin
          env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(index), now);
          env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(index + 1), now);
        end
      member.state[index] = kay_member::PENDING;
      member.state[index + 1] = kay_member::PENDING;
      member.planned += 2;
      void'(member.queue(cfg.chunk_at(index), now, FAULT_LOST_TLAST, 0, 0));
      void'(member.queue(cfg.chunk_at(index + 1), now, FAULT_NONE, 0, 0));
      cycles(400);
      expect_counter(port, `KAY_RSN_LENGTH, 1, "lost tlast");
      env.sb.cover_events.sample(COVER_LOST_TLAST);

      // Both are sent again and the port carries on
      void'(member.queue(cfg.chunk_at(index), now, FAULT_NONE, 1, 0));
      void'(member.queue(cfg.chunk_at(index + 1), now, FAULT_NONE, 1, 0));
      wait_group_chunk(cfg, cfg.chunk_at(index + 1), 5000);
      index += 2;
    end
    env.drain();
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// Registers, commands and interrupts
// ----------------------------------------------------------------------------

class kay_test_registers extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  task expect_refused(kay_group_cfg cfg, string why);
    bit [31:0] status;
    env.host.stage(cfg);
    env.host.command(`KAY_CMD_LOAD, cfg.gid, status);
    if (!status[1]) env.fail($sformatf("LOAD with %s was not refused (CMD_STATUS %08h)", why, status));
    expect_register(`KAY_REG_INT_STATUS, 32'h2, 32'h2, {"cmd_refused after ", why});
    if (!env.axil.irq) env.fail({"irq low with cmd_refused enabled, after ", why});
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);
    cycles(4);
    if (env.axil.irq) env.fail({"irq still high after cmd_refused was cleared, after ", why});
  endtask

  virtual task body();
    bit [31:0] value;
    bit [ 1:0] response;
    bit [31:0] build_word;
    bit [15:0] unmapped[] = '{16'h002C, 16'h0038, 16'h004C, 16'h0064, 16'h0180, 16'h0F00, 16'h1400, 16'h4000,
                              16'hFFFC};
    kay_group_cfg cfg = env.scenario.groups[0];
    kay_group_cfg bad;
    int status;
    int generation;

    // Identity and build
    build_word = {8'(env.max_members), 8'(env.slots), 8'(env.lanes), 4'd0, 4'(env.ports)};
    expect_register(`KAY_REG_ID, `KAY_ID_VALUE, 32'hFFFF_FFFF, "ID");
    expect_register(`KAY_REG_BUILD, build_word, 32'hFFFF_FF0F, "BUILD");
    expect_register(`KAY_REG_VERSION, `KAY_VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");
    expect_register(`KAY_REG_STATUS, 1, 1, "STATUS.ready");
    expect_register(`KAY_REG_ERR_INFO, 0, 32'hFFFF_FFFF, "ERR_INFO");
    expect_register(`KAY_REG_ERR_CHUNK, 0, 32'hFFFF_FFFF, "ERR_CHUNK");

    // Unmapped addresses, including the gaps of the general and staging maps
    foreach (unmapped[index]) begin
      env.host.read(unmapped[index], value, response);
      if (response != 2'b10) env.fail($sformatf("read of unmapped %04h answered %0d", unmapped[index], response));
    end
    env.host.write(16'h0F04, 32'h1234, response);
    if (response != 2'b10) env.fail($sformatf("write to unmapped 0F04 answered %0d", response));

    // Group select holds its value
    env.host.write_ok(`KAY_REG_GROUP_SEL, 32'hA5);
    expect_register(`KAY_REG_GROUP_SEL, 32'hA5, 32'hFF, "GROUP_SEL");

    // Enables hold their value; strobes are ignored
    env.host.random_strobe = 1;
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'hA);
    expect_register(`KAY_REG_INT_ENABLE, 32'hA, 32'hF, "INT_ENABLE with random strobes");
    env.host.random_strobe = 0;
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h3);

    // Refused loads
    bad = new();
    bad.copy_from(cfg);
    bad.in_fmt = 2;
    expect_refused(bad, "an fp32 input format");
    bad.copy_from(cfg);
    bad.members = 0;
    for (int port = 0; port < MAX_PORTS; port++) bad.port_mask[port] = 0;
    expect_refused(bad, "an empty bitmap");
    if (env.max_members < 64) begin
      bad.copy_from(cfg);
      bad.members[env.max_members] = 1;
      bad.port_mask[0][env.max_members] = 1;
      expect_refused(bad, "a rank above MAX_MEMBERS");
    end
    bad.copy_from(cfg);
    bad.port_mask[(cfg.port_of[cfg.ranks[0]] + 1) % env.ports][cfg.ranks[0]] = 1;
    expect_refused(bad, "overlapping port masks");
    bad.copy_from(cfg);
    bad.port_mask[cfg.port_of[cfg.ranks[0]]][cfg.ranks[0]] = 0;
    expect_refused(bad, "port masks short of the bitmap");
    bad.copy_from(cfg);
    bad.quota = 0;
    expect_refused(bad, "quota 0");
    bad.copy_from(cfg);
    bad.quota = env.slots + 1;
    expect_refused(bad, "quota above SLOTS");
    bad.copy_from(cfg);
    bad.reduce = 3;
    expect_refused(bad, "operator 3");

    // CFG2 holds the staged operator
    for (int code = 0; code < 4; code++) begin
      env.host.write_cfg2(code);
      expect_register(`KAY_REG_CFG2, code, 32'h3, "staged CFG2");
    end

    // Tree-mode fields must be zero
    bad.copy_from(cfg);
    env.host.stage(bad);
    env.host.write_ok(`KAY_REG_CHILD_LO, 1);
    env.host.command(`KAY_CMD_LOAD, bad.gid, value);
    if (!value[1]) env.fail("LOAD with CHILD_LO set was not refused");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);

    // Teardown and read-back of a free group, and unknown commands, are refused
    env.host.command(`KAY_CMD_TEARDOWN, cfg.gid, value);
    if (!value[1]) env.fail("TEARDOWN of a free group was not refused");
    env.host.command(`KAY_CMD_READ, cfg.gid, value);
    if (!value[1]) env.fail("READ of a free group was not refused");
    env.host.command(5, cfg.gid, value);
    if (!value[1]) env.fail("command code 5 was not refused");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);

    // Per-group counters are reserved and read as zero
    env.host.read(`KAY_REG_GROUP_CNT + 16'h0124, value, response);
    if (response != 2'b00 || value != 0)
      env.fail($sformatf("reserved per-group counter reads %08h with response %0d", value, response));

    // Good load, read-back through READ, second load refused
    env.host.load(cfg);
    env.host.group_state(cfg.gid, status, generation);
    if (status != STATUS_ACTIVE) env.fail($sformatf("group %0d status %0d after LOAD", cfg.gid, status));
    env.host.stage(env.scenario.groups[env.scenario.groups.size() - 1]);
    env.host.command(`KAY_CMD_READ, cfg.gid, value);
    if (value[1]) env.fail("READ of an active group was refused");
    expect_register(`KAY_REG_MEMBER_LO, cfg.members[31:0], 32'hFFFF_FFFF, "read-back MEMBER_LO");
    expect_register(`KAY_REG_MEMBER_HI, cfg.members[63:32], 32'hFFFF_FFFF, "read-back MEMBER_HI");
    expect_register(`KAY_REG_CFG0, cfg.cfg0(), 32'h7F7F_7F7F, "read-back CFG0");
    expect_register(`KAY_REG_CFG2, cfg.cfg2(), 32'h3, "read-back CFG2");
    expect_register(`KAY_REG_TIMEOUT, cfg.timeout, 32'hFF_FFFF, "read-back TIMEOUT");
    expect_register(`KAY_REG_BASE_CHUNK, cfg.base, 32'hFFFF, "read-back BASE_CHUNK");
    for (int port = 0; port < env.ports; port++) begin
      expect_register(`KAY_REG_PORT_MASK + 8 * port, cfg.port_mask[port][31:0], 32'hFFFF_FFFF, "read-back PORT_MASK_LO");
      expect_register(`KAY_REG_PORT_MASK + 8 * port + 4, cfg.port_mask[port][63:32], 32'hFFFF_FFFF,
                      "read-back PORT_MASK_HI");
    end
    env.host.stage(cfg);
    env.host.command(`KAY_CMD_LOAD, cfg.gid, value);
    if (!value[1]) env.fail("LOAD of an active group was not refused");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);

    // Staging writes behind a LOAD wait for it, so the group gets the first context
    env.host.teardown(cfg.gid);
    env.host.wait_free(cfg.gid, 5000);
    env.host.stage(cfg);
    env.host.write_ok(`KAY_REG_CMD, {4'(`KAY_CMD_LOAD), 20'd0, 8'(cfg.gid)});
    env.host.write_ok(`KAY_REG_BASE_CHUNK, (cfg.base + 77) & 16'hFFFF);
    env.host.write_ok(`KAY_REG_TIMEOUT, cfg.timeout + 5);
    do env.host.read_ok(`KAY_REG_CMD_STATUS, value); while (value[0]);
    if (value[1] || !value[2]) env.fail($sformatf("LOAD followed by staging writes ended with CMD_STATUS %08h", value));
    env.model.load(cfg.gid, cfg.model_context(), now);
    env.host.command(`KAY_CMD_READ, cfg.gid, value);
    expect_register(`KAY_REG_BASE_CHUNK, cfg.base, 32'hFFFF, "BASE_CHUNK loaded ahead of a later staging write");
    expect_register(`KAY_REG_TIMEOUT, cfg.timeout, 32'hFF_FFFF, "TIMEOUT loaded ahead of a later staging write");

    // A command written while one is busy is refused and the first goes on
    env.host.write_ok(`KAY_REG_CMD, {4'(`KAY_CMD_TEARDOWN), 20'd0, 8'(cfg.gid)});
    env.host.write_ok(`KAY_REG_CMD, {4'(`KAY_CMD_READ), 20'd0, 8'(cfg.gid)});
    do env.host.read_ok(`KAY_REG_CMD_STATUS, value); while (value[0]);
    env.model.teardown(cfg.gid, now);
    env.host.wait_free(cfg.gid, 5000);
    $display("registers: command behind a busy one %s", value[1] ? "refused" : "taken after it");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);
    env.host.load(cfg);

    // Traffic on the loaded group, then counters cleared
    foreach (env.scenario.groups[index]) if (index > 0) env.host.load(env.scenario.groups[index]);

    // Every group's operator read back, each over another group's staging
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg other = env.scenario.groups[(index + 1) % env.scenario.groups.size()];
      env.host.write_cfg2(other.cfg2());
      env.host.command(`KAY_CMD_READ, env.scenario.groups[index].gid, value);
      if (value[1]) env.fail($sformatf("READ of group %0d refused", env.scenario.groups[index].gid));
      expect_register(`KAY_REG_CFG2, env.scenario.groups[index].cfg2(), 32'h3,
                      $sformatf("read-back CFG2 of group %0d", env.scenario.groups[index].gid));
    end
    env.plan_all(50);
    finish_traffic(100000);
    env.host.write_ok(`KAY_REG_COUNTER_CLR, 1);
    env.model.counters_cleared();
    cycles(4);
    for (int port = 0; port < env.ports; port++)
      for (int index = 0; index < COUNTERS; index++) expect_counter(port, index, 0, "after COUNTER_CLR");
  endtask
endclass

// ----------------------------------------------------------------------------
// Control traffic against data traffic
// ----------------------------------------------------------------------------

class kay_test_churn extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  task check_read_back(kay_group_cfg cfg);
    bit [31:0] status;
    env.host.command(`KAY_CMD_READ, cfg.gid, status);
    if (status[1]) env.fail($sformatf("READ of active group %0d refused", cfg.gid));
    expect_register(`KAY_REG_MEMBER_LO, cfg.members[31:0], 32'hFFFF_FFFF, "read-back under traffic");
    expect_register(`KAY_REG_MEMBER_HI, cfg.members[63:32], 32'hFFFF_FFFF, "read-back under traffic");
    expect_register(`KAY_REG_CFG0, cfg.cfg0(), 32'h7F7F_7F7F, "read-back under traffic");
    expect_register(`KAY_REG_CFG2, cfg.cfg2(), 32'h3, "read-back under traffic");
    expect_register(`KAY_REG_TIMEOUT, cfg.timeout, 32'hFF_FFFF, "read-back under traffic");
  endtask

  // The spare group is loaded, read back and torn down again and again while
  // the other groups carry traffic; counters are read on the way
  virtual task body();
    kay_group_cfg spare = env.scenario.groups[env.scenario.groups.size() - 1];
    int rounds = 0;
    int value;
    foreach (env.scenario.groups[index]) if (env.scenario.groups[index] != spare) env.host.load(env.scenario.groups[index]);
    foreach (env.members[index]) if (env.members[index].cfg == spare) env.members[index].abandon_all();
    env.plan_all(200);
    while (!env.members_done()) begin
      kay_group_cfg busy_group = env.scenario.groups[rounds % (env.scenario.groups.size() - 1)];
      spare.base = $urandom_range(16'hFFFF, 0);
      env.host.load(spare);
      check_read_back(busy_group);
      check_read_back(spare);
      read_counter(rounds % env.ports, `KAY_RSN_ACCEPTED, value);
      env.host.teardown(spare.gid);
      env.host.wait_free(spare.gid, 2000);
      rounds++;
    end
    $display("churn: %0d load, read-back and teardown rounds under traffic", rounds);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// Targets
// ----------------------------------------------------------------------------

class kay_test_throughput extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    int window = plusarg("WINDOW", 20000);
    bit report_only = $test$plusargs("REPORT_ONLY");
    int offered = 0;
    int accepted = 0;
    int value;
    longint start;
    real ratio;

    env.load_all();
    start = now;
    env.plan_all(plusarg("SKEW", 800));
    cycles(window);
    for (int port = 0; port < env.ports; port++) env.drivers[port].paused = 1;

    // Packets on the wires finish, then every decision is counted
    while (env.ports_sending()) cycles(1);
    for (int port = 0; port < env.ports; port++) offered += env.drivers[port].packets_sent;
    cycles(300);
    for (int port = 0; port < env.ports; port++) begin
      read_counter(port, `KAY_RSN_ACCEPTED, value);
      accepted += value;
    end
    ratio = offered == 0 ? 0.0 : 100.0 * accepted / offered;
    $display("throughput: %0d of %0d offered packets accepted in %0d cycles (%.2f%%), %s", accepted,
             offered, now - start, ratio, report_only ? "reported without a target" : "target 97%");
    if (ratio < 97.0 && !report_only) env.fail($sformatf("throughput target missed: %.2f%% accepted", ratio));

    for (int port = 0; port < env.ports; port++) env.drivers[port].paused = 0;
    finish_traffic(400000);
  endtask
endclass

class kay_test_latency extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  task run_chunk(kay_group_cfg cfg, int chunk, int lag);
    longint start = now + 2;
    foreach (cfg.ranks[slot])
      env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, slot == cfg.ranks.size() - 1 ? start + lag : start);
    wait_group_chunk(cfg, chunk, 5000);
    cycles(30);
  endtask

  virtual task body();
    longint lone = 0;
    longint together;
    int samples = 0;
    env.load_all();

    // A lone final contribution, reported for each group's input format and
    // operator
    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      env.sb.clear_latency();
      for (int index = 0; index < cfg.chunks / 2; index++) run_chunk(cfg, cfg.chunk_at(index), 200);
      $display("latency, lone final contribution to group %0d, input format %0d, operator %0d: max %0d cycles",
               cfg.gid, cfg.in_fmt, cfg.reduce, env.sb.latency_max);
      if (env.sb.latency_max > lone) lone = env.sb.latency_max;
      samples += env.sb.latency_samples;
    end
    $display("latency, lone final contribution: max %0d cycles over %0d port samples, target 64", lone, samples);

    // Every member in one cycle
    env.sb.clear_latency();
    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      for (int index = cfg.chunks / 2; index < cfg.chunks; index++) run_chunk(cfg, cfg.chunk_at(index), 0);
    end
    together = env.sb.latency_max;
    $display("latency, all members in one cycle: max %0d cycles over %0d port samples, target 64", together,
             env.sb.latency_samples);

    if (lone > 64 || together > 64)
      env.fail($sformatf("latency target missed: %0d and %0d cycles", lone, together));
    env.drain();
    env.check_end();
  endtask
endclass

class kay_test_robustness extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  function void count_offered(output int offered, output int corrupted);
    offered = 0;
    corrupted = 0;
    for (int port = 0; port < env.ports; port++) begin
      offered += env.drivers[port].packets_sent;
      corrupted += env.drivers[port].packets_corrupted;
    end
  endfunction

  // Completions within the window, for clean and for faulty groups, and the
  // share of offered packets that were corrupted in it
  task phase(int corrupt, bit every, int window, output int clean, output int faulty, output real share);
    longint start;
    int faulty_members = 0;
    int offered[2];
    int corrupted[2];
    int permille = corrupt;
    env.load_all();

    // The faulty groups carry every corrupted packet, so their own rate is
    // raised by the members' share
    foreach (env.members[index]) faulty_members += env.members[index].cfg.faulty;
    if (!every && corrupt > 0 && faulty_members > 0) permille = corrupt * env.members.size() / faulty_members;
    if (permille > 1000) permille = 1000;
    for (int port = 0; port < env.ports; port++) begin
      env.drivers[port].corrupt_permille = permille;
      env.drivers[port].corrupt_every = every;
    end
    foreach (env.members[index])
      env.members[index].resend_after = corrupt > 0 ? 2 * env.members[index].cfg.timeout + 2000 : 0;
    start = now;
    count_offered(offered[0], corrupted[0]);
    env.plan_all(100);
    cycles(window);
    count_offered(offered[1], corrupted[1]);
    share = offered[1] == offered[0] ? 0.0 : 100.0 * (corrupted[1] - corrupted[0]) / (offered[1] - offered[0]);
    clean = 0;
    faulty = 0;
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      int done = 0;
      longint times[$];
      if (env.sb.completion_times.exists(cfg.gid)) times = env.sb.completion_times[cfg.gid];
      foreach (times[slot]) done += times[slot] <= start + window;
      if (cfg.faulty && !every) faulty += done;
      else clean += done;
    end
    finish_traffic(400000);
  endtask

  virtual task body();
    int window = plusarg("WINDOW", 8000);
    bit every = plusarg("EVERY", 0);
    int clean[2];
    int faulty[2];
    real share[2];
    real clean_ratio;
    real faulty_ratio;

    phase(0, every, window, clean[0], faulty[0], share[0]);
    if (env.errors + env.model.error_count > 0) return;

    // Same offered traffic with corrupted packets
    env.reset(reset_cycles);
    cycles(2);
    env.calm = 0;
    phase(plusarg("CORRUPT", 20), every, window, clean[1], faulty[1], share[1]);

    clean_ratio = clean[0] == 0 ? 0.0 : 100.0 * clean[1] / clean[0];
    faulty_ratio = faulty[0] == 0 ? 0.0 : 100.0 * faulty[1] / faulty[0];
    $display("robustness: %.2f%% of offered packets corrupted in the window", share[1]);
    if (every) begin
      $display("robustness, every member corrupting: %0d of %0d chunks (%.1f%%) in %0d cycles, no limit", clean[1],
               clean[0], clean_ratio, window);
    end else begin
      $display("robustness: clean groups %0d of %0d chunks (%.1f%%), faulty groups %0d of %0d (%.1f%%) in %0d cycles, target 95%%",
               clean[1], clean[0], clean_ratio, faulty[1], faulty[0], faulty_ratio, window);
      if (clean_ratio < 95.0) env.fail($sformatf("robustness target missed: %.1f%% clean goodput", clean_ratio));
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// Minimum and maximum with the members in a set order
// ----------------------------------------------------------------------------

// Each chunk's members are sent one at a time, in ascending rank order for
// even chunks and descending for odd ones, so that the signed zeros of an
// element meet the accumulator in a known order
class kay_test_ordered extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  task run_group(kay_group_cfg cfg, int spacing);
    for (int index = 0; index < cfg.chunks; index++) begin
      int chunk = cfg.chunk_at(index);
      int order = index % 2;
      longint start = now + 2;
      env.sb.member_order[cfg.gid*65536+chunk] = order;
      foreach (cfg.ranks[slot]) begin
        int place = order == 0 ? slot : cfg.ranks.size() - 1 - slot;
        env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, start + place * spacing);
      end
      wait_group_chunk(cfg, chunk, 5000 + cfg.ranks.size() * spacing);
    end
  endtask

  virtual task body();
    int spacing = plusarg("SPACING", 120);
    int finished = 0;
    env.load_all();

    // Groups run side by side; the drivers are children of this process too,
    // so the groups are counted rather than joined
    foreach (env.scenario.groups[index]) begin
      automatic kay_group_cfg cfg = env.scenario.groups[index];
      fork
        begin
          run_group(cfg, spacing);
          finished++;
        end
      join_none
    end
    wait (finished == env.scenario.groups.size());
    env.drain();
    env.check_end();
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Contributions with another operator than their group's
// ----------------------------------------------------------------------------

class kay_test_reduce_mismatch extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    int format_start[MAX_PORTS];
    int format_end[MAX_PORTS];
    int group_start[GROUPS];
    int sent_on[MAX_PORTS];
    int values[COUNTERS];
    int group_values[GROUP_COUNTERS];
    int chunk;

    env.load_all();
    for (int port = 0; port < env.ports; port++) begin
      env.host.read_counters(port, values);
      format_start[port] = values[`KAY_RSN_FORMAT];
      sent_on[port] = 0;
    end
    foreach (env.scenario.groups[index]) begin
      env.host.read_group_counters(env.scenario.groups[index].gid, group_values);
      group_start[env.scenario.groups[index].gid] = group_values[`KAY_GCNT_FAULT];
    end

    // Every member's first copy of the first chunk carries another operator
    // and another entry's data; the good copies follow it
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      chunk = cfg.chunk_at(0);
      foreach (cfg.ranks[slot]) begin
        kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
        void'(member.queue(chunk, now, FAULT_REDUCE, 0, 1));
        sent_on[member.port]++;
      end
    end
    for (int port = 0; port < env.ports; port++) while (env.drivers[port].queued() > 0) cycles(1);
    cycles(100);
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(0), now);
    end
    foreach (env.scenario.groups[index])
      wait_group_chunk(env.scenario.groups[index], env.scenario.groups[index].chunk_at(0), 5000);

    // Counted as format on each port and for each group
    for (int port = 0; port < env.ports; port++) begin
      env.host.read_counters(port, values);
      format_end[port] = values[`KAY_RSN_FORMAT];
      if (format_end[port] - format_start[port] != sent_on[port])
        env.fail($sformatf("port %0d: format counter went from %0d to %0d with %0d copies of another operator",
                           port, format_start[port], format_end[port], sent_on[port]));
    end
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      env.host.read_group_counters(cfg.gid, group_values);
      if (group_values[`KAY_GCNT_FAULT] - group_start[cfg.gid] != cfg.ranks.size())
        env.fail($sformatf("group %0d: fault counter went from %0d to %0d with %0d copies of another operator",
                           cfg.gid, group_start[cfg.gid], group_values[`KAY_GCNT_FAULT], cfg.ranks.size()));
    end

    // The remaining chunks with more such copies among them
    for (int port = 0; port < env.ports; port++) begin
      env.drivers[port].inject_permille = plusarg("INJECT", 100);
      env.drivers[port].fault_mask = REDUCE_FAULTS;
    end
    env.plan_all(plusarg("SKEW", 200));
    finish_traffic(100000);
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create(string name, kay_env env);
  kay_test_traffic traffic;
  kay_test_same_cycle same_cycle;
  kay_test_drop_reasons drop_reasons;
  kay_test_timeout timeout;
  kay_test_timeout_race timeout_race;
  kay_test_copy_race copy_race;
  kay_test_teardown teardown;
  kay_test_held_port held_port;
  kay_test_reset reset;
  kay_test_lost_tlast lost_tlast;
  kay_test_registers registers;
  kay_test_churn churn;
  kay_test_throughput throughput;
  kay_test_latency latency;
  kay_test_robustness robustness;
  kay_test_ordered ordered;
  kay_test_reduce_mismatch reduce_mismatch;
  case (name)
    "traffic": begin
      traffic = new(env);
      return traffic;
    end
    "same_cycle": begin
      same_cycle = new(env);
      return same_cycle;
    end
    "drop_reasons": begin
      drop_reasons = new(env);
      return drop_reasons;
    end
    "timeout": begin
      timeout = new(env);
      return timeout;
    end
    "timeout_race": begin
      timeout_race = new(env);
      return timeout_race;
    end
    "copy_race": begin
      copy_race = new(env);
      return copy_race;
    end
    "teardown": begin
      teardown = new(env);
      return teardown;
    end
    "held_port": begin
      held_port = new(env);
      return held_port;
    end
    "reset": begin
      reset = new(env);
      return reset;
    end
    "lost_tlast": begin
      lost_tlast = new(env);
      return lost_tlast;
    end
    "registers": begin
      registers = new(env);
      return registers;
    end
    "churn": begin
      churn = new(env);
      return churn;
    end
    "throughput": begin
      throughput = new(env);
      return throughput;
    end
    "latency": begin
      latency = new(env);
      return latency;
    end
    "robustness": begin
      robustness = new(env);
      return robustness;
    end
    "ordered": begin
      ordered = new(env);
      return ordered;
    end
    "reduce_mismatch": begin
      reduce_mismatch = new(env);
      return reduce_mismatch;
    end
    default: return kay_test_create_formats(name, env);
  endcase
endfunction
