// ============================================================================
// kay_tree_tests_cross.svh
// Parent results that cross a leaf's local abort
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// Offsets count from the reference point of each cause to the last beat of
// the parent's result at the leaf. The sweep is placed around the measured
// abort point: CROSS_COARSE steps far before it, then single steps from
// CROSS_BEFORE cycles (or +BEFORE) before to CROSS_AFTER cycles after it,
// then the tail.

localparam int CROSS_BEFORE = 80;
localparam int CROSS_AFTER  = 8;
localparam int CROSS_COARSE = 20;
localparam int CROSS_FAR    = 200;
localparam int CROSS_DECIDE = 5;
localparam int CROSS_NACK   = 30;
localparam int CROSS_SETTLE = 300;
localparam int CROSS_LIMIT  = 8000;

// The members resend this long after an abort NACK, so that a result that
// arrives after the local abort is decided before the new attempt waits.
localparam int CROSS_RESEND = 160;

typedef enum int {
  CROSS_NEITHER,
  CROSS_RESULT_FIRST,
  CROSS_ABORT_FIRST
} tree_cross_class_e;

// ----------------------------------------------------------------------------
// Packets on the ports of engine 0
// ----------------------------------------------------------------------------
// Every packet keeps the cycles of its header beat and of its last beat.

class tree_cross_seen;
  bit     egress;
  int     port;
  int     opcode;
  int     chunk;
  int     rank;
  bit     user;
  longint head;
  longint last;
endclass

class tree_cross_watch;
  tree_env        env;
  tree_cross_seen seen[$];

  function new(tree_env env);
    this.env = env;
  endfunction

  task start();
    for (int port = 0; port < env.ports; port++) begin
      automatic int where = port;
      fork
        watch(egress_ports[0][where], where, 1);
        watch(ingress_ports[0][where], where, 0);
      join_none
    end
  endtask

  task watch(virtual kay_axis_if vif, int port, bit egress);
    tree_cross_seen packet;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        packet = null;
      end else if (vif.tvalid && vif.tready) begin
        if (packet == null) begin
          packet        = new();
          packet.egress = egress;
          packet.port   = port;
          packet.opcode = vif.tdata[3:0];
          packet.chunk  = vif.tdata[31:16];
          packet.rank   = vif.tdata[39:32];
          packet.head   = cycle;
        end
        packet.user |= vif.tuser;
        if (vif.tlast) begin
          packet.last = cycle;
          seen.push_back(packet);
          packet = null;
        end
      end
    end
  endtask

  // Matching packets from index first on; port and rank -1 are any
  function void find(int first, bit egress, int opcode, int chunk, int port, int rank,
                     output tree_cross_seen found[$]);
    found.delete();
    for (int index = first; index < seen.size(); index++)
      if (seen[index].egress == egress && seen[index].opcode == opcode && seen[index].chunk == chunk &&
          (port < 0 || seen[index].port == port) && (rank < 0 || seen[index].rank == rank))
        found.push_back(seen[index]);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Crossing sweep
// ----------------------------------------------------------------------------

