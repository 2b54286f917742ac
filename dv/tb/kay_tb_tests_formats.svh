// ============================================================================
// kay_tb_tests_formats.svh
// Top-level tests of the 16-bit and MX input formats
// ============================================================================

// ----------------------------------------------------------------------------
// Ingress faults of 16-bit and MX packets on every port
// ----------------------------------------------------------------------------

class kay_test_format_faults extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  // A good contribution of the member, changed by the caller
  function kay_packet good_packet(kay_member member, int chunk);
    kay_packet packet = env.scenario.contribution(member.cfg, member.rank, chunk);
    packet.chunk = chunk;
    return packet;
  endfunction

  task send_raw(kay_member member, kay_packet packet, kay_fault_e fault);
    kay_request request = new();
    request.member = member;
    request.chunk = packet.chunk;
    request.raw = packet;
    request.fault = fault;
    request.ready_time = now;
    request.extra = 1;
    member.driver.push(request);
    wait_sent();
    cycles(40);
  endtask

  task send_fault(kay_member member, int chunk, kay_fault_e fault);
    void'(member.queue(chunk, now, fault, 0, 1));
    wait_sent();
    cycles(40);
  endtask

  virtual task body();
    int prior[MAX_PORTS][COUNTERS];
    int changes[COUNTERS];
    int sent = 0;
    env.calm = 0;
    env.load_all();

    foreach (env.scenario.groups[group_index]) begin
      kay_group_cfg cfg = env.scenario.groups[group_index];
      int chunk = cfg.chunk_at(0);
      int last = cfg.in_beats();
      int tail = cfg.in_tail();
      int marked[3] = '{0, (last + 1) / 2, last};
      for (int port = 0; port < env.ports; port++) begin
        kay_member member = member_on(cfg, port);
        kay_packet packet;
        if (member == null) continue;
        read_ports(prior);

        // tuser on the header, a middle and the last beat
        foreach (changes[index]) changes[index] = 0;
        foreach (marked[index]) begin
          packet = good_packet(member, chunk);
          packet.users[marked[index]] = 1'b1;
          send_raw(member, packet, FAULT_ERRORED);
          changes[`KAY_RSN_ERRORED]++;
        end

        // One payload beat short, one long
        send_fault(member, chunk, FAULT_LENGTH_SHORT);
        send_fault(member, chunk, FAULT_LENGTH_EXTRA);
        changes[`KAY_RSN_LENGTH] = 2;

        // Last-beat tkeep one byte short, one byte long or a byte missing
        packet = good_packet(member, chunk);
        packet.keeps[last] = low_mask(tail - 1);
        send_raw(member, packet, FAULT_KEEP_LAST);
        send_fault(member, chunk, FAULT_KEEP_LAST);
        changes[`KAY_RSN_KEEP] = 2;

        // An MX scale byte without tkeep, at a random block and at the last
        if (is_mx(cfg.in_fmt)) begin
          send_fault(member, chunk, FAULT_KEEP_SCALE);
          packet = good_packet(member, chunk);
          packet.keeps[0] = low_mask(16 + scale_bytes(cfg.in_fmt, cfg.count) - 1);
          send_raw(member, packet, FAULT_KEEP_SCALE);
          changes[`KAY_RSN_KEEP] += 2;
        end

        // The other format of the same element size
        send_fault(member, chunk, FAULT_FORMAT);
        changes[`KAY_RSN_FORMAT] = 1;

        for (int index = `KAY_RSN_ERRORED; index <= `KAY_RSN_FORMAT; index++) begin
          expect_port_change($sformatf("format %0d faults", cfg.in_fmt), port, prior, index, changes[index]);
          sent += changes[index];
        end
      end
    end
    $display("format faults: %0d faulty 16-bit and MX packets sent", sent);

    // Every chunk then runs, some with short MX headers
    env.scenario.short_header_permille = plusarg("SHORT_HEADER", 300);
    env.plan_all(plusarg("SKEW", 100));
    finish_traffic(100000);
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Packet buffer of port 0 full of 33-beat packets
// ----------------------------------------------------------------------------

class kay_test_buffer_wide extends kay_test_stats;
  bit     watching;
  int     stalled[MAX_PORTS];
  int     longest[MAX_PORTS];
  int     beats_taken[MAX_PORTS];

  function new(kay_env env);
    super.new(env);
  endfunction

  // Cycles with a beat offered and not taken, and beats taken, per port
  task watch();
    int run[MAX_PORTS];
    for (int port = 0; port < MAX_PORTS; port++) begin
      stalled[port] = 0;
      longest[port] = 0;
      beats_taken[port] = 0;
      run[port] = 0;
    end
    while (watching) begin
      cycles(1);
      for (int port = 0; port < env.ports; port++) begin
        virtual kay_axis_if vif = ingress_ports[port];
        if (vif.tvalid && !vif.tready) begin
          stalled[port]++;
          run[port]++;
          if (run[port] > longest[port]) longest[port] = run[port];
        end else begin
          run[port] = 0;
        end
        if (vif.tvalid && vif.tready) beats_taken[port]++;
      end
    end
  endtask

  // Every member of the 16-bit groups of port 0 sends each chunk back to back
  // while port 0's egress is held, so that packets pile up behind the
  // decisions and results of that port
  virtual task body();
    int hold = plusarg("HOLD", 3000);
    int beats_sent = 0;
    env.load_all();
    env.sinks[0].mode = READY_HELD;
    watching = 1;
    fork
      watch();
    join_none
    env.plan_all(0);
    cycles(hold);
    env.sinks[0].mode = READY_OPEN;
    finish_traffic(200000);
    watching = 0;
    cycles(2);

    for (int port = 0; port < env.ports; port++)
      $display("buffer: port %0d took %0d beats, tready low under a beat for %0d cycles, longest %0d", port,
               beats_taken[port], stalled[port], longest[port]);
    foreach (env.scenario.groups[index]) begin
      kay_group_cfg cfg = env.scenario.groups[index];
      if (cfg.port_mask[0] != 0) beats_sent += cfg.ranks.size() * cfg.chunks * (cfg.in_beats() + 1);
    end
    if (beats_taken[0] < beats_sent)
      env.fail($sformatf("port 0 took %0d beats, fewer than the %0d of the first sends", beats_taken[0], beats_sent));
    if (plusarg("EXPECT_STALL", 0) > 0 && stalled[0] == 0)
      env.fail("tready of port 0 never fell under a 33-beat packet");
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_formats(string name, kay_env env);
  kay_test_format_faults format_faults;
  kay_test_buffer_wide buffer_wide;
  case (name)
    "format_faults": begin
      format_faults = new(env);
      return format_faults;
    end
    "buffer_wide": begin
      buffer_wide = new(env);
      return buffer_wide;
    end
    default: return kay_test_create_stats(name, env);
  endcase
endfunction
