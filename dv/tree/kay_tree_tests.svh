// ============================================================================
// kay_tree_tests.svh
// Directed tree-mode tests
// ============================================================================

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------

task automatic tree_wait(tree_env env, int cycles);
  repeat (cycles) @(posedge env.clk_if.clk);
endtask

// Counters that a test can wait on. They are named rather than passed by
// reference, because Verilator takes no ref argument of a task that waits.
typedef enum {
  TREE_PARTIALS_SEEN,
  TREE_RESULTS_DOWN,
  TREE_PARENT_PARTIALS
} tree_counter_e;

function automatic int tree_counter(tree_env env, tree_counter_e counter, int index);
  case (counter)
    TREE_PARTIALS_SEEN: return env.partials_seen[index];
    TREE_RESULTS_DOWN:  return env.results_down[index];
    default:            return env.parent.partials[index];
  endcase
endfunction

task automatic tree_wait_until(tree_env env, tree_counter_e counter, int index, int target,
                               int cycles, string what);
  longint start = cycle;
  while (tree_counter(env, counter, index) < target) begin
    if (cycle - start > cycles) begin
      env.fail($sformatf("%s did not happen within %0d cycles", what, cycles));
      return;
    end
    @(posedge env.clk_if.clk);
  end
endtask

task automatic tree_set_ready(tree_env env, tree_ready_e mode);
  for (int engine = 0; engine < env.engines; engine++)
    for (int port = 0; port < env.ports; port++) env.sinks[engine][port].mode = mode;
endtask

task automatic tree_run_job(tree_env env, int cycles);
  int loaded_errors = env.errors;
  env.load_all();
  if (env.errors > loaded_errors) begin
    env.fail("a group was not loaded, so the test stops");
    env.finish();
  end
  env.start_members();
  env.wait_members(cycles);
endtask

// Every retained slot ends once the acknowledgements are in, so each group
// can be torn down and becomes free
task automatic tree_drain_all(tree_env env, int cycles);
  for (int engine = 0; engine < env.engines; engine++)
    if (env.groups[engine] != null) env.hosts[engine].teardown(env.groups[engine].gid);
  for (int engine = 0; engine < env.engines; engine++)
    if (env.groups[engine] != null) env.hosts[engine].wait_free(env.groups[engine].gid, cycles);
endtask

// Sets the next epoch in every group and clears the counts of the last job
task automatic tree_next_epoch(tree_env env);
  for (int engine = 0; engine < env.engines; engine++)
    if (env.groups[engine] != null) env.groups[engine].epoch = 8'(env.groups[engine].epoch + 1);
  foreach (env.members[index]) env.members[index].restart();
  for (int engine = 0; engine < env.engines; engine++) begin
    env.hosts[engine].write(`KAY_REG_COUNTER_CLR, 1);
    env.partials_seen[engine] = 0;
    env.nacks_down[engine] = 0;
    env.results_down[engine] = 0;
    env.partials_sent[engine].delete();
    env.results_sent[engine].delete();
  end
  env.result_seen.delete();
  env.output_seen.delete();
endtask

// Loads every group again with the next epoch and runs the job anew
task automatic tree_next_job(tree_env env, int cycles);
  tree_next_epoch(env);
  tree_run_job(env, cycles);
endtask

task automatic tree_expect_flow(tree_env env);
  // one partial per chunk plus one per busy or abort NACK from the parent,
  // and one acknowledgement per chunk, on every parent port
  for (int engine = 0; engine < env.engines; engine++) begin
    tree_group group = env.groups[engine];
    if (group == null || group.role == `KAY_ROLE_ROOT) continue;
    if (env.partials_seen[engine] < env.job_count ||
        env.partials_seen[engine] > env.job_count + env.nacks_down[engine])
      env.fail($sformatf(
               "engine %0d: %0d partials for %0d chunks and %0d NACKs from the parent",
               engine,
               env.partials_seen[engine],
               env.job_count,
               env.nacks_down[engine]
               ));
    env.expect_counter2(engine, group.parent_port, `KAY_CNT2_PARTIAL_SENT,
                        env.partials_seen[engine], env.partials_seen[engine], "partial_sent");
    env.expect_counter2(engine, group.parent_port, `KAY_CNT2_ACK_SENT, env.job_count,
                        env.job_count, "ack_sent");
  end
endtask

task automatic tree_group_record(tree_env env, int engine, int bit_index, bit expected,
                                 string name);
  bit [31:0] value;
  env.hosts[engine].group_record(env.groups[engine].gid, value);
  if (value[bit_index] != expected)
    env.fail(
        $sformatf(
        "engine %0d: GROUP_REC %s is %0d, expected %0d", engine, name, value[bit_index], expected));
endtask

task automatic tree_group_counter(tree_env env, int engine, int index, int low, int high,
                                  string name);
  int value;
  env.hosts[engine].group_counter(env.groups[engine].gid, index, value);
  if (value < low || value > high)
    env.fail(
        $sformatf(
        "engine %0d: group counter %s is %0d, expected %0d to %0d", engine, name, value, low, high
        ));
endtask

// ----------------------------------------------------------------------------
// Whole trees
// ----------------------------------------------------------------------------

task automatic tree_test_pair(tree_env env, bit chain);
  if (chain) env.build_chain(3);
  else env.build_pair(5);
  tree_set_ready(env, TREE_READY_RANDOM);
  env.start();
  tree_run_job(env, 60000);
  tree_wait(env, 4000);
  tree_expect_flow(env);
  for (int engine = 0; engine < env.engines; engine++)
    for (int port = 0; port < env.ports; port++)
      env.expect_counter2(engine, port, `KAY_CNT2_REPLAY_SENT, 0, 0, "replay_sent");
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, env.chunks, env.chunks, "completed");
  tree_drain_all(env, 8000);
endtask

task automatic tree_test_flat(tree_env env);
  env.build_flat(0);
  tree_set_ready(env, TREE_READY_RANDOM);
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 1000);
  for (int port = 0; port < env.ports; port++)
    env.expect_counter(0, port, `KAY_CNT_RESULT_SENT, 2 * env.chunks, 2 * env.chunks,
                       "result_sent");
  tree_drain_all(env, 8000);
