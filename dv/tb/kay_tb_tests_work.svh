// ============================================================================
// kay_tb_tests_work.svh
// Top-level tests of the work queues
// ============================================================================

// ----------------------------------------------------------------------------
// Work queue one short of every slot
// ----------------------------------------------------------------------------

class kay_test_work_queue extends kay_test_stats;
  localparam int JOBS = 4;
  localparam int CREDITS = 8;

  function new(kay_env env);
    super.new(env);
  endfunction

  // With the work register holding a slot, the fetch register takes a second
  // one, so the queue can only hold SLOTS - 1 while the work register holds
  // an all-chunks busy NACK. The steps below place that NACK behind a full
  // egress job queue before any further slot reaches port 0.
  virtual task body();
    kay_group_cfg cfg = env.scenario.groups[0];
    kay_member held = member_on(cfg, 0);
    int first = JOBS;
    int refused = JOBS + env.slots;
    int settle = plusarg("SETTLE", 1000);
    int nacks_seen;

    if (held == null || cfg.quota < env.slots || cfg.chunks < refused + CREDITS + 1) begin
      env.fail("work queue: the scenario needs a member on port 0, a quota of every slot and more chunks");
      return;
    end
    env.calm = 0;
    env.load_all();
    env.sinks[0].mode = READY_HELD;

    // Egress job queue of port 0 full
    for (int index = 0; index < first; index++)
      foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(index), now);
    cycles(settle);

    // Every slot allocated, the member on port 0 missing
    for (int index = first; index < refused; index++)
      foreach (cfg.ranks[slot])
        if (env.member(cfg.gid, cfg.ranks[slot]) != held)
          env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(index), now);
    cycles(settle);

    // Refusals past the credits mark the group on port 0
    for (int index = refused; index < refused + CREDITS + 1; index++) held.plan(cfg.chunk_at(index), now);
    cycles(settle);

    // Every slot completes behind the held port
    for (int index = first; index < refused; index++) held.plan(cfg.chunk_at(index), now);
    cycles(plusarg("HOLD", 2000));
    $display("work queue: %0d results before port 0 was released", env.sb.results);

    // The all-chunks busy NACK leaves between the results taken before the
    // mark and those queued behind it
    env.sinks[0].mode = READY_OPEN;
    env.plan_all(20);
    for (int wait_cycles = 0; !env.sb.all_chunk_times.exists(cfg.gid) && wait_cycles < 2000; wait_cycles++) cycles(1);
    nacks_seen = env.sb.all_chunk_times.exists(cfg.gid) ? env.sb.all_chunk_times[cfg.gid].size() : 0;
    if (nacks_seen == 0) env.fail("work queue: no all-chunks busy NACK within 2000 cycles of the release");
    else if (held.results_seen != JOBS)
      env.fail($sformatf("work queue: all-chunks busy NACK after %0d results on port 0, expected %0d",
                         held.results_seen, JOBS));
    $display("work queue: all-chunks busy NACK on port 0 after %0d results", held.results_seen);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_work(string name, kay_env env);
  kay_test_work_queue work_queue;
  case (name)
    "work_queue": begin
      work_queue = new(env);
      return work_queue;
    end
    default: return kay_test_create_collectives(name, env);
  endcase
endfunction
