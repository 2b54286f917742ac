// ============================================================================
// kay_tb_scoreboard.svh
// Checks every packet that leaves the engine
// ============================================================================

class kay_scoreboard;
  kay_env      env;
  kay_scenario scenario;
  kay_model    model;

  int          injected[MAX_PORTS][FAULT_KINDS];
  int          results;
  int          wrong_results;
  int          nacks[8];
  int          all_chunk_nacks;

  // Latency from the last beat of a chunk's final contribution to the first
  // result beat on each member port
  longint      final_in[int];
  longint      first_out[int][int];
  longint      latency_max;
  longint      latency_sum;
  int          latency_samples;
  bit          latency_on = 1;

  // Last beats of the good copies of each chunk, and packets right after reset
  longint      arrivals[int][$];
  bit          watch_first;
  kay_packet   first_packets[$];

  // Completions per group with their cycles, for goodput
  int          completed[int];
  longint      completion_times[int][$];

  // Status packets, all-chunks NACKs by group, and results of copies that
  // carried an uncorrectable error
  int          statuses;
  int          status_saturated;
  int          status_aborted;
  int          status_clean;
  longint      status_times[int];
  longint      all_chunk_times[int][$];
  int          ecc_packets[int];
  int          ecc_flagged_packets[int];
  int          ecc_ports[int][int];

  kay_cover_events    cover_events;
  kay_cover_results   cover_results;
  kay_cover_nacks     cover_nacks;
  kay_cover_counters  cover_counters;
  kay_cover_drops     cover_drops;
  kay_cover_reset     cover_reset;
  kay_cover_operators cover_operators;
  kay_cover_zeros     cover_zeros;
  kay_cover_nan       cover_nan;
  kay_cover_formats   cover_formats;
  kay_cover_range     cover_range;
  kay_cover_collectives cover_collectives;
  kay_cover_owner     cover_owner;
  kay_cover_wrap      cover_wrap;
  kay_cover_scatter_ports cover_scatter_ports;
  kay_cover_refusals  cover_refusals;
  kay_cover_mismatch  cover_mismatch;

  // Arrival order of a chunk's members where the test sets it (0 ascending
  // rank, 1 descending), for the signed-zero points
  int          member_order[int];

  bit          trace = $test$plusargs("TRACE");

  function new(kay_env env);
    cover_events = new();
    cover_results = new();
    cover_nacks = new();
    cover_counters = new();
    cover_drops = new();
    cover_reset = new();
    cover_operators = new();
    cover_zeros = new();
    cover_nan = new();
    cover_formats = new();
    cover_range = new();
    cover_collectives = new();
    cover_owner = new();
    cover_wrap = new();
    cover_scatter_ports = new();
    cover_refusals = new();
    cover_mismatch = new();
    this.env = env;
    this.scenario = env.scenario;
    this.model = env.model;
  endfunction

  function void reset();
    for (int port = 0; port < MAX_PORTS; port++)
      for (int kind = 0; kind < FAULT_KINDS; kind++) injected[port][kind] = 0;
    final_in.delete();
    first_out.delete();
    arrivals.delete();
    completed.delete();
    completion_times.delete();
    status_times.delete();
    all_chunk_times.delete();
  endfunction

  // A packet of a copy with an uncorrectable error: tuser on its last beat,
  // and the flag on every packet but possibly the port's first of the chunk
  function bit ecc_check(kay_packet packet, bit ecc);
    int key = packet.group() * 65536 + packet.chunk_field();
    bit user = packet.users[packet.users.size()-1];
    if (!ecc && !user) begin
      if (ecc_packets.exists(key) && ecc_ports[key].exists(packet.port))
        env.fail({"packet without tuser after an errored one of the same copy: ", packet.describe()});
      return 0;
    end
    if (!user) env.fail({"result with ecc_error but no tuser on its last beat: ", packet.describe()});
    if (!ecc && ecc_ports.exists(key) && ecc_ports[key].exists(packet.port))
      env.fail({"second packet of an errored copy without the ecc_error flag: ", packet.describe()});
    ecc_packets[key] = (ecc_packets.exists(key) ? ecc_packets[key] : 0) + 1;
    if (ecc) ecc_flagged_packets[key] = (ecc_flagged_packets.exists(key) ? ecc_flagged_packets[key] : 0) + 1;
    ecc_ports[key][packet.port] = 1;
    model.ecc_found(packet.group());
    return 1;
  endfunction

  function void clear_latency();
    latency_max = 0;
    latency_sum = 0;
    latency_samples = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------

  function void on_ingress(kay_packet packet);
    int reason = model.ingress(packet.port, packet.beats, packet.keeps, packet.users, packet.last_time);
    int wanted = fault_reason(packet.fault);
    int key;

    injected[packet.port][packet.fault]++;
    if (trace) $display("[%0d] ingress judged %0d: %s", now, reason, packet.describe());
    if (watch_first) first_packets.push_back(packet);
    if (wanted >= 0 && reason != wanted && !(reason == -1 && wanted >= `KAY_RSN_UNKNOWN))
      env.fail($sformatf("testbench fault %s judged %0d by the model: %s", packet.fault.name(), reason,
                         packet.describe()));
    if (wanted < 0 && reason > 0 && reason != `KAY_RSN_UNKNOWN)
      env.fail($sformatf("testbench packet with fault %s judged %s by the model: %s", packet.fault.name(),
                         counter_name(reason), packet.describe()));
    if (reason == `KAY_RSN_RANK && group_coll(packet.group()) != `KAY_COLL_ALLREDUCE)
      cover_collectives.sample(collective_point(group_coll(packet.group()), COVER_COLL_RANK_DROP));
    if (reason == `KAY_RSN_FORMAT && packet.coll() != group_coll(packet.group()))
      cover_mismatch.sample(group_coll(packet.group()));

    if (reason == 0 && packet.fault == FAULT_NONE) begin
      key = packet.group() * 65536 + packet.chunk_field();
      if (!completed_chunk(key)) final_in[key] = packet.last_time;
      arrivals[key].push_back(packet.last_time);
    end
  endfunction

  // Every member's last beat in one cycle
  function bit same_arrival(int key);
    longint times[$];
    if (!arrivals.exists(key) || arrivals[key].size() < 2) return 0;
    times = arrivals[key];
    foreach (times[index]) if (times[index] != times[0]) return 0;
    return 1;
  endfunction

  function bit completed_chunk(int key);
    return first_out.exists(key);
  endfunction

  // --------------------------------------------------------------------------
  // Egress
  // --------------------------------------------------------------------------

  function void on_egress(kay_packet packet);
    int lanes = scenario.lanes;
    bit [MAX_DATA_W-1:0] upper = packet.beats[0];
    upper[127:0] = '0;

    if (packet.beats[0][127:80] != 0) env.fail({"reserved header bits set: ", packet.describe()});
    if (packet.coll() != group_coll(packet.group()))
      env.fail($sformatf("coll %0d, group loaded with collective %0d: %s", packet.coll(), group_coll(packet.group()),
                         packet.describe()));
    if (packet.epoch() != group_epoch(packet.group()))
      env.fail($sformatf("epoch %0d, group loaded with %0d: %s", packet.epoch(), group_epoch(packet.group()),
                         packet.describe()));
    if (packet.reduce() != group_reduce(packet.group()))
      env.fail($sformatf("reduce %0d, group loaded with operator %0d: %s", packet.reduce(),
                         group_reduce(packet.group()), packet.describe()));
    if (packet.out_format() != (packet.opcode() == `KAY_OP_RESULT ? group_out_fmt(packet.group()) : 0))
      env.fail($sformatf("out_fmt %0d, group loaded with output format %0d: %s", packet.out_format(),
                         group_out_fmt(packet.group()), packet.describe()));
    if (upper != 0) env.fail({"header beat not zero above bit 127: ", packet.describe()});
    if (packet.keeps[0] != low_mask(lanes)) env.fail({"header beat tkeep not all set: ", packet.describe()});

    case (packet.opcode())
      `KAY_OP_RESULT: on_result(packet);
      `KAY_OP_NACK_BUSY, `KAY_OP_NACK_ABORT, `KAY_OP_NACK_DRAIN: on_nack(packet);
      `KAY_OP_STATUS: on_status(packet);
      default: env.fail({"egress packet with an unexpected opcode: ", packet.describe()});
    endcase
  endfunction

  function int group_epoch(int group);
    kay_model_context ctx = model.groups[group].ctx;
    return ctx == null ? 0 : ctx.epoch;
  endfunction

  function int group_reduce(int group);
    kay_model_context ctx = model.groups[group].ctx;
    return ctx == null ? 0 : ctx.reduce;
  endfunction

  function int group_coll(int group);
    kay_model_context ctx = model.groups[group].ctx;
    return ctx == null ? 0 : ctx.coll;
  endfunction

  function int group_out_fmt(int group);
    kay_model_context ctx = model.groups[group].ctx;
    return ctx == null ? 0 : ctx.out_fmt;
  endfunction

  function void on_status(kay_packet packet);
    bit [7:0] flags = packet.flags();
    statuses++;
    if (flags[`KAY_FLAG_SATURATED]) status_saturated++;
    if (flags[`KAY_FLAG_ABORTED]) status_aborted++;
    if (flags == 0) status_clean++;
    if (packet.beats.size() != 1 || packet.format() != 0 || packet.count() != 0 || (flags & ~8'h3B) != 0)
      env.fail({"malformed status packet: ", packet.describe()});
    foreach (packet.users[index]) if (packet.users[index]) env.fail({"status packet with tuser: ", packet.describe()});
    model.status(packet.port, packet.group(), packet.chunk_field(), packet.rank(), packet.flags());
    status_times[packet.group()*256+packet.rank()] = now;

    // The group is gone, so nothing of it is awaited any more
    if (env.member_of.exists(packet.group() * 256 + packet.rank()))
      env.member_of[packet.group()*256+packet.rank()].abandon_all();
  endfunction

  function void on_nack(kay_packet packet);
    int group = packet.group();
    int chunk = packet.chunk_field();
    int rank = packet.rank();
    kay_member member;

    bit all_chunks = packet.opcode() == `KAY_OP_NACK_BUSY && packet.flags() == FLAG_ALL_CHUNKS;

    nacks[packet.opcode()]++;
    case (packet.opcode())
      `KAY_OP_NACK_BUSY: cover_nacks.sample(all_chunks ? COVER_NACK_ALL_CHUNKS : COVER_NACK_BUSY);
      `KAY_OP_NACK_ABORT: cover_nacks.sample(COVER_NACK_ABORT);
      default: cover_nacks.sample(COVER_NACK_DRAINING);
    endcase
    sample_collective_nack(packet, all_chunks);
    if (all_chunks) all_chunk_nacks++;
    if (packet.beats.size() != 1 || packet.format() != 0 || packet.count() != 0 ||
        (packet.flags() != 0 && !all_chunks))
      env.fail({"malformed NACK: ", packet.describe()});
    foreach (packet.users[index]) if (packet.users[index]) env.fail({"NACK with tuser: ", packet.describe()});

    if (all_chunks) model.busy_all(packet.port, group, chunk, rank);
    else if (packet.opcode() == `KAY_OP_NACK_ABORT) model.abort(packet.port, group, chunk, rank);
    else model.nack(packet.port, packet.opcode(), group, chunk, rank);

    if (!env.member_of.exists(group * 256 + rank)) begin
      env.fail({"NACK for no member of the test: ", packet.describe()});
      return;
    end
    member = env.member_of[group*256+rank];
    case (packet.opcode())
      `KAY_OP_NACK_BUSY:
      if (all_chunks) begin
        int resent = member.on_busy_all();
        model.repeats[packet.port] += resent;
        model.group_repeats[group] += resent;
        all_chunk_times[group].push_back(now);
      end
      else member.on_busy(chunk);
      // The good copy of an all-gather chunk may already be accepted when a
      // faulted copy is answered, so the resend may be late
      `KAY_OP_NACK_ABORT:
      if (member.on_abort(chunk) && member.cfg.gather()) begin
        model.repeats[packet.port]++;
        model.group_repeats[group]++;
      end
      default: member.on_draining(chunk);
    endcase
  endfunction

  function void on_result(kay_packet packet);
    int group = packet.group();
    int chunk = packet.chunk_field();
    int rank = packet.rank();
    int key = group * 65536 + chunk;
    kay_group_cfg cfg;
    int out_beats;
    int flag;
    int range_flag;
    bit out_of_range;
    bit ecc;
    bit wrong;
    bit tainted;

    results++;
    if (!scenario.by_id.exists(group) || !env.member_of.exists(group * 256 + rank)) begin
      env.fail({"result for no member of the test: ", packet.describe()});
      return;
    end
    cfg = scenario.by_id[group];
    ecc = packet.flags() >> 1 & 1;
    out_of_range = packet.flags() >> `KAY_FLAG_RANGE & 1;
    model.result(packet.port, group, chunk, rank, packet.first_time, ecc, packet.flags() & 1, out_of_range);
    if (env.ecc_expected) tainted = ecc_check(packet, ecc);

    // Header and shape
    out_beats = cfg.out_beats();
    if (packet.format() != cfg.out_fmt || packet.count() != cfg.count || (packet.flags() & ~8'h23) != 0 ||
        packet.beats.size() != out_beats + 1) begin
      env.fail($sformatf("result header or length wrong, expected format %0d count %0d and %0d beats: %s",
                         cfg.out_fmt, cfg.count, out_beats + 1, packet.describe()));
      wrong = 1;
    end
    flag = cfg.sat_flag[cfg.expect_key(chunk)];
    if (flag != 2 && (packet.flags() & 1) != flag) begin
      env.fail($sformatf("saturated flag %0d, expected %0d: %s", packet.flags() & 1, flag, packet.describe()));
      wrong = 1;
    end
    range_flag = cfg.range_flag.exists(cfg.expect_key(chunk)) ? cfg.range_flag[cfg.expect_key(chunk)] : 0;
    if (range_flag != 2 && out_of_range != range_flag) begin
      env.fail($sformatf("range flag %0d, expected %0d: %s", out_of_range, range_flag, packet.describe()));
      wrong = 1;
    end
    if (ecc && !env.ecc_expected)
      env.fail({"result with ecc_error in a run without injected errors: ", packet.describe()});
    foreach (packet.users[index])
      if (packet.users[index] && !(env.ecc_expected && index == packet.users.size() - 1))
        env.fail({"result with tuser on a beat: ", packet.describe()});
    if (!wrong && !tainted && !payload_matches(packet, cfg, chunk)) wrong = 1;
    if (wrong) wrong_results++;
    cover_results.sample(cfg.in_fmt, cfg.out_fmt, cfg.sat, packet.flags() & 1);
    cover_formats.sample(cfg.in_fmt, cfg.out_fmt, cfg.sat);
    if (out_of_range) cover_range.sample(cfg.in_fmt, cfg.reduce);
    if (!first_out.exists(key)) sample_operands(cfg, chunk, key);
    if (model.groups[group].teardown_time >= 0) cover_events.sample(COVER_TEARDOWN_INFLIGHT);
    if (model.chunks.exists(key) && model.chunks[key].abort_rounds() > 0) cover_events.sample(COVER_ABORT_RESEND);

    env.member_of[group*256+rank].on_result(chunk);
    if (cfg.coll != `KAY_COLL_ALLREDUCE && !first_out.exists(key)) sample_collective_result(packet, cfg);
    if (cfg.coll == `KAY_COLL_SCATTER && rank == cfg.owner(chunk))
      foreach (cfg.ranks[index])
        if (cfg.ranks[index] != rank) env.member_of[group*256+cfg.ranks[index]].on_owner_result(chunk);

    // Completion and latency
    if (!first_out.exists(key)) begin
      completed[group] = (completed.exists(group) ? completed[group] : 0) + 1;
      completion_times[group].push_back(now);
    end
    if (!first_out.exists(key) || !first_out[key].exists(packet.port)) begin
      first_out[key][packet.port] = packet.first_time;
      if (latency_on && final_in.exists(key)) begin
        longint latency = packet.first_time - final_in[key];
        if (latency > latency_max) latency_max = latency;
        latency_sum += latency;
        latency_samples++;
      end
    end
  endfunction

  // Once per completed chunk, from the generator's marks of its entry
  function void sample_operands(kay_group_cfg cfg, int chunk, int key);
    int marks = cfg.marks.exists(cfg.expect_key(chunk)) ? cfg.marks[cfg.expect_key(chunk)] : 0;
    int pairs;
    cover_operators.sample(cfg.reduce, cfg.in_fmt);
    if (marks & MARK_NAN) cover_nan.sample(cfg.reduce);
    if (!(cfg.reduce inside {`KAY_REDUCE_MIN, `KAY_REDUCE_MAX}) || !member_order.exists(key)) return;
    pairs = marks >> (4 * member_order[key]);
    if (pairs & MARK_PLUS_MINUS) cover_zeros.sample(cfg.reduce, COVER_ZEROS_PLUS_MINUS);
    if (pairs & MARK_MINUS_PLUS) cover_zeros.sample(cfg.reduce, COVER_ZEROS_MINUS_PLUS);
  endfunction

  // --------------------------------------------------------------------------
  // Collective cover points
  // --------------------------------------------------------------------------

  // Once per completed chunk of a reduce-scatter or all-gather group
  function void sample_collective_result(kay_packet packet, kay_group_cfg cfg);
    int chunk = packet.chunk_field();
    cover_collectives.sample(collective_point(cfg.coll, COVER_COLL_RESULT));
    cover_owner.sample(cfg.coll, cfg.ranks.size());
    if (cfg.coll == `KAY_COLL_SCATTER) cover_scatter_ports.sample(packet.port);

    // Chunk 0 after 65,535 in the same run of chunks
    if (chunk == 0 && cfg.index_of(0) > 0 && cfg.index_of(0) < cfg.chunks) cover_wrap.sample(cfg.coll, cfg.ranks.size());
  endfunction

  // Abort NACKs of reduce-scatter chunks, fault answers of all-gather chunks,
  // and all-chunks busy NACKs that stand in for fault answers
  function void sample_collective_nack(kay_packet packet, bit all_chunks);
    int coll = group_coll(packet.group());
    if (coll == `KAY_COLL_ALLREDUCE) return;
    case (packet.opcode())
      `KAY_OP_NACK_BUSY: begin
        cover_collectives.sample(collective_point(coll, COVER_COLL_BUSY));
        if (all_chunks && coll == `KAY_COLL_GATHER && model.answers_waiting(packet.port, packet.group()) > 0)
          cover_collectives.sample(collective_point(coll, COVER_COLL_NO_CREDIT));
      end
      `KAY_OP_NACK_ABORT:
      cover_collectives.sample(collective_point(coll, coll == `KAY_COLL_GATHER ? COVER_COLL_FAULT_ANSWER :
                                                COVER_COLL_ABORT));
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Payload
  // --------------------------------------------------------------------------

  function longint order_key(bit [31:0] code, int bytes);
    int width = 8 * bytes;
    bit sign = code[width-1];
    longint magnitude = code & ((64'd1 << (width - 1)) - 1);
    return sign ? -(magnitude + 1) : magnitude;
  endfunction

  function bit payload_matches(kay_packet packet, kay_group_cfg cfg, int chunk);
    int lanes = scenario.lanes;
    int bytes = format_bytes(cfg.out_fmt);
    int out_beats = cfg.out_beats();
    int tail = cfg.count * bytes - (out_beats - 1) * lanes;
    int reported = 0;
    bit good = 1;

    for (int beat = 0; beat < out_beats; beat++) begin
      int used = beat == out_beats - 1 ? tail : lanes;
      bit [MAX_DATA_W-1:0] seen = packet.beats[beat+1];
      bit [MAX_DATA_W-1:0] low = scenario.expect_low[scenario.expect_index(cfg, chunk, beat)];
      bit [MAX_DATA_W-1:0] high = scenario.expect_high[scenario.expect_index(cfg, chunk, beat)];
      bit [MAX_DATA_W-1:0] mask = '0;
      for (int bit_index = 0; bit_index < used * 8; bit_index++) mask[bit_index] = 1'b1;

      if (packet.keeps[beat+1] != low_mask(used)) begin
        env.fail($sformatf("result beat %0d tkeep %0h, expected %0d bytes: %s", beat, packet.keeps[beat+1], used,
                           packet.describe()));
        good = 0;
      end
      if ((seen & mask) == (low & mask)) continue;

      // Outside the exact value: each element must lie within its bounds
      for (int offset = 0; offset < used; offset += bytes) begin
        bit [31:0] code = '0;
        bit [31:0] code_low = '0;
        bit [31:0] code_high = '0;
        for (int byte_index = 0; byte_index < bytes; byte_index++) begin
          code[byte_index*8+:8] = seen[(offset+byte_index)*8+:8];
          code_low[byte_index*8+:8] = low[(offset+byte_index)*8+:8];
          code_high[byte_index*8+:8] = high[(offset+byte_index)*8+:8];
        end
        if (code == code_low) continue;
        if (code_low != code_high && order_key(code, bytes) >= order_key(code_low, bytes) &&
            order_key(code, bytes) <= order_key(code_high, bytes))
          continue;
        good = 0;
        if (reported++ < 4)
          env.fail($sformatf("group %0d chunk %0d rank %0d element %0d: %0h, expected %0h%s", cfg.gid, chunk,
                             packet.rank(), (beat * lanes + offset) / bytes, code, code_low,
                             code_low == code_high ? "" : $sformatf(" to %0h", code_high)));
      end
    end
    return good;
  endfunction

  // --------------------------------------------------------------------------
  // Summary
  // --------------------------------------------------------------------------

  function void report();
    $display("scoreboard: %0d results (%0d wrong), %0d busy (%0d all-chunks), %0d abort and %0d draining NACKs",
             results, wrong_results, nacks[`KAY_OP_NACK_BUSY], all_chunk_nacks, nacks[`KAY_OP_NACK_ABORT],
             nacks[`KAY_OP_NACK_DRAIN]);
    if (latency_samples > 0)
      $display("latency: %0d samples, mean %0d, max %0d cycles", latency_samples, latency_sum / latency_samples,
               latency_max);
  endfunction
endclass