endtask

task automatic tree_test_saturation(tree_env env);
  env.build_pair(1);
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 3000);
  tree_expect_flow(env);
  for (int engine = 1; engine <= 2; engine++) begin
    bit any = 0;
    foreach (env.saturated[chunk]) any |= env.saturated[chunk];
    tree_group_record(env, engine, 0, any, "saturated");
  end
endtask

// The root times out after leaf A's partial while leaf B's is held in the
// switch, so both children resend and the new attempt adds each once
task automatic tree_test_abort_cross(tree_env env);
  env.build_pair(2);
  env.groups[0].timeout = 800;
  for (int engine = 1; engine <= 2; engine++) env.groups[engine].ptimeout = 2000;
  void'(env.add_rule(2, `KAY_OP_CONTRIB, LINK_DELAY, 0, 0, 1, 1500));
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 3000);
  env.expect_counter(0, 0, `KAY_CNT_ABORT_SENT, 2, 100, "abort_sent");
  env.expect_counter2(1, env.groups[1].parent_port, `KAY_CNT2_PARENT_NACK, 1, 100, "parent_nack");
  env.expect_counter2(1, env.groups[1].parent_port, `KAY_CNT2_PARTIAL_SENT, env.chunks + 1, 100,
                      "partial_sent");
  tree_group_counter(env, 0, `KAY_GCNT_ABORTED, 1, 100, "aborted");
endtask

task automatic tree_test_errored_result(tree_env env);
  tree_link_rule rule;
  env.build_pair(4);
  rule = env.add_rule(0, `KAY_OP_RESULT, LINK_TUSER, 0);
  rule.rank = 0;
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 6000);
  env.expect_counter(1, env.groups[1].parent_port, `KAY_RSN_ERRORED, 1, 1, "errored");
  env.expect_counter2(0, 0, `KAY_CNT2_REPLAY_SENT, 1, 100, "replay_sent");
  env.expect_counter2(0, 1, `KAY_CNT2_REPLAY_SENT, 0, 0, "replay_sent");
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, env.chunks, env.chunks, "completed");
  tree_drain_all(env, 8000);
endtask

// Leaf and root timeouts 2,000, round trip 200, parent timeout 2,300; leaf
// B's members start 1,600 cycles after leaf A's
task automatic tree_test_parent_timeout(tree_env env);
  env.build_pair(6);
  env.link_delay = 100;
  for (int engine = 0; engine <= 2; engine++) env.groups[engine].timeout = 2000;
  for (int engine = 1; engine <= 2; engine++) env.groups[engine].ptimeout = 2300;
  env.groups[0].quota = env.chunks;
  env.groups[1].quota = env.chunks;
  env.groups[2].quota = env.chunks;
  foreach (env.members[index]) env.members[index].skew = env.members[index].engine == 2 ? 1600 : 0;
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 3000);
  env.expect_counter2(1, env.groups[1].parent_port, `KAY_CNT2_PARTIAL_SENT, env.chunks, env.chunks,
                      "partial_sent");
  env.expect_counter(0, 0, `KAY_CNT_ABORT_SENT, 0, 0, "abort_sent");
  env.expect_counter(0, 1, `KAY_CNT_ABORT_SENT, 0, 0, "abort_sent");
endtask

task automatic tree_test_dropped_ack(tree_env env);
  env.build_pair(7);
  void'(env.add_rule(1, `KAY_OP_ACK, LINK_DROP, 0));
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 8000);
  env.expect_counter2(0, 0, `KAY_CNT2_REPLAY_SENT, 1, 100, "replay_sent");
  env.expect_counter2(1, env.groups[1].parent_port, `KAY_CNT2_ACK_SENT, env.chunks + 1, 100,
                      "ack_sent");
  env.expect_counter(1, env.groups[1].parent_port, `KAY_RSN_LATE, 1, 100, "late");
  tree_drain_all(env, 8000);
endtask

task automatic tree_test_teardown(tree_env env, int first);
  env.build_pair(9);
  tree_set_ready(env, TREE_READY_RANDOM);
  env.start();
  env.load_all();
  env.start_members();
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 2, 40000, "two partials of leaf A");
  env.hosts[first].teardown(env.groups[first].gid);
  tree_wait(env, 500);
  for (int engine = 0; engine <= 2; engine++)
    if (engine != first) env.hosts[engine].teardown(env.groups[engine].gid);
  env.wait_members(30000);
  for (int engine = 0; engine <= 2; engine++)
    env.hosts[engine].wait_free(env.groups[engine].gid, 20000);
  tree_next_job(env, 60000);
  tree_wait(env, 4000);
  tree_expect_flow(env);
endtask

task automatic tree_test_quota2_errored(tree_env env);
  int injected = 0;
  env.build_pair(10);
  for (int engine = 0; engine <= 2; engine++) env.groups[engine].quota = 2;
  foreach (env.members[index])
    if (env.members[index].engine == 1) begin
      env.members[index].errored_permille = 300;
    end
  env.start();
  tree_run_job(env, 60000);
  tree_wait(env, 4000);
  foreach (env.members[index]) injected += env.members[index].errored_sent;
  env.expect_counter(1, 0, `KAY_RSN_ERRORED, injected, injected, "errored");
  for (int engine = 1; engine <= 2; engine++)
    env.expect_counter2(engine, env.groups[engine].parent_port, `KAY_CNT2_ACK_SENT, env.chunks,
                        env.chunks, "ack_sent");
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, env.chunks, env.chunks, "completed");
endtask

task automatic tree_test_link_held(tree_env env);
  int done_a = 0;
  env.build_pair(12);
  env.start();
  env.load_all();
  env.sinks[0][1].mode = TREE_READY_HELD;
  env.start_members();
  tree_wait(env, 7000);
  foreach (env.members[index])
    if (env.members[index].engine == 1) done_a += env.members[index].completed();
  if (done_a == 0) env.fail("leaf A completed nothing while leaf B's link was held");
  env.sinks[0][1].mode = TREE_READY_OPEN;
  env.wait_members(60000);
  tree_wait(env, 6000);
  tree_drain_all(env, 10000);
endtask

// Reset of one engine in mid-traffic. A member packet and a register read
// wait on the engine's ports during the reset and must be taken in the first
// cycle after it.

// The forked read ends after the task may have returned, and an output
// argument cannot be written then, so the read leaves its cycle here. It stays
// -1 while the read has not ended.
longint reset_read_cycle;

task automatic tree_reset_engine(tree_env env, int engine, output longint rise,
                                 output longint read_taken);
  tree_member probe = env.member_at[engine][engine==0?2 : 0];
  bit [31:0] value;
  control_ports[engine].rst_n <= 1'b0;
  tree_wait(env, 1);
  for (int port = 0; port < env.ports; port++) env.drivers[engine][port].queue.delete();
  tree_wait(env, 19);
  env.drivers[engine][probe.port].push(probe.contribution(0));
  reset_read_cycle = -1;
  fork
    begin
      env.hosts[engine].idle();
      env.hosts[engine].read(`KAY_REG_ID, value);
      reset_read_cycle = cycle;
      if (value != `KAY_ID_VALUE)
        env.fail($sformatf("engine %0d: ID reads %08h after reset", engine, value));
    end
  join_none
  tree_wait(env, 5);
  control_ports[engine].rst_n <= 1'b1;
  @(posedge env.clk_if.clk);
  rise = cycle;
  tree_wait(env, 10);
  read_taken = reset_read_cycle;
endtask

task automatic tree_test_reset(tree_env env, int engine);
  longint rise;
  longint read_taken;
  int port;
  int unknown;
  env.build_pair(13);
  foreach (env.members[index]) env.members[index].silence = 6000;
  env.start();
  env.load_all();
  env.start_members();
  tree_wait_until(env, TREE_PARTIALS_SEEN, 1, 2, 40000, "two partials of leaf A");
  tree_reset_engine(env, engine, rise, read_taken);
  port = env.member_at[engine][engine==0?2 : 0].port;
  if (!(rise inside {env.drivers[engine][port].header_times}))
    env.fail($sformatf(
             "engine %0d: no packet taken in the first cycle after reset (%0d)", engine, rise));
  if (read_taken < 0 || read_taken > rise + 8)
    env.fail($sformatf(
             "engine %0d: register read after reset ended at %0d, reset ended at %0d",
             engine,
             read_taken,
             rise
             ));
  env.hosts[engine].counter(port, `KAY_RSN_UNKNOWN, unknown);
  if (unknown < 1)
    env.fail($sformatf("engine %0d: the packet taken in reset's first cycle was not counted", engine
             ));
  env.hosts[engine].load(env.groups[engine]);
  if (engine != 0) begin
    // the tree recovers within the epoch
    env.wait_members(80000);
  end else begin
    // chunks the leaves finished are lost at the root, so the host reloads
    // the tree with the next epoch
    tree_wait(env, 20000);
    foreach (env.members[index]) env.members[index].silence = 0;
    tree_drain_all(env, 30000);
    tree_next_job(env, 60000);
  end
