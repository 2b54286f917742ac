// ============================================================================
// kay_tb_tests_coll_faults.svh
// Faults, aborts, memory errors and teardown of the collectives
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------

class kay_test_coll_faults extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  // The scenario's groups of one collective
  function void groups_of(int coll, ref kay_group_cfg found[$]);
    found.delete();
    foreach (env.scenario.groups[index])
      if (env.scenario.groups[index].coll == coll) found.push_back(env.scenario.groups[index]);
  endfunction

  function kay_group_cfg first_of(int coll);
    kay_group_cfg found[$];
    groups_of(coll, found);
    if (found.size() == 0) begin
      env.fail($sformatf("the scenario has no group of collective %0d", coll));
      return null;
    end
    return found[0];
  endfunction

  function kay_member owner_of(kay_group_cfg cfg, int chunk);
    return env.member(cfg.gid, cfg.owner(chunk));
  endfunction

  function kay_packet good_packet(kay_member member, int chunk);
    kay_packet packet = env.scenario.contribution(member.cfg, member.rank, chunk);
    packet.chunk = chunk;
    return packet;
  endfunction

  function int ports_with_members(kay_group_cfg cfg);
    int total = 0;
    for (int port = 0; port < env.ports; port++) total += cfg.port_mask[port] != 0;
    return total;
  endfunction

  // A packet outside every member's plan
  task send_raw(kay_member member, kay_packet packet, kay_fault_e fault);
    kay_request request = new();
    request.member = member;
    request.chunk = packet.chunk;
    request.raw = packet;
    request.fault = fault;
    request.ready_time = now;
    request.extra = 1;
    member.driver.push(request);
  endtask

  // Every member waits for the chunk, and the owner's first send carries the
  // fault, from the given packet or spoiled by the scenario
  function void plan_faulty(kay_group_cfg cfg, int chunk, kay_fault_e fault, kay_packet raw);
    kay_member owner = owner_of(cfg, chunk);
    int index = cfg.index_of(chunk);
    kay_request request;
    foreach (cfg.ranks[slot]) if (cfg.ranks[slot] != owner.rank) env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, now);
    owner.state[index] = kay_member::PENDING;
    owner.planned++;
    if (raw == null) begin
      void'(owner.queue(chunk, now, fault, 0, 0));
      return;
    end
    request = new();
    request.member = owner;
    request.chunk = chunk;
    request.raw = raw;
    request.fault = fault;
    request.ready_time = now;
    owner.queued[index] = (owner.queued.exists(index) ? owner.queued[index] : 0) + 1;
    owner.driver.push(request);
  endfunction

  // Every member of the group settles the chunk, within one limit for all
  task wait_settled(kay_group_cfg cfg, int chunk, int limit);
    longint start = now;
    forever begin
      int waiting = 0;
      foreach (cfg.ranks[slot]) waiting += env.member(cfg.gid, cfg.ranks[slot]).waiting(chunk);
      if (waiting == 0) return;
      if (now - start > limit) begin
        env.fail($sformatf("group %0d chunk %0d: %0d of %0d members not settled after %0d cycles", cfg.gid, chunk,
                           waiting, cfg.ranks.size(), limit));
        return;
      end
      cycles(1);
    end
  endtask

  task ecc_counters(output bit [31:0] corrected, output bit [31:0] uncorrected);
    env.host.read_ok(`KAY_REG_ECC_CORR, corrected);
    env.host.read_ok(`KAY_REG_ECC_UNCORR, uncorrected);
  endtask

  task expect_no_wrong();
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// All-gather contributions with ingress faults
// ----------------------------------------------------------------------------

