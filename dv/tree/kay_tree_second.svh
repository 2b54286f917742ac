// ============================================================================
// kay_tree_second.svh
// Tree tests with a second link on every edge
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------

// Recommended settings of the specification for a round trip of R cycles,
// with TIMEOUT 8R at every engine and three retries: PTIMEOUT.timeout
// T + 2R at the intermediate and at a leaf under the root, and 2T + 5R at a
// leaf under the intermediate
function automatic void tree_second_settings(tree_env env, int round_trip, int quota = 4);
  int timeout = 8 * round_trip;
  for (int engine = 0; engine < env.engines; engine++) begin
    tree_group group = env.groups[engine];
    group.quota   = quota;
    group.retries = 3;
    group.timeout = timeout;
    if (group.role != `KAY_ROLE_ROOT)
      group.ptimeout = env.parent_engine[engine] == 0 ? timeout + 2 * round_trip :
          2 * timeout + 5 * round_trip;
  end
endfunction

// Second ports loaded but not enabled, or enabled again
function automatic void tree_second_enable(tree_env env, bit enable);
  for (int engine = 0; engine < env.engines; engine++) begin
    tree_group group = env.groups[engine];
    if (group.parent2_port >= 0) group.parent2_en = enable;
    for (int port = 0; port < MAX_PORTS; port++)
    if (group.alt_port[port] >= 0) group.alt_en[port] = enable;
  end
endfunction

task automatic tree_second_start(tree_env env, int spacing);
  int loaded_errors = env.errors;
  env.start();
  env.load_all();
  if (env.errors > loaded_errors) begin
    env.fail("a group was not loaded, so the test stops");
    env.finish();
  end
  for (int engine = 0; engine < env.engines; engine++)
    env.hosts[engine].clear_interrupts(1 << `KAY_INT_LINK_TOGGLE);
  foreach (env.members[index]) env.members[index].spacing = spacing;
  env.start_members();
endtask

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------

// No local abort and no tree error below the root, no abort NACK at a leaf
// member, and no tree error at the root
task automatic tree_second_expect_clean(tree_env env);
  for (int engine = 0; engine < env.engines; engine++) begin
    tree_group_counter(env, engine, `KAY_GCNT_TREE_ERROR, 0, 0, "tree_error");
    if (env.groups[engine].role != `KAY_ROLE_ROOT)
      tree_group_counter(env, engine, `KAY_GCNT_ABORTED, 0, 0, "aborted");
  end
  foreach (env.members[index]) begin
    tree_member member = env.members[index];
    if (env.groups[member.engine].role != `KAY_ROLE_ROOT && member.abort_nacks != 0)
      env.fail($sformatf(
               "engine %0d rank %0d: %0d abort NACKs, a local abort",
               member.engine,
               member.rank,
               member.abort_nacks
               ));
  end
endtask

