// ============================================================================
// kay_tb_tests_queues.svh
// Top-level tests of the egress queues
// ============================================================================

// ----------------------------------------------------------------------------
// Copy queue at its peak behind a held port
// ----------------------------------------------------------------------------

class kay_test_copy_peak extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  // Port 0 is held while chunks of a group with 16-row fp32 results and of a
  // group with one-row E4M3 results complete in turn, each group up to its
  // quota. After the release a narrow copy sits between two wide ones, so the
  // second wide copy is still being read when it reaches the head of the job
  // queue, and the three items behind it wait in the copy queue.
  virtual task body();
    kay_group_cfg wide = env.scenario.groups[0];
    kay_group_cfg narrow = env.scenario.groups[1];
    int held = wide.quota < narrow.quota ? wide.quota : narrow.quota;
    int period = plusarg("PERIOD", 200);
    longint start;

    if (held > wide.chunks) held = wide.chunks;
    if (held > narrow.chunks) held = narrow.chunks;
    env.load_all();
    env.sinks[0].mode = READY_HELD;

    start = now;
    for (int index = 0; index < held; index++) begin
      foreach (wide.ranks[slot])
        env.member(wide.gid, wide.ranks[slot]).plan(wide.chunk_at(index), start + 2 * index * period);
      foreach (narrow.ranks[slot])
        env.member(narrow.gid, narrow.ranks[slot]).plan(narrow.chunk_at(index), start + (2 * index + 1) * period);
    end
    cycles(2 * held * period + plusarg("HOLD", 2000));
    $display("copy peak: %0d results before port 0 was released", env.sb.results);

    env.sinks[0].mode = READY_OPEN;
    env.plan_all(20, held);
    finish_traffic(100000);
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_queues(string name, kay_env env);
  kay_test_copy_peak copy_peak;
  case (name)
    "copy_peak": begin
      copy_peak = new(env);
      return copy_peak;
    end
    default: return kay_test_create_work(name, env);
  endcase
endfunction
