// ============================================================================
// kay_tb_ingress.svh
// Ingress port driver shared by the members on one port
// ============================================================================

class kay_port_driver;
  int                 port;
  virtual kay_axis_if vif;
  kay_env             env;
  kay_request         requests[$];

  // Pacing: idle chance before a beat, idle cycles between packets, and the
  // number of chunks a member may have open before its next first send
  int                 beat_gap_permille;
  int                 packet_gap_max;
  int                 max_ahead;
  bit                 paused;

  // Fault copies after good packets, and faults in place of good packets of
  // faulty groups, in parts per thousand; the mask names the kinds to draw
  int                 inject_permille;
  int                 corrupt_permille;
  bit                 corrupt_every;
  int                 packets_corrupted;
  int                 fault_mask = INGRESS_FAULTS;
  int                 corrupt_mask = INGRESS_FAULTS;

  int                 epoch;
  int                 packets_sent;
  longint             last_activity;
  bit                 sending;

  function new(int port, virtual kay_axis_if vif, kay_env env);
    this.port = port;
    this.vif = vif;
    this.env = env;
  endfunction

  function void push(kay_request request);
    requests.push_back(request);
  endfunction

  // Drop queued sends of a chunk that is settled; extra copies still go
  function void cancel(kay_member member, int chunk);
    foreach (requests[index])
      if (requests[index].member == member && requests[index].chunk == chunk && !requests[index].extra)
        requests[index].cancelled = 1;
  endfunction

  function void flush();
    requests.delete();
    epoch++;
  endfunction

  function int queued();
    int total = 0;
    foreach (requests[index]) total += !requests[index].cancelled;
    return total;
  endfunction

  function kay_request pick();
    int index = 0;
    while (index < requests.size()) begin
      kay_request request = requests[index];
      if (request.cancelled) begin
        requests.delete(index);
        continue;
      end
      if (request.ready_time <= now &&
          (max_ahead == 0 || request.resend || request.extra ||
           request.member.outstanding < max_ahead || request.member.started.exists(
          request.member.cfg.index_of(request.chunk)))) begin
        requests.delete(index);
        return request;
      end
      index++;
    end
    return null;
  endfunction

  function kay_fault_e draw_fault(int mask);
    kay_fault_e kinds[$];
    for (int kind = FAULT_ERRORED; kind < FAULT_KINDS; kind++) if (mask[kind]) kinds.push_back(kay_fault_e'(kind));
    return kinds[$urandom_range(kinds.size() - 1, 0)];
  endfunction

  function kay_packet build(kay_request request);
    kay_packet packet;
    if (request.raw != null) begin
      packet = new();
      packet.beats = request.raw.beats;
      packet.keeps = request.raw.keeps;
      packet.users = request.raw.users;
      packet.port = port;
      packet.member = request.member;
      packet.fault = request.fault;
      return packet;
    end
    packet = env.scenario.contribution(request.member.cfg, request.member.rank, request.chunk);
    packet.port = port;
    packet.member = request.member;
    packet.fault_beat = request.fault_beat;
    if (!request.extra && request.fault == FAULT_NONE && (request.member.cfg.faulty || corrupt_every) &&
        corrupt_permille > 0 && $urandom_range(999, 0) < corrupt_permille) begin
      request.fault = draw_fault(corrupt_mask);
      packets_corrupted++;
    end
    if (request.fault != FAULT_NONE) request.fault = env.scenario.spoil(packet, request.member.cfg, request.fault, port);
    packet.fault = request.fault;
    return packet;
  endfunction

  function void idle();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Beats
  // --------------------------------------------------------------------------

  // Returns 0 when a reset cut the packet
  task automatic send(kay_packet packet, int start_epoch, output bit ok);
    int last = packet.beats.size() - 1;
    ok = 0;
    for (int index = 0; index <= last; index++) begin
      while (beat_gap_permille > 0 && $urandom_range(999, 0) < beat_gap_permille) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= packet.beats[index];
      vif.tkeep  <= packet.keeps[index];
      vif.tuser  <= packet.users[index];
      vif.tlast  <= index == last && !packet.drop_last;
      do begin
        @(posedge vif.clk);
        if (epoch != start_epoch || (index > 0 && !vif.rst_n)) begin
          idle();
          return;
        end
      end while (!(vif.tready && vif.rst_n));
      if (index == 0) packet.first_time = now;
      last_activity = now;
    end
    packet.last_time = now;
    ok = 1;
  endtask

  task run();
    kay_request request;
    kay_request second;
    kay_packet packet;
    kay_packet follower;
    bit ok;
    int start_epoch;
    idle();
    forever begin
      request = paused ? null : pick();
      if (request == null) begin
        idle();
        @(posedge vif.clk);
        continue;
      end

      start_epoch = epoch;
      packet = build(request);
      sending = 1;
      send(packet, start_epoch, ok);
      sending = 0;
      if (!ok) continue;
      request.member.sent(request);
      if (inject_permille > 0 && !request.extra && request.fault == FAULT_NONE &&
          $urandom_range(999, 0) < inject_permille)
        void'(request.member.queue(request.chunk, now, draw_fault(fault_mask), 0, 1));

      // A lost tlast merges the next packet into this one
      if (packet.drop_last) begin
        second = null;
        while (second == null && epoch == start_epoch) begin
          second = pick();
          if (second == null) begin
            vif.tvalid <= 1'b0;
            @(posedge vif.clk);
          end
        end
        if (second == null) continue;
        follower = build(second);
        send(follower, start_epoch, ok);
        if (!ok) continue;
        second.member.sent(second);
        foreach (follower.beats[index]) begin
          packet.beats.push_back(follower.beats[index]);
          packet.keeps.push_back(follower.keeps[index]);
          packet.users.push_back(follower.users[index]);
        end
        packet.last_time = follower.last_time;
      end

      packets_sent++;
      env.sb.on_ingress(packet);
      if (packet_gap_max > 0) begin
        idle();
        repeat ($urandom_range(packet_gap_max, 0)) @(posedge vif.clk);
      end
    end
  endtask
endclass