// Every chunk of the job completed at every engine
task automatic tree_second_expect_completed(tree_env env);
  for (int engine = 0; engine < env.engines; engine++)
    tree_group_counter(env, engine, `KAY_GCNT_COMPLETED, env.job_count, env.job_count, "completed");
endtask

// GROUP_TOGGLES within its range, and GROUP_LINK, the uplink_left counters
// and the link_toggle interrupt consistent with it. The uplink and the link
// generation move together at each toggle and LINK change, and the parent's
// port bits follow the partials delivered to it.
task automatic tree_second_expect_link(tree_env env, int engine, int low, int high);
  tree_group group = env.groups[engine];
  bit [31:0] value;
  bit [31:0] causes;
  bit [31:0] known = 32'h0000_000D;
  int toggles;
  int changes = env.link_changes[engine];
  int left[MAX_PORTS];
  int left_total = 0;
  env.hosts[engine].group_toggles(group.gid, toggles);
  env.hosts[engine].group_link(group.gid, value);
  if (toggles < low || toggles > high)
    env.fail($sformatf(
             "engine %0d: GROUP_TOGGLES is %0d, expected %0d to %0d", engine, toggles, low, high));
  for (int port = 0; port < env.ports; port++) known[8+port] = 1'b1;
  if ((value & ~known) != 0)
    env.fail($sformatf("engine %0d: GROUP_LINK %08h has bits outside its fields", engine, value));
  if (value[3:2] != 2'(toggles + changes) || value[0] != value[2])
    env.fail($sformatf(
             "engine %0d: GROUP_LINK %08h (uplink %0d, generation %0d) after %0d toggles and %0d LINK changes",
             engine,
             value,
             value[0],
             value[3:2],
             toggles,
             changes
             ));
  if (changes == 0 && toggles > 0 && env.last_gen[engine] != value[3:2])
    env.fail($sformatf(
             "engine %0d: last partial with generation %0d, GROUP_LINK generation %0d",
             engine,
             env.last_gen[engine],
             value[3:2]
             ));
  for (int port = 0; port < env.ports; port++) begin
    bit expected = group.alt_en[port] ? env.port_bit[engine][port] : 1'b0;
    if (value[8+port] != expected)
      env.fail($sformatf(
               "engine %0d: GROUP_LINK port bit %0d is %0d, expected %0d from the partials delivered",
               engine,
               port,
               value[8+port],
               expected
               ));
  end

  for (int port = 0; port < env.ports; port++) begin
    env.hosts[engine].counter2(port, `KAY_CNT2_UPLINK_LEFT, left[port]);
    left_total += left[port];
  end
  if (left_total != toggles)
    env.fail($sformatf(
             "engine %0d: uplink_left counts %0d for %0d toggles", engine, left_total, toggles));
  if (changes == 0 && group.parent2_en &&
      (left[group.parent_port] != (toggles + 1) / 2 || left[group.parent2_port] != toggles / 2))
    env.fail($sformatf(
             "engine %0d: uplink_left %0d on the parent port and %0d on the second, after %0d toggles",
             engine,
             left[group.parent_port],
             left[group.parent2_port],
             toggles
             ));

  env.hosts[engine].interrupts(causes);
  if (causes[`KAY_INT_LINK_TOGGLE] != (toggles > 0))
    env.fail($sformatf(
             "engine %0d: link_toggle interrupt %0d after %0d toggles",
             engine,
             causes[`KAY_INT_LINK_TOGGLE],
             toggles
             ));
  env.hosts[engine].clear_interrupts(1 << `KAY_INT_LINK_TOGGLE);
endtask

task automatic tree_second_expect_links(tree_env env, int toggles[MAX_ENGINES]);
  for (int engine = 0; engine < env.engines; engine++)
    tree_second_expect_link(env, engine, toggles[engine], toggles[engine]);
endtask

task automatic tree_second_expect_ranges(tree_env env, int lowest[MAX_ENGINES],
                                         int highest[MAX_ENGINES]);
  for (int engine = 0; engine < env.engines; engine++)
    tree_second_expect_link(env, engine, lowest[engine], highest[engine]);
endtask

// LINK command that must be accepted; a change of the uplink is kept for
// the checks of GROUP_LINK
task automatic tree_second_link(tree_env env, int engine, bit uplink);
  bit [31:0] earlier;
  bit [31:0] later;
  bit [31:0] status;
  int gid = env.groups[engine].gid;
  env.hosts[engine].group_link(gid, earlier);
  env.hosts[engine].link(gid, uplink, status);
  env.hosts[engine].group_link(gid, later);
  if (status[1] || !status[2])
    env.fail($sformatf("engine %0d: LINK %0d ended with CMD_STATUS %0h", engine, uplink, status));
  if (later[0] != uplink)
    env.fail($sformatf("engine %0d: uplink %0d after LINK %0d", engine, later[0], uplink));
  if (earlier[0] == uplink && later[3:2] != earlier[3:2])
    env.fail($sformatf(
             "engine %0d: LINK to the current uplink moved the generation from %0d to %0d",
             engine,
             earlier[3:2],
             later[3:2]
             ));
  if (earlier[0] != uplink) begin
    env.link_changes[engine]++;
    if (later[3:2] != 2'(earlier[3:2] + 1))
      env.fail(
          $sformatf(
          "engine %0d: LINK moved the generation from %0d to %0d", engine, earlier[3:2], later[3:2]
          ));
  end
endtask

// Figures of one run that a second tree without failures must repeat
typedef struct {
  int  partials[MAX_ENGINES];
  int  results[MAX_ENGINES];
  int  nacks[MAX_ENGINES];
  int  counters[MAX_ENGINES][MAX_PORTS][8];
  int  group[MAX_ENGINES][4];
  real latency;
} tree_second_figures_t;

task automatic tree_second_figures(tree_env env, output tree_second_figures_t figures);
  int port_index[8];
  int group_index[4];
  longint total = 0;
  int counted = 0;
  port_index[0]  = `KAY_RSN_ACCEPTED;
  port_index[1]  = `KAY_CNT_RESULT_SENT;
  port_index[2]  = `KAY_CNT_ABORT_SENT;
  port_index[3]  = `KAY_CNT_NACK_SENT;
  port_index[4]  = `KAY_RSN_DUPLICATE;
  port_index[5]  = `KAY_RSN_LATE;
  port_index[6]  = `KAY_CNT2_PARTIAL_SENT;
  port_index[7]  = `KAY_CNT2_ACK_SENT;
  group_index[0] = `KAY_GCNT_COMPLETED;
  group_index[1] = `KAY_GCNT_ABORTED;
  group_index[2] = `KAY_GCNT_REDUNDANT;
  group_index[3] = `KAY_GCNT_NACKED;
  for (int engine = 0; engine < env.engines; engine++) begin
    figures.partials[engine] = env.partials_seen[engine];
    figures.results[engine]  = env.results_down[engine];
    figures.nacks[engine]    = env.nacks_down[engine];
    for (int port = 0; port < env.ports; port++)
    for (int index = 0; index < 8; index++)
    if (index < 6)
      env.hosts[engine].counter(port, port_index[index], figures.counters[engine][port][index]);
    else env.hosts[engine].counter2(port, port_index[index], figures.counters[engine][port][index]);
    for (int index = 0; index < 4; index++)
    env.hosts[engine].group_counter(env.groups[engine].gid, group_index[index],
                                    figures.group[engine][index]);
  end
  // last first send of each chunk to its result at each member
  for (int chunk = env.job_first; chunk < env.job_first + env.job_count; chunk++) begin
    longint last = 0;
    foreach (env.members[index])
    if (env.members[index].first_sent[chunk] > last) last = env.members[index].first_sent[chunk];
    foreach (env.members[index]) begin
      total += env.members[index].result_time[chunk] - last;
      counted++;
    end
  end
  figures.latency = counted > 0 ? real'(total) / counted : 0.0;
endtask

// ----------------------------------------------------------------------------
// Quiet second tree
// ----------------------------------------------------------------------------

// The pair runs its job with the second ports loaded but disabled, and again
// in the next epoch with them enabled, with the same member timing and an
// open egress. Every count matches, nothing toggles and no packet takes a
// second link.
task automatic tree_second_quiet(tree_env env);
  tree_second_figures_t disabled;
  tree_second_figures_t enabled;
  int none[MAX_ENGINES] = '{default: 0};
  env.build_pair(40);
  tree_second_settings(env, 100, env.chunks);
  tree_second_enable(env, 0);
  foreach (env.members[index]) env.members[index].skew = 37 * index;
  tree_second_start(env, 100);
  env.wait_members(40000);
  tree_wait(env, 3000);
  tree_second_expect_completed(env);
  tree_second_expect_links(env, none);
  tree_figures_and_drain(env, disabled);

  tree_next_epoch(env);
  tree_second_enable(env, 1);
  env.load_all();
  env.start_members();
  env.wait_members(40000);
  tree_wait(env, 3000);
  tree_second_expect_completed(env);
  tree_second_expect_clean(env);
  tree_second_expect_links(env, none);
  tree_figures_and_drain(env, enabled);

  for (int engine = 1; engine < env.engines; engine++)
    if (env.links[engine][1].carried[0] + env.links[engine][1].carried[1] != 0)
      env.fail($sformatf(
               "engine %0d: %0d packets on the second link",
               engine,
               env.links[engine][1].carried[0] + env.links[engine][1].carried[1]
               ));
  for (int engine = 0; engine < env.engines; engine++) begin
    if (enabled.partials[engine] != disabled.partials[engine] || enabled.results[engine] != disabled.results[engine] ||
        enabled.nacks[engine] != disabled.nacks[engine])
      env.fail($sformatf(
               "engine %0d: %0d partials, %0d results and %0d NACKs from the parent, %0d, %0d and %0d without second ports",
               engine,
               enabled.partials[engine],
               enabled.results[engine],
               enabled.nacks[engine],
               disabled.partials[engine],
               disabled.results[engine],
               disabled.nacks[engine]
               ));
    for (int port = 0; port < env.ports; port++)
    for (int index = 0; index < 8; index++)
    if (enabled.counters[engine][port][index] != disabled.counters[engine][port][index])
      env.fail($sformatf(
               "engine %0d port %0d: counter %0d of the figures is %0d, %0d without second ports",
               engine,
               port,
               index,
               enabled.counters[engine][port][index],
               disabled.counters[engine][port][index]
               ));
    for (int index = 0; index < 4; index++)
    if (enabled.group[engine][index] != disabled.group[engine][index])
      env.fail($sformatf(
               "engine %0d: group counter %0d of the figures is %0d, %0d without second ports",
               engine,
               index,
               enabled.group[engine][index],
               disabled.group[engine][index]
               ));
  end
  $display(
      "second tree: mean latency from the last first send to each member's result, %.1f cycles with second ports enabled, %.1f without",
      enabled.latency, disabled.latency);
endtask

task automatic tree_figures_and_drain(tree_env env, output tree_second_figures_t figures);
  tree_second_figures(env, figures);
  tree_drain_all(env, 8000);
endtask

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------

task automatic tree_second_wait_toggles(tree_env env, int engine, int target, int cycles);
  longint start = cycle;
  int toggles;
  forever begin
    env.hosts[engine].group_toggles(env.groups[engine].gid, toggles);
    if (toggles >= target) return;
    if (cycle - start > cycles) begin
      env.fail(
          $sformatf(
          "engine %0d: %0d toggles after %0d cycles, expected %0d", engine, toggles, cycles, target
          ));
      return;
    end
    tree_wait(env, 100);
  end
endtask

task automatic tree_second_wait_counter(tree_env env, int engine, int index, int target, int cycles,
                                        string name);
  longint start = cycle;
  int value;
  forever begin
    env.hosts[engine].group_counter(env.groups[engine].gid, index, value);
    if (value >= target) return;
    if (cycle - start > cycles) begin
      env.fail($sformatf(
               "engine %0d: group counter %s is %0d after %0d cycles, expected %0d",
               engine,
               name,
               value,
               cycles,
               target
               ));
      return;
    end
    tree_wait(env, 100);
  end
endtask

// Waits for the members, then checks that every chunk completed everywhere
// with no local abort and no tree error, and the links of every engine,
// whose toggles are exact unless a lowest count is given
task automatic tree_second_finish(tree_env env, int toggles[MAX_ENGINES], int cycles = 60000,
                                  int lowest[MAX_ENGINES] = '{-1, -1, -1});
  env.wait_members(cycles);
  tree_wait(env, 4000);
  tree_second_expect_completed(env);
  tree_second_expect_clean(env);
  for (int engine = 0; engine < env.engines; engine++)
    tree_second_expect_link(env, engine, lowest[engine] < 0 ? toggles[engine] : lowest[engine],
                            toggles[engine]);
  tree_drain_all(env, 10000);
endtask

function automatic void tree_second_skews(tree_env env, int high);
  foreach (env.members[index]) env.members[index].skew = $urandom_range(high, 0);
endfunction

// ----------------------------------------------------------------------------
// One link failing
// ----------------------------------------------------------------------------

// Leaf A's first link fails in the given ways once leaf A has sent three
// partials, and stays failed. Every chunk completes at every member, with
// no local abort and no tree error. Leaf A switches once when its partials
// are lost. When only the way down fails, the root's replays on both ports
// reach leaf A over the second link, normally before its parent timeout, so
// leaf A may stay on the first uplink.
task automatic tree_second_fail(tree_env env, int ways);
  int toggles[MAX_ENGINES] = '{0, 1, 0};
  int lowest [MAX_ENGINES] = '{0, ways == LINK_DOWN ? 0 : 1, 0};
  env.build_pair(41);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  tree_second_start(env, 150);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 3, 20000, "three partials of leaf A");
  env.links[1][0].fail(ways);
  tree_second_finish(env, toggles, 60000, lowest);
  if (env.links[1][0].lost[0] + env.links[1][0].lost[1] == 0)
    env.fail("the failed link lost nothing, so the test missed its case");
endtask

// The link fails in both ways just as a result, an abort or an
// acknowledgement of chunk 2 enters it. An abort is made by holding leaf
// B's first partial of the chunk beyond the root's timeout, and leaf B,
// whose partial the aborted attempt lacked, switches as well.
task automatic tree_second_in_flight(tree_env env, int opcode);
  int toggles[MAX_ENGINES] = '{0, 1, 0};
  int chunk = 2;
  env.build_pair(42);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  case (opcode)
    `KAY_OP_RESULT: env.links[1][0].fail_on(`KAY_OP_RESULT, 1, LINK_BOTH, chunk);
    `KAY_OP_NACK_ABORT: begin
      void'(env.add_rule(2, `KAY_OP_CONTRIB, LINK_DELAY, chunk, 0, 1, 1200));
      env.links[1][0].fail_on(`KAY_OP_NACK_ABORT, 1, LINK_BOTH, chunk);
      toggles[2] = 1;
    end
    default: env.links[1][0].fail_on(`KAY_OP_ACK, 0, LINK_BOTH, chunk);
  endcase
  tree_second_start(env, 150);
  tree_second_finish(env, toggles);
  if (env.links[1][0].triggered_at < 0) env.fail("the link never met the packet that fails it");
  case (opcode)
    `KAY_OP_RESULT:
    if (env.links[1][0].lost_results == 0) env.fail("no result was lost on the failed link");
    `KAY_OP_NACK_ABORT:
    if (env.links[1][0].lost_aborts == 0) env.fail("no abort was lost on the failed link");
    default: if (env.links[1][0].lost_acks == 0) env.fail("no acknowledgement was lost");
  endcase
endtask

// The intermediate's uplink and the leaf's link fail together in both ways
task automatic tree_second_chain(tree_env env);
  int toggles[MAX_ENGINES] = '{0, 1, 1};
  env.build_chain(43);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  tree_second_start(env, 200);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 2, 3, 20000, "three partials of the leaf");
  env.links[1][0].fail(LINK_BOTH);
  env.links[2][0].fail(LINK_BOTH);
  tree_second_finish(env, toggles);
endtask

// Leaf A's first link fails and leaf A switches; the link is repaired, and
// then the second link fails, so leaf A switches back to the first
task automatic tree_second_repair(tree_env env);
  int toggles[MAX_ENGINES] = '{0, 2, 0};
  bit [31:0] value;
  env.build_pair(44);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  tree_second_start(env, 300);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 3, 20000, "three partials of leaf A");
  env.links[1][0].fail(LINK_BOTH);
  tree_second_wait_toggles(env, 1, 1, 10000);
  tree_wait(env, 500);
  env.links[1][0].repair(LINK_BOTH);
  env.hosts[1].group_link(env.groups[1].gid, value);
  if (value[0] != 1) env.fail($sformatf("engine 1: GROUP_LINK %08h after the switch", value));
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, env.partials_seen[1] + 2, 20000,
                  "two more partials of leaf A");
  env.links[1][1].fail(LINK_BOTH);
  tree_second_wait_toggles(env, 1, 2, 10000);
  tree_second_finish(env, toggles);
