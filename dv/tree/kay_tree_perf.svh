// ============================================================================
// kay_tree_perf.svh
// Parent link rate and result latency of a tree
// ============================================================================

// ----------------------------------------------------------------------------
// Port traffic probe
// ----------------------------------------------------------------------------

class tree_probe;
  tree_env env;

  // Parent link of each leaf
  longint  partial_first  [MAX_ENGINES];
  longint  partial_end    [MAX_ENGINES];
  int      partial_packets[MAX_ENGINES];
  int      partial_beats  [MAX_ENGINES];
  int      link_beats     [MAX_ENGINES];
  int      link_before    [MAX_ENGINES];
  int      link_at_end    [MAX_ENGINES];
  int      parent_nacks   [MAX_ENGINES];

  // Last leaf contribution of each chunk, and first result beat of each chunk
  // at every member, keyed by engine * 64 + rank
  longint  contribution_end[int];
  longint  result_start    [int]         [int];

  function new(tree_env env);
    this.env = env;
    for (int engine = 0; engine < MAX_ENGINES; engine++) partial_first[engine] = -1;
  endfunction

  function bit is_leaf(int engine);
    return env.groups[engine] != null && env.groups[engine].role == `KAY_ROLE_LEAF;
  endfunction

  function int chunk_of(int engine, bit [MAX_DATA_W-1:0] header);
    return 16'(header[31:16] - env.groups[engine].base);
  endfunction

  task start();
    for (int engine = 0; engine < env.engines; engine++)
    for (int port = 0; port < env.ports; port++) begin
      automatic int e = engine;
      automatic int p = port;
      fork
        watch_ingress(e, p);
        watch_egress(e, p);
      join_none
    end
  endtask

  // Member contributions at a leaf, timed at their last beat, and NACKs
  // from the parent
  task watch_ingress(int engine, int port);
    virtual kay_axis_if vif = ingress_ports[engine][port];
    bit header = 1;
    bit [MAX_DATA_W-1:0] first;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) header = 1;
      else if (vif.tvalid && vif.tready) begin
        if (header) begin
          first = vif.tdata;
          if (is_leaf(engine) && port == env.groups[engine].parent_port &&
              first[3:0] inside {`KAY_OP_NACK_BUSY, `KAY_OP_NACK_ABORT})
            parent_nacks[engine]++;
        end
        header = vif.tlast;
        if (vif.tlast && is_leaf(engine) && port != env.groups[engine].parent_port &&
            first[3:0] == `KAY_OP_CONTRIB) begin
          int chunk = chunk_of(engine, first);
          if (!contribution_end.exists(chunk) || contribution_end[chunk] < cycle)
            contribution_end[chunk] = cycle;
        end
      end
    end
  endtask

  // Partials and every other beat on a leaf's parent link, and the first
  // beat of each result to a member
  task watch_egress(int engine, int port);
    virtual kay_axis_if vif = egress_ports[engine][port];
    bit header = 1;
    bit partial = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) header = 1;
      else if (vif.tvalid && vif.tready) begin
        int opcode = vif.tdata[3:0];
        int rank = vif.tdata[39:32];
        bit uplink = is_leaf(engine) && port == env.groups[engine].parent_port;

        if (uplink) begin
          if (header && opcode == `KAY_OP_CONTRIB) begin
            partial = 1;
            partial_packets[engine]++;
            if (partial_first[engine] < 0) begin
              partial_first[engine] = cycle;
              link_before[engine]   = link_beats[engine];
            end
          end
          link_beats[engine]++;
          if (partial) partial_beats[engine]++;
          if (partial && vif.tlast) begin
            partial_end[engine] = cycle;
            link_at_end[engine] = link_beats[engine];
            partial = 0;
          end
        end else if (header && opcode == `KAY_OP_RESULT && rank < 64 &&
                     env.member_at[engine][rank] != null) begin
          int chunk = chunk_of(engine, vif.tdata);
          int key = engine * 64 + rank;
          if (!result_start.exists(key) || !result_start[key].exists(chunk))
            result_start[key][chunk] = cycle;
        end
        header = vif.tlast;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Figures
  // --------------------------------------------------------------------------

  function void report();
    for (int engine = 0; engine < env.engines; engine++) begin
      longint window;
      if (!is_leaf(engine)) continue;
      if (partial_first[engine] < 0) begin
        env.fail($sformatf("engine %0d: no partial on the parent link", engine));
        continue;
      end
      window = partial_end[engine] - partial_first[engine] + 1;
      $display(
          "tree rate: leaf engine %0d parent link, %0d partials (%0d chunks, %0d NACKs from the parent) of %0d beats in %0d cycles: %.2f partials and %.1f partial beats per 1000 cycles, link occupancy %.1f%%",
          engine, partial_packets[engine], env.chunks, parent_nacks[engine], partial_beats[engine],
          window, 1000.0 * partial_packets[engine] / window, 1000.0 * partial_beats[engine] / window,
          100.0 * (link_at_end[engine] - link_before[engine]) / window);
    end

    foreach (env.members[index]) begin
      tree_member member = env.members[index];
      int key = member.engine * 64 + member.rank;
      longint low = -1;
      longint high = -1;
      longint total = 0;
      int counted = 0;
      for (int chunk = 0; chunk < env.chunks; chunk++) begin
        longint latency;
        if (!contribution_end.exists(chunk) || !result_start.exists(key) ||
            !result_start[key].exists(chunk)) begin
          env.fail($sformatf("engine %0d rank %0d: chunk %0d has no contribution or result time",
                             member.engine, member.rank, chunk));
          continue;
        end
        latency = result_start[key][chunk] - contribution_end[chunk];
        if (low < 0 || latency < low) low = latency;
        if (latency > high) high = latency;
        total += latency;
        counted++;
      end
      if (counted > 0)
        $display(
            "tree latency: engine %0d rank %0d (port %0d), last leaf contribution to first result beat over %0d chunks: min %0d, mean %.1f, max %0d cycles",
            member.engine, member.rank, member.port, counted, low, real'(total) / counted, high);
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
// Every member sends chunk k at spacing x k cycles after the start, so a
// spacing of 0 sends every chunk at once and loads the parent links.

task automatic tree_test_perf(tree_env env);
  tree_probe probe = new(env);
  int spacing = 0;
  int quota = env.slots;
  longint began;
  string failure;

  void'($value$plusargs("SPACING=%d", spacing));
  void'($value$plusargs("QUOTA=%d", quota));
  if ($value$plusargs("FAIL=%s", failure)) begin
    tree_perf_failure(env, failure, quota);
    return;
  end
  env.build_pair(13);
  for (int engine = 0; engine <= 2; engine++) env.groups[engine].quota = quota;
  foreach (env.members[index]) env.members[index].skew = 0;
  env.start();
  probe.start();
  env.load_all();

  began = cycle;
  foreach (env.members[index]) begin
    automatic tree_member member = env.members[index];
    fork
      for (int chunk = 0; chunk < env.chunks; chunk++) begin
        while (cycle < began + longint'(spacing) * chunk) @(posedge env.clk_if.clk);
        member.send(chunk);
      end
    join_none
  end
  env.wait_members(40000 + spacing * env.chunks);
  tree_wait(env, 4000);
  tree_expect_flow(env);
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, env.chunks, env.chunks, "completed");

  $display(
      "tree conditions: two leaves and a root, PORTS %0d, LANES %0d, SLOTS %0d, MAX_MEMBERS %0d, %0d chunks of %0d E4M3 elements, quota %0d, chunk spacing %0d cycles, switch link delay %0d cycles, egress always ready",
      env.ports, env.lanes, env.slots, env.max_members, env.chunks, env.count, quota, spacing,
      env.link_delay);
  probe.report();
endtask

// ----------------------------------------------------------------------------
// Load with a failing link
// ----------------------------------------------------------------------------
// The pair with second links runs the load twice with the same timing: once
// as it is, and once in the next epoch with leaf A's first link failing in
// the named ways (up, down or both) when leaf A has sent half of its
// partials. The settings are the recommended ones for a round trip of 300
// cycles, which covers a 65-beat partial queued behind the leaf's others.

task automatic tree_perf_job(tree_env env, output longint latency[int]);
  longint began = cycle;
  foreach (env.members[index]) begin
    automatic tree_member member = env.members[index];
    fork
      for (int chunk = 0; chunk < env.chunks; chunk++) member.send(chunk);
    join_none
  end
  env.wait_members(80000);
  tree_wait(env, 6000);
  // last first send of each chunk to the latest result at leaf A's members
  latency.delete();
  for (int chunk = 0; chunk < env.chunks; chunk++) begin
    longint last = began;
    longint result = 0;
    foreach (env.members[index]) begin
      tree_member member = env.members[index];
      if (member.first_sent[chunk] > last) last = member.first_sent[chunk];
      if (member.engine == 1 && member.result_time[chunk] > result)
        result = member.result_time[chunk];
    end
    latency[chunk] = result - last;
  end
endtask

task automatic tree_perf_failure(tree_env env, string failure, int quota);
  int ways = failure == "up" ? LINK_UP : failure == "down" ? LINK_DOWN : LINK_BOTH;
  // With every chunk sent at once and quota 8, leaf B's members can be
  // refused for longer than the root's TIMEOUT while the root waits for leaf
  // A, which breaks rule 6 of interface section 5.10.6. The root then aborts
  // without the held flag and leaf B may toggle once onto its working second
  // link, which the targets allow.
  int toggles[MAX_ENGINES] = '{0, 1, 1};
  int lowest[MAX_ENGINES] = '{0, ways == LINK_DOWN ? 0 : 1, 0};
  longint reference[int];
  longint failed[int];
  longint failed_at = -1;
  longint extra_total = 0;
  longint extra_high = 0;
  int in_flight = 0;
  int after = 0;
  tree_link second;
  if (!env.second_links || !(failure inside {"up", "down", "both"})) begin
    env.fail($sformatf("FAIL=%s needs up, down or both, and second links", failure));
    return;
  end
  env.build_pair(13);
  tree_second_settings(env, 300, quota);
  foreach (env.members[index]) env.members[index].skew = 0;
  env.start();
  env.load_all();
  tree_perf_job(env, reference);
  tree_second_expect_completed(env);
  tree_drain_all(env, 20000);

  tree_next_epoch(env);
  env.load_all();
  fork
    begin
      tree_wait_until(env, TREE_PARTIALS_SEEN, 1, env.chunks / 2, 40000,
                      "half of leaf A's partials");
      env.links[1][0].fail(ways);
    end
  join_none
  tree_perf_job(env, failed);
  tree_second_expect_completed(env);
  tree_second_expect_clean(env);
  tree_second_expect_ranges(env, lowest, toggles);

  // chunks that had been sent and had no result at leaf A at the failure
  if (env.links[1][0].fail_from[ways == LINK_DOWN].size() == 0) env.fail("the link never failed");
  else failed_at = env.links[1][0].fail_from[ways == LINK_DOWN][0];
  foreach (failed[chunk]) begin
    longint extra = failed[chunk] - reference[chunk];
    longint sent = cycle;
    longint result = 0;
    foreach (env.members[index]) begin
      tree_member member = env.members[index];
      if (member.first_sent[chunk] < sent) sent = member.first_sent[chunk];
      if (member.engine == 1 && member.result_time[chunk] > result)
        result = member.result_time[chunk];
    end
    if (sent <= failed_at && result > failed_at) begin
      in_flight++;
      extra_total += extra;
      if (extra > extra_high) extra_high = extra;
    end
  end
  second = env.links[1][1];
  foreach (env.members[index])
    if (env.members[index].engine == 1)
      for (int chunk = 0; chunk < env.chunks; chunk++)
        if (env.members[index].result_time[chunk] > second.first_partial) after++;
  $display(
      "tree conditions: two leaves and a root with second links, PORTS %0d, LANES %0d, SLOTS %0d, %0d chunks of %0d E4M3 elements sent at once, quota %0d, switch link delay %0d cycles, leaf A's first link failing %s after %0d partials",
      env.ports, env.lanes, env.slots, env.chunks, env.count, quota, env.link_delay, failure,
      env.chunks / 2);
  $display(
      "tree failure: %0d chunks in flight at the failure, extra latency at leaf A mean %.1f, max %0d cycles",
      in_flight, in_flight > 0 ? real'(extra_total) / in_flight : 0.0, extra_high);
  if (second.partials_up > 0)
    $display(
        "tree switch: leaf A's second link carried %0d partials in %0d cycles from the first (%.2f per 1000 cycles), %0d member results after it",
        second.partials_up,
        second.last_partial - second.first_partial + 1,
        1000.0 * second.partials_up / (second.last_partial - second.first_partial + 1),
        after
    );
  tree_drain_all(env, 20000);
endtask
