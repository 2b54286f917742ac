// ============================================================================
// kay_tree_tests_uplink.svh
// Partials and results of a leaf whose parent port is held
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// Cycles count from the end of the LOAD. The results come at least
// UPLINK_RESULTS_AFTER cycles into the hold, so the parent timeouts fall
// inside it.

localparam int UPLINK_HOLD_FROM = 440;
localparam int UPLINK_HOLD_CYCLES = 3000;
localparam int UPLINK_RESULTS_AT = 1140;
localparam int UPLINK_RESULTS_AFTER = 700;
localparam int UPLINK_LATENCY = 64;
localparam int UPLINK_SETTLE = 2000;

function automatic string tree_counter_label(int set, int index);
  string first[16] = '{
      "accepted",
      "errored",
      "length",
      "keep",
      "protocol",
      "unknown",
      "rank",
      "format",
      "duplicate",
      "late",
      "busy",
      "draining",
      "abort_sent",
      "result_sent",
      "nack_sent",
      "ecc_flagged"
  };
  string second[6] = '{
      "partial_sent", "ack_sent", "status_sent", "replay_sent", "parent_nack", "uplink_left"
  };
  if (set == 0) return first[index];
  return index < 6 ? second[index] : $sformatf("second set %0d", index);
endfunction

function automatic string tree_group_counter_label(int index);
  string names[8] = '{
      "accepted", "fault", "redundant", "nacked", "completed", "aborted", "saturated", "tree_error"
  };
  return names[index];
endfunction

// ----------------------------------------------------------------------------
// Leaf group
// ----------------------------------------------------------------------------
// The parent model is set to answer nothing by itself, because the test
// sends the results.