endtask

// Both links of leaf A's edge fail in both ways: the second link from the
// start, and the first as leaf A's partial of chunk 3 enters it, when the
// earlier chunks have their results. Leaf A's waiting slots end as local
// aborts with tree errors, and once the links are repaired the members'
// resends complete every chunk. The root completed no chunk that leaf A
// lacks, so none is lost for the epoch.
task automatic tree_second_edge_dead(tree_env env);
  env.build_pair(45);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  env.links[1][1].fail(LINK_BOTH);
  env.links[1][0].fail_on(`KAY_OP_CONTRIB, 0, LINK_BOTH, 3);
  tree_second_start(env, 150);
  tree_second_wait_counter(env, 1, `KAY_GCNT_TREE_ERROR, 1, 20000, "tree_error");
  tree_wait(env, 1000);
  env.links[1][0].repair(LINK_BOTH);
  env.links[1][1].repair(LINK_BOTH);
  env.wait_members(60000);
  tree_wait(env, 4000);
  tree_group_counter(env, 1, `KAY_GCNT_ABORTED, 1, 1000, "aborted");
  tree_group_counter(env, 1, `KAY_GCNT_TREE_ERROR, 1, 1000, "tree_error");
  tree_group_record(env, 1, 3, 1, "tree_error");
  foreach (env.members[index])
    if (env.members[index].engine == 1 && env.members[index].abort_nacks == 0)
      env.fail($sformatf(
               "engine 1 rank %0d: no abort NACK from the local aborts", env.members[index].rank));
  tree_second_expect_link(env, 1, 1, 1000);
  tree_drain_all(env, 20000);
