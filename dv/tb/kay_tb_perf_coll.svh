// ============================================================================
// kay_tb_perf_coll.svh
// Reduce-scatter and all-gather measurements
// ============================================================================

// ----------------------------------------------------------------------------
// Result beats leaving the egress ports
// ----------------------------------------------------------------------------

class kay_result_meter;
  int     ports;
  longint beats;
  bit     in_packet[MAX_PORTS];
  bit     in_result[MAX_PORTS];

  function new(int ports);
    this.ports = ports;
  endfunction

  task run();
    forever begin
      @(posedge egress_ports[0].clk);
      for (int port = 0; port < ports; port++) begin
        virtual kay_axis_if vif = egress_ports[port];
        if (!vif.rst_n) begin
          in_packet[port] = 0;
        end else if (vif.tvalid && vif.tready) begin
          if (!in_packet[port]) in_result[port] = vif.tdata[3:0] == `KAY_OP_RESULT;
          if (in_result[port]) beats++;
          in_packet[port] = !vif.tlast;
        end
      end
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// Common checks of the collective scenarios
// ----------------------------------------------------------------------------

class kay_test_coll extends kay_test;
  function new(kay_env env);
    super.new(env);
  endfunction

  function int result_beats(kay_group_cfg cfg);
    return 1 + cfg.out_beats();
  endfunction

  // Ranks 0 to N - 1 on N different ports
  function bit one_per_port(kay_group_cfg cfg);
    bit [MAX_PORTS-1:0] used = '0;
    foreach (cfg.ranks[index]) begin
      if (cfg.ranks[index] != index || used[cfg.port_of[index]]) return 0;
      used[cfg.port_of[index]] = 1'b1;
    end
    return 1;
  endfunction

  function int ports_of(kay_group_cfg cfg);
    int total = 0;
    for (int port = 0; port < env.ports; port++) total += cfg.port_mask[port] != 0;
    return total;
  endfunction

  function int first_results(kay_group_cfg cfg, int chunk);
    int key = cfg.gid * 65536 + chunk;
    return env.sb.first_out.exists(key) ? env.sb.first_out[key].size() : 0;
  endfunction

  // Until the first result beat of a chunk has left on the given number of
  // ports
  task wait_results(kay_group_cfg cfg, int chunk, int ports, int limit);
    longint start = now;
    while (first_results(cfg, chunk) < ports) begin
      cycles(1);
      if (now - start > limit) begin
        env.fail($sformatf("group %0d chunk %0d: results on %0d of %0d ports after %0d cycles", cfg.gid, chunk,
                           first_results(cfg, chunk), ports, limit));
        return;
      end
    end
  endtask

  task sum_counter(int index, output int total);
    int value;
    total = 0;
    for (int port = 0; port < env.ports; port++) begin
      read_counter(port, index, value);
      total += value;
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// All-gather rate
// ----------------------------------------------------------------------------

// Each member sends the chunks it owns, paced by +PACING:
//   period  one chunk in every +PERIOD cycles at a random offset within it
//   gaps    random gaps whose mean keeps the same rate
//   flood   back to back, with at most +AHEAD chunks open per member
class kay_test_gather_rate extends kay_test_coll;
  function new(kay_env env);
    super.new(env);
  endfunction

  // A member waits for every chunk and sends those it owns
  function void plan_member(kay_member member, string pacing, int period, int beats, longint first);
    kay_group_cfg cfg = member.cfg;
    longint ready = first;
    int sent = 0;
    for (int index = 0; index < cfg.chunks; index++) begin
      int chunk = cfg.chunk_at(index);
      if (cfg.owner(chunk) != member.rank) begin
        member.plan(chunk, first);
      end else if (pacing == "period") begin
        member.plan(chunk, first + sent * period + $urandom_range(period - beats, 0));
        sent++;
      end else if (pacing == "gaps") begin
        member.plan(chunk, ready);
        ready += beats + $urandom_range(2 * (period - beats), 0);
      end else begin
        member.plan(chunk, first);
      end
    end
  endfunction

  virtual task body();
    kay_group_cfg cfg = env.scenario.groups[0];
    kay_result_meter meter = new(env.ports);
    string pacing;
    int period = plusarg("PERIOD", 136);
    int window = plusarg("WINDOW", 20000);
    int corrupt = plusarg("CORRUPT", 0);
    bit report_only = $test$plusargs("REPORT_ONLY");
    int beats = 1 + cfg.in_beats();
    int offered = 0;
    int corrupted = 0;
    int accepted;
    int busy;
    longint start;
    longint stop;
    longint delivered;
    longint owed;
    real ratio;

    if (!$value$plusargs("PACING=%s", pacing)) pacing = "period";
    if (env.scenario.groups.size() != 1 || !cfg.gather() || !one_per_port(cfg)) begin
      env.fail("all-gather rate: the scenario needs one all-gather group with ranks 0 to N - 1 on N ports");
      return;
    end
    if ((pacing != "period" && pacing != "gaps" && pacing != "flood") || period < beats) begin
      env.fail($sformatf("all-gather rate: pacing %s with a period of %0d cycles for %0d-beat packets", pacing,
                         period, beats));
      return;
    end

    // Dropped packets get no answer, so members resend on their own timer
    for (int port = 0; port < env.ports; port++) begin
      env.drivers[port].max_ahead = plusarg("AHEAD", 0);
      env.drivers[port].corrupt_permille = corrupt;
      env.drivers[port].corrupt_every = 1;
    end
    if (corrupt > 0) begin
      env.calm = 0;
      foreach (env.members[index]) env.members[index].resend_after = plusarg("RESEND", 1000);
    end

    env.load_all();
    fork
      meter.run();
    join_none
    start = now;
    foreach (env.members[index])
      plan_member(env.members[index], pacing, period, beats, start + $urandom_range(plusarg("SKEW", 400), 0));
    cycles(window);
    for (int port = 0; port < env.ports; port++) env.drivers[port].paused = 1;

    // Packets on the wires finish. Their results are counted when they leave
    // within the latency limit, and the accepted counters once every
    // decision is taken.
    while (env.ports_sending()) cycles(1);
    stop = now;
    for (int port = 0; port < env.ports; port++) begin
      offered += env.drivers[port].packets_sent;
      corrupted += env.drivers[port].packets_corrupted;
    end
    cycles(64);
    delivered = meter.beats;
    cycles(236);
    sum_counter(`KAY_RSN_ACCEPTED, accepted);
    sum_counter(`KAY_RSN_BUSY, busy);
    owed = longint'(accepted) * cfg.ranks.size() * result_beats(cfg);
    ratio = owed == 0 ? 0.0 : 100.0 * delivered / owed;

    $display("all-gather, %s pacing: %0d of %0d offered contributions accepted, %0d refused busy, %0d corrupted",
             pacing, accepted, offered, busy, corrupted);
    $display("all-gather, %s pacing: %0d of %0d offered result beats delivered in %0d cycles (%.2f%%), %s", pacing,
             delivered, owed, stop + 64 - start, ratio, report_only ? "reported without a target" : "target 97%");
    if (ratio < 97.0 && !report_only) env.fail($sformatf("all-gather target missed: %.2f%% delivered", ratio));

    for (int port = 0; port < env.ports; port++) env.drivers[port].paused = 0;
    finish_traffic(400000);
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Latency of reduce-scatter and all-gather chunks
// ----------------------------------------------------------------------------

// Each rank in turn sends a reduce-scatter chunk's final contribution, 200
// cycles after the others
class kay_test_coll_latency extends kay_test_coll;
  function new(kay_env env);
    super.new(env);
  endfunction

  task run_scatter(kay_group_cfg cfg, int index);
    int chunk = cfg.chunk_at(index);
    int last = cfg.ranks[index%cfg.ranks.size()];
    longint start = now + 2;
    foreach (cfg.ranks[slot])
      env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, cfg.ranks[slot] == last ? start + 200 : start);
    wait_results(cfg, chunk, 1, 5000);
    wait_group_chunk(cfg, chunk, 5000);
    cycles(30);
  endtask

  task run_gather(kay_group_cfg cfg, int index);
    int chunk = cfg.chunk_at(index);
    foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(chunk, now + 2);
    wait_results(cfg, chunk, ports_of(cfg), 5000);
    wait_group_chunk(cfg, chunk, 5000);
    cycles(30);
  endtask

  virtual task body();
    longint latency[2] = '{-1, -1};
    int samples[2] = '{0, 0};
    int groups[2] = '{0, 0};
    string names[2] = '{"lone final reduce-scatter contribution", "lone all-gather contribution"};

    env.load_all();
    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      int kind = cfg.gather();
      if (cfg.coll != `KAY_COLL_SCATTER && cfg.coll != `KAY_COLL_GATHER) begin
        env.fail($sformatf("collective latency: group %0d is an allreduce group", cfg.gid));
        continue;
      end
      env.sb.clear_latency();
      for (int index = 0; index < cfg.chunks; index++)
        if (kind == 0) run_scatter(cfg, index);
        else run_gather(cfg, index);
      $display("latency, %s to group %0d, input format %0d, output format %0d: max %0d cycles over %0d port samples",
               names[kind], cfg.gid, cfg.in_fmt, cfg.out_fmt, env.sb.latency_max, env.sb.latency_samples);
      if (env.sb.latency_max > latency[kind]) latency[kind] = env.sb.latency_max;
      samples[kind] += env.sb.latency_samples;
      groups[kind]++;
    end

    for (int kind = 0; kind < 2; kind++) begin
      if (groups[kind] == 0) continue;
      $display("latency, %s: max %0d cycles over %0d port samples, target 64", names[kind], latency[kind],
               samples[kind]);
      if (samples[kind] == 0) env.fail($sformatf("latency, %s: no sample", names[kind]));
      if (latency[kind] > 64) env.fail($sformatf("latency target missed: %0d cycles", latency[kind]));
    end
    if (groups[0] + groups[1] == 0) env.fail("collective latency: no reduce-scatter or all-gather group");
    env.drain();
    env.check_end();
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_perf_coll(string name, kay_env env);
  kay_test_gather_rate gather_rate;
  kay_test_coll_latency coll_latency;
  case (name)
    "gather_rate": begin
      gather_rate = new(env);
      return gather_rate;
    end
    "coll_latency": begin
      coll_latency = new(env);
      return coll_latency;
    end
    default: return kay_test_create_links(name, env);
  endcase
endfunction
