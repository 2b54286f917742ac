// ============================================================================
// kay_tb_tests_coll.svh
// Reduce-scatter and all-gather tests
// ============================================================================

// ----------------------------------------------------------------------------
// Owner rule: non-owner drops, results to the owner only, busy and late
// ----------------------------------------------------------------------------

class kay_test_owner extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  task read_reason(int reason, output int values[MAX_PORTS]);
    for (int port = 0; port < env.ports; port++) read_counter(port, reason, values[port]);
  endtask

  task read_fault(int group, output int value);
    int group_values[GROUP_COUNTERS];
    env.host.read_group_counters(group, group_values);
    value = group_values[`KAY_GCNT_FAULT];
  endtask

  task wait_sent();
    for (int port = 0; port < env.ports; port++) while (env.drivers[port].queued() > 0 || env.drivers[port].sending) cycles(1);
    cycles(60);
  endtask

  // One extra copy of a chunk from a member, and the counter it must reach
  task send_one(kay_member member, int chunk, kay_fault_e fault, int reason, string what);
    int earlier[MAX_PORTS];
    int after[MAX_PORTS];
    read_reason(reason, earlier);
    void'(member.queue(chunk, now, fault, 0, 1));
    wait_sent();
    read_reason(reason, after);
    for (int port = 0; port < env.ports; port++)
      if (after[port] - earlier[port] != (port == member.port))
        env.fail($sformatf("%s: port %0d %s counter went from %0d to %0d, expected +%0d", what, port,
                           counter_name(reason), earlier[port], after[port], port == member.port));
  endtask

  virtual task body();
    kay_group_cfg scatter = env.scenario.by_id[1];
    kay_group_cfg gather = env.scenario.by_id[2];
    int earlier[MAX_PORTS];
    int after[MAX_PORTS];
    int expected[MAX_PORTS];
    int fault_before;
    int fault_after;
    int drops = 0;
    int chunk;
    kay_member member;

    env.calm = 0;
    env.load_all();

    // Non-owners of the first N all-gather chunks send their own data, some
    // on the owner's port
    read_reason(`KAY_RSN_RANK, earlier);
    read_fault(gather.gid, fault_before);
    for (int port = 0; port < MAX_PORTS; port++) expected[port] = 0;
    for (int index = 0; index < gather.ranks.size() && index < gather.chunks; index++) begin
      chunk = gather.chunk_at(index);
      foreach (gather.ranks[slot]) begin
        if (gather.ranks[slot] == gather.owner(chunk)) continue;
        member = env.member(gather.gid, gather.ranks[slot]);
        void'(member.queue(chunk, now, FAULT_NOT_OWNER, 0, 1));
        expected[member.port]++;
        drops++;
      end
    end
    wait_sent();
    read_reason(`KAY_RSN_RANK, after);
    read_fault(gather.gid, fault_after);
    for (int port = 0; port < env.ports; port++)
      if (after[port] - earlier[port] != expected[port])
        env.fail($sformatf("non-owner copies: port %0d rank counter went from %0d to %0d, expected +%0d", port,
                           earlier[port], after[port], expected[port]));
    if (fault_after - fault_before != drops)
      env.fail($sformatf("non-owner copies: group %0d fault counter went from %0d to %0d, expected +%0d", gather.gid,
                         fault_before, fault_after, drops));
    if (env.sb.results > 0) env.fail($sformatf("%0d results after non-owner copies alone", env.sb.results));
    $display("owner: %0d non-owner copies of group %0d dropped as rank", drops, gather.gid);

    // A chunk beyond the window is refused busy in either collective
    send_one(env.member(scatter.gid, scatter.ranks[0]), scatter.chunk_at(WINDOW), FAULT_NONE, `KAY_RSN_BUSY,
             "reduce-scatter beyond the window");
    chunk = gather.chunk_at(WINDOW);
    send_one(env.member(gather.gid, gather.owner(chunk)), chunk, FAULT_NONE, `KAY_RSN_BUSY,
             "all-gather beyond the window");

    // Two copies of an all-gather chunk back to back: the first completes it
    // and the second is late
    chunk = gather.chunk_at(gather.ranks.size() % gather.chunks);
    member = env.member(gather.gid, gather.owner(chunk));
    read_reason(`KAY_RSN_LATE, earlier);
    foreach (gather.ranks[slot]) env.member(gather.gid, gather.ranks[slot]).plan(chunk, now);
    void'(member.queue(chunk, now, FAULT_DUPLICATE, 0, 1));
    wait_group_chunk(gather, chunk, 5000);
    wait_sent();
    read_reason(`KAY_RSN_LATE, after);
    for (int port = 0; port < env.ports; port++)
      if (after[port] - earlier[port] != (port == member.port))
        env.fail($sformatf("all-gather copies back to back: port %0d late counter went from %0d to %0d, expected +%0d",
                           port, earlier[port], after[port], port == member.port));

    // Every chunk of every group
    env.plan_all(plusarg("SKEW", 200));
    env.wait_members(plusarg("LIMIT", 100000));
    env.drain();

    // A copy of a finished chunk is late: any member's in reduce-scatter, the
    // owner's second one in all-gather
    send_one(env.member(scatter.gid, scatter.ranks[scatter.ranks.size()-1]), scatter.chunk_at(0), FAULT_LATE,
             `KAY_RSN_LATE, "reduce-scatter late copy");
    env.sb.cover_collectives.sample(collective_point(`KAY_COLL_SCATTER, COVER_COLL_LATE));
    chunk = gather.chunk_at(1);
    send_one(env.member(gather.gid, gather.owner(chunk)), chunk, FAULT_LATE, `KAY_RSN_LATE,
             "all-gather second copy");
    env.sb.cover_collectives.sample(collective_point(`KAY_COLL_GATHER, COVER_COLL_LATE));

    env.drain();
    env.check_end();
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// LOAD refusals of the collectives, each beside a load that is taken
// ----------------------------------------------------------------------------

class kay_test_coll_refusals extends kay_test;
  int next_group = 200;

  function new(kay_env env);
    super.new(env);
  endfunction

  // Three members on port 0, E4M3 sums
  function kay_group_cfg plain(int coll, int ranks[$]);
    kay_group_cfg cfg = new();
    cfg.gid = next_group++;
    cfg.in_fmt = 0;
    cfg.out_fmt = 0;
    cfg.quota = 2;
    cfg.timeout = 1000;
    cfg.count = env.lanes;
    cfg.chunks = 1;
    cfg.lanes = env.lanes;
    cfg.coll = coll;
    cfg.members = '0;
    for (int port = 0; port < MAX_PORTS; port++) cfg.port_mask[port] = '0;
    foreach (ranks[index]) begin
      cfg.ranks.push_back(ranks[index]);
      cfg.port_of[ranks[index]] = 0;
      cfg.members[ranks[index]] = 1'b1;
      cfg.port_mask[0][ranks[index]] = 1'b1;
    end
    return cfg;
  endfunction

  // Stage a context with the tree fields a case needs, then LOAD it. A load
  // that is taken is torn down again at once.
  task attempt(kay_group_cfg cfg, int role, bit children, bit refused, string why, kay_cover_refusal_e point);
    bit [31:0] status;
    int state;
    int generation;
    longint write_time;
    env.host.stage(cfg);
    if (role != 0) begin
      env.host.write_ok(`KAY_REG_CFG0, cfg.cfg0() | role);
      env.host.write_ok(`KAY_REG_CFG1, {8'(cfg.epoch), 8'(77), 2'd0, 6'(5), 5'd0, 3'(env.ports - 1)});
      env.host.write_ok(`KAY_REG_PTIMEOUT, {4'd0, 4'd3, 24'd5000});
    end
    if (children) begin
      env.host.write_ok(`KAY_REG_CHILD_LO, 32'(1) << cfg.ranks[cfg.ranks.size()-1]);
      env.host.write_ok(`KAY_REG_PTIMEOUT, {4'd0, 4'd3, 24'd0});
    end
    write_time = now;
    env.host.command(`KAY_CMD_LOAD, cfg.gid, status);
    if (refused) begin
      if (!status[1]) env.fail($sformatf("LOAD of %s was not refused (CMD_STATUS %08h)", why, status));
      else env.sb.cover_refusals.sample(point);
      expect_register(`KAY_REG_INT_STATUS, 32'h2, 32'h2, {"cmd_refused after ", why});
      env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);
      env.host.group_state(cfg.gid, state, generation);
      if (state != STATUS_FREE) env.fail($sformatf("group %0d in state %0d after a refused LOAD of %s", cfg.gid, state, why));
      return;
    end
    if (status[1] || !status[2]) begin
      env.fail($sformatf("LOAD of %s was refused (CMD_STATUS %08h)", why, status));
      env.host.write_ok(`KAY_REG_INT_STATUS, 32'h2);
      return;
    end
    env.model.load(cfg.gid, cfg.model_context(), write_time);
    env.host.teardown(cfg.gid);
    env.host.wait_free(cfg.gid, 5000, 0);
    cycles(200);
  endtask

  virtual task body();
    kay_group_cfg cfg;

    // The collective code 3
    attempt(plain(`KAY_COLL_ALLREDUCE, '{0, 1, 2}), 0, 0, 0, "an allreduce group", COVER_REFUSE_COLL_3);
    attempt(plain(3, '{0, 1, 2}), 0, 0, 1, "collective 3", COVER_REFUSE_COLL_3);

    // Tree groups: a leaf, and a root with a child
    attempt(plain(`KAY_COLL_ALLREDUCE, '{0, 1, 2}), `KAY_ROLE_LEAF, 0, 0, "an allreduce leaf", COVER_REFUSE_TREE_ROLE);
    attempt(plain(`KAY_COLL_SCATTER, '{0, 1, 2}), `KAY_ROLE_LEAF, 0, 1, "a reduce-scatter leaf",
            COVER_REFUSE_TREE_ROLE);
    attempt(plain(`KAY_COLL_ALLREDUCE, '{0, 1, 2}), 0, 1, 0, "an allreduce root with a child",
            COVER_REFUSE_TREE_CHILDREN);
    attempt(plain(`KAY_COLL_GATHER, '{0, 1, 2}), 0, 1, 1, "an all-gather root with a child",
            COVER_REFUSE_TREE_CHILDREN);

    // Ranks that are not 0 to N - 1
    attempt(plain(`KAY_COLL_ALLREDUCE, '{0, 1, 3}), 0, 0, 0, "allreduce ranks 0, 1 and 3", COVER_REFUSE_RANKS);
    attempt(plain(`KAY_COLL_SCATTER, '{0, 1, 3}), 0, 0, 1, "reduce-scatter ranks 0, 1 and 3", COVER_REFUSE_RANKS);
    attempt(plain(`KAY_COLL_GATHER, '{1, 2}), 0, 0, 1, "all-gather ranks 1 and 2", COVER_REFUSE_RANKS);

    // All-gather of another operator, and exact
    cfg = plain(`KAY_COLL_SCATTER, '{0, 1, 2});
    cfg.reduce = `KAY_REDUCE_MIN;
    attempt(cfg, 0, 0, 0, "a reduce-scatter minimum", COVER_REFUSE_GATHER_OPERATOR);
    cfg = plain(`KAY_COLL_GATHER, '{0, 1, 2});
    cfg.reduce = `KAY_REDUCE_MAX;
    attempt(cfg, 0, 0, 1, "an all-gather maximum", COVER_REFUSE_GATHER_OPERATOR);
    cfg = plain(`KAY_COLL_SCATTER, '{0, 1, 2});
    cfg.in_fmt = 1;
    cfg.reduce = `KAY_REDUCE_EXACT;
    attempt(cfg, 0, 0, 0, "an exact reduce-scatter group", COVER_REFUSE_GATHER_EXACT);
    cfg = plain(`KAY_COLL_GATHER, '{0, 1, 2});
    cfg.in_fmt = 1;
    cfg.reduce = `KAY_REDUCE_EXACT;
    attempt(cfg, 0, 0, 1, "an exact all-gather group", COVER_REFUSE_GATHER_EXACT);

    // The scenario's groups run after the refusals
    env.load_all();
    env.plan_all(100);
    finish_traffic(100000);
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Contributions with another collective than their group's
// ----------------------------------------------------------------------------

class kay_test_coll_mismatch extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  virtual task body();
    int format_start[MAX_PORTS];
    int sent_on[MAX_PORTS];
    int sent_for[int];
    int values[COUNTERS];
    int group_values[GROUP_COUNTERS];
    int group_start[int];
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
      sent_for[env.scenario.groups[index].gid] = 0;
    end

    // Every contributor's first copy of the first chunk carries another
    // collective code and another entry's data; the good copies follow it
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      chunk = cfg.chunk_at(0);
      foreach (cfg.ranks[slot]) begin
        kay_member member = env.member(cfg.gid, cfg.ranks[slot]);
        if (!member.sends(chunk)) continue;
        void'(member.queue(chunk, now, FAULT_COLL, 0, 1));
        sent_on[member.port]++;
        sent_for[cfg.gid]++;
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
      if (values[`KAY_RSN_FORMAT] - format_start[port] != sent_on[port])
        env.fail($sformatf("port %0d: format counter went from %0d to %0d with %0d copies of another collective",
                           port, format_start[port], values[`KAY_RSN_FORMAT], sent_on[port]));
    end
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      env.host.read_group_counters(cfg.gid, group_values);
      if (group_values[`KAY_GCNT_FAULT] - group_start[cfg.gid] != sent_for[cfg.gid])
        env.fail($sformatf("group %0d: fault counter went from %0d to %0d with %0d copies of another collective",
                           cfg.gid, group_start[cfg.gid], group_values[`KAY_GCNT_FAULT], sent_for[cfg.gid]));
    end

    // The remaining chunks with more such copies among them
    for (int port = 0; port < env.ports; port++) begin
      env.drivers[port].inject_permille = plusarg("INJECT", 100);
      env.drivers[port].fault_mask = COLL_FAULTS;
    end
    env.plan_all(plusarg("SKEW", 200));
    finish_traffic(100000);
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_collectives(string name, kay_env env);
  kay_test_owner owner;
  kay_test_coll_refusals coll_refusals;
  kay_test_coll_mismatch coll_mismatch;
  case (name)
    "owner": begin
      owner = new(env);
      return owner;
    end
    "coll_refusals": begin
      coll_refusals = new(env);
      return coll_refusals;
    end
    "coll_mismatch": begin
      coll_mismatch = new(env);
      return coll_mismatch;
    end
    default: return kay_test_create_coll_faults(name, env);
  endcase
endfunction