endtask

// ST-3. Leaf A's first link loses its partials for 100 cycles and then
// carries them up with a latency of 600 cycles, within leaf A's parent
// timeout of 1,000. The root aborts the lost chunk, and leaf A switches on
// the abort and resends on the second link. The partials that leaf A sent
// on the first link shortly before the switch reach the root after the
// resends; they are dropped as duplicate or late, and the root's port bit
// stays on the second port.
task automatic tree_second_stale(tree_env env);
  int toggles[MAX_ENGINES] = '{0, 1, 0};
  int port = 0;
  int redundant = 0;
  int value;
  longint start;
  bit [31:0] link_value;
  bit moved = 0;
  env.build_pair(46);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  tree_second_start(env, 150);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 2, 20000, "two partials of leaf A");
  env.links[1][0].schedule(LINK_UP, cycle, cycle + 100);
  env.links[1][0].latency[0] = 600;

  // the root's port bit of leaf A, once on the second port, stays there
  start = cycle;
  while (!env.members[0].finished() || cycle - start < 3000) begin
    env.hosts[0].group_link(env.groups[0].gid, link_value);
    if (link_value[8+port]) moved = 1;
    else if (moved) env.fail("the root's port bit of leaf A went back to the first port");
    if (cycle - start > 40000) break;
    tree_wait(env, 40);
  end
  if (!moved) env.fail("the root's port bit of leaf A never moved to the second port");
  if (env.stale_partials[0] == 0)
    env.fail("no partial of an older generation reached the root after the switch");
  env.hosts[0].counter(port, `KAY_RSN_DUPLICATE, value);
  redundant += value;
  env.hosts[0].counter(port, `KAY_RSN_LATE, value);
  redundant += value;
  if (redundant < env.stale_partials[0])
    env.fail($sformatf(
             "%0d stale partials, %0d duplicate or late drops on port 0",
             env.stale_partials[0],
             redundant
             ));
  tree_second_finish(env, toggles);