function automatic tree_group tree_uplink_leaf(tree_env env, int ptimeout);
  tree_group group = env.new_group(0, 51, `KAY_ROLE_LEAF, 7);
  void'(env.add_member(0, 0, 0));
  void'(env.add_member(0, 1, env.ports > 2 ? 1 : 0));
  group.parent_port = env.ports - 1;
  group.uplink_group = 200;
  group.uplink_rank = 5;
  group.quota = 4;
  group.timeout = 1000000;
  group.ptimeout = ptimeout;
  group.retries = 3;
  group.retry_delay = 150;
  env.read_partial(0);
  env.parent = new(env, 0, group.parent_port, group);
  env.parent.test_answers = 1;
  return group;
endfunction

task automatic tree_wait_cycle(tree_env env, longint target);
  while (cycle < target) @(posedge env.clk_if.clk);
endtask

// ----------------------------------------------------------------------------
// Results while the parent port is held
// ----------------------------------------------------------------------------

task automatic tree_test_held_uplink(tree_env env);
  int ptimeout = 400;
  int order[4] = '{3, 2, 1, 0};
  int parent_port;
  int partials = 0;
  int expected;
  longint loaded;
  longint held_from;
  longint results_at;
  longint accepted[4];
  longint first_beat;
  bit [31:0] value;
  tree_group group;

  void'($value$plusargs("PTIMEOUT=%d", ptimeout));
  if (env.chunks != 4) env.fail($sformatf("the generator gave %0d chunks, the test needs 4", env.chunks));
  group = tree_uplink_leaf(env, ptimeout);
  parent_port = group.parent_port;
  env.start();
  env.hosts[0].load(group);
  loaded = cycle;

  // Contributions
  for (int chunk = 0; chunk < env.chunks; chunk++)
    foreach (env.members[index]) env.members[index].send(chunk);

  // Hold of the parent port
  for (int chunk = 0; chunk < env.chunks; chunk++)
    tree_wait_until(env, TREE_PARENT_PARTIALS, chunk, 1, 3000, $sformatf("the partial of chunk %0d", chunk));
  tree_wait_cycle(env, loaded + UPLINK_HOLD_FROM);
  env.sinks[0][parent_port].mode = TREE_READY_HELD;
  held_from = cycle;
  $display("[%0d] parent port %0d held, %0d cycles after the LOAD", cycle, parent_port, held_from - loaded);

  // Results from the parent
  results_at = loaded + UPLINK_RESULTS_AT;
  if (results_at < held_from + UPLINK_RESULTS_AFTER) results_at = held_from + UPLINK_RESULTS_AFTER;
  tree_wait_cycle(env, results_at);
  foreach (order[index]) begin
    env.drivers[0][parent_port].push(env.parent.reply(`KAY_OP_RESULT, order[index], 0));
    env.parent.results_sent[order[index]]++;
  end
  tree_wait_cycle(env, held_from + UPLINK_HOLD_CYCLES);

  // Acceptances in arrival order
  if (result_accepted[0].size() != env.chunks) begin
    env.fail($sformatf("%0d results from the parent accepted during the hold, expected %0d", result_accepted[0].size(),
                       env.chunks));
  end else begin
    foreach (order[index]) begin
      accepted[order[index]] = result_accepted[0][index];
      $display("result of chunk %0d accepted at cycle %0d, %0d after the LOAD", order[index],
               accepted[order[index]], accepted[order[index]] - loaded);
    end
  end

  // Results during the hold
  foreach (env.members[index]) begin
    tree_member member = env.members[index];
    foreach (order[position]) begin
      int chunk = order[position];
      if (!member.done[chunk]) begin
        env.fail($sformatf("rank %0d: no result of chunk %0d on port %0d while the parent port was held",
                           member.rank, chunk, member.port));
        continue;
      end
      if (position > 0 && member.done[order[position-1]] &&
          member.result_time[chunk] <= member.result_time[order[position-1]])
        env.fail($sformatf("rank %0d: result of chunk %0d at cycle %0d, not after that of chunk %0d at %0d",
                           member.rank, chunk, member.result_time[chunk], order[position-1],
                           member.result_time[order[position-1]]));
    end
  end

  // Latency from the decision
  if (result_accepted[0].size() == env.chunks)
    for (int port = 0; port < env.ports; port++)
      foreach (order[position]) begin
        int chunk = order[position];
        first_beat = -1;
        foreach (env.members[index])
          if (env.members[index].port == port && env.members[index].done[chunk] &&
              (first_beat < 0 || env.members[index].result_first[chunk] < first_beat))
            first_beat = env.members[index].result_first[chunk];
        if (first_beat < 0) continue;
        $display("chunk %0d: first result beat on port %0d at cycle %0d, %0d after its decision", chunk, port,
                 first_beat, first_beat - accepted[chunk]);
        if (first_beat - accepted[chunk] > UPLINK_LATENCY)
          env.fail($sformatf("chunk %0d: first result beat on port %0d %0d cycles after its decision, limit %0d",
                             chunk, port, first_beat - accepted[chunk], UPLINK_LATENCY));
      end

  // Acknowledgements once the port opens
  foreach (order[index])
    if (env.parent.acks[order[index]] != 0)
      env.fail($sformatf("acknowledgement of chunk %0d left the held port", order[index]));
  env.sinks[0][parent_port].mode = TREE_READY_OPEN;
  $display("[%0d] parent port %0d open", cycle, parent_port);
  tree_wait(env, UPLINK_SETTLE);
  for (int chunk = 0; chunk < env.chunks; chunk++) begin
    partials += env.parent.partials[chunk];
    if (env.parent.acks[chunk] != 1)
      env.fail($sformatf("parent: %0d acknowledgements of chunk %0d, expected 1", env.parent.acks[chunk], chunk));
  end
  $display("%0d partials reached the parent for %0d chunks", partials, env.chunks);

  // Counters. The port's accepted counter holds contributions only, and the
  // group's holds the results as well.
  for (int port = 0; port < env.ports; port++) begin
    int members = 0;
    foreach (env.members[index]) members += env.members[index].port == port;
    for (int index = 0; index < 16; index++) begin
      expected = 0;
      if (index == `KAY_RSN_ACCEPTED || index == `KAY_CNT_RESULT_SENT) expected = members * env.chunks;
      env.expect_counter(0, port, index, expected, expected, tree_counter_label(0, index));
    end
    for (int index = 0; index < 16; index++) begin
      expected = 0;
      if (port == parent_port && index == `KAY_CNT2_PARTIAL_SENT) expected = partials;
      if (port == parent_port && index == `KAY_CNT2_ACK_SENT) expected = env.chunks;
      env.expect_counter2(0, port, index, expected, expected, tree_counter_label(1, index));
    end
  end
  for (int index = 0; index < 8; index++) begin
    expected = 0;
    if (index == `KAY_GCNT_ACCEPTED) expected = env.members.size() * env.chunks + env.chunks;
    if (index == `KAY_GCNT_COMPLETED) expected = env.chunks;
    tree_group_counter(env, 0, index, expected, expected, tree_group_counter_label(index));
  end
  env.hosts[0].group_record(group.gid, value);
  if (value != 0) env.fail($sformatf("GROUP_REC %08h, expected 0", value));
  env.hosts[0].read(`KAY_REG_GROUP_DONE, value);
  if (value != env.chunks) env.fail($sformatf("GROUP_DONE %0d, expected %0d", value, env.chunks));
  env.hosts[0].read(`KAY_REG_GROUP_ABRT, value);
  if (value != 0) env.fail($sformatf("GROUP_ABRT %0d, expected 0", value));
  env.hosts[0].read(`KAY_REG_ERR_INFO, value);
  if (value[7]) env.fail($sformatf("ERR_INFO %08h holds an error", value));
  env.hosts[0].interrupts(value);
  if (value != 0) env.fail($sformatf("INT_STATUS %08h, expected 0", value));

  env.hosts[0].teardown(group.gid);
  env.hosts[0].wait_free(group.gid, 5000);
endtask
