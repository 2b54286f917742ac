// ============================================================================
// kay_tb_tests_stats.svh
// Top-level tests of statistics, work queues and memory faults
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------

class kay_test_stats extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  function kay_member member_on(kay_group_cfg cfg, int port);
    foreach (cfg.ranks[slot]) if (cfg.port_of[cfg.ranks[slot]] == port) return env.member(cfg.gid, cfg.ranks[slot]);
    return null;
  endfunction

  // Header-only packet from a member, dropped as protocol, or as errored
  // when tuser is set
  function kay_request send_header(kay_member member, int opcode, longint ready_time, bit user);
    kay_request request = new();
    kay_packet packet = new();
    bit [MAX_DATA_W-1:0] beat = random_beat();
    beat[127:0] = make_header(opcode, 0, member.cfg.gid, member.cfg.chunk_at(0), member.rank, 0, 0);
    packet.beats.push_back(beat);
    packet.keeps.push_back(low_mask(env.lanes));
    packet.users.push_back(user);
    request.member = member;
    request.chunk = member.cfg.chunk_at(0);
    request.raw = packet;
    request.fault = user ? FAULT_ERRORED : FAULT_PROTOCOL;
    request.ready_time = ready_time;
    request.extra = 1;
    member.driver.push(request);
    return request;
  endfunction

  task wait_sent(int limit = 2000);
    longint start = now;
    for (int port = 0; port < env.ports; port++)
      while (env.drivers[port].queued() > 0 || env.drivers[port].sending) begin
        cycles(1);
        if (now - start > limit) begin
          env.fail("queued packets not sent");
          return;
        end
      end
  endtask

  task read_ports(output int values[MAX_PORTS][COUNTERS]);
    env.read_all_counters(values);
  endtask

  task group_counters(int group, output int values[GROUP_COUNTERS]);
    env.host.read_group_counters(group, values);
  endtask

  task expect_group_change(string step, int group, int prior[GROUP_COUNTERS], int changes[GROUP_COUNTERS]);
    int values[GROUP_COUNTERS];
    group_counters(group, values);
    for (int index = 0; index < GROUP_COUNTERS; index++)
      if (values[index] != prior[index] + changes[index])
        env.fail($sformatf("%s: group %0d %s counter went from %0d to %0d, expected +%0d", step, group,
                           group_counter_name(index), prior[index], values[index], changes[index]));
  endtask

  task expect_port_change(string step, int port, int prior[MAX_PORTS][COUNTERS], int index, int change);
    int value;
    read_counter(port, index, value);
    if (value != prior[port][index] + change)
      env.fail($sformatf("%s: port %0d %s counter went from %0d to %0d, expected +%0d", step, port,
                         counter_name(index), prior[port][index], value, change));
  endtask

  task read_capture(output bit [31:0] info, output bit [31:0] chunk);
    env.host.read_ok(`KAY_REG_ERR_INFO, info);
    env.host.read_ok(`KAY_REG_ERR_CHUNK, chunk);
  endtask

  function bit [31:0] capture_word(int reason, int kind, bit more, int port, int group, int rank);
    bit [31:0] word = '0;
    word[3:0]   = reason;
    word[5:4]   = kind;
    word[6]     = more;
    word[7]     = 1'b1;
    word[10:8]  = port;
    word[23:16] = group;
    word[31:24] = rank;
    return word;
  endfunction

  task expect_capture(string step, bit [31:0] info, bit [31:0] mask, int chunk = -1);
    bit [31:0] seen;
    bit [31:0] seen_chunk;
    read_capture(seen, seen_chunk);
    if ((seen & mask) != (info & mask))
      env.fail($sformatf("%s: ERR_INFO %08h, expected %08h under mask %08h", step, seen, info, mask));
    if (chunk >= 0 && seen_chunk[15:0] != chunk)
      env.fail($sformatf("%s: ERR_CHUNK %04h, expected %04h", step, seen_chunk, chunk));
  endtask

  task clear_capture();
    env.host.write_ok(`KAY_REG_ERR_CLR, 1);
    env.host.write_ok(`KAY_REG_INT_STATUS, 1 << `KAY_INT_FIRST_ERROR);
  endtask

  // Last beats of the packets watched since the mark, by port
  function bit same_last_cycle(int wanted);
    longint first;
    if (env.sb.first_packets.size() < wanted) return 0;
    first = env.sb.first_packets[0].last_time;
    foreach (env.sb.first_packets[index]) if (env.sb.first_packets[index].last_time != first) return 0;
    return 1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// One drop per port in one cycle for one group, with a tracker decision
// ----------------------------------------------------------------------------

class kay_test_drop_burst extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg all = env.scenario.groups[0];
    int rounds = plusarg("ROUNDS", 16);
    int flood = plusarg("FLOOD", 40);
    int chunk = all.chunk_at(0);
    int ports_before[MAX_PORTS][COUNTERS];
    int group_before[GROUP_COUNTERS];
    int changes[GROUP_COUNTERS];
    int aligned = 0;
    longint start;

    env.calm = 0;
    env.load_all();
    foreach (all.ranks[slot]) env.member(all.gid, all.ranks[slot]).plan(chunk, now);
    wait_group_chunk(all, chunk, 5000);
    cycles(100);

    for (int round = 0; round < rounds; round++) begin
      int late_port = round % env.ports;
      bit user = round % 2;
      kay_member late = member_on(all, late_port);
      read_ports(ports_before);
      group_counters(all.gid, group_before);

      // The late copy ends a few cycles ahead of the burst, so its decision
      // falls among the burst's drops
      env.sb.first_packets.delete();
      env.sb.watch_first = 1;
      void'(late.queue(chunk, now + 2, FAULT_LATE, 0, 1));
      start = now + 2 + all.in_beats() + 2 + round % 8;
      for (int port = 0; port < env.ports; port++)
        void'(send_header(member_on(all, port), `KAY_OP_NACK_BUSY + round % 5, start, user));
      wait_sent();
      cycles(100);
      env.sb.watch_first = 0;
      if (first_burst_aligned()) aligned++;

      foreach (changes[index]) changes[index] = 0;
      changes[`KAY_GCNT_FAULT] = env.ports;
      changes[`KAY_GCNT_REDUNDANT] = 1;
      expect_group_change($sformatf("burst %0d", round), all.gid, group_before, changes);
      for (int port = 0; port < env.ports; port++) begin
        expect_port_change($sformatf("burst %0d", round), port, ports_before,
                           user ? `KAY_RSN_ERRORED : `KAY_RSN_PROTOCOL, 1);
        if (port == late_port)
          expect_port_change($sformatf("burst %0d", round), port, ports_before, `KAY_RSN_LATE, 1);
      end
    end
    $display("drop burst: %0d of %0d rounds had one drop on every port in one cycle", aligned, rounds);
    if (aligned == 0) env.fail("no round had every port's drop in one cycle");

    // Every port drops a packet on every cycle; ingress slows, nothing is lost
    read_ports(ports_before);
    group_counters(all.gid, group_before);
    start = now + 4;
    for (int port = 0; port < env.ports; port++)
      for (int index = 0; index < flood; index++) void'(send_header(member_on(all, port), `KAY_OP_STATUS, start, 0));
    wait_sent(20000);
    $display("drop flood: %0d header-only drops on each of %0d ports taken in %0d cycles", flood, env.ports,
             now - start);
    cycles(200);
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_GCNT_FAULT] = flood * env.ports;
    expect_group_change("flood", all.gid, group_before, changes);
    for (int port = 0; port < env.ports; port++)
      expect_port_change("flood", port, ports_before, `KAY_RSN_PROTOCOL, flood);

    env.plan_all(50);
    finish_traffic(100000);
  endtask

  // The burst alone, without the late copy that led it
  function bit first_burst_aligned();
    longint first = -1;
    foreach (env.sb.first_packets[index]) begin
      if (env.sb.first_packets[index].beats.size() != 1) continue;
      if (first < 0) first = env.sb.first_packets[index].last_time;
      else if (env.sb.first_packets[index].last_time != first) return 0;
    end
    return first >= 0;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Completion records and status packets at teardown
// ----------------------------------------------------------------------------

class kay_test_status extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] flags;
    bit [31:0] done;
    bit [31:0] aborted;
    env.calm = 0;
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h1);

    // A loaded epoch is carried by every packet of the group
    env.scenario.groups[1].epoch = 8'h5A;
    env.load_all();
    env.plan_all(50);

    // The last two groups lose one member of their second chunk past the timeout
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      if (index >= 2) delay_send(env.member(cfg.gid, cfg.ranks[0]), cfg.chunk_at(1), now + cfg.timeout + 800);
    end
    env.wait_members(200000);
    env.drain();

    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      env.host.read_record(cfg.gid, flags, done, aborted);
      env.model.check_record(cfg.gid, flags, done, aborted);
      $display("status: group %0d GROUP_REC %0h DONE %0d ABRT %0d before teardown", cfg.gid, flags, done, aborted);
    end
    foreach (env.scenario.groups[index]) env.host.teardown(env.scenario.groups[index].gid);
    foreach (env.scenario.groups[index]) env.host.wait_free(env.scenario.groups[index].gid, 20000);

    $display("status: %0d status packets, %0d with saturated, %0d with aborted, %0d with no flag", env.sb.statuses,
             env.sb.status_saturated, env.sb.status_aborted, env.sb.status_clean);
    if (env.sb.status_saturated == 0 || env.sb.status_aborted == 0 || env.sb.status_clean == 0)
      env.fail("status packets did not cover saturated, aborted and clean groups");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1);
    env.drain();
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// LOAD refused while a status packet waits at a held port
// ----------------------------------------------------------------------------

class kay_test_status_held extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg spare = env.scenario.groups[2];
    kay_member held_member = member_on(spare, 0);
    kay_member open_member;
    bit [31:0] status;
    longint start;
    foreach (spare.ranks[slot]) if (spare.port_of[spare.ranks[slot]] != 0) open_member = env.member(spare.gid, spare.ranks[slot]);

    env.load_all();
    foreach (spare.ranks[slot]) env.member(spare.gid, spare.ranks[slot]).plan(spare.chunk_at(0), now);
    wait_group_chunk(spare, spare.chunk_at(0), 5000);
    cycles(100);

    env.sinks[0].mode = READY_HELD;
    env.host.teardown(spare.gid);
    env.host.wait_free(spare.gid, 5000, 0);
    start = now;
    while (!env.model.groups[spare.gid].status_seen.exists(open_member.rank) && now - start < 2000) cycles(1);
    if (!env.model.groups[spare.gid].status_seen.exists(open_member.rank))
      env.fail($sformatf("no status packet on open port %0d while port 0 was held", open_member.port));
    if (env.model.groups[spare.gid].status_seen.exists(held_member.rank))
      env.fail("status packet left through the held port");

    // Refused while the packet waits
    env.host.stage(spare);
    env.host.command(`KAY_CMD_LOAD, spare.gid, status);
    if (!status[1]) begin
      env.fail($sformatf("LOAD accepted while a status packet waited at held port 0 (CMD_STATUS %08h)", status));
      env.model.load(spare.gid, spare.model_context(), now);
    end
    expect_register(`KAY_REG_INT_STATUS, 32'h2, 32'h2, "cmd_refused after a LOAD with a status packet waiting");
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);

    // Taken once the packet has left
    cycles(200);
    env.sinks[0].mode = READY_OPEN;
    if (!status[1]) begin
      env.drain();
      env.check_end();
      return;
    end
    env.host.wait_status(spare.gid, 2000);
    env.host.load(spare);
    foreach (env.members[index])
      if (env.members[index].cfg == spare) begin
        env.members[index].reset();
        env.members[index].plan(spare.chunk_at(0), now);
      end
    env.plan_all(50);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// First-error capture
// ----------------------------------------------------------------------------

class kay_test_first_error extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg all = env.scenario.groups[0];
    kay_group_cfg pair = env.scenario.groups[1];
    kay_member first = env.member(pair.gid, pair.ranks[0]);
    kay_member second = env.member(pair.gid, pair.ranks[1]);
    bit [31:0] all_fields = 32'hFFFF_07FF;
    bit [31:0] info;
    bit [31:0] chunk_word;
    kay_member member;
    kay_packet packet;
    int lowest;
    int captured_after = 0;
    int lost = 0;

    env.calm = 0;
    env.capture_touched = 1;
    env.load_all();
    env.host.write_ok(`KAY_REG_INT_ENABLE, 1 << `KAY_INT_FIRST_ERROR);
    expect_register(`KAY_REG_ERR_INFO, 0, 32'hFFFF_FFFF, "ERR_INFO after reset");
    if (env.axil.irq) env.fail("irq high with no error captured");

    // One drop at ingress
    member = member_on(all, 3 % env.ports);
    env.sb.first_packets.delete();
    env.sb.watch_first = 1;
    void'(member.queue(all.chunk_at(1), now, FAULT_ERRORED, 0, 1));
    wait_sent();
    cycles(60);
    expect_capture("first drop", capture_word(`KAY_RSN_ERRORED, 0, 0, member.port, all.gid, member.rank),
                   all_fields, all.chunk_at(1));
    expect_register(`KAY_REG_INT_STATUS, 1 << `KAY_INT_FIRST_ERROR, 1 << `KAY_INT_FIRST_ERROR, "first_error cause");
    if (!env.axil.irq) env.fail("irq low after an error was captured with first_error enabled");

    // A second error sets more and keeps the first
    void'(member_on(all, 5 % env.ports).queue(all.chunk_at(2), now, FAULT_FORMAT, 0, 1));
    wait_sent();
    cycles(60);
    expect_capture("second drop", capture_word(`KAY_RSN_ERRORED, 0, 1, member.port, all.gid, member.rank),
                   all_fields, all.chunk_at(1));

    // Clear and re-arm
    clear_capture();
    cycles(4);
    if (env.axil.irq) env.fail("irq high after the first_error cause was cleared");
    expect_register(`KAY_REG_ERR_INFO, 0, 32'hC0, "ERR_INFO after ERR_CLR");

    // Drops on several ports in one cycle: the lowest port is captured
    env.sb.first_packets.delete();
    for (int port = 2; port < env.ports; port += 2)
      void'(member_on(all, port).queue(all.chunk_at(3), now + 4,
                                       port == 2 ? FAULT_KEEP_LAST : port == 4 ? FAULT_ERRORED : FAULT_FORMAT, 0, 1));
    wait_sent();
    cycles(60);
    env.sb.watch_first = 0;
    lowest = env.ports;
    foreach (env.sb.first_packets[index])
      if (env.sb.first_packets[index].port < lowest) lowest = env.sb.first_packets[index].port;
    if (same_last_cycle(env.sb.first_packets.size()) && lowest < env.ports) begin
      member = member_on(all, lowest);
      expect_capture("drops in one cycle",
                     capture_word(fault_reason(env.sb.first_packets[0].fault), 0, 1, lowest, all.gid, member.rank),
                     all_fields, all.chunk_at(3));
      foreach (env.sb.first_packets[index])
        if (env.sb.first_packets[index].port == lowest)
          expect_capture("drops in one cycle",
                         capture_word(fault_reason(env.sb.first_packets[index].fault), 0, 1, lowest, all.gid,
                                      member.rank), all_fields, all.chunk_at(3));
    end else begin
      env.fail($sformatf("the drops of ports 2, 4 and 6 did not end in one cycle (%0d packets)",
                         env.sb.first_packets.size()));
    end

    // A tracker decision: duplicate, with its rank and chunk
    clear_capture();
    first.plan(pair.chunk_at(0), now);
    cycles(200);
    void'(first.queue(pair.chunk_at(0), now, FAULT_DUPLICATE, 0, 1));
    wait_sent();
    cycles(60);
    expect_capture("duplicate", capture_word(`KAY_RSN_DUPLICATE, 0, 0, first.port, pair.gid, first.rank), all_fields,
                   pair.chunk_at(0));
    second.plan(pair.chunk_at(0), now);
    wait_group_chunk(pair, pair.chunk_at(0), 3000);

    // Unknown group and an out-of-range rank, as received
    clear_capture();
    env.sb.first_packets.delete();
    env.sb.watch_first = 1;
    void'(member_on(all, 1).queue(all.chunk_at(4), now, FAULT_RANK_RANGE, 0, 1));
    wait_sent();
    cycles(60);
    env.sb.watch_first = 0;
    packet = env.sb.first_packets.size() > 0 ? env.sb.first_packets[0] : null;
    if (packet != null)
      expect_capture("rank out of range", capture_word(`KAY_RSN_RANK, 0, 0, 1, all.gid, packet.rank()), all_fields,
                     all.chunk_at(4));
    clear_capture();
    void'(member_on(all, 6 % env.ports).queue(all.chunk_at(4), now, FAULT_UNKNOWN, 0, 1));
    wait_sent();
    cycles(60);
    expect_capture("unknown group", capture_word(`KAY_RSN_UNKNOWN, 0, 0, 6 % env.ports, env.scenario.free_group,
                                                 member_on(all, 6 % env.ports).rank), all_fields, all.chunk_at(4));

    // ERR_CLR swept across an error: an error in the cycle of the clear or
    // after it is captured, one well before it is not
    for (int offset = -12; offset <= 12; offset++) begin
      longint clear_time;
      longint error_time;
      clear_capture();
      cycles(20);
      env.sb.first_packets.delete();
      env.sb.watch_first = 1;
      void'(send_header(member_on(all, 0), `KAY_OP_NACK_DRAIN, now + 20 + offset, 1));
      cycles(20);
      env.host.write_ok(`KAY_REG_ERR_CLR, 1);
      clear_time = now;
      wait_sent();
      cycles(40);
      env.sb.watch_first = 0;
      error_time = env.sb.first_packets.size() > 0 ? env.sb.first_packets[0].last_time : -1;
      read_capture(info, chunk_word);
      if (info[7]) captured_after++;
      if (!info[7] && error_time >= clear_time) begin
        lost++;
        env.fail($sformatf("error with its last beat at %0d, after ERR_CLR at %0d, was not captured", error_time,
                           clear_time));
      end
    end
    $display("first error: %0d of 25 errors swept across ERR_CLR captured, %0d lost", captured_after, lost);

    clear_capture();
    env.plan_all(50);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// COUNTER_CLR against counter events in the same cycle
// ----------------------------------------------------------------------------

class kay_test_counter_clear extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg all = env.scenario.groups[0];
    int rounds = plusarg("ROUNDS", 12);
    int slack = plusarg("SLACK", 64);
    int values[MAX_PORTS][COUNTERS];
    int group_values[GROUP_COUNTERS];
    int exact = 0;

    env.calm = 0;
    env.capture_touched = 1;
    env.load_all();
    for (int round = 0; round < rounds; round++) begin
      longint clear_time;
      longint start = now + 4;
      int later = 0;
      int near = 0;
      int counted = 0;
      env.sb.first_packets.delete();
      env.sb.watch_first = 1;
      for (int port = 0; port < env.ports; port++)
        for (int index = 0; index < 30; index++)
          void'(send_header(member_on(all, port), `KAY_OP_ACK, start + 3 * index, 1));
      cycles(40 + round * 3);
      env.host.write_ok(`KAY_REG_COUNTER_CLR, 1);
      clear_time = now;
      wait_sent(5000);
      cycles(200);
      env.sb.watch_first = 0;

      foreach (env.sb.first_packets[index]) begin
        if (env.sb.first_packets[index].last_time >= clear_time) later++;
        else if (env.sb.first_packets[index].last_time >= clear_time - slack) near++;
      end
      read_ports(values);
      group_counters(all.gid, group_values);
      for (int port = 0; port < env.ports; port++) counted += values[port][`KAY_RSN_ERRORED];
      if (counted < later || counted > later + near)
        env.fail($sformatf("round %0d: %0d errored drops counted after COUNTER_CLR, %0d ended after it and %0d within %0d cycles before",
                           round, counted, later, near, slack));
      if (group_values[`KAY_GCNT_FAULT] < later || group_values[`KAY_GCNT_FAULT] > later + near)
        env.fail($sformatf("round %0d: group fault counter %0d after COUNTER_CLR, %0d drops ended after it and %0d within %0d cycles before",
                           round, group_values[`KAY_GCNT_FAULT], later, near, slack));
      if (group_values[`KAY_GCNT_FAULT] == counted) exact++;
      $display("counter clear: round %0d, %0d port and %0d group counts, %0d drops after the clear, %0d just before",
               round, counted, group_values[`KAY_GCNT_FAULT], later, near);
    end
    $display("counter clear: per-group and per-port counts agreed in %0d of %0d rounds", exact, rounds);

    // A clean run from cleared counters for the end check
    env.host.write_ok(`KAY_REG_COUNTER_CLR, 1);
    env.model.counters_cleared();
    cycles(4);
    env.capture_touched = 1;
    env.plan_all(50);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// LOAD clears the all-chunks marks of the old context
// ----------------------------------------------------------------------------

class kay_test_load_marks extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg held = env.scenario.groups[0];
    kay_group_cfg renewed = new();
    longint load_time;
    int status;
    int generation;
    bit status_first = 0;
    bit [31:0] command_status;

    env.calm = 0;
    env.load_all();
    foreach (env.members[index]) if (env.members[index].cfg != held) env.members[index].abandon_all();

    // Port 0 held; the group floods it until refusals run out of credits
    env.sinks[0].mode = READY_HELD;
    foreach (held.ranks[slot])
      for (int index = 0; index < held.chunks; index++) env.member(held.gid, held.ranks[slot]).plan(held.chunk_at(index), now);
    cycles(plusarg("HOLD", 4000));
    if (env.model.all_chunks[0] > 0) env.fail("all-chunks busy NACK sent through the held port");

    // Torn down while the marks wait; the status packet of port 0 waits too.
    // The new context is staged first, so the LOAD follows the last status
    // packet within a few cycles.
    env.host.teardown(held.gid);
    renewed.copy_from(held);
    renewed.members = '0;
    for (int port = 0; port < MAX_PORTS; port++) renewed.port_mask[port] = '0;
    renewed.ranks.delete();
    renewed.port_of.delete();

    // Ranks of the old group on ports they did not use, none on port 0
    for (int rank = 0; rank < 2; rank++) begin
      int new_rank = env.max_members - 1 - rank;
      int new_port = env.ports - 2 + rank;
      renewed.ranks.push_back(new_rank);
      renewed.port_of[new_rank] = new_port;
      renewed.members[new_rank] = 1;
      renewed.port_mask[new_port][new_rank] = 1;
    end
    renewed.ranks.sort();
    env.host.stage(renewed);
    cycles(200);
    env.sinks[0].mode = READY_OPEN;
    env.host.wait_free(held.gid, 40000, 0);
    env.host.wait_status(held.gid, 5000);
    status_first = env.sb.all_chunk_times.exists(held.gid) == 0;

    load_time = now;
    env.host.command(`KAY_CMD_LOAD, held.gid, command_status);
    if (command_status[1] || !command_status[2])
      env.fail($sformatf("LOAD after the last status packet ended with CMD_STATUS %08h", command_status));
    env.model.load(held.gid, renewed.model_context(), load_time);
    cycles(3000);
    if (env.sb.all_chunk_times.exists(held.gid)) begin
      longint times[$] = env.sb.all_chunk_times[held.gid];
      foreach (times[index])
        if (times[index] >= load_time)
          env.fail($sformatf("all-chunks busy NACK of group %0d at cycle %0d, after its new LOAD at %0d", held.gid,
                             times[index], load_time));
    end
    $display("load marks: %0d all-chunks NACKs of the old context before the new LOAD, status %s them",
             env.sb.all_chunk_times.exists(held.gid) ? env.sb.all_chunk_times[held.gid].size() : 0,
             status_first ? "ahead of" : "after some of");
    env.wait_members(20000);
    env.host.group_state(held.gid, status, generation);
    env.host.teardown(held.gid);
    env.host.wait_free(held.gid, 5000);
    env.drain();
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// Memory errors placed in the banks' arrays
// ----------------------------------------------------------------------------

class kay_test_ecc extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  task counters_ecc(output bit [31:0] corrected, output bit [31:0] uncorrected);
    env.host.read_ok(`KAY_REG_ECC_CORR, corrected);
    env.host.read_ok(`KAY_REG_ECC_UNCORR, uncorrected);
  endtask

  virtual task body();
    string mode;
    kay_group_cfg cfg = env.scenario.groups[0];
    int chunk = cfg.chunk_at(0);
    int bank = plusarg("BANK", 1) % env.ports;
    bit [31:0] corrected;
    bit [31:0] uncorrected;
    bit [31:0] causes;
    bit [31:0] info;
    bit [31:0] chunk_word;
    int aborts;
    int copies = 0;
    kay_member lead;

    if (!$value$plusargs("ECC=%s", mode)) mode = "single";
    env.model.early_aborts = mode == "acc";
    env.calm = 0;
    env.ecc_expected = 1;
    env.capture_touched = 1;
    env.load_all();
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h1C);
    for (int port = 0; port < env.ports; port++) copies += cfg.port_mask[port] != 0;

    // The first member's rows are written, then the others follow later
    lead = env.member(cfg.gid, cfg.ranks[0]);
    if (mode == "result" || mode == "result_single") begin
      flip_result_bits = mode == "result" ? 2 : 1;
      flip_result_bank = bank;
    end else begin
      flip_acc_bits = mode == "single" ? 1 : 2;
      flip_acc_bank = bank;
    end
    lead.plan(chunk, now);
    cycles(300);
    foreach (cfg.ranks[slot]) if (slot > 0) env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, now);
    wait_group_chunk(cfg, chunk, 20000);
    cycles(200);
    if (flips_done != 1) env.fail($sformatf("%0d faults placed, expected one", flips_done));
    counters_ecc(corrected, uncorrected);
    env.host.read_ok(`KAY_REG_INT_STATUS, causes);
    read_capture(info, chunk_word);
    aborts = env.sb.nacks[`KAY_OP_NACK_ABORT];
    $display("ecc %s: ECC_CORR %0d ECC_UNCORR %0d INT_STATUS %0h ERR_INFO %08h, %0d abort NACKs, %0d errored packets",
             mode, corrected, uncorrected, causes, info, aborts,
             env.sb.ecc_packets.exists(cfg.gid * 65536 + chunk) ? env.sb.ecc_packets[cfg.gid*65536+chunk] : 0);

    case (mode)
      "single": begin
        if (corrected != 1 || uncorrected != 0)
          env.fail($sformatf("single-bit error: ECC_CORR %0d ECC_UNCORR %0d, expected 1 and 0", corrected,
                             uncorrected));
        if (!causes[`KAY_INT_ECC_CORR] || causes[`KAY_INT_ECC_UNCORR])
          env.fail($sformatf("single-bit error: INT_STATUS %08h", causes));
        if (aborts != 0) env.fail("a corrected error aborted the chunk");
        if (info[7]) env.fail($sformatf("corrected error captured as an error: ERR_INFO %08h", info));
      end
      "result_single": begin
        if (corrected != copies || uncorrected != 0)
          env.fail($sformatf("single-bit result error: ECC_CORR %0d ECC_UNCORR %0d, expected %0d and 0", corrected,
                             uncorrected, copies));
        if (!causes[`KAY_INT_ECC_CORR] || causes[`KAY_INT_ECC_UNCORR])
          env.fail($sformatf("single-bit result error: INT_STATUS %08h", causes));
        if (env.sb.ecc_packets.exists(cfg.gid * 65536 + chunk))
          env.fail("a corrected result error flagged a result packet");
        if (aborts != 0) env.fail("a corrected result error aborted the chunk");
        if (info[7]) env.fail($sformatf("corrected result error captured as an error: ERR_INFO %08h", info));
      end
      "acc": begin
        if (uncorrected < 1) env.fail("double-bit accumulator error not counted in ECC_UNCORR");
        if (!causes[`KAY_INT_ECC_UNCORR] || !causes[`KAY_INT_FIRST_ERROR])
          env.fail($sformatf("double-bit accumulator error: INT_STATUS %08h", causes));
        if (aborts != cfg.ranks.size())
          env.fail($sformatf("double-bit accumulator error: %0d abort NACKs for %0d members", aborts,
                             cfg.ranks.size()));
        if ((info & 32'h0000_07B0) != {21'd0, 3'(bank), 1'b1, 1'b0, 2'd1, 4'd0})
          env.fail($sformatf("double-bit accumulator error: ERR_INFO %08h, expected kind 1 and bank %0d", info, bank));
        env.model.ecc_found(cfg.gid);
      end
      default: begin
        if (uncorrected != copies)
          env.fail($sformatf("double-bit result error: ECC_UNCORR %0d, %0d ports copied the chunk", uncorrected,
                             copies));
        if (!causes[`KAY_INT_ECC_UNCORR] || !causes[`KAY_INT_FIRST_ERROR])
          env.fail($sformatf("double-bit result error: INT_STATUS %08h", causes));
        if (!env.sb.ecc_packets.exists(cfg.gid * 65536 + chunk) ||
            env.sb.ecc_packets[cfg.gid*65536+chunk] != cfg.ranks.size())
          env.fail($sformatf("double-bit result error: %0d of %0d result packets carried tuser",
                             env.sb.ecc_packets.exists(cfg.gid * 65536 + chunk) ? env.sb.ecc_packets[cfg.gid*65536+chunk] : 0,
                             cfg.ranks.size()));
        if (info[5:4] != 1 || !info[7]) env.fail($sformatf("double-bit result error: ERR_INFO %08h", info));
        if (aborts != 0) env.fail("an error in a result copy aborted the chunk");
      end
    endcase

    // The rest of the group runs clean
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1C);
    env.plan_all(50);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// Many slots expiring together
// ----------------------------------------------------------------------------

class kay_test_abort_bound extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    int path = plusarg("ABORT_PATH", 48);
    int worst = 0;
    int aborted = 0;
    int together = 0;
    longint earliest = -1;
    longint latest = -1;
    int burst = 0;
    env.calm = 0;
    env.load_all();

    // Every group opens its whole quota at once and one member stays away,
    // so every slot of the engine times out within a few cycles
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      for (int step = 0; step < cfg.quota; step++)
        foreach (cfg.ranks[slot]) begin
          kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
          member.plan(cfg.chunk_at(step), slot == 0 ? now + cfg.timeout + 3000 : now);
          together++;
        end
    end
    env.wait_members(200000);
    env.drain();

    // Each abort NACK against the allocation, taken as the first copy's last
    // beat. With n slots timing out together the last abort lands within
    // timeout + SLOTS + 16 + (n - 1) x (PORTS + 7) cycles, and its NACK leaves
    // up to ABORT_PATH cycles later, after the slot's pipeline has drained.
    foreach (env.model.chunks[key]) if (env.model.chunks[key].round_time.exists(0)) burst++;
    foreach (env.model.chunks[key]) begin
      kay_model_chunk record = env.model.chunks[key];
      kay_model_context ctx = env.model.groups[record.group].ctx;
      longint allocated = record.first_copy_time();
      longint bound;
      int lag;
      if (!record.round_time.exists(0)) continue;
      aborted++;
      if (earliest < 0 || allocated < earliest) earliest = allocated;
      if (allocated > latest) latest = allocated;
      lag = record.round_time[0] - allocated;
      bound = ctx.timeout + env.slots + 16 + (burst - 1) * (env.ports + 7) + path;
      if (lag - ctx.timeout > worst) worst = lag - ctx.timeout;
      if (lag > bound)
        env.fail($sformatf("group %0d chunk %0d: first abort NACK %0d cycles after allocation, bound %0d",
                           record.group, record.chunk, lag, bound));
    end
    $display("abort bound: %0d chunks allocated within %0d cycles and aborted, latest abort NACK timeout + %0d cycles, bound timeout + %0d",
             aborted, latest - earliest, worst, env.slots + 16 + (burst - 1) * (env.ports + 7) + path);
    if (aborted < env.slots / 2) env.fail($sformatf("only %0d chunks aborted", aborted));
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// Every slot waiting for one held port
// ----------------------------------------------------------------------------

class kay_test_work_full extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  // One group takes every slot, and each completed chunk then waits for the
  // held port 0, so that port's work queue fills
  virtual task body();
    kay_group_cfg cfg = env.scenario.groups[0];
    int first_chunks = env.slots < cfg.chunks ? env.slots : cfg.chunks;
    env.load_all();
    env.sinks[0].mode = READY_HELD;
    for (int index = 0; index < first_chunks; index++)
      foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(index), now);
    cycles(plusarg("HOLD", 4000));
    $display("work full: %0d results before port 0 was released", env.sb.results);

    env.sinks[0].mode = READY_OPEN;
    env.plan_all(20, first_chunks);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// Three-bit formats, their LOAD rules and the release number
// ----------------------------------------------------------------------------

class kay_test_format_registers extends kay_test_stats;
  localparam bit [31:0] VERSION_1_4 = 32'h0000_0104;
  localparam bit [31:0] CFG2_FIELDS = 32'h333;
  localparam bit [31:0] CFG0_FORMATS = 32'h3C;

  function new(kay_env env);
    super.new(env);
  endfunction

  function bit [31:0] format_cfg0(kay_group_cfg cfg, int in_fmt, int out_fmt);
    bit [31:0] value = cfg.cfg0();
    value[3:2] = 2'(in_fmt);
    value[5:4] = 2'(out_fmt);
    return value;
  endfunction

  function bit [31:0] format_cfg2(kay_group_cfg cfg, int in_fmt, int out_fmt);
    return {26'd0, 1'(out_fmt >> 2), 1'(in_fmt >> 2), 2'd0, 2'(cfg.reduce)};
  endfunction

  function bit format_taken(int in_fmt, int out_fmt);
    return in_fmt inside {0, 1, 3, 4, 5, 6} && out_fmt <= 4;
  endfunction

  task stage_formats(kay_group_cfg cfg, int in_fmt, int out_fmt);
    env.host.stage(cfg);
    env.host.write_ok(`KAY_REG_CFG0, format_cfg0(cfg, in_fmt, out_fmt));
    env.host.write_cfg2(format_cfg2(cfg, in_fmt, out_fmt));
  endtask

  // A taken LOAD is read back over other staged formats, shows a clear
  // record and is torn down; a refused one raises cmd_refused and leaves the
  // group free
  task try_load(kay_group_cfg cfg, int in_fmt, int out_fmt);
    string what = $sformatf("LOAD with in_fmt %0d and out_fmt %0d", in_fmt, out_fmt);
    bit taken = format_taken(in_fmt, out_fmt);
    kay_model_context ctx;
    bit [31:0] status;
    bit [31:0] flags;
    bit [31:0] done;
    bit [31:0] aborted;
    int state;
    int generation;

    stage_formats(cfg, in_fmt, out_fmt);
    env.host.command(`KAY_CMD_LOAD, cfg.gid, status);
    if (status[1] == taken || status[2] != taken)
      env.fail($sformatf("%s %s (CMD_STATUS %08h)", what, taken ? "was refused" : "was taken", status));
    if (status[1]) begin
      expect_register(`KAY_REG_INT_STATUS, 1 << `KAY_INT_CMD_REFUSED, 1 << `KAY_INT_CMD_REFUSED,
                      {"cmd_refused after ", what});
      if (!env.axil.irq) env.fail({"irq low with cmd_refused enabled, after ", what});
      env.host.write_ok(`KAY_REG_INT_STATUS, 1 << `KAY_INT_CMD_REFUSED);
      env.host.group_state(cfg.gid, state, generation);
      if (state != STATUS_FREE) env.fail($sformatf("group %0d in state %0d after a refused %s", cfg.gid, state, what));
      return;
    end

    ctx = cfg.model_context();
    ctx.in_fmt = in_fmt;
    ctx.out_fmt = out_fmt;
    env.model.load(cfg.gid, ctx, now);
    stage_formats(cfg, in_fmt ^ 7, out_fmt ^ 7);
    env.host.command(`KAY_CMD_READ, cfg.gid, status);
    if (status[1]) env.fail({"READ refused after ", what});
    expect_register(`KAY_REG_CFG0, format_cfg0(cfg, in_fmt, out_fmt), CFG0_FORMATS, {"read-back CFG0 after ", what});
    expect_register(`KAY_REG_CFG2, format_cfg2(cfg, in_fmt, out_fmt), CFG2_FIELDS, {"read-back CFG2 after ", what});
    env.host.read_record(cfg.gid, flags, done, aborted);
    if (flags != 0 || done != 0 || aborted != 0)
      env.fail($sformatf("GROUP_REC %08h DONE %0d ABRT %0d after %s", flags, done, aborted, what));
    env.host.teardown(cfg.gid);
    env.host.wait_free(cfg.gid, 5000);
  endtask

  virtual task body();
    kay_group_cfg spare = new();
    spare.copy_from(env.scenario.groups[0]);
    spare.gid = env.scenario.free_group;
    spare.members = '0;
    spare.ranks.delete();
    spare.port_of.delete();
    for (int port = 0; port < MAX_PORTS; port++) spare.port_mask[port] = '0;
    for (int rank = 0; rank < 2; rank++) begin
      spare.ranks.push_back(rank);
      spare.port_of[rank] = rank;
      spare.members[rank] = 1'b1;
      spare.port_mask[rank][rank] = 1'b1;
    end

    expect_register(`KAY_REG_VERSION, VERSION_1_4, 32'hFFFF_FFFF, "VERSION");
    env.host.write_ok(`KAY_REG_INT_ENABLE, 1 << `KAY_INT_CMD_REFUSED);

    // Staged format bits beside the operator
    for (int value = 0; value < 64; value += 13) begin
      env.host.write_cfg2(value & CFG2_FIELDS);
      expect_register(`KAY_REG_CFG2, value & CFG2_FIELDS, CFG2_FIELDS, "staged CFG2");
    end

    // Every input format with fp16 results, and every output format with MX
    // E4M3 contributions
    for (int in_fmt = 0; in_fmt < 8; in_fmt++) try_load(spare, in_fmt, 4);
    for (int out_fmt = 0; out_fmt < 8; out_fmt++) try_load(spare, 5, out_fmt);

    // Codes 0 to 3 need no CFG2 format bit
    try_load(spare, 3, 3);
    env.drain();
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_stats(string name, kay_env env);
  kay_test_drop_burst drop_burst;
  kay_test_status status;
  kay_test_status_held status_held;
  kay_test_first_error first_error;
  kay_test_counter_clear counter_clear;
  kay_test_load_marks load_marks;
  kay_test_ecc ecc;
  kay_test_abort_bound abort_bound;
  kay_test_work_full work_full;
  kay_test_format_registers format_registers;
  case (name)
    "drop_burst": begin
      drop_burst = new(env);
      return drop_burst;
    end
    "status": begin
      status = new(env);
      return status;
    end
    "status_held": begin
      status_held = new(env);
      return status_held;
    end
    "first_error": begin
      first_error = new(env);
      return first_error;
    end
    "counter_clear": begin
      counter_clear = new(env);
      return counter_clear;
    end
    "load_marks": begin
      load_marks = new(env);
      return load_marks;
    end
    "ecc": begin
      ecc = new(env);
      return ecc;
    end
    "abort_bound": begin
      abort_bound = new(env);
      return abort_bound;
    end
    "work_full": begin
      work_full = new(env);
      return work_full;
    end
    "format_registers": begin
      format_registers = new(env);
      return format_registers;
    end
    default: return kay_test_create_exact(name, env);
  endcase
endfunction