class tree_cross;
  tree_env          env;
  tree_cross_watch  watch;
  tree_group        group;
  string            cause;
  bit               second;
  int               parent_ports[$];
  int               member_ports[$];
  int               beats;
  int               lead = -1;
  int               anchor_delay;
  int               abort_point;
  int               phase;
  int               mark;
  int               values[string];
  int               earlier[string];
  int               expected[string];
  int               totals[string];
  int               classes[tree_cross_class_e];
  bit               measured[int];
  bit               aborts_seen;

  function new(tree_env env, string cause);
    this.env   = env;
    this.cause = cause;
    second     = cause inside {"bound", "link_timeout"};
    watch      = new(env);
    beats      = 1 + (4 * env.count + env.lanes - 1) / env.lanes;
  endfunction

  // --------------------------------------------------------------------------
  // Leaf group
  // --------------------------------------------------------------------------
  // With a second parent port the retry limit is 2 and a parent timeout
  // moves the uplink, so the time bound ends a silent chunk.

  function void build();
    group = env.new_group(0, 53, `KAY_ROLE_LEAF, 6);
    void'(env.add_member(0, 0, 0));
    void'(env.add_member(0, 1, env.ports > 2 ? 1 : 0));
    group.parent_port  = env.ports - 1;
    group.uplink_group = 230;
    group.uplink_rank  = 4;
    group.quota        = 2;
    group.timeout      = 1000000;
    group.ptimeout     = 180;
    group.retries      = 1;
    group.retry_delay  = 100;
    env.read_partial(0);
    env.parent = new(env, 0, group.parent_port, group);
    env.parent.test_answers = 1;
    if (second) begin
      group.parent2_port = env.ports - 2;
      group.parent2_en   = 1'b1;
      group.quota        = 4;
      group.timeout      = 3000;
      group.ptimeout     = 400;
      group.retries      = 2;
      group.retry_delay  = 200;
      env.parent.port2   = group.parent2_port;
    end
    parent_ports.push_back(group.parent_port);
    if (second) parent_ports.push_back(group.parent2_port);
    foreach (env.members[index]) begin
      env.members[index].resend_on_abort = 0;
      if (!(env.members[index].port inside {member_ports}))
        member_ports.push_back(env.members[index].port);
    end
    env.limit = 2000000;
  endfunction

  // --------------------------------------------------------------------------
  // Counters and registers
  // --------------------------------------------------------------------------

  function string key(int port, int set, int index);
    return $sformatf("port %0d %s", port, tree_counter_label(set, index));
  endfunction

  task read_counter(int port, int set, int index);
    int value;
    if (set == 0) env.hosts[0].counter(port, index, value);
    else env.hosts[0].counter2(port, index, value);
    values[key(port, set, index)] = value;
  endtask

  task read_state();
    int member_counters[7] = '{`KAY_RSN_ACCEPTED, `KAY_RSN_BUSY, `KAY_RSN_DUPLICATE, `KAY_RSN_LATE,
                               `KAY_CNT_ABORT_SENT, `KAY_CNT_RESULT_SENT, `KAY_CNT_NACK_SENT};
    int value;
    bit [31:0] word;
    values.delete();
    foreach (parent_ports[index]) begin
      read_counter(parent_ports[index], 0, `KAY_RSN_PROTOCOL);
      read_counter(parent_ports[index], 0, `KAY_RSN_LATE);
      read_counter(parent_ports[index], 0, `KAY_RSN_ACCEPTED);
      read_counter(parent_ports[index], 1, `KAY_CNT2_PARTIAL_SENT);
      read_counter(parent_ports[index], 1, `KAY_CNT2_ACK_SENT);
      read_counter(parent_ports[index], 1, `KAY_CNT2_PARENT_NACK);
    end
    foreach (member_ports[index])
      foreach (member_counters[position]) read_counter(member_ports[index], 0, member_counters[position]);
    for (int index = 0; index < 8; index++) begin
      env.hosts[0].group_counter(group.gid, index, value);
      values[{"group ", tree_group_counter_label(index)}] = value;
    end
    env.hosts[0].write(`KAY_REG_GROUP_SEL, group.gid);
    env.hosts[0].read(`KAY_REG_GROUP_DONE, word);
    values["GROUP_DONE"] = word;
    env.hosts[0].read(`KAY_REG_GROUP_ABRT, word);
    values["GROUP_ABRT"] = word;
    env.hosts[0].read(`KAY_REG_ECC_UNCORR, word);
    values["ECC_UNCORR"] = word;
    env.hosts[0].read(`KAY_REG_ECC_CORR, word);
    values["ECC_CORR"] = word;
  endtask

  function void expect_rise(string name, int rise);
    expected[name] = (expected.exists(name) ? expected[name] : 0) + rise;
  endfunction

  function void check_rises(int chunk, int offset);
    foreach (expected[name]) begin
      int change;
      if (!values.exists(name) || !earlier.exists(name)) begin
        env.fail($sformatf("chunk %0d: no counter %s", chunk, name));
        continue;
      end
      change = values[name] - earlier[name];
      if (change != expected[name])
        env.fail($sformatf("chunk %0d, d %0d: %s rose by %0d, expected %0d", chunk, offset, name, change,
                           expected[name]));
      if (name.substr(0, 4) == "port ") totals[name] = (totals.exists(name) ? totals[name] : 0) + change;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Parent's packets
  // --------------------------------------------------------------------------

  function tree_packet reply(int opcode, int chunk);
    return env.parent.reply(opcode, chunk, 0);
  endfunction

  function int nack_opcode();
    case (cause)
      "abort_nack", "link_timeout": return `KAY_OP_NACK_ABORT;
      "busy_nack": return `KAY_OP_NACK_BUSY;
      default: return `KAY_OP_NACK_DRAIN;
    endcase
  endfunction

  function void push(tree_packet packet, int port);
    env.drivers[0][port].push(packet);
  endfunction

  // Pushed so that the last beat is taken in the target cycle
  task push_at(tree_packet packet, int port, longint target);
    longint when = target - lead - (packet.beats.size() - 1);
    if (when < cycle)
      env.fail($sformatf("a packet due at cycle %0d was pushed %0d cycles late", target, cycle - when));
    while (cycle < when) @(posedge env.clk_if.clk);
    push(packet, port);
  endtask

  task wait_partial(int chunk, int number, output tree_cross_seen seen);
    longint start = cycle;
    tree_cross_seen found[$];
    seen = null;
    do begin
      watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, -1, -1, found);
      if (found.size() >= number) begin
        seen = found[number-1];
        return;
      end
      @(posedge env.clk_if.clk);
    end while (cycle - start < CROSS_LIMIT);
    env.fail($sformatf("chunk %0d: partial %0d did not leave", chunk, number));
  endtask

  // Reference point of the cause, or -1 while it has not been seen
  function longint anchor(int chunk);
    tree_cross_seen found[$];
    case (cause)
      "timeout": begin
        watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, -1, -1, found);
        return found.size() > 1 ? found[1].head : -1;
      end
      "ecc": begin
        watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, -1, -1, found);
        foreach (found[index]) if (found[index].user) return found[index].last;
        return -1;
      end
      "bound", "link_timeout": begin
        watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, -1, -1, found);
        return found.size() > 0 ? found[0].last : -1;
      end
      default: begin
        watch.find(mark, 0, nack_opcode(), chunk, -1, -1, found);
        return found.size() > 0 ? found[found.size()-1].last : -1;
      end
    endcase
  endfunction

  function bit members_done(int chunk);
    foreach (env.members[index]) if (!env.members[index].done[chunk]) return 0;
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Local abort of each cause
  // --------------------------------------------------------------------------
  // The parent timeout is checked by a scanner, so every chunk starts on one
  // phase of SLOTS cycles to keep its timeouts at the same distance from the
  // first partial. The NACK causes place their last NACK at the reference
  // point themselves; the other causes place the result from the reference
  // point measured in the first chunk until the point itself is seen.

  task provoke(int chunk, bit crossing, int offset);
    tree_cross_seen first;
    tree_cross_seen seen;
    while (cycle % env.slots != phase) @(posedge env.clk_if.clk);
    foreach (env.members[index]) env.members[index].send(chunk);
    wait_partial(chunk, 1, first);
    if (first == null) return;

    case (cause)
      "ecc": tree_flip(env, 0, "u_result_ram");
      "link_timeout": begin
        tree_wait(env, CROSS_NACK);
        push(reply(`KAY_OP_NACK_ABORT, chunk), first.port);
      end
      "abort_nack", "busy_nack", "drain": begin
        longint target;
        if (cause != "drain") begin
          push(reply(nack_opcode(), chunk), group.parent_port);
          wait_partial(chunk, 2, seen);
        end
        if (!crossing) begin
          push(reply(nack_opcode(), chunk), group.parent_port);
          return;
        end
        target = cycle + lead + beats + 2 + (offset < 0 ? -offset : 0);
        if (offset < 0) push_at(reply(`KAY_OP_RESULT, chunk), group.parent_port, target + offset);
        push_at(reply(nack_opcode(), chunk), group.parent_port, target);
        if (offset >= 0) push_at(reply(`KAY_OP_RESULT, chunk), group.parent_port, target + offset);
        return;
      end
      default: ;
    endcase
    if (!crossing) return;

    // Result on the port of the latest partial
    forever begin
      longint point = anchor(chunk);
      longint when;
      if (point < 0) point = first.last + anchor_delay;
      when = point + offset - lead - (beats - 1);
      if (cycle >= when) begin
        tree_cross_seen found[$];
        if (cycle > when) env.fail($sformatf("chunk %0d: d %0d cannot be reached", chunk, offset));
        watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, -1, -1, found);
        push(reply(`KAY_OP_RESULT, chunk), found[found.size()-1].port);
        return;
      end
      @(posedge env.clk_if.clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // One chunk
  // --------------------------------------------------------------------------
  // The members resend CROSS_RESEND cycles after an abort NACK, and every
  // partial of a new attempt is answered with the result, as the parent's
  // replay would be. ended stays 0 when the members never get the result.

  task exchange(int chunk, bit crossing, int offset, output bit ended, output tree_cross_class_e kind);
    int members = env.members.size();
    int answered = 0;
    longint handled = -1;
    longint pushed = -1;
    longint start;
    longint point;
    longint first_abort = -1;
    longint first_new;
    longint result_in = -1;
    int measured_offset = offset;
    int new_partials = 0;
    int acks_attempt = 0;
    int acks_later = 0;
    int results_total = 0;
    int aborts_total = 0;
    int busy_total = 0;
    int contributions = 0;
    int nacks_in = 0;
    int protocol;
    bit all_results = 1;
    bit no_aborts = 1;
    bit aborts_before = 1;
    bit late_nack;
    bit abort;
    tree_cross_seen partials[$];
    tree_cross_seen acks[$];
    tree_cross_seen found[$];
    string seen_text = "";

    ended = 0;
    kind = CROSS_NEITHER;
    read_state();
    earlier = values;
    env.hosts[0].write(`KAY_REG_ERR_CLR, 1);
    env.hosts[0].clear_interrupts(32'h7F);
    mark = watch.seen.size();
    provoke(chunk, crossing, offset);

    // Late resends and the parent's replay
    start = cycle;
    while (!members_done(chunk) || cycle - start < CROSS_SETTLE) begin
      longint last_abort = -1;
      int later = 0;
      foreach (member_ports[index]) begin
        watch.find(mark, 1, `KAY_OP_NACK_ABORT, chunk, member_ports[index], -1, found);
        foreach (found[position]) begin
          if (first_abort < 0 || found[position].head < first_abort) first_abort = found[position].head;
          if (found[position].head > last_abort) last_abort = found[position].head;
        end
      end
      if (last_abort > handled && cycle >= last_abort + CROSS_RESEND) begin
        handled = last_abort;
        foreach (env.members[index]) env.members[index].send(chunk);
      end
      watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, -1, -1, partials);
      foreach (partials[index])
        if (first_abort >= 0 && partials[index].head > first_abort) begin
          if (later == answered) begin
            if (pushed < 0) pushed = cycle;
            push(reply(`KAY_OP_RESULT, chunk), partials[index].port);
            answered++;
          end
          later++;
        end
      if (!members_done(chunk) && cycle - start > CROSS_LIMIT) begin
        env.fail($sformatf("chunk %0d, d %0d: the members hold no result after %0d cycles", chunk, offset,
                           CROSS_LIMIT));
        return;
      end
      @(posedge env.clk_if.clk);
    end
    ended = 1;

    // Cycles from a push to the header beat, from the first replay
    if (lead < 0) begin
      watch.find(mark, 0, `KAY_OP_RESULT, chunk, -1, -1, found);
      if (found.size() == 0 || pushed < 0) begin
        env.fail("no answer of the parent was taken");
        return;
      end
      lead = int'(found[0].head - pushed);
      $display("[%0d] a pushed packet's header beat is taken %0d cycles after the push", cycle, lead);
    end

    // Offset as taken
    point = anchor(chunk);
    watch.find(mark, 0, `KAY_OP_RESULT, chunk, -1, -1, found);
    if (found.size() > 0) result_in = found[0].last;
    if (crossing) begin
      if (point >= 0 && result_in >= 0) measured_offset = int'(result_in - point);
      if (measured_offset != offset)
        $display("chunk %0d: the result was taken at d %0d, not %0d", chunk, measured_offset, offset);
      measured[measured_offset] = 1;
    end
    late_nack = crossing && cause inside {"abort_nack", "busy_nack", "drain"} && measured_offset < 0;

    // What left the engine
    watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, -1, -1, partials);
    watch.find(mark, 1, `KAY_OP_ACK, chunk, -1, -1, acks);
    first_new = cycle + 1;
    foreach (partials[index])
      if (first_abort >= 0 && partials[index].head > first_abort) begin
        if (new_partials == 0) first_new = partials[index].head;
        new_partials++;
      end
    foreach (acks[index])
      if (acks[index].head < first_new) acks_attempt++;
      else acks_later++;
    foreach (env.members[index]) begin
      tree_member member = env.members[index];
      int results;
      watch.find(mark, 1, `KAY_OP_RESULT, chunk, member.port, member.rank, found);
      results = found.size();
      watch.find(mark, 1, `KAY_OP_NACK_ABORT, chunk, member.port, member.rank, found);
      results_total += results;
      aborts_total += found.size();
      all_results &= results == 1;
      no_aborts &= found.size() == 0;
      aborts_before &= found.size() == 1 && found[0].head < first_new;
      seen_text = {seen_text, $sformatf(", rank %0d %0d results and %0d abort NACKs", member.rank, results,
                                        found.size())};
    end
    read_state();
    protocol = 0;
    foreach (parent_ports[index])
      protocol += values[key(parent_ports[index], 0, `KAY_RSN_PROTOCOL)] -
          earlier[key(parent_ports[index], 0, `KAY_RSN_PROTOCOL)];

    // Class of the outcome
    if (acks_attempt == 1 && acks_later == 0 && new_partials == 0 && all_results && no_aborts && protocol == 0)
      kind = CROSS_RESULT_FIRST;
    else if (acks_attempt == 0 && acks_later == 1 && new_partials == 1 && all_results && aborts_before &&
             protocol == crossing && (!crossing || (result_in >= 0 && result_in < first_new)))
      kind = CROSS_ABORT_FIRST;
    abort = kind == CROSS_ABORT_FIRST;
    seen_text = $sformatf({"%0d acknowledgements of the attempt and %0d later, %0d new partials, ",
                           "%0d results dropped as protocol%s"}, acks_attempt, acks_later, new_partials,
                          protocol, seen_text);
    if (acks.size() > 0) seen_text = {seen_text, $sformatf(", first acknowledgement at d %0d", acks[0].head - point)};
    if (first_abort >= 0) seen_text = {seen_text, $sformatf(", first abort NACK at d %0d", first_abort - point)};
    if (!crossing) begin
      if (!abort) begin
        env.fail($sformatf("chunk %0d without a crossing result: %s", chunk, seen_text));
        return;
      end
      abort_point = int'(first_abort - point);
      anchor_delay = int'(point - partials[0].last);
      $display("[%0d] chunk %0d: with no result the abort NACKs leave at d %0d, the reference point is %0d cycles after the first partial",
               cycle, chunk, abort_point, anchor_delay);
    end else begin
      $display("[%0d] chunk %0d, d %0d: %s", cycle, chunk, measured_offset,
               kind == CROSS_RESULT_FIRST ? "result first" : abort ? "abort first" : "neither");
      classes[kind]++;
      if (kind == CROSS_NEITHER) begin
        env.fail($sformatf("chunk %0d, d %0d: neither order, %s", chunk, measured_offset, seen_text));
        return;
      end
    end

    // Counters against the class
    expected.delete();
    foreach (parent_ports[index]) begin
      int port = parent_ports[index];
      int nacks;
      watch.find(mark, 0, `KAY_OP_NACK_ABORT, chunk, port, -1, found);
      nacks = found.size();
      watch.find(mark, 0, `KAY_OP_NACK_BUSY, chunk, port, -1, found);
      nacks += found.size();
      watch.find(mark, 0, `KAY_OP_NACK_DRAIN, chunk, port, -1, found);
      nacks += found.size();
      nacks_in += nacks;
      watch.find(mark, 0, `KAY_OP_RESULT, chunk, port, -1, found);
      expect_rise(key(port, 0, `KAY_RSN_PROTOCOL), crossing && abort && found.size() > 0 &&
                  found[0].last == result_in);
      expect_rise(key(port, 0, `KAY_RSN_LATE), port == group.parent_port && late_nack);
      expect_rise(key(port, 0, `KAY_RSN_ACCEPTED), 0);
      watch.find(mark, 1, `KAY_OP_CONTRIB, chunk, port, -1, found);
      expect_rise(key(port, 1, `KAY_CNT2_PARTIAL_SENT), found.size());
      watch.find(mark, 1, `KAY_OP_ACK, chunk, port, -1, found);
      expect_rise(key(port, 1, `KAY_CNT2_ACK_SENT), found.size());
      expect_rise(key(port, 1, `KAY_CNT2_PARENT_NACK), nacks - (port == group.parent_port && late_nack));
    end
    foreach (member_ports[index]) begin
      int port = member_ports[index];
      int busy;
      watch.find(mark, 1, `KAY_OP_NACK_BUSY, chunk, port, -1, found);
      busy = found.size();
      busy_total += busy;
      watch.find(mark, 0, `KAY_OP_CONTRIB, chunk, port, -1, found);
      contributions += found.size();
      expect_rise(key(port, 0, `KAY_RSN_ACCEPTED), found.size() - busy);
      expect_rise(key(port, 0, `KAY_RSN_BUSY), busy);
      expect_rise(key(port, 0, `KAY_RSN_DUPLICATE), 0);
      expect_rise(key(port, 0, `KAY_RSN_LATE), 0);
      expect_rise(key(port, 0, `KAY_CNT_NACK_SENT), busy);
      watch.find(mark, 1, `KAY_OP_NACK_ABORT, chunk, port, -1, found);
      expect_rise(key(port, 0, `KAY_CNT_ABORT_SENT), found.size());
      watch.find(mark, 1, `KAY_OP_RESULT, chunk, port, -1, found);
      expect_rise(key(port, 0, `KAY_CNT_RESULT_SENT), found.size());
    end
    expect_rise("group accepted", contributions - busy_total + 1);
    expect_rise("group fault", crossing && abort);
    expect_rise("group redundant", late_nack);
    expect_rise("group nacked", busy_total);
    expect_rise("group completed", 1);
    expect_rise("group aborted", abort);
    expect_rise("group saturated", env.saturated[chunk]);
    expect_rise("group tree_error", abort);
    expect_rise("GROUP_DONE", 1);
    expect_rise("GROUP_ABRT", abort);
    expect_rise("ECC_UNCORR", cause == "ecc");
    expect_rise("ECC_CORR", 0);
    check_rises(chunk, measured_offset);
    if (contributions != members * (1 + abort) + busy_total)
      env.fail($sformatf("chunk %0d: %0d contributions with %0d busy NACKs", chunk, contributions, busy_total));
    if (nacks_in != (cause inside {"abort_nack", "busy_nack"} ? 2 : cause inside {"drain", "link_timeout"}))
      env.fail($sformatf("chunk %0d: %0d NACKs of the parent were taken", chunk, nacks_in));
    aborts_seen |= abort;
    check_capture(chunk, measured_offset, abort, crossing && abort, late_nack);
    check_record(chunk);
  endtask

  // First-error capture and interrupt causes of one chunk. An abort first
  // gives a tree error and the protocol drop of the result, and the capture
  // may hold either, because the specification does not order the tree
  // error's event against the later decision. The partial's uncorrectable
  // error comes before both, and its capture names no chunk.
  task check_capture(int chunk, int offset, bit abort, bit protocol, bit late);
    bit [31:0] info;
    bit [31:0] captured;
    bit [31:0] status;
    bit [31:0] wanted[$];
    bit [31:0] causes = 0;
    bit [31:0] drop = {8'(group.uplink_rank), 8'(group.uplink_group), 5'd0, 3'(group.parent_port), 8'd0};
    bit        more;
    bit        found;
    if (abort) wanted.push_back({8'd0, 8'(group.gid), 8'd0, 2'b00, 2'd2, 4'd0});
    if (protocol) wanted.push_back(drop | `KAY_RSN_PROTOCOL);
    if (late) wanted.push_back(drop | `KAY_RSN_LATE);
    if (wanted.size() > 0 || cause == "ecc") causes |= 1 << `KAY_INT_FIRST_ERROR;
    if (abort) causes |= 1 << `KAY_INT_TREE_ERROR;
    if (cause == "ecc") causes |= 1 << `KAY_INT_ECC_UNCORR;
    if (second) causes |= 1 << `KAY_INT_LINK_TOGGLE;
    env.hosts[0].read(`KAY_REG_ERR_INFO, info);
    env.hosts[0].read(`KAY_REG_ERR_CHUNK, captured);
    env.hosts[0].interrupts(status);
    more = wanted.size() > 1 || (cause == "ecc" && wanted.size() > 0);
    if (cause == "ecc")
      found = info[5:4] == 1 && info[10:8] == group.parent_port;
    else
      found = {info[31:8], 2'b00, info[5:0]} inside {wanted};
    if (cause != "ecc" && wanted.size() == 0) begin
      if (info[7]) env.fail($sformatf("chunk %0d, d %0d: ERR_INFO %08h holds an error", chunk, offset, info));
    end else if (!info[7] || info[6] != more || !found || (cause != "ecc" && captured[15:0] != 16'(chunk))) begin
      string text = cause == "ecc" ? " the uncorrectable error on the parent port" : "";
      foreach (wanted[index]) if (cause != "ecc") text = {text, $sformatf(" %08h", wanted[index] | 1 << 7)};
      env.fail($sformatf("chunk %0d, d %0d: ERR_INFO %08h ERR_CHUNK %0d, expected%s with more %0d", chunk,
                         offset, info, captured[15:0], text, more));
    end
    if (status != causes)
      env.fail($sformatf("chunk %0d, d %0d: INT_STATUS %08h, expected %08h", chunk, offset, status, causes));
  endtask

  // Completion record since the group's LOAD. Saturated and range are
  // compared where the generator knows them.
  task check_record(int chunk);
    bit [31:0] record;
    bit [31:0] wanted = 0;
    bit [7:0]  flags;
    bit [7:0]  known;
    int job_first = env.job_first;
    int job_count = env.job_count;
    env.job_first = 0;
    env.job_count = chunk + 1;
    env.record_flags(flags, known);
    env.job_first = job_first;
    env.job_count = job_count;
    env.hosts[0].group_record(group.gid, record);
    wanted[0] = flags[`KAY_FLAG_SATURATED];
    wanted[1] = cause == "ecc" && aborts_seen;
    wanted[2] = aborts_seen;
    wanted[3] = aborts_seen;
    wanted[4] = flags[FLAG_RANGE];
    known = {27'h7FFFFFF, known[FLAG_RANGE], 3'b111, known[`KAY_FLAG_SATURATED]};
    if ((record & known) != wanted)
      env.fail($sformatf("chunk %0d: GROUP_REC %08h, expected %08h", chunk, record, wanted));
  endtask

  // --------------------------------------------------------------------------
  // Sweep
  // --------------------------------------------------------------------------

  task run(int reported, int near);
    int tail[3] = '{10, 14, 20};
    int offsets[$];
    bit taken[int];
    int lowest = -1000000;
    int chunks = 0;
    int chunk = 0;
    int acks_before;
    bit ended;
    tree_cross_class_e kind;
    bit [31:0] value;
    int count;

    classes[CROSS_NEITHER] = 0;
    classes[CROSS_RESULT_FIRST] = 0;
    classes[CROSS_ABORT_FIRST] = 0;
    build();
    env.start();
    watch.start();
    env.hosts[0].load(group);
    phase = int'(cycle % env.slots);

    // Abort point of a chunk without a result, then a new epoch whose
    // chunks start again at 0, because the window follows the oldest chunk
    exchange(0, 0, 0, ended, kind);
    if (!ended || lead < 0 || kind != CROSS_ABORT_FIRST) begin
      env.fail("the chunk without a crossing result failed, so the sweep stops");
      return;
    end
    env.hosts[0].teardown(group.gid);
    env.hosts[0].wait_free(group.gid, 5000);
    tree_next_epoch(env);
    env.hosts[0].clear_interrupts(32'h7F);
    env.hosts[0].load(group);
    totals.delete();
    aborts_seen = 0;
    acks_before = env.parent.link_acks[0] + env.parent.link_acks[1];

    // Offsets. A parent timeout crossing starts after the resend, and an
    // errored resend is only sent while no result is decided, CROSS_DECIDE
    // cycles after its last beat is taken. On one port the result cannot end
    // less than its own length after the NACK's single beat.
    if (cause == "timeout") lowest = 20;
    if (cause == "ecc") lowest = 1 - beats - CROSS_DECIDE;
    if (lowest > -1000000) offsets.push_back(lowest);
    for (int step = -CROSS_FAR; step < -near; step += CROSS_COARSE) offsets.push_back(abort_point + step);
    for (int step = -near; step <= CROSS_AFTER; step++) offsets.push_back(abort_point + step);
    foreach (tail[index]) offsets.push_back(abort_point + tail[index]);
    if (reported >= 0) offsets.push_back(reported);
    offsets.sort();
    foreach (offsets[index]) begin
      int offset = offsets[index];
      if (offset < lowest || taken.exists(offset)) continue;
      if (cause inside {"abort_nack", "busy_nack", "drain"} && offset >= 0 && offset < beats) continue;
      taken[offset] = 1;
    end
    $display("%0d offsets around the abort point at d %0d", taken.num(), abort_point);
    if (taken.num() + 1 > env.chunks)
      env.fail($sformatf("the sweep needs %0d chunks, the generator gave %0d", taken.num() + 1, env.chunks));

    foreach (taken[offset]) begin
      if (chunk >= env.chunks) break;
      exchange(chunk++, 1, offset, ended, kind);
      chunks++;
      if (!ended) begin
        env.fail("a chunk never ended, so the sweep stops");
        break;
      end
    end

    // Sums at every member
    for (int index = 0; index < chunk; index++)
      foreach (env.members[position])
        if (!env.members[position].done[index] || env.members[position].results[index] != 1)
          env.fail($sformatf("rank %0d: %0d results of chunk %0d, expected 1", env.members[position].rank,
                             env.members[position].results[index], index));

    // Summary
    $display("cause %s: %0d crossing chunks, %0d result first, %0d abort first, %0d neither", cause, chunks,
             classes[CROSS_RESULT_FIRST], classes[CROSS_ABORT_FIRST], classes[CROSS_NEITHER]);
    if (classes[CROSS_RESULT_FIRST] == 0 || classes[CROSS_ABORT_FIRST] == 0)
      env.fail("the sweep did not show both orders");
    if (reported >= 0 && !measured.exists(reported)) env.fail($sformatf("no result was taken at d %0d", reported));

    // Group totals
    env.hosts[0].write(`KAY_REG_GROUP_SEL, group.gid);
    env.hosts[0].read(`KAY_REG_GROUP_DONE, value);
    if (value != chunks - !ended) env.fail($sformatf("GROUP_DONE %0d, expected %0d", value, chunks - !ended));
    if (classes[CROSS_NEITHER] == 0) begin
      count = classes[CROSS_ABORT_FIRST];
      env.hosts[0].read(`KAY_REG_GROUP_ABRT, value);
      if (value != count) env.fail($sformatf("GROUP_ABRT %0d, expected %0d", value, count));
      tree_group_counter(env, 0, `KAY_GCNT_ABORTED, count, count, "aborted");
      tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, count, count, "tree_error");
      tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, chunks, chunks, "completed");

      // Every counter of every port, where those of no check stay at zero
      for (int port = 0; port < env.ports; port++)
        for (int set = 0; set < 2; set++)
          for (int index = 0; index < (set ? 6 : 16); index++) begin
            string name = key(port, set, index);
            int total = totals.exists(name) ? totals[name] : 0;
            if (second && set == 1 && index == `KAY_CNT2_UPLINK_LEFT && port inside {parent_ports}) total = chunks;
            if (set == 0) env.expect_counter(0, port, index, total, total, tree_counter_label(set, index));
            else env.expect_counter2(0, port, index, total, total, tree_counter_label(set, index));
          end
    end

    // The first attempt of every chunk moves the uplink away and back
    if (second) begin
      env.hosts[0].group_toggles(group.gid, count);
      if (count != 2 * chunks) env.fail($sformatf("GROUP_TOGGLES %0d, expected %0d", count, 2 * chunks));
      count = env.parent.link_acks[0] + env.parent.link_acks[1] - acks_before;
      if (count != chunks) env.fail($sformatf("%0d acknowledgements reached the parent, expected %0d", count, chunks));
    end

    env.hosts[0].teardown(group.gid);
    env.hosts[0].wait_free(group.gid, 5000);
  endtask
endclass

task automatic tree_test_cross(tree_env env, string cause = "");
  int reported = -1;
  int near = CROSS_BEFORE;
  tree_cross sweep;
  if (cause == "") void'($value$plusargs("CROSS=%s", cause));
  void'($value$plusargs("REPORTED=%d", reported));
  void'($value$plusargs("BEFORE=%d", near));
  if (!(cause inside {"timeout", "abort_nack", "busy_nack", "drain", "ecc", "bound", "link_timeout"})) begin
    env.fail($sformatf("no crossing cause %s", cause));
    return;
  end
  sweep = new(env, cause);
  sweep.run(reported, near);
endtask
