// ============================================================================
// kay_tb_tests_opcodes.svh
// Reserved opcodes dropped as protocol
// ============================================================================

// ----------------------------------------------------------------------------
// Every reserved opcode, header-only and with payload beats
// ----------------------------------------------------------------------------
// The scenario's first group must have a member on every port. Shapes 0 to 2
// are header-only and shapes 3 to 5 carry the payload beats of their count.

localparam int RESERVED_FIRST = 7;
localparam int RESERVED_LAST = 15;
localparam int RESERVED_SHAPES = 6;

class kay_test_reserved_opcode extends kay_test_stats;
  function new(kay_env env);
    super.new(env);
  endfunction

  function int shape_count(int shape);
    case (shape % 3)
      0: return 0;
      1: return 1;
      default: return ROWS_MAX * env.lanes;
    endcase
  endfunction

  function string shape_name(int shape);
    return $sformatf("%s count %0d", shape < 3 ? "header-only" : "with payload", shape_count(shape));
  endfunction

  // A count-0 packet with payload carries one beat with no byte kept, which
  // is also the keep pattern its count gives
  function kay_request send_reserved(kay_member member, int opcode, int shape, int chunk, longint ready_time);
    kay_request request = new();
    kay_packet packet = new();
    int count = shape_count(shape);
    int beats = shape < 3 ? 0 : count == 0 ? 1 : (count + env.lanes - 1) / env.lanes;
    bit [127:0] header = make_header(opcode, 0, member.cfg.gid, chunk, member.rank, count, 0);
    bit [MAX_DATA_W-1:0] beat = random_beat();

    header[71:64] = member.cfg.epoch;
    beat[127:0] = header;
    packet.beats.push_back(beat);
    packet.keeps.push_back(shape == 1 || shape >= 3 ? low_mask(env.lanes) : low_mask(16));
    packet.users.push_back(1'b0);
    for (int index = 0; index < beats; index++) begin
      int kept = count - index * env.lanes;
      packet.beats.push_back(random_beat());
      packet.keeps.push_back(low_mask(kept > env.lanes ? env.lanes : kept));
      packet.users.push_back(1'b0);
    end

    request.member = member;
    request.chunk = chunk;
    request.raw = packet;
    request.fault = FAULT_PROTOCOL;
    request.ready_time = ready_time;
    request.extra = 1;
    member.driver.push(request);
    return request;
  endfunction

  // Port counters, one change
  task expect_port_row(string step, int port, int prior[MAX_PORTS][COUNTERS], int index, int change,
                       output int values[COUNTERS]);
    env.host.read_counters(port, values);
    for (int counter = 0; counter < COUNTERS; counter++)
      if (values[counter] != prior[port][counter] + (counter == index ? change : 0))
        env.fail($sformatf("%s: port %0d %s counter went from %0d to %0d, expected +%0d", step, port,
                           counter_name(counter), prior[port][counter], values[counter],
                           counter == index ? change : 0));
  endtask

  task read_second(output int values[MAX_PORTS][COUNTERS]);
    int row[COUNTERS];
    for (int port = 0; port < env.ports; port++) begin
      env.host.read_counters2(port, row);
      for (int index = 0; index < COUNTERS; index++) values[port][index] = row[index];
    end
  endtask

  virtual task body();
    kay_group_cfg cfg = env.scenario.groups[0];
    int ports_start[MAX_PORTS][COUNTERS];
    int ports_before[MAX_PORTS][COUNTERS];
    int second_start[MAX_PORTS][COUNTERS];
    int second_end[MAX_PORTS][COUNTERS];
    int group_start[GROUP_COUNTERS];
    int group_before[GROUP_COUNTERS];
    int others_start[int][GROUP_COUNTERS];
    int values[GROUP_COUNTERS];
    int row[COUNTERS];
    int changes[GROUP_COUNTERS];
    int drops[MAX_PORTS];
    int sent = 0;
    int first_chunk;
    string step;

    env.capture_touched = 1;
    cfg.epoch = 8'h3C;
    env.load_all();

    // Good chunks before
    foreach (cfg.ranks[slot]) begin
      env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(0), now);
      env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(1), now);
    end
    wait_group_chunk(cfg, cfg.chunk_at(1), 10000);
    wait_group_chunk(cfg, cfg.chunk_at(0), 10000);
    cycles(100);
    if (env.errors > 0) return;

    clear_capture();
    read_ports(ports_start);
    read_second(second_start);
    group_counters(cfg.gid, group_start);
    foreach (env.scenario.groups[index])
      if (index > 0) begin
        group_counters(env.scenario.groups[index].gid, values);
        foreach (values[counter]) others_start[index][counter] = values[counter];
      end
    foreach (drops[port]) drops[port] = 0;
    ports_before = ports_start;

    // Each packet after a clear
    for (int opcode = RESERVED_FIRST; opcode <= RESERVED_LAST; opcode++)
      for (int shape = 0; shape < RESERVED_SHAPES; shape++) begin
        kay_member member = env.member(cfg.gid, cfg.ranks[sent%cfg.ranks.size()]);
        int chunk = cfg.chunk_at(100 + sent);
        step = $sformatf("opcode %0d %s from rank %0d on port %0d", opcode, shape_name(shape), member.rank,
                         member.port);
        group_counters(cfg.gid, group_before);
        void'(send_reserved(member, opcode, shape, chunk, now));
        wait_sent();
        cycles(50);
        sent++;
        drops[member.port]++;

        expect_port_row(step, member.port, ports_before, `KAY_RSN_PROTOCOL, 1, row);
        foreach (row[index]) ports_before[member.port][index] = row[index];
        foreach (changes[index]) changes[index] = 0;
        changes[`KAY_GCNT_FAULT] = 1;
        expect_group_change(step, cfg.gid, group_before, changes);
        expect_capture(step, capture_word(`KAY_RSN_PROTOCOL, 0, 0, member.port, cfg.gid, member.rank), '1, chunk);
        expect_register(`KAY_REG_INT_STATUS, 1 << `KAY_INT_FIRST_ERROR, 1 << `KAY_INT_FIRST_ERROR, step);
        clear_capture();
      end

    // Burst from one member
    begin
      kay_member member = env.member(cfg.gid, cfg.ranks[0]);
      longint start = now + 4;
      first_chunk = cfg.chunk_at(200);
      group_counters(cfg.gid, group_before);
      for (int opcode = RESERVED_FIRST; opcode <= RESERVED_LAST; opcode++) begin
        void'(send_reserved(member, opcode, 0, cfg.chunk_at(200 + opcode - RESERVED_FIRST), start));
        sent++;
        drops[member.port]++;
      end
      wait_sent();
      cycles(50);
      step = $sformatf("burst of %0d reserved opcodes on port %0d", RESERVED_LAST - RESERVED_FIRST + 1,
                       member.port);
      expect_port_row(step, member.port, ports_before, `KAY_RSN_PROTOCOL, RESERVED_LAST - RESERVED_FIRST + 1, row);
      foreach (changes[index]) changes[index] = 0;
      changes[`KAY_GCNT_FAULT] = RESERVED_LAST - RESERVED_FIRST + 1;
      expect_group_change(step, cfg.gid, group_before, changes);
      expect_capture(step, capture_word(`KAY_RSN_PROTOCOL, 0, 1, member.port, cfg.gid, member.rank), '1,
                     first_chunk);
      clear_capture();
    end

    // Nothing else counted
    for (int port = 0; port < env.ports; port++)
      expect_port_row("reserved opcodes", port, ports_start, `KAY_RSN_PROTOCOL, drops[port], row);
    read_second(second_end);
    for (int port = 0; port < env.ports; port++)
      for (int index = 0; index < COUNTERS; index++)
        if (second_end[port][index] != second_start[port][index])
          env.fail($sformatf("reserved opcodes: port %0d second-set counter %0d went from %0d to %0d", port, index,
                             second_start[port][index], second_end[port][index]));
    foreach (changes[index]) changes[index] = 0;
    changes[`KAY_GCNT_FAULT] = sent;
    expect_group_change("reserved opcodes", cfg.gid, group_start, changes);
    foreach (changes[index]) changes[index] = 0;
    foreach (env.scenario.groups[index])
      if (index > 0) begin
        foreach (values[counter]) values[counter] = others_start[index][counter];
        expect_group_change("reserved opcodes", env.scenario.groups[index].gid, values, changes);
      end
    $display("reserved opcodes: %0d packets dropped as protocol", sent);

    // Good chunks after
    for (int index = 2; index < cfg.chunks; index++)
      foreach (cfg.ranks[slot]) env.member(cfg.gid, cfg.ranks[slot]).plan(cfg.chunk_at(index), now);
    finish_traffic(100000);
    expect_register(`KAY_REG_ERR_INFO, 0, 32'h80, "capture after the good chunks");
    if (env.sb.wrong_results > 0) env.fail($sformatf("%0d wrong results", env.sb.wrong_results));
  endtask
endclass

// ----------------------------------------------------------------------------
// Test by name
// ----------------------------------------------------------------------------

function automatic kay_test kay_test_create_opcodes(string name, kay_env env);
  kay_test_reserved_opcode reserved_opcode;
  case (name)
    "reserved_opcode": begin
      reserved_opcode = new(env);
      return reserved_opcode;
    end
    default: return null;
  endcase
endfunction