endtask

// ----------------------------------------------------------------------------
// One leaf under the parent-engine model
// ----------------------------------------------------------------------------

task automatic tree_test_parent(tree_env env, parent_action_e first[$], int partials,
                                bit tree_error);
  env.build_single(8);
  env.groups[0].retries  = 2;
  env.groups[0].ptimeout = 1500;
  env.parent.script[0]   = first;
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 2000);
  // A resend whose header has not started when the result is accepted is
  // not sent, so a result that meets the resend may leave one partial fewer
  if (env.parent.partials[0] != partials &&
      !(PARENT_ABORT_THEN_RESULT inside {first} && env.parent.partials[0] == partials - 1))
    env.fail($sformatf(
             "parent: %0d partials of chunk 0, expected %0d", env.parent.partials[0], partials));
  for (int chunk = 1; chunk < env.chunks; chunk++)
    if (env.parent.partials[chunk] != 1)
      env.fail($sformatf(
               "parent: %0d partials of chunk %0d, expected 1", env.parent.partials[chunk], chunk));
  for (int chunk = 0; chunk < env.chunks; chunk++)
    if (env.parent.acks[chunk] != env.parent.results_sent[chunk])
      env.fail($sformatf(
               "parent: %0d acknowledgements of chunk %0d for %0d results",
               env.parent.acks[chunk],
               chunk,
               env.parent.results_sent[chunk]
               ));
  tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, tree_error, tree_error, "tree_error");
  tree_group_record(env, 0, 3, tree_error, "tree_error");

  // A silent parent leaves the leaf to resend up to its limit and give up
  if (first[0] == PARENT_SILENT && env.parent.partials[0] > env.groups[0].retries) begin
    int value;
    env.hosts[0].group_counter(env.groups[0].gid, `KAY_GCNT_TREE_ERROR, value);
    if (value == 1) env.cover_events.sample(TREE_COVER_RETRY_LIMIT);
  end
endtask

// The parent's abort reaches a leaf whose waiting partial was hit by a
// double-bit error, so the resend finds it
task automatic tree_test_ecc_partial(tree_env env);
  int value;
  env.build_single(14);
  env.parent.script[0] = {PARENT_SILENT};
  env.parent.delay = 50;
  env.start();
  env.load_all();
  env.start_members();
  tree_wait_until(env, TREE_PARENT_PARTIALS, 0, 1, 20000, "the first partial");
  tree_flip(env, 0, "u_result_ram");
  env.drivers[0][env.groups[0].parent_port].push(env.parent.reply(`KAY_OP_NACK_ABORT, 0, 0));
  env.wait_members(40000);
  tree_wait(env, 2000);
  env.hosts[0].read(`KAY_REG_ECC_UNCORR, value);
  if (value < 1) env.fail("no uncorrectable error counted");
  foreach (env.members[index])
    if (env.members[index].abort_nacks < 1)
      env.fail("members got no abort NACK for the lost partial");
endtask

// The root's result to leaf A is lost, and a double-bit error hits the
// retained copy before the acknowledgement timer replays it
task automatic tree_test_ecc_retained(tree_env env);
  tree_link_rule rule;
  int value;
  int flagged = 0;
  env.build_pair(15);
  rule = env.add_rule(0, `KAY_OP_RESULT, LINK_DROP, 0);
  rule.rank = 0;
  env.start();
  env.load_all();
  env.start_members();
  tree_wait_until(env, TREE_RESULTS_DOWN, 2, 1, 20000, "the result to leaf B");
  tree_flip(env, 0, "u_result_ram");
  env.wait_members(40000);
  tree_wait(env, 4000);
  env.hosts[0].read(`KAY_REG_ECC_UNCORR, value);
  if (value < 1) env.fail("no uncorrectable error counted at the root");
  foreach (env.members[index])
    if (env.members[index].engine == 1) flagged += env.members[index].ecc_flags;
  if (flagged != 2)
    env.fail($sformatf("%0d results with ecc_error at leaf A, expected 2", flagged));
  tree_group_record(env, 1, 1, 1, "ecc_error");
endtask

// Two bits of every word of the matching RAMs of one engine
task automatic tree_flip(tree_env env, int engine, string name);
  flip_engine = $sformatf("g_engine[%0d].", engine);
  flip_match  = name;
  flip_words  = 0;
  flip_serial++;
  @(posedge env.clk_if.clk);
  if (env.trace) foreach (ram_paths[index]) $display("RAM wrapper %s", ram_paths[index]);
  if (flip_words == 0) begin
    env.fail($sformatf("no RAM of engine %0d matches %s", engine, name));
    foreach (ram_paths[index]) $display("RAM wrapper %s", ram_paths[index]);
  end
endtask

// ----------------------------------------------------------------------------
// Reduction operators
// ----------------------------------------------------------------------------

// Minimum or maximum through root, intermediate and leaf. Every engine
// converts the same fp32 result, so each flags the same saturated chunks.
task automatic tree_test_operator(tree_env env);
  int flagged = 0;
  env.build_chain(11);
  tree_set_ready(env, TREE_READY_RANDOM);
  env.start();
  tree_run_job(env, 60000);
  tree_wait(env, 4000);
  tree_expect_flow(env);
  foreach (env.saturated[chunk]) flagged += env.saturated[chunk];
  for (int engine = 0; engine < env.engines; engine++) begin
    tree_group_counter(env, engine, `KAY_GCNT_COMPLETED, env.chunks, env.chunks, "completed");
    tree_group_counter(env, engine, `KAY_GCNT_SATURATED, flagged, flagged, "saturated");
    tree_group_record(env, engine, 0, flagged > 0, "saturated");
  end
  tree_drain_all(env, 8000);
endtask

task automatic tree_expect_error(tree_env env, int engine, int reason, int port, int gid, int rank,
                                 int chunk);
  bit [31:0] info;
  bit [31:0] captured_chunk;
  env.hosts[engine].read(`KAY_REG_ERR_INFO, info);
  env.hosts[engine].read(`KAY_REG_ERR_CHUNK, captured_chunk);
  if (!info[7] || info[3:0] != reason || info[5:4] != 0 || info[10:8] != port ||
      info[23:16] != gid || info[31:24] != rank || captured_chunk[15:0] != 16'(chunk))
    env.fail($sformatf(
             "engine %0d: ERR_INFO %08h ERR_CHUNK %0d, expected a drop of reason %0d on port %0d, group %0d, rank %0d, chunk %0d",
             engine,
             info,
             captured_chunk[15:0],
             reason,
             port,
             gid,
             rank,
             chunk
             ));
endtask

// Leaf B (engine 2) reduces by another operator than the root and leaf A.
// Members send each chunk once, so every exchange of the job ends.
task automatic tree_test_reduce_mismatch(tree_env env);
  int retries = 2;
  int value;
  longint start;
  env.build_pair(16);
  if (env.groups[2].reduce == env.groups[0].reduce)
    env.fail("the generator gave leaf B the root's operator");
  for (int engine = 0; engine <= 2; engine++) begin
    env.groups[engine].quota = env.chunks;
    env.groups[engine].retries = retries;
  end
  env.groups[0].timeout = 1000;
  for (int engine = 1; engine <= 2; engine++) env.groups[engine].ptimeout = 1500;
  foreach (env.members[index]) env.members[index].resend_on_abort = 0;
  env.start();
  env.load_all();
  env.start_members();

  // leaf B gives up every chunk at its retry limit
  start = cycle;
  do begin
    tree_wait(env, 500);
    env.hosts[2].group_counter(env.groups[2].gid, `KAY_GCNT_TREE_ERROR, value);
  end while (value < env.chunks && cycle - start < 40000);
  tree_wait(env, 8000);

  // leaf B's partials, each dropped at the root as format
  for (int chunk = 0; chunk < env.chunks; chunk++)
    if (!env.partials_sent[2].exists(chunk) || env.partials_sent[2][chunk] != retries + 1)
      env.fail($sformatf(
               "engine 2: %0d partials of chunk %0d, expected %0d",
               env.partials_sent[2].exists(chunk) ? env.partials_sent[2][chunk] : 0,
               chunk,
               retries + 1
               ));
  env.expect_counter(0, 1, `KAY_RSN_FORMAT, env.partials_seen[2], env.partials_seen[2], "format");
  tree_group_counter(env, 0, `KAY_GCNT_FAULT, env.partials_seen[2], env.partials_seen[2], "fault");
  tree_expect_error(env, 0, `KAY_RSN_FORMAT, 1, env.groups[0].gid, 1, 0);

  // leaf B's chunks end as local aborts with tree errors
  tree_group_counter(env, 2, `KAY_GCNT_TREE_ERROR, env.chunks, env.chunks, "tree_error");
  tree_group_counter(env, 2, `KAY_GCNT_ABORTED, env.chunks, env.chunks, "aborted");
  tree_group_record(env, 2, 3, 1, "tree_error");
  foreach (env.members[index])
    if (env.members[index].engine == 2 && env.members[index].abort_nacks != env.chunks)
      env.fail($sformatf(
               "engine 2 rank %0d: %0d abort NACKs, expected %0d",
               env.members[index].rank,
               env.members[index].abort_nacks,
               env.chunks
               ));

  // the root's members and leaf A are taken, and nothing mixes into a result
  env.expect_counter(0, 0, `KAY_RSN_FORMAT, 0, 0, "format");
  env.expect_counter(0, 1, `KAY_RSN_ACCEPTED, env.chunks, env.chunks, "accepted");
  if (env.partials_seen[1] < env.chunks)
    env.fail($sformatf("engine 1: %0d partials for %0d chunks", env.partials_seen[1], env.chunks));
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, 0, 0, "completed");
  for (int engine = 1; engine <= 2; engine++)
    if (env.results_down[engine] != 0)
      env.fail($sformatf("engine %0d: %0d results from the root", engine, env.results_down[engine]));
  foreach (env.members[index])
    if (env.members[index].completed() != 0)
      env.fail($sformatf(
               "engine %0d rank %0d: a result arrived",
               env.members[index].engine,
               env.members[index].rank
               ));
  tree_drain_all(env, 20000);
endtask

// ----------------------------------------------------------------------------
// Range flag
// ----------------------------------------------------------------------------

// Completion record of every engine against the generator's flags of the job
task automatic tree_expect_records(tree_env env);
  bit [ 7:0] flags;
  bit [ 7:0] known;
  bit [31:0] expected;
  bit [31:0] care = '1;
  env.record_flags(flags, known);
  expected = {27'd0, flags[FLAG_RANGE], 3'd0, flags[`KAY_FLAG_SATURATED]};
  care[0] = known[`KAY_FLAG_SATURATED];
  care[4] = known[FLAG_RANGE];
  for (int engine = 0; engine < env.engines; engine++) begin
    bit [31:0] value;
    if (env.groups[engine] == null) continue;
    env.hosts[engine].group_record(env.groups[engine].gid, value);
    if (((value ^ expected) & care) != 0)
      env.fail($sformatf(
               "engine %0d: GROUP_REC %02h, expected %02h under mask %02h", engine, value, expected, care
               ));
  end
endtask

// One status packet at every member, with the record's flags as the job left them
task automatic tree_expect_statuses(tree_env env);
  bit [7:0] flags;
  bit [7:0] known;
  env.record_flags(flags, known);
  known |= ~(8'd1 << `KAY_FLAG_SATURATED | 8'd1 << FLAG_RANGE);
  foreach (env.members[index]) begin
    tree_member member = env.members[index];
    bit [7:0] seen = member.status_flags;
    if (member.statuses != 1 || ((seen ^ flags) & known) != 0)
      env.fail($sformatf(
               "engine %0d rank %0d: %0d status packets, last with flags %02h, expected one with %02h under mask %02h",
               member.engine,
               member.rank,
               member.statuses,
               seen,
               flags,
               known
               ));
  end
endtask

// The tree ends every chunk of the job, the flags of each reach every
// engine, and the records and status packets carry them. In the chain, the
// root's result of chunk 0 to the intermediate is lost; the intermediate's
// parent timeout is the shorter, so it resends its partial and the root
// replays the result.
task automatic tree_test_range(tree_env env, string topology);
  int replay_port;
  case (topology)
    "chain": env.build_chain(21);
    "pair": env.build_pair(22);
    default: env.build_single(23);
  endcase
  for (int engine = 0; engine < env.engines; engine++) env.groups[engine].quota = env.chunks;
  if (topology == "chain") begin
    tree_link_rule rule = env.add_rule(0, `KAY_OP_RESULT, LINK_DROP, 0);
    rule.rank = 0;
    env.groups[0].timeout = 8000;
    env.groups[1].ptimeout = 2500;
    replay_port = env.port_of(0, 0);
  end
  tree_set_ready(env, TREE_READY_RANDOM);
  env.start();
  tree_run_job(env, 60000);
  tree_wait(env, 4000);

  if (topology == "chain") begin
    if (!env.partials_sent[1].exists(0) || env.partials_sent[1][0] < 2)
      env.fail("engine 1 did not resend its partial of chunk 0");
    env.expect_counter2(0, replay_port, `KAY_CNT2_REPLAY_SENT, 1, 100, "replay_sent");
    if (!env.results_sent[1].exists(0) || env.results_sent[1][0] < 2)
      env.fail("the root sent the result of chunk 0 to engine 1 once");
  end else if (topology == "pair") begin
    tree_expect_flow(env);
  end
  for (int engine = 0; engine < env.engines; engine++) begin
    tree_group_counter(env, engine, `KAY_GCNT_COMPLETED, env.chunks, env.chunks, "completed");
    tree_group_counter(env, engine, `KAY_GCNT_ABORTED, 0, 0, "aborted");
  end
  tree_expect_records(env);
  tree_drain_all(env, 10000);
  tree_wait(env, 500);
  tree_expect_statuses(env);

  // LOAD clears the record
  tree_next_epoch(env);
  env.load_all();
  env.job_count = 0;
  tree_expect_records(env);
endtask

// A flat group whose last chunk is the only one without range. The record
// holds range after the other chunks; after the next LOAD only the last
// chunk runs, and the record stays clear.
task automatic tree_test_flat_range(tree_env env);
  int clean = env.chunks - 1;
  env.build_flat(24);
  env.groups[0].quota = env.chunks;
  for (int chunk = 0; chunk < env.chunks; chunk++)
    if (env.chunk_flags[chunk][FLAG_RANGE] != (chunk != clean) || !env.flag_mask[chunk][FLAG_RANGE])
      env.fail($sformatf("the generator's chunk %0d has range flag %0d", chunk, env.chunk_flags[chunk][FLAG_RANGE]));
  env.job_count = clean;
  env.start();
  tree_run_job(env, 40000);
  tree_wait(env, 1000);
  tree_expect_records(env);
  tree_drain_all(env, 8000);
  tree_wait(env, 500);
  tree_expect_statuses(env);

  tree_next_epoch(env);
  env.job_first = clean;
  env.job_count = 0;
  env.load_all();
  tree_expect_records(env);
  env.job_count = 1;
  env.start_members();
  env.wait_members(20000);
  tree_wait(env, 1000);
  tree_expect_records(env);
  tree_drain_all(env, 8000);
  tree_wait(env, 500);
  tree_expect_statuses(env);
endtask

// ----------------------------------------------------------------------------
// Stray and stale messages
// ----------------------------------------------------------------------------

// After a local abort of chunk 0 the parent model sends its result, which
// the leaf neither completed nor holds a slot for (decision row 4)
task automatic tree_test_result_unheld(tree_env env);
  int port;
  int protocol;
  int acks;
  bit all;
  longint start;
  env.build_single(17);
  env.groups[0].quota    = env.chunks;
  env.groups[0].retries  = 2;
  env.groups[0].ptimeout = 1500;
  env.parent.script[0]   = {PARENT_SILENT, PARENT_SILENT, PARENT_SILENT};
  foreach (env.members[index]) env.members[index].resend_on_abort = 0;
  port = env.groups[0].parent_port;
  env.start();
  env.load_all();
  env.start_members();

  start = cycle;
  do begin
    tree_wait(env, 50);
    all = 1;
    foreach (env.members[index]) all &= env.members[index].abort_nacks > 0;
  end while (!all && cycle - start < 20000);
  if (!all) env.fail("chunk 0 was not aborted locally");
  tree_wait(env, 200);

  env.hosts[0].counter(port, `KAY_RSN_PROTOCOL, protocol);
  env.hosts[0].counter2(port, `KAY_CNT2_ACK_SENT, acks);
  env.hosts[0].write(`KAY_REG_ERR_CLR, 1);
  env.drivers[0][port].push(env.parent.reply(`KAY_OP_RESULT, env.groups[0].base, 0));
  tree_wait(env, 400);
  env.expect_counter(0, port, `KAY_RSN_PROTOCOL, protocol + 1, protocol + 1, "protocol");
  env.expect_counter2(0, port, `KAY_CNT2_ACK_SENT, acks, acks, "ack_sent");
  tree_expect_error(env, 0, `KAY_RSN_PROTOCOL, port, env.groups[0].uplink_group,
                    env.groups[0].uplink_rank, env.groups[0].base);
  if (env.parent.acks[0] != 0) env.fail("the stray result of chunk 0 was acknowledged");
  foreach (env.members[index])
    if (env.members[index].results[0] != 0) env.fail("the stray result of chunk 0 reached a member");

  // the members' resend starts a new attempt, which the parent answers
  foreach (env.members[index]) env.members[index].send(0);
  env.wait_members(20000);
  tree_wait(env, 2000);
  if (env.parent.partials[0] != env.groups[0].retries + 2)
    env.fail($sformatf(
             "parent: %0d partials of chunk 0, expected %0d",
             env.parent.partials[0],
             env.groups[0].retries + 2
             ));
  if (env.parent.acks[0] != env.parent.results_sent[0])
    env.fail($sformatf(
             "parent: %0d acknowledgements of chunk 0 for %0d results",
             env.parent.acks[0],
             env.parent.results_sent[0]
             ));
  tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, 1, 1, "tree_error");
endtask

// A partial of leaf A and a result to leaf B are held in the switch while
// the tree is torn down and loaded with the next epoch. They reach the
// engines during the next job, which uses the same chunk numbers with other
// data (the second half of the generator's chunks).
task automatic tree_test_epoch_in_flight(tree_env env);
  tree_link_rule rule;
  int half = env.chunks / 2;
  int stale_chunk = half - 1;
  env.job_count = half;
  env.build_pair(20);
  void'(env.add_rule(1, `KAY_OP_CONTRIB, LINK_HOLD, stale_chunk));
  rule = env.add_rule(0, `KAY_OP_RESULT, LINK_HOLD, stale_chunk);
  rule.rank = 1;
  for (int engine = 0; engine <= 2; engine++) env.groups[engine].quota = half;
  env.start();
  tree_run_job(env, 60000);
  if (env.held.size() != 2)
    env.fail($sformatf("%0d packets held in the switch, expected 2", env.held.size()));
  tree_wait(env, 4000);
  tree_drain_all(env, 20000);

  // next job, on the same chunk numbers
  tree_next_epoch(env);
  env.job_first = half;
  for (int engine = 0; engine <= 2; engine++) env.groups[engine].base = 16'(-half);
  fork
    begin
      longint start = cycle;
      while (!env.partials_sent[2].exists(stale_chunk) && cycle - start < 20000)
        @(posedge env.clk_if.clk);
      env.release_held();
    end
  join_none
  tree_run_job(env, 60000);
  tree_wait(env, 4000);
  if (env.stale_delivered != 2)
    env.fail($sformatf("%0d old-epoch packets delivered, expected 2", env.stale_delivered));
  env.expect_counter(0, env.port_of(0, env.groups[1].uplink_rank), `KAY_RSN_UNKNOWN, 1, 1,
                     "unknown");
  env.expect_counter(2, env.groups[2].parent_port, `KAY_RSN_UNKNOWN, 1, 1, "unknown");
  tree_expect_flow(env);
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, half, half, "completed");
  tree_drain_all(env, 8000);
endtask

// ----------------------------------------------------------------------------
// Exact accumulation
// ----------------------------------------------------------------------------

// Completed, aborted and saturated chunks of the current job at every engine,
// each of which converts the root's one result
task automatic tree_exact_counts(tree_env env);
  int flagged = 0;
  for (int chunk = env.job_first; chunk < env.job_first + env.job_count; chunk++)
    flagged += env.saturated[chunk];
  for (int engine = 0; engine < env.engines; engine++) begin
    tree_group_counter(env, engine, `KAY_GCNT_COMPLETED, env.job_count, env.job_count, "completed");
    tree_group_counter(env, engine, `KAY_GCNT_ABORTED, 0, 0, "aborted");
    tree_group_counter(env, engine, `KAY_GCNT_SATURATED, flagged, flagged, "saturated");
  end