endtask

// ST-1. Leaf A's second link is dead from the start, and leaf B's first
// link fails in both ways. Leaf B switches once; leaf A, whose partials the
// root holds when it aborts, never switches.
task automatic tree_second_split(tree_env env);
  int toggles[MAX_ENGINES] = '{0, 0, 1};
  env.build_pair(47);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  env.links[1][1].fail(LINK_BOTH);
  tree_second_start(env, 150);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 2, 3, 20000, "three partials of leaf B");
  env.links[2][0].fail(LINK_BOTH);
  tree_second_finish(env, toggles);
endtask

// ST-4. Leaf A's up link fails as its acknowledgement of the last chunk
// enters it, when only acknowledgements are in flight. The root's
// acknowledgement timer sends the result again on the working way down, and
// leaf A acknowledges it again on both parent ports, so the root frees the
// chunk with no tree error and nothing toggles.
task automatic tree_second_acks_only(tree_env env);
  int toggles[MAX_ENGINES] = '{0, 0, 0};
  env.build_pair(48);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  env.links[1][0].fail_on(`KAY_OP_ACK, 0, LINK_UP, env.chunks - 1);
  tree_second_start(env, 150);
  tree_second_finish(env, toggles);
  if (env.links[1][0].lost_acks == 0) env.fail("no acknowledgement was lost");
  env.expect_counter2(0, 0, `KAY_CNT2_REPLAY_SENT, 1, 100, "replay_sent");
  env.expect_counter2(1, env.groups[1].parent2_port, `KAY_CNT2_ACK_SENT, 1, 100, "ack_sent");
endtask

// ST-5 at the recommended settings: root TIMEOUT 1,000, leaf PTIMEOUT
// 1,200, round trip about 100, retries 3, and a root quota of two slots, so
// busy NACKs meet retained slots. Leaf A's first link fails in both ways;
// leaf B, which receives aborts with the held flag and busy NACKs meanwhile,
// ends no chunk locally.
task automatic tree_second_healthy(tree_env env);
  int toggles[MAX_ENGINES] = '{0, 1, 0};
  env.build_pair(49);
  for (int engine = 0; engine < env.engines; engine++) begin
    env.groups[engine].quota = engine == 0 ? 2 : 4;
    env.groups[engine].retries = 3;
    env.groups[engine].timeout = 1000;
    env.groups[engine].ptimeout = 1200;
  end
  tree_second_skews(env, 20);
  tree_second_start(env, 100);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 3, 20000, "three partials of leaf A");
  env.links[1][0].fail(LINK_BOTH);
  tree_second_finish(env, toggles);
  if (env.nacks_down[2] == 0) env.fail("leaf B received no NACK, so the test missed its case");
endtask

// The LINK command moves leaf A to its second uplink under traffic and back
// again. Partials leave only on the current uplink, nothing toggles and
// nothing is lost. A LINK to the current uplink changes nothing, and one to
// the root, which has no second parent port, is refused.
task automatic tree_second_command(tree_env env);
  int toggles[MAX_ENGINES] = '{0, 0, 0};
  int first_up;
  int second_up;
  bit [31:0] status;
  bit [31:0] causes;
  env.build_pair(50);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  tree_second_start(env, 200);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 4, 20000, "four partials of leaf A");
  tree_second_link(env, 1, 1);
  tree_wait(env, 100);
  first_up  = env.links[1][0].partials_up;
  second_up = env.links[1][1].partials_up;
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, env.partials_seen[1] + 4, 20000,
                  "four more partials of leaf A");
  tree_second_link(env, 1, 1);
  if (env.links[1][0].partials_up != first_up)
    env.fail($sformatf(
             "engine 1: %0d partials on the first uplink after LINK 1",
             env.links[1][0].partials_up - first_up
             ));
  if (env.links[1][1].partials_up == second_up)
    env.fail("engine 1: no partial on the second uplink after LINK 1");
  tree_second_link(env, 1, 0);

  env.hosts[0].clear_interrupts(1 << `KAY_INT_CMD_REFUSED);
  env.hosts[0].link(env.groups[0].gid, 1, status);
  env.hosts[0].interrupts(causes);
  if (!status[1] || !causes[`KAY_INT_CMD_REFUSED])
    env.fail($sformatf(
             "engine 0: LINK of the root ended with CMD_STATUS %0h, INT_STATUS %0h", status, causes
             ));
  env.hosts[0].clear_interrupts(1 << `KAY_INT_CMD_REFUSED);
  tree_second_finish(env, toggles);
endtask

// Leaf A switches to its second uplink when its first link fails up. The
// tree is torn down and loaded with the next epoch, which sets leaf A's
// uplink back to the first and clears the root's port bits, and with the
// first link repaired the next job runs on the first links alone.
task automatic tree_second_teardown_load(tree_env env);
  int half = env.chunks / 2;
  int toggles[MAX_ENGINES] = '{0, 1, 0};
  int none[MAX_ENGINES] = '{default: 0};
  int second_carried;
  env.job_count = half;
  env.build_pair(51);
  tree_second_settings(env, 100);
  tree_second_skews(env, 20);
  tree_second_start(env, 150);
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 2, 20000, "two partials of leaf A");
  env.links[1][0].fail(LINK_UP);
  tree_second_finish(env, toggles);

  env.links[1][0].repair(LINK_UP);
  tree_next_epoch(env);
  env.job_first = half;
  for (int engine = 0; engine < env.engines; engine++) env.groups[engine].base = 16'(-half);
  env.load_all();
  tree_second_expect_links(env, none);
  second_carried = env.links[1][1].carried[0] + env.links[1][1].carried[1];
  env.start_members();
  tree_second_finish(env, none);
  if (env.links[1][1].carried[0] + env.links[1][1].carried[1] != second_carried)
    env.fail("the second link carried packets in the job after the LOAD");