class kay_test_gather_faults extends kay_test_coll_faults;
  localparam int CREDITS = 8;
  localparam int RESEND = 400;

  kay_group_cfg cfg;
  int           next_index;
  int           answered_total;
  int           silent_total;

  function new(kay_env env);
    super.new(env);
  endfunction

  function kay_packet user_packet(kay_member member, int chunk, int beat);
    kay_packet packet = good_packet(member, chunk);
    packet.users[beat] = 1'b1;
    return packet;
  endfunction

  // One chunk whose owner's first send is faulty. An answered fault brings an
  // abort NACK and the owner's resend, a silent one the owner's own resend
  // time; either way the chunk completes once.
  task fault_case(string what, kay_fault_e fault, int reason, bit answered, int beat = -1);
    int chunk = cfg.chunk_at(next_index++);
    kay_member owner = owner_of(cfg, chunk);
    int prior[COUNTERS];
    int later[COUNTERS];
    int group_before[GROUP_COUNTERS];
    int group_after[GROUP_COUNTERS];
    int aborts = env.sb.nacks[`KAY_OP_NACK_ABORT];
    string step = $sformatf("%s, chunk %0d from rank %0d on port %0d", what, chunk, owner.rank, owner.port);

    env.host.read_counters(owner.port, prior);
    group_counters(cfg.gid, group_before);
    if (!answered) owner.resend_after = RESEND;
    plan_faulty(cfg, chunk, fault, beat >= 0 ? user_packet(owner, chunk, beat) : null);
    wait_settled(cfg, chunk, 5000 + RESEND);
    owner.resend_after = 0;
    cycles(100);
    env.host.read_counters(owner.port, later);
    group_counters(cfg.gid, group_after);

    for (int index = `KAY_RSN_ERRORED; index <= `KAY_RSN_DRAINING; index++)
      if (later[index] - prior[index] != (index == reason))
        env.fail($sformatf("%s: port %s counter went from %0d to %0d, expected +%0d", step, counter_name(index),
                           prior[index], later[index], index == reason));
    if (later[`KAY_RSN_ACCEPTED] - prior[`KAY_RSN_ACCEPTED] != 1)
      env.fail($sformatf("%s: accepted counter went from %0d to %0d, expected +1 for the resend", step,
                         prior[`KAY_RSN_ACCEPTED], later[`KAY_RSN_ACCEPTED]));
    if (later[`KAY_CNT_ABORT_SENT] - prior[`KAY_CNT_ABORT_SENT] != answered)
      env.fail($sformatf("%s: abort_sent counter went from %0d to %0d, expected +%0d", step,
                         prior[`KAY_CNT_ABORT_SENT], later[`KAY_CNT_ABORT_SENT], answered));
    if (env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts != answered)
      env.fail($sformatf("%s: %0d abort NACKs, expected %0d", step, env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts,
                         answered));
    if (group_after[`KAY_GCNT_FAULT] - group_before[`KAY_GCNT_FAULT] != 1 ||
        group_after[`KAY_GCNT_ACCEPTED] - group_before[`KAY_GCNT_ACCEPTED] != 1 ||
        group_after[`KAY_GCNT_COMPLETED] - group_before[`KAY_GCNT_COMPLETED] != 1 ||
        group_after[`KAY_GCNT_ABORTED] != group_before[`KAY_GCNT_ABORTED])
      env.fail($sformatf("%s: group fault, accepted, completed and aborted counters moved by %0d %0d %0d %0d, expected 1 1 1 0",
                         step, group_after[`KAY_GCNT_FAULT] - group_before[`KAY_GCNT_FAULT],
                         group_after[`KAY_GCNT_ACCEPTED] - group_before[`KAY_GCNT_ACCEPTED],
                         group_after[`KAY_GCNT_COMPLETED] - group_before[`KAY_GCNT_COMPLETED],
                         group_after[`KAY_GCNT_ABORTED] - group_before[`KAY_GCNT_ABORTED]));
    if (answered) answered_total++;
    else silent_total++;
  endtask

  // One case on a chunk of every port in turn
  task every_port(string what, kay_fault_e fault, int reason, bit answered, int beat = -1);
    for (int round = 0; round < env.ports; round++) fault_case(what, fault, reason, answered, beat);
  endtask

  // Faults whose header fails a later check are dropped without an answer
  task silent_drops();
    int prior[MAX_PORTS][COUNTERS];
    int group_before[GROUP_COUNTERS];
    int group_after[GROUP_COUNTERS];
    int aborts = env.sb.nacks[`KAY_OP_NACK_ABORT];
    int chunk = cfg.chunk_at(next_index);
    int sent = 0;
    read_ports(prior);
    group_counters(cfg.gid, group_before);
    for (int port = 0; port < env.ports; port++) begin
      kay_member owner = member_on(cfg, port);
      kay_member other = null;
      kay_packet packet;
      if (owner == null) continue;
      foreach (cfg.ranks[slot])
        if (cfg.ranks[slot] != owner.rank && cfg.port_of[cfg.ranks[slot]] == port)
          other = env.member(cfg.gid, cfg.ranks[slot]);
      chunk = cfg.chunk_at(next_index);
      while (cfg.owner(chunk) != owner.rank) chunk = (chunk + 1) & 16'hFFFF;

      // tuser on the last beat from a member that does not own the chunk
      if (other != null) begin
        packet = user_packet(other, chunk, cfg.in_beats());
        send_raw(other, packet, FAULT_ERRORED);
        sent++;
      end

      // A tail keep fault with the other format
      packet = good_packet(owner, chunk);
      packet.beats[0][7:4] = cfg.other_format();
      packet.keeps[cfg.in_beats()] = low_mask(cfg.in_tail() - 1);
      send_raw(owner, packet, FAULT_KEEP_LAST);
      sent++;

      // A beat short with another collective
      packet = good_packet(owner, chunk);
      packet.beats[0][79:78] = 2'(`KAY_COLL_SCATTER);
      void'(packet.beats.pop_back());
      void'(packet.keeps.pop_back());
      void'(packet.users.pop_back());
      send_raw(owner, packet, FAULT_LENGTH_SHORT);
      sent++;

      // tuser on the last beat of a group that is not loaded, counted under it
      packet = user_packet(owner, chunk, cfg.in_beats());
      packet.beats[0][15:8] = env.scenario.free_group;
      send_raw(owner, packet, FAULT_ERRORED);
    end
    wait_sent();
    cycles(200);
    for (int port = 0; port < env.ports; port++) begin
      kay_member owner = member_on(cfg, port);
      int other_count = 0;
      if (owner == null) continue;
      foreach (cfg.ranks[slot]) other_count += cfg.ranks[slot] != owner.rank && cfg.port_of[cfg.ranks[slot]] == port;
      expect_port_change("silent drops", port, prior, `KAY_RSN_ERRORED, 1 + (other_count > 0));
      expect_port_change("silent drops", port, prior, `KAY_RSN_KEEP, 1);
      expect_port_change("silent drops", port, prior, `KAY_RSN_LENGTH, 1);
      expect_port_change("silent drops", port, prior, `KAY_CNT_ABORT_SENT, 0);
    end
    group_counters(cfg.gid, group_after);
    if (group_after[`KAY_GCNT_FAULT] - group_before[`KAY_GCNT_FAULT] != sent)
      env.fail($sformatf("silent drops: group %0d fault counter went from %0d to %0d, expected +%0d", cfg.gid,
                         group_before[`KAY_GCNT_FAULT], group_after[`KAY_GCNT_FAULT], sent));
    if (env.sb.nacks[`KAY_OP_NACK_ABORT] != aborts)
      env.fail($sformatf("silent drops: %0d abort NACKs", env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts));
    silent_total += sent;
  endtask

  // A fault answer holds no slot: with the owner's resend held back, the
  // other member's chunk of a one-slot group is taken
  task answer_holds_no_slot(kay_group_cfg pair);
    int first = pair.chunk_at(0);
    int second = pair.chunk_at(1);
    kay_member lagging = owner_of(pair, first);
    kay_member other = owner_of(pair, second);
    int prior[MAX_PORTS][COUNTERS];
    if (pair.quota != 1 || lagging == other) begin
      env.fail($sformatf("group %0d needs quota 1 and two members", pair.gid));
      return;
    end
    read_ports(prior);
    lagging.abort_delay_min = 1500;
    lagging.abort_delay_max = 1500;
    plan_faulty(pair, first, FAULT_ERRORED, user_packet(lagging, first, pair.in_beats()));
    wait_sent();
    cycles(100);
    foreach (pair.ranks[slot]) env.member(pair.gid, pair.ranks[slot]).plan(second, now);
    wait_settled(pair, second, 1000);
    if (!lagging.waiting(first)) env.fail($sformatf("group %0d chunk %0d done before its held resend", pair.gid, first));
    wait_settled(pair, first, 5000);
    lagging.abort_delay_min = 2;
    lagging.abort_delay_max = 40;
    for (int port = 0; port < env.ports; port++)
      expect_port_change("answer without a slot", port, prior, `KAY_RSN_BUSY, 0);
    expect_port_change("answer without a slot", lagging.port, prior, `KAY_CNT_ABORT_SENT, 1);
  endtask

  // Port 0's egress held: the first eight fault answers take its NACK
  // credits, later ones mark the group, and the release brings eight abort
  // NACKs and at least one round of all-chunks busy NACKs to the members on
  // the port, at most one round for each fault that held no credit
  task credits_run_out();
    int faults = CREDITS + 4;
    int prior[MAX_PORTS][COUNTERS];
    int later[COUNTERS];
    int group_before[GROUP_COUNTERS];
    int group_after[GROUP_COUNTERS];
    int chunks[$];
    int index = next_index;
    int key = 0 * GROUPS + cfg.gid;
    int marks_before = env.model.all_chunk_seen.exists(key) ? env.model.all_chunk_seen[key].size() : 0;
    int members_held = 0;
    int marks;
    int stalled = 0;
    int run = 0;

    foreach (cfg.ranks[slot]) members_held += cfg.port_of[cfg.ranks[slot]] == 0;
    env.drain();
    read_ports(prior);
    group_counters(cfg.gid, group_before);
    env.sinks[0].mode = READY_HELD;
    while (chunks.size() < faults) begin
      int chunk = cfg.chunk_at(index++);
      if (cfg.port_of[cfg.owner(chunk)] == 0) chunks.push_back(chunk);
    end
    foreach (chunks[slot])
      plan_faulty(cfg, chunks[slot], FAULT_ERRORED, user_packet(owner_of(cfg, chunks[slot]), chunks[slot],
                                                                 1 + slot % cfg.in_beats()));
    while (env.drivers[0].queued() > 0 || env.drivers[0].sending) begin
      cycles(1);
      run = ingress_ports[0].tvalid && !ingress_ports[0].tready ? run + 1 : 0;
      if (run > stalled) stalled = run;
    end
    cycles(300);
    if (stalled > 64) env.fail($sformatf("held credits: ingress port 0 stalled %0d cycles", stalled));
    expect_port_change("held credits", 0, prior, `KAY_RSN_ERRORED, faults);
    group_counters(cfg.gid, group_after);
    if (group_after[`KAY_GCNT_FAULT] - group_before[`KAY_GCNT_FAULT] != faults)
      env.fail($sformatf("held credits: group %0d fault counter went from %0d to %0d, expected +%0d", cfg.gid,
                         group_before[`KAY_GCNT_FAULT], group_after[`KAY_GCNT_FAULT], faults));

    env.sinks[0].mode = READY_OPEN;
    foreach (chunks[slot]) wait_settled(cfg, chunks[slot], 20000);
    cycles(300);
    env.host.read_counters(0, later);
    if (later[`KAY_CNT_ABORT_SENT] - prior[0][`KAY_CNT_ABORT_SENT] != CREDITS)
      env.fail($sformatf("held credits: port 0 abort_sent counter went from %0d to %0d, expected +%0d",
                         prior[0][`KAY_CNT_ABORT_SENT], later[`KAY_CNT_ABORT_SENT], CREDITS));
    marks = (env.model.all_chunk_seen.exists(key) ? env.model.all_chunk_seen[key].size() : 0) - marks_before;
    if (marks < members_held || marks > members_held * (faults - CREDITS) ||
        marks % members_held != 0)
      env.fail($sformatf("held credits: %0d all-chunks busy NACKs on port 0 after %0d faults without a credit, expected whole rounds of %0d, from one round to one round per fault",
                         marks, faults - CREDITS, members_held));
    $display("gather faults: %0d faults behind held port 0, ingress stalled at most %0d cycles", faults, stalled);
  endtask

  virtual task body();
    kay_group_cfg found[$];
    env.calm = 0;
    groups_of(`KAY_COLL_GATHER, found);
    if (found.size() < 2) begin
      env.fail("the scenario needs two all-gather groups");
      return;
    end
    cfg = found[0];
    env.load_all();

    // tuser on every beat, the header's without an answer
    for (int beat = 0; beat <= cfg.in_beats(); beat++)
      every_port($sformatf("tuser on beat %0d", beat), FAULT_ERRORED, `KAY_RSN_ERRORED, beat > 0, beat);

    // Length and keep faults, every one answered
    every_port("one beat short", FAULT_LENGTH_SHORT, `KAY_RSN_LENGTH, 1);
    every_port("one beat extra", FAULT_LENGTH_EXTRA, `KAY_RSN_LENGTH, 1);
    every_port("count 0", FAULT_LENGTH_ZERO, `KAY_RSN_LENGTH, 1);
    every_port("count above 16 rows", FAULT_LENGTH_BIG, `KAY_RSN_LENGTH, 1);
    every_port("header keep", FAULT_KEEP_HEADER, `KAY_RSN_KEEP, 1);
    every_port("middle keep", FAULT_KEEP_MIDDLE, `KAY_RSN_KEEP, 1);
    every_port("tail keep", FAULT_KEEP_LAST, `KAY_RSN_KEEP, 1);

    silent_drops();
    answer_holds_no_slot(found[1]);
    credits_run_out();
    $display("gather faults: %0d faults answered, %0d dropped without an answer", answered_total, silent_total);

    env.plan_all(100);
    finish_traffic(200000);
    expect_no_wrong();
  endtask
endclass

// ----------------------------------------------------------------------------
// Reduce-scatter chunks aborted by their timeout
// ----------------------------------------------------------------------------

class kay_test_scatter_abort extends kay_test_coll_faults;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    kay_group_cfg found[$];
    kay_group_cfg held_cfg[$];
    int held_chunk[$];
    int held_rank[$];
    int owners_held = 0;

    env.calm = 0;
    groups_of(`KAY_COLL_SCATTER, found);
    env.load_all();
    env.plan_all(100);

    // One member of every other chunk held past the timeout, the owner in
    // half of them
    foreach (found[group_index]) begin
      kay_group_cfg cfg = found[group_index];
      if (cfg.ranks.size() < 2) continue;
      for (int index = 1; index < cfg.chunks; index += 2) begin
        int chunk = cfg.chunk_at(index);
        int rank = index % 4 == 1 ? cfg.owner(chunk) : (cfg.owner(chunk) + 1) % cfg.ranks.size();
        delay_send(env.member(cfg.gid, rank), chunk, now + cfg.timeout + 600 + 300 * index);
        held_cfg.push_back(cfg);
        held_chunk.push_back(chunk);
        held_rank.push_back(rank);
        owners_held += rank == cfg.owner(chunk);
      end
    end
    if (held_chunk.size() == 0) begin
      env.fail("no reduce-scatter group of two members or more");
      return;
    end
    finish_traffic(400000);

    // Every member got each abort NACK, and the owner alone the result
    // after the last of them
    foreach (held_chunk[index]) begin
      kay_group_cfg cfg = held_cfg[index];
      int key = cfg.gid * 65536 + held_chunk[index];
      int owner = cfg.owner(held_chunk[index]);
      kay_model_chunk record;
      int rounds;
      if (!env.model.chunks.exists(key)) begin
        env.fail($sformatf("group %0d chunk %0d unknown to the model", cfg.gid, held_chunk[index]));
        continue;
      end
      record = env.model.chunks[key];
      rounds = record.abort_rounds();
      if (rounds == 0) env.fail($sformatf("group %0d chunk %0d with rank %0d held back was not aborted", cfg.gid,
                                          held_chunk[index], held_rank[index]));
      foreach (cfg.ranks[slot]) begin
        int rank = cfg.ranks[slot];
        int got = record.aborts.exists(rank) ? record.aborts[rank] : 0;
        if (got != rounds)
          env.fail($sformatf("group %0d chunk %0d: rank %0d got %0d of %0d abort NACKs", cfg.gid, held_chunk[index],
                             rank, got, rounds));
      end
      if (record.results_total != 1 || !record.results.exists(owner))
        env.fail($sformatf("group %0d chunk %0d: %0d results, expected one to owner rank %0d", cfg.gid,
                           held_chunk[index], record.results_total, owner));
      else if (rounds > 0 && record.first_result_time <= record.round_time[rounds-1])
        env.fail($sformatf("group %0d chunk %0d: result at cycle %0d, before the abort NACKs of cycle %0d", cfg.gid,
                           held_chunk[index], record.first_result_time, record.round_time[rounds-1]));
    end
    $display("scatter abort: %0d chunks held back (the owner in %0d), %0d abort NACKs, %0d results",
             held_chunk.size(), owners_held, env.sb.nacks[`KAY_OP_NACK_ABORT], env.sb.results);
    expect_no_wrong();
  endtask
endclass

// ----------------------------------------------------------------------------
// Memory errors in all-gather and reduce-scatter chunks
// ----------------------------------------------------------------------------

class kay_test_coll_ecc extends kay_test_coll_faults;
  localparam int BANK = 1;
  localparam int TRIES = 4;

  int next_index[int];

  function new(kay_env env);
    super.new(env);
  endfunction

  function int take_chunk(kay_group_cfg cfg);
    if (!next_index.exists(cfg.gid)) next_index[cfg.gid] = 0;
    return cfg.chunk_at(next_index[cfg.gid]++);
  endfunction

  function int errored_packets(kay_group_cfg cfg, int chunk);
    int key = cfg.gid * 65536 + chunk;
    return env.sb.ecc_packets.exists(key) ? env.sb.ecc_packets[key] : 0;
  endfunction

  // The accumulator flip lands on the half of the array that the chunk's
  // slot uses, which the test cannot choose, so the flip is armed on one half
  // and moved to the other when the lead's write missed it. Returns the chunk
  // whose first write took it, the others having completed untouched.
  task arm_accumulator(kay_group_cfg cfg, kay_member lead, output int chunk);
    int half = 0;
    chunk = -1;
    for (int attempt = 0; attempt < TRIES && chunk < 0; attempt++) begin
      int flips = flips_done;
      int candidate = take_chunk(cfg);
      flip_acc_bits = 2;
      flip_acc_half = half;
      flip_acc_bank = BANK;
      lead.plan(candidate, now);
      cycles(300);
      if (flips_done > flips) begin
        chunk = candidate;
      end else begin
        flip_acc_bank = -1;
        half ^= 1;
        foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(candidate, now);
        wait_settled(cfg, candidate, 5000);
        cycles(100);
      end
    end
    flip_acc_bank = -1;
    if (chunk < 0)
      env.fail($sformatf("no accumulator write of group %0d reached bank %0d in %0d chunks", cfg.gid, BANK, TRIES));
  endtask

  virtual task body();
    kay_group_cfg gather = first_of(`KAY_COLL_GATHER);
    kay_group_cfg scatter = first_of(`KAY_COLL_SCATTER);
    bit [31:0] corrected[2];
    bit [31:0] uncorrected[2];
    bit [31:0] causes;
    bit [31:0] info;
    bit [31:0] chunk_word;
    int aborts;
    int chunk;
    int flips;
    int placed = 0;
    int flagged;

    if (gather == null || scatter == null) return;
    if (scatter.ranks.size() < 2) begin
      env.fail("the reduce-scatter group needs two members");
      return;
    end
    env.calm = 0;
    env.ecc_expected = 1;
    env.capture_touched = 1;
    env.model.early_aborts = 1;
    env.load_all();
    env.host.write_ok(`KAY_REG_INT_ENABLE, 32'h1C);

    // An all-gather chunk completes on its one contribution without reading
    // an accumulator word, so a double flip armed on its bank's accumulator,
    // in either half, is never seen: the flip lands on a word that is never
    // read, or on no word when the chunk writes none
    ecc_counters(corrected[0], uncorrected[0]);
    aborts = env.sb.nacks[`KAY_OP_NACK_ABORT];
    for (int half = 0; half < 2; half++) begin
      flips = flips_done;
      chunk = take_chunk(gather);
      flip_acc_bits = 2;
      flip_acc_half = half;
      flip_acc_bank = BANK;
      foreach (gather.ranks[slot]) env.member(gather.gid, gather.ranks[slot]).plan(chunk, now);
      wait_settled(gather, chunk, 5000);
      cycles(200);
      flip_acc_bank = -1;
      placed += flips_done - flips;
      if (errored_packets(gather, chunk) > 0)
        env.fail($sformatf("all-gather accumulator flip: %0d result packets of chunk %0d with tuser",
                           errored_packets(gather, chunk), chunk));
    end
    ecc_counters(corrected[1], uncorrected[1]);
    env.host.read_ok(`KAY_REG_INT_STATUS, causes);
    if (corrected[1] != corrected[0] || uncorrected[1] != uncorrected[0] || causes[`KAY_INT_ECC_UNCORR] ||
        causes[`KAY_INT_ECC_CORR])
      env.fail($sformatf("all-gather accumulator flip: ECC_CORR %0d to %0d, ECC_UNCORR %0d to %0d, INT_STATUS %08h",
                         corrected[0], corrected[1], uncorrected[0], uncorrected[1], causes));
    if (env.sb.nacks[`KAY_OP_NACK_ABORT] != aborts)
      env.fail($sformatf("all-gather accumulator flip: %0d abort NACKs", env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts));
    $display("coll ecc: all-gather accumulator flip placed in %0d of 2 chunks, never seen", placed);

    // A double flip in an all-gather result: every member's packet leaves
    // with tuser, one error for each port's copy, no abort
    ecc_counters(corrected[0], uncorrected[0]);
    flips = flips_done;
    chunk = take_chunk(gather);
    flip_result_bits = 2;
    flip_result_bank = BANK;
    foreach (gather.ranks[slot]) env.member(gather.gid, gather.ranks[slot]).plan(chunk, now);
    wait_settled(gather, chunk, 5000);
    cycles(200);
    flip_result_bank = -1;
    ecc_counters(corrected[1], uncorrected[1]);
    env.host.read_ok(`KAY_REG_INT_STATUS, causes);
    read_capture(info, chunk_word);
    if (flips_done != flips + 1) env.fail("all-gather result flip not placed");
    if (uncorrected[1] - uncorrected[0] != ports_with_members(gather))
      env.fail($sformatf("all-gather result flip: ECC_UNCORR went from %0d to %0d, %0d ports copy the chunk",
                         uncorrected[0], uncorrected[1], ports_with_members(gather)));
    if (errored_packets(gather, chunk) != gather.ranks.size())
      env.fail($sformatf("all-gather result flip: %0d of %0d result packets carried tuser",
                         errored_packets(gather, chunk), gather.ranks.size()));
    if (!causes[`KAY_INT_ECC_UNCORR] || !causes[`KAY_INT_FIRST_ERROR] || info[5:4] != 1 || !info[7])
      env.fail($sformatf("all-gather result flip: INT_STATUS %08h ERR_INFO %08h", causes, info));
    if (env.sb.nacks[`KAY_OP_NACK_ABORT] != aborts)
      env.fail($sformatf("all-gather result flip: %0d abort NACKs", env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts));
    // Only the first packet of each port's copy may leave without the flag
    flagged = env.sb.ecc_flagged_packets.exists(gather.gid * 65536 + chunk) ?
        env.sb.ecc_flagged_packets[gather.gid*65536+chunk] : 0;
    if (flagged < gather.ranks.size() - ports_with_members(gather))
      env.fail($sformatf("all-gather result flip: %0d of %0d packets with the ecc_error flag, %0d ports copy the chunk",
                         flagged, gather.ranks.size(), ports_with_members(gather)));
    $display("coll ecc: all-gather chunk %0d, %0d of %0d packets flagged with ecc_error, ERR_INFO %08h", chunk, flagged,
             gather.ranks.size(), info);
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1C);
    clear_capture();

    // A double flip in a reduce-scatter result reaches the owner alone. Ports
    // without the owner may or may not read their copy, so the count is
    // bounded by the ports with members.
    ecc_counters(corrected[0], uncorrected[0]);
    flips = flips_done;
    chunk = take_chunk(scatter);
    flip_result_bits = 2;
    flip_result_bank = BANK;
    foreach (scatter.ranks[slot]) env.member(scatter.gid, scatter.ranks[slot]).plan(chunk, now);
    wait_settled(scatter, chunk, 5000);
    cycles(200);
    flip_result_bank = -1;
    ecc_counters(corrected[1], uncorrected[1]);
    if (flips_done != flips + 1) env.fail("reduce-scatter result flip not placed");
    if (uncorrected[1] - uncorrected[0] < 1 || uncorrected[1] - uncorrected[0] > ports_with_members(scatter))
      env.fail($sformatf("reduce-scatter result flip: ECC_UNCORR went from %0d to %0d", uncorrected[0],
                         uncorrected[1]));
    if (errored_packets(scatter, chunk) != 1)
      env.fail($sformatf("reduce-scatter result flip: %0d result packets carried tuser, expected the owner's",
                         errored_packets(scatter, chunk)));
    if (env.sb.nacks[`KAY_OP_NACK_ABORT] != aborts)
      env.fail($sformatf("reduce-scatter result flip: %0d abort NACKs", env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts));
    $display("coll ecc: reduce-scatter result flip counted %0d times over %0d ports with members",
             uncorrected[1] - uncorrected[0], ports_with_members(scatter));
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1C);
    clear_capture();

    // A double flip in a reduce-scatter accumulator word aborts the chunk:
    // an abort NACK to every member, and the owner's result after the resends
    ecc_counters(corrected[0], uncorrected[0]);
    aborts = env.sb.nacks[`KAY_OP_NACK_ABORT];
    arm_accumulator(scatter, env.member(scatter.gid, scatter.ranks[0]), chunk);
    if (chunk >= 0) begin
      foreach (scatter.ranks[slot]) env.member(scatter.gid, scatter.ranks[slot]).plan(chunk, now);
      wait_settled(scatter, chunk, 10000);
      cycles(200);
      ecc_counters(corrected[1], uncorrected[1]);
      env.model.ecc_found(scatter.gid);
      if (uncorrected[1] == uncorrected[0]) env.fail("reduce-scatter accumulator flip not counted in ECC_UNCORR");
      if (env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts != scatter.ranks.size())
        env.fail($sformatf("reduce-scatter accumulator flip: %0d abort NACKs for %0d members",
                           env.sb.nacks[`KAY_OP_NACK_ABORT] - aborts, scatter.ranks.size()));
    end
    env.host.write_ok(`KAY_REG_INT_STATUS, 32'h1C);

    env.plan_all(50);
    finish_traffic(100000);
    expect_no_wrong();
  endtask
endclass

// ----------------------------------------------------------------------------
// Teardown and reload with stale copies, and reset in mid-traffic
// ----------------------------------------------------------------------------

class kay_test_coll_teardown extends kay_test_coll_faults;
  function new(kay_env env);
    super.new(env);
  endfunction

  function void restart(kay_group_cfg cfg);
    foreach (cfg.ranks[slot]) begin
      kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
      member.reset();
      for (int index = 0; index < cfg.chunks; index++) member.plan(cfg.chunk_at(index), now + 20 * slot);
    end
  endfunction

  function bit wires_busy();
    for (int port = 0; port < env.ports; port++)
      if (ingress_ports[port].tvalid || egress_ports[port].tvalid) return 1;
    return 0;
  endfunction

  virtual task body();
    kay_group_cfg torn[$];
    int old_base[$];
    int stale_on[MAX_PORTS];
    int stale_for[int];
    int prior[MAX_PORTS][COUNTERS];
    int later[MAX_PORTS][COUNTERS];
    int group_before[int];
    int group_values[GROUP_COUNTERS];
    int total_chunks = 0;
    int stale = 0;
    int results;

    for (int coll = `KAY_COLL_ALLREDUCE; coll <= `KAY_COLL_GATHER; coll++) begin
      kay_group_cfg cfg = first_of(coll);
      if (cfg == null) return;
      torn.push_back(cfg);
    end
    env.calm = 0;
    env.model.decision_slack = 4000;
    env.load_all();
    foreach (env.scenario.groups[index]) total_chunks += env.scenario.groups[index].chunks;
    env.plan_all(200);

    // One group of each collective torn down with chunks open
    while (env.sb.results < total_chunks) cycles(10);
    foreach (torn[index]) env.host.teardown(torn[index].gid);
    foreach (torn[index]) begin
      env.host.wait_free(torn[index].gid, torn[index].timeout * 4 + 20000);
      foreach (env.members[slot]) if (env.members[slot].cfg == torn[index]) env.members[slot].abandon_all();
    end
    env.wait_members(200000);
    env.drain();

    // Loaded again with the base past the last job's chunks; every copy of
    // that job sent again after the load is late
    read_ports(prior);
    for (int port = 0; port < MAX_PORTS; port++) stale_on[port] = 0;
    foreach (torn[index]) begin
      kay_group_cfg cfg = torn[index];
      old_base.push_back(cfg.base);
      cfg.base = (cfg.base + cfg.chunks + 100) & 16'hFFFF;
      env.host.load(cfg);
      group_counters(cfg.gid, group_values);
      group_before[cfg.gid] = group_values[`KAY_GCNT_REDUNDANT];
      stale_for[cfg.gid] = 0;
      restart(cfg);
      for (int chunk_index = 0; chunk_index < cfg.chunks; chunk_index++) begin
        int chunk = (old_base[index] + chunk_index) & 16'hFFFF;
        foreach (cfg.ranks[slot]) begin
          kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
          if (!member.sends(chunk)) continue;
          void'(member.queue(chunk, now + $urandom_range(400, 0), FAULT_LATE, 0, 1));
          stale_on[member.port]++;
          stale_for[cfg.gid]++;
          stale++;
        end
      end
    end
    env.wait_members(200000);
    env.drain();
    read_ports(later);
    for (int port = 0; port < env.ports; port++)
      if (later[port][`KAY_RSN_LATE] - prior[port][`KAY_RSN_LATE] != stale_on[port])
        env.fail($sformatf("stale copies: port %0d late counter went from %0d to %0d, %0d stale copies sent", port,
                           prior[port][`KAY_RSN_LATE], later[port][`KAY_RSN_LATE], stale_on[port]));
    foreach (torn[index]) begin
      kay_group_cfg cfg = torn[index];
      group_counters(cfg.gid, group_values);
      if (group_values[`KAY_GCNT_REDUNDANT] - group_before[cfg.gid] != stale_for[cfg.gid])
        env.fail($sformatf("stale copies: group %0d redundant counter went from %0d to %0d, %0d stale copies sent",
                           cfg.gid, group_before[cfg.gid], group_values[`KAY_GCNT_REDUNDANT], stale_for[cfg.gid]));
      if (cfg.coll != `KAY_COLL_ALLREDUCE && stale_for[cfg.gid] > 0)
        env.sb.cover_collectives.sample(collective_point(cfg.coll, COVER_COLL_LATE));
    end
    $display("coll teardown: %0d stale copies of the last job dropped as late after the new load", stale);
    env.check_end();
    expect_no_wrong();

    // Reset with every collective's chunks in flight, then a full run
    env.reset(reset_cycles);
    cycles(2);
    env.load_all();
    env.plan_all(100);
    results = env.sb.results;
    while (env.sb.results < results + 3) cycles(1);
    for (int wait_cycle = 0; wait_cycle < 1000 && !wires_busy(); wait_cycle++) cycles(1);
    $display("coll teardown: reset at cycle %0d after %0d results", now, env.sb.results);
    env.reset(reset_cycles);
    cycles(2);
    env.load_all();
    env.plan_all(100);
    finish_traffic(200000);
    expect_no_wrong();
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_coll_faults(string name, kay_env env);
  kay_test_gather_faults gather_faults;
  kay_test_scatter_abort scatter_abort;
  kay_test_coll_ecc coll_ecc;
  kay_test_coll_teardown coll_teardown;
  case (name)
    "gather_faults": begin
      gather_faults = new(env);
      return gather_faults;
    end
    "scatter_abort": begin
      scatter_abort = new(env);
      return scatter_abort;
    end
    "coll_ecc": begin
      coll_ecc = new(env);
      return coll_ecc;
    end
    "coll_teardown": begin
      coll_teardown = new(env);
      return coll_teardown;
    end
    default: return kay_test_create_perf_coll(name, env);
  endcase
endfunction