endtask

// Root, intermediate and leaf of an exact tree, one job per output format.
// Every job runs twice, with new member skews and link delays, so the
// arrival orders at each engine differ between the runs, and every partial,
// result and member code is compared bit for bit both times.
task automatic tree_test_exact_chain(tree_env env);
  env.build_chain(30);
  for (int engine = 0; engine < env.engines; engine++)
    env.groups[engine].quota = 2 * env.chunks / env.jobs;
  tree_set_ready(env, TREE_READY_RANDOM);
  env.start();
  for (int run = 0; run < 2 * env.jobs; run++) begin
    if (run > 0) begin
      tree_drain_all(env, 10000);
      tree_next_epoch(env);
    end
    env.set_job(run % env.jobs);
    env.link_delay = $urandom_range(60, 5);
    foreach (env.members[index]) env.members[index].skew = $urandom_range(400, 0);
    tree_run_job(env, 60000);
    tree_wait(env, 3000);
    tree_expect_flow(env);
    tree_exact_counts(env);
    tree_expect_records(env);
  end
  tree_drain_all(env, 10000);
endtask

// Leaf B (engine 2) is loaded with another output format than the root and
// leaf A. The root takes its partials, but leaf B drops every result and
// replay as format, so each of its chunks ends at its retry limit as a local
// abort, and the root frees each retained slot at its own retry limit. The
// root and leaf A complete every chunk. The next job loads leaf B with the
// root's format, and the whole tree completes.
task automatic tree_test_exact_format_mismatch(tree_env env);
  int retries = 2;
  int half = env.chunks / 2;
  int leaf_errors;
  int root_errors;
  bit [31:0] info;
  bit [31:0] captured_chunk;
  longint start;
  env.build_pair(31);
  if (env.groups[2].out_fmt == env.groups[0].out_fmt)
    env.fail("the generator gave leaf B the root's output format");
  env.job_count = half;
  for (int engine = 0; engine <= 2; engine++) begin
    env.groups[engine].quota   = 2 * half;
    env.groups[engine].retries = retries;
  end
  env.groups[0].timeout = 1000;
  for (int engine = 1; engine <= 2; engine++) env.groups[engine].ptimeout = 1500;
  foreach (env.members[index]) env.members[index].resend_on_abort = 0;
  env.start();
  env.load_all();
  env.start_members();

  start = cycle;
  do begin
    tree_wait(env, 500);
    env.hosts[2].group_counter(env.groups[2].gid, `KAY_GCNT_TREE_ERROR, leaf_errors);
    env.hosts[0].group_counter(env.groups[0].gid, `KAY_GCNT_TREE_ERROR, root_errors);
  end while ((leaf_errors < half || root_errors < half) && cycle - start < 40000);
  tree_wait(env, 4000);

  // every result and replay to leaf B dropped as format
  if (env.results_down[2] < half)
    env.fail($sformatf(
             "engine 2: %0d results from the root for %0d chunks", env.results_down[2], half));
  env.expect_counter(2, env.groups[2].parent_port, `KAY_RSN_FORMAT, env.results_down[2],
                     env.results_down[2], "format");
  env.expect_counter(2, env.groups[2].parent_port, `KAY_RSN_ACCEPTED, 0, 0, "accepted");
  env.expect_counter2(2, env.groups[2].parent_port, `KAY_CNT2_ACK_SENT, 0, 0, "ack_sent");
  tree_group_counter(env, 2, `KAY_GCNT_FAULT, env.results_down[2], env.results_down[2], "fault");
  env.hosts[2].read(`KAY_REG_ERR_INFO, info);
  env.hosts[2].read(`KAY_REG_ERR_CHUNK, captured_chunk);
  if (!info[7] || info[3:0] != `KAY_RSN_FORMAT || info[5:4] != 0 ||
      info[10:8] != env.groups[2].parent_port || info[23:16] != env.groups[2].gid ||
      info[31:24] != env.groups[2].uplink_rank || captured_chunk[15:0] >= half)
    env.fail($sformatf(
             "engine 2: ERR_INFO %08h ERR_CHUNK %0d, expected a format drop of a result on port %0d",
             info,
             captured_chunk[15:0],
             env.groups[2].parent_port
             ));

  // leaf B's chunks end as local aborts after retries + 1 partials
  for (int chunk = 0; chunk < half; chunk++)
    if (!env.partials_sent[2].exists(chunk) || env.partials_sent[2][chunk] != retries + 1)
      env.fail($sformatf(
               "engine 2: %0d partials of chunk %0d, expected %0d",
               env.partials_sent[2].exists(
                   chunk
               ) ? env.partials_sent[2][chunk] : 0,
               chunk,
               retries + 1
               ));
  tree_group_counter(env, 2, `KAY_GCNT_TREE_ERROR, half, half, "tree_error");
  tree_group_counter(env, 2, `KAY_GCNT_ABORTED, half, half, "aborted");
  tree_group_counter(env, 2, `KAY_GCNT_COMPLETED, 0, 0, "completed");
  tree_group_record(env, 2, 2, 1, "aborted");
  tree_group_record(env, 2, 3, 1, "tree_error");
  foreach (env.members[index]) begin
    tree_member member = env.members[index];
    if (member.engine == 2 && (member.abort_nacks != half || member.completed() != 0))
      env.fail($sformatf(
               "engine 2 rank %0d: %0d abort NACKs and %0d results, expected %0d and none",
               member.rank,
               member.abort_nacks,
               member.completed(),
               half
               ));
    if (member.engine != 2 && !member.finished())
      env.fail($sformatf("engine %0d rank %0d: a chunk did not end", member.engine, member.rank));
  end

  // the root and leaf A complete, and the root gives up on leaf B
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, half, half, "completed");
  tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, half, half, "tree_error");
  tree_group_counter(env, 1, `KAY_GCNT_COMPLETED, half, half, "completed");
  env.expect_counter2(1, env.groups[1].parent_port, `KAY_CNT2_ACK_SENT, half, half, "ack_sent");
  env.expect_counter(1, env.groups[1].parent_port, `KAY_RSN_FORMAT, 0, 0, "format");
  tree_drain_all(env, 20000);

  // next job with one output format everywhere
  tree_next_epoch(env);
  env.groups[2].out_fmt = env.groups[0].out_fmt;
  env.job_first = half;
  env.job_count = env.chunks - half;
  for (int engine = 0; engine <= 2; engine++) env.groups[engine].base = 16'(-half);
  foreach (env.members[index]) env.members[index].resend_on_abort = 1;
  tree_run_job(env, 60000);
  tree_wait(env, 4000);
  tree_expect_flow(env);
  tree_exact_counts(env);
  for (int engine = 0; engine <= 2; engine++)
    tree_group_counter(env, engine, `KAY_GCNT_TREE_ERROR, 0, 0, "tree_error");
  env.expect_counter(2, env.groups[2].parent_port, `KAY_RSN_FORMAT, 0, 0, "format");
  tree_drain_all(env, 10000);
endtask

// One exact leaf under the parent model. In the first part the parent's
// result of a chunk goes out at a set offset from the last member's
// contribution to the next chunk, one offset per chunk from 24 cycles before
// it to 24 after, so that the leaf writes a result from the parent while it
// completes a chunk of its own. In the second part the members send the
// other chunks at once and the parent answers every partial after 5 cycles.
// Every result is checked, and the group can only become free once every
// slot is freed.
task automatic tree_test_exact_leaf_results(tree_env env);
  int paced = 49;
  int port;
  tree_member first;
  tree_member last;
  env.build_single(32);
  first = env.member_at[0][0];
  last = env.member_at[0][1];
  port = env.groups[0].parent_port;
  env.groups[0].quota = env.slots;
  env.parent.test_answers = 1;
  env.job_count = paced;
  env.start();
  env.load_all();

  first.send(0);
  last.send(0);
  tree_wait_until(env, TREE_PARENT_PARTIALS, 0, 1, 5000, "the partial of chunk 0");
  for (int chunk = 1; chunk < paced; chunk++) begin
    automatic int offset = chunk - 25;
    automatic int held = chunk - 1;
    automatic string what = $sformatf("the partial of chunk %0d", chunk);
    first.send(chunk);
    tree_wait(env, 30);
    fork
      begin
        if (offset > 0) tree_wait(env, offset);
        env.drivers[0][port].push(env.parent.reply(`KAY_OP_RESULT, held, 0));
      end
      begin
        if (offset < 0) tree_wait(env, -offset);
        last.send(chunk);
      end
    join
    tree_wait_until(env, TREE_PARENT_PARTIALS, chunk, 1, 5000, what);
  end
  env.drivers[0][port].push(env.parent.reply(`KAY_OP_RESULT, paced - 1, 0));
  env.wait_members(20000);

  env.parent.test_answers = 0;
  env.parent.delay = 5;
  env.job_first = paced;
  env.job_count = env.chunks - paced;
  env.start_members();
  env.wait_members(40000);
  tree_wait(env, 2000);

  for (int chunk = 0; chunk < env.chunks; chunk++)
    if (env.parent.acks[chunk] != 1)
      env.fail($sformatf("parent: %0d acks of chunk %0d", env.parent.acks[chunk], chunk));
  env.job_first = 0;
  env.job_count = env.chunks;
  tree_exact_counts(env);
  env.hosts[0].teardown(env.groups[0].gid);
  env.hosts[0].wait_free(env.groups[0].gid, 10000);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------

task automatic kay_tree_run(string name, tree_env env);
  case (name)
    "flat": tree_test_flat(env);
    "pair": tree_test_pair(env, 0);
    "chain": tree_test_pair(env, 1);
    "saturation": tree_test_saturation(env);
    "abort_cross": tree_test_abort_cross(env);
    "errored_result": tree_test_errored_result(env);
    "parent_timeout": tree_test_parent_timeout(env);
    "dropped_ack": tree_test_dropped_ack(env);
    "teardown_leaf": tree_test_teardown(env, 1);
    "teardown_root": tree_test_teardown(env, 0);
    "quota2_errored": tree_test_quota2_errored(env);
    "link_held": tree_test_link_held(env);
    "reset_leaf": tree_test_reset(env, 1);
    "reset_root": tree_test_reset(env, 0);
    "busy": tree_test_parent(env, {PARENT_BUSY}, 2, 0);
    "resend_result": tree_test_parent(env, {PARENT_ABORT_THEN_RESULT}, 2, 0);
    "parent_drain": tree_test_parent(env, {PARENT_DRAIN}, 2, 1);
    "retry_limit": tree_test_parent(env, {PARENT_SILENT, PARENT_SILENT, PARENT_SILENT}, 4, 1);
    "parent_errored": tree_test_parent(env, {PARENT_RESULT_TUSER}, 2, 0);
    "ecc_partial": tree_test_ecc_partial(env);
    "ecc_retained": tree_test_ecc_retained(env);
    "operator": tree_test_operator(env);
    "reduce_mismatch": tree_test_reduce_mismatch(env);
    "result_unheld": tree_test_result_unheld(env);
    "epoch_in_flight": tree_test_epoch_in_flight(env);
    "range_chain": tree_test_range(env, "chain");
    "range_pair": tree_test_range(env, "pair");
    "range_parent": tree_test_range(env, "single");
    "range_flat": tree_test_flat_range(env);
    "exact_chain": tree_test_exact_chain(env);
    "exact_format_mismatch": tree_test_exact_format_mismatch(env);
    "exact_leaf_results": tree_test_exact_leaf_results(env);
    "held_uplink": tree_test_held_uplink(env);
    "cross": tree_test_cross(env);
    "cross_ecc": tree_test_cross(env, "ecc");
    "cross_bound": tree_test_cross(env, "bound");
    "cross_link_timeout": tree_test_cross(env, "link_timeout");
    "perf": tree_test_perf(env);
    default: begin
      bit found;
      tree_second_run(name, env, found);
      if (!found) env.fail($sformatf("no test named %s", name));
    end
  endcase
  env.finish();
endtask