endtask

// The root keeps a result for two resends of 200 cycles, less than leaf A's
// parent timeout of 1,000 plus two round trips. The last chunk's result to
// leaf A is lost with the first link's down way, and the second link's down
// way fails for the next 700 cycles, so the root's replays on both ports
// are lost as well and the root frees the chunk as a tree error. Leaf A's
// resend after its parent timeout comes too late, and leaf A ends the chunk
// locally.
task automatic tree_second_short_life(tree_env env);
  int last = env.chunks - 1;
  env.build_pair(52);
  tree_second_settings(env, 100);
  env.groups[0].timeout = 200;
  env.groups[0].retries = 2;
  foreach (env.members[index]) begin
    env.members[index].skew = 0;
    if (env.members[index].engine == 1) env.members[index].resend_on_abort = 0;
  end
  env.links[1][0].fail_on(`KAY_OP_RESULT, 1, LINK_DOWN, last);
  tree_second_start(env, 150);
  while (env.links[1][0].triggered_at < 0 && cycle < 20000) tree_wait(env, 1);
  env.links[1][1].schedule(LINK_DOWN, cycle, cycle + 700);
  tree_second_wait_counter(env, 0, `KAY_GCNT_TREE_ERROR, 1, 20000, "tree_error");
  tree_second_wait_counter(env, 1, `KAY_GCNT_TREE_ERROR, 1, 20000, "tree_error");
  tree_wait(env, 2000);
  tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, 1, 1, "tree_error");
  tree_group_counter(env, 1, `KAY_GCNT_TREE_ERROR, 1, 1, "tree_error");
  tree_group_counter(env, 1, `KAY_GCNT_ABORTED, 1, 1, "aborted");
  tree_group_counter(env, 2, `KAY_GCNT_ABORTED, 0, 0, "aborted");
  tree_group_counter(env, 2, `KAY_GCNT_COMPLETED, env.chunks, env.chunks, "completed");
  foreach (env.members[index]) begin
    tree_member member = env.members[index];
    bit lost = member.engine == 1;
    for (int chunk = 0; chunk < env.chunks; chunk++)
    if (member.done[chunk] == (lost && chunk == last))
      env.fail($sformatf(
               "engine %0d rank %0d: chunk %0d %s",
               member.engine,
               member.rank,
               chunk,
               member.done[chunk] ? "completed" : "did not complete"
               ));
    if (member.abort_nacks != (lost ? 1 : 0))
      env.fail(
          $sformatf(
          "engine %0d rank %0d: %0d abort NACKs", member.engine, member.rank, member.abort_nacks));
  end
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------

task automatic tree_second_run(string name, tree_env env, output bit found);
  found = 1;
  case (name)
    "second_quiet": tree_second_quiet(env);
    "second_fail_up": tree_second_fail(env, LINK_UP);
    "second_fail_down": tree_second_fail(env, LINK_DOWN);
    "second_fail_both": tree_second_fail(env, LINK_BOTH);
    "second_result": tree_second_in_flight(env, `KAY_OP_RESULT);
    "second_abort": tree_second_in_flight(env, `KAY_OP_NACK_ABORT);
    "second_ack": tree_second_in_flight(env, `KAY_OP_ACK);
    "second_chain": tree_second_chain(env);
    "second_repair": tree_second_repair(env);
    "second_edge_dead": tree_second_edge_dead(env);
    "second_stale": tree_second_stale(env);
    "second_split": tree_second_split(env);
    "second_acks_only": tree_second_acks_only(env);
    "second_healthy": tree_second_healthy(env);
    "second_command": tree_second_command(env);
    "second_teardown_load": tree_second_teardown_load(env);
    "second_short_life": tree_second_short_life(env);
    default: found = 0;
  endcase
endtask
