// ============================================================================
// kay_tree_tests_cross.svh
// Parent results that cross a leaf's local abort
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// The parent timeout sweep runs in single steps from CROSS_SPAN cycles below
// the measured abort point to CROSS_PAST cycles past it, after a few coarse
// steps. A later result could meet the members' new attempt waiting for the
// parent, which would be a legal accept of that attempt.

localparam int CROSS_SPAN = 60;
localparam int CROSS_PAST = 3;
localparam int CROSS_NACK_FIRST = -4;
localparam int CROSS_NACK_LAST = 20;
localparam int CROSS_SETTLE = 300;
localparam int CROSS_LIMIT = 6000;

typedef enum int {
  CROSS_NEITHER,
  CROSS_RESULT_FIRST,
  CROSS_ABORT_FIRST
} tree_cross_class_e;

// ----------------------------------------------------------------------------
// Packets on the ports of engine 0
// ----------------------------------------------------------------------------
// A packet leaving the engine is stamped with the cycle its header beat
// leaves, and one entering it with the cycle its last beat is taken.

class tree_cross_seen;
  bit     egress;
  int     port;
  int     opcode;
  int     chunk;
  int     rank;
  longint at;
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
    bit mid_packet = 0;
    bit [127:0] header;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        mid_packet = 0;
      end else if (vif.tvalid && vif.tready) begin
        if (!mid_packet) header = vif.tdata[127:0];
        if (egress ? !mid_packet : vif.tlast) note(egress, port, header);
        mid_packet = !vif.tlast;
      end
    end
  endtask

  function void note(bit egress, int port, bit [127:0] header);
    tree_cross_seen packet = new();
    packet.egress = egress;
    packet.port   = port;
    packet.opcode = header[3:0];
    packet.chunk  = header[31:16];
    packet.rank   = header[39:32];
    packet.at     = cycle;
    seen.push_back(packet);
  endfunction

  // Cycles of the matching packets from index first on; rank -1 is any rank
  function void times(int first, bit egress, int port, int opcode, int chunk, int rank,
                      output longint found[$]);
    found.delete();
    for (int index = first; index < seen.size(); index++)
      if (seen[index].egress == egress && seen[index].port == port && seen[index].opcode == opcode &&
          seen[index].chunk == chunk && (rank < 0 || seen[index].rank == rank))
        found.push_back(seen[index].at);
  endfunction

  function int count(int first, bit egress, int port, int opcode, int chunk, int rank = -1);
    longint found[$];
    times(first, egress, port, opcode, chunk, rank, found);
    return found.size();
  endfunction
endclass

// ----------------------------------------------------------------------------
// Crossing sweep
// ----------------------------------------------------------------------------

class tree_cross;
  tree_env           env;
  tree_cross_watch   watch;
  tree_group         group;
  string             cause;
  int                parent_port;
  int                member_ports[$];
  int                beats;
  int                lead = -1;
  int                abort_point = -1;
  int                values[string];
  int                earlier[string];
  int                expected[string];
  int                result_first;
  int                abort_first;
  int                unclassified;
  int                aborted_total;
  bit                measured[int];

  // state of the exchange in progress
  longint            pushed_at;
  longint            answer_at;
  int                nacks_sent;

  function new(tree_env env, string cause);
    this.env   = env;
    this.cause = cause;
    watch      = new(env);
    beats      = 1 + (4 * env.count + env.lanes - 1) / env.lanes;
  endfunction

  // --------------------------------------------------------------------------
  // Leaf group
  // --------------------------------------------------------------------------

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
    parent_port = group.parent_port;
    foreach (env.members[index])
      if (!(env.members[index].port inside {member_ports}))
        member_ports.push_back(env.members[index].port);
  endfunction

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  function void add(string name, int value);
    values[name] = (values.exists(name) ? values[name] : 0) + value;
  endfunction

  task read_counters();
    int value;
    bit [31:0] word;
    values.delete();
    env.hosts[0].counter(parent_port, `KAY_RSN_PROTOCOL, value);
    add("parent protocol", value);
    env.hosts[0].counter(parent_port, `KAY_RSN_LATE, value);
    add("parent late", value);
    env.hosts[0].counter(parent_port, `KAY_RSN_ACCEPTED, value);
    add("parent accepted", value);
    env.hosts[0].counter2(parent_port, `KAY_CNT2_PARTIAL_SENT, value);
    add("parent partial_sent", value);
    env.hosts[0].counter2(parent_port, `KAY_CNT2_ACK_SENT, value);
    add("parent ack_sent", value);
    env.hosts[0].counter2(parent_port, `KAY_CNT2_PARENT_NACK, value);
    add("parent parent_nack", value);
    foreach (member_ports[index]) begin
      int port = member_ports[index];
      env.hosts[0].counter(port, `KAY_RSN_ACCEPTED, value);
      add("member accepted", value);
      env.hosts[0].counter(port, `KAY_RSN_BUSY, value);
      add("member busy", value);
      env.hosts[0].counter(port, `KAY_RSN_DUPLICATE, value);
      add("member duplicate", value);
      env.hosts[0].counter(port, `KAY_RSN_LATE, value);
      add("member late", value);
      env.hosts[0].counter(port, `KAY_CNT_ABORT_SENT, value);
      add("member abort_sent", value);
      env.hosts[0].counter(port, `KAY_CNT_RESULT_SENT, value);
      add("member result_sent", value);
      env.hosts[0].counter(port, `KAY_CNT_NACK_SENT, value);
      add("member nack_sent", value);
    end
    for (int index = 0; index < 8; index++) begin
      if (index == `KAY_GCNT_SATURATED) continue;
      env.hosts[0].group_counter(group.gid, index, value);
      add({"group ", tree_group_counter_label(index)}, value);
    end
    env.hosts[0].write(`KAY_REG_GROUP_SEL, group.gid);
    env.hosts[0].read(`KAY_REG_GROUP_DONE, word);
    add("GROUP_DONE", word);
    env.hosts[0].read(`KAY_REG_GROUP_ABRT, word);
    add("GROUP_ABRT", word);
  endtask

  function void expect_counters(int chunk, int offset);
    foreach (expected[name]) begin
      int change;
      if (!values.exists(name) || !earlier.exists(name)) begin
        env.fail($sformatf("chunk %0d: no counter %s", chunk, name));
        continue;
      end
      change = values[name] - earlier[name];
      if (change != expected[name])
        env.fail($sformatf("chunk %0d, d %0d: %s rose by %0d, expected %0d", chunk, offset, name,
                           change, expected[name]));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Parent's packets
  // --------------------------------------------------------------------------

  // Pushed so that the last beat is taken in the target cycle, once the
  // cycles from a push to its header beat are known
  task push_at(tree_packet packet, longint target);
    longint when = target - lead - (packet.beats.size() - 1);
    if (when < cycle)
      env.fail($sformatf("a packet due at cycle %0d was pushed %0d cycles late", target, cycle - when));
    while (cycle < when) @(posedge env.clk_if.clk);
    push(packet);
  endtask

  function void push(tree_packet packet);
    int chunk = packet.chunk();
    if (packet.opcode() == `KAY_OP_RESULT) env.parent.results_sent[chunk]++;
    else nacks_sent++;
    pushed_at = cycle;
    env.drivers[0][parent_port].push(packet);
  endfunction

  function tree_packet result(int chunk);
    return env.parent.reply(`KAY_OP_RESULT, chunk, 0);
  endfunction

  function tree_packet nack(int chunk);
    case (cause)
      "abort_nack": return env.parent.reply(`KAY_OP_NACK_ABORT, chunk, 0);
      "busy_nack": return env.parent.reply(`KAY_OP_NACK_BUSY, chunk, 0);
      default: return env.parent.reply(`KAY_OP_NACK_DRAIN, chunk, 0);
    endcase
  endfunction

  task wait_partials(int chunk, int partials);
    longint start = cycle;
    while (env.parent.partials[chunk] < partials && cycle - start < CROSS_LIMIT)
      @(posedge env.clk_if.clk);
    if (env.parent.partials[chunk] < partials)
      env.fail($sformatf("chunk %0d: partial %0d did not reach the parent", chunk, partials));
  endtask

  // Header cycle of the given partial as it leaves the parent port
  task wait_header(int mark, int chunk, int partials, output longint at);
    longint found[$];
    longint start = cycle;
    at = -1;
    do begin
      watch.times(mark, 1, parent_port, `KAY_OP_CONTRIB, chunk, -1, found);
      if (found.size() >= partials) begin
        at = found[partials-1];
        return;
      end
      @(posedge env.clk_if.clk);
    end while (cycle - start < CROSS_LIMIT);
    env.fail($sformatf("chunk %0d: partial %0d did not leave", chunk, partials));
  endtask

  function bit members_done(int chunk);
    foreach (env.members[index]) if (!env.members[index].done[chunk]) return 0;
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // One chunk
  // --------------------------------------------------------------------------
  // Without a crossing result the parent timeout chunk measures the abort
  // point, and a chunk of the NACK causes is answered at once. Every partial
  // after the attempt's own is answered with the result, as the parent's
  // replay would be. ended stays 0 when the members never get the result.

  task exchange(int chunk, bit crossing, int offset, output bit ended);
    int mark;
    int partials_of_attempt = cause == "timeout" || (crossing && cause != "drain") ? 2 : 1;
    int answered;
    bit late_nack;
    int busy = 0;
    int contributions = 0;
    int results_total = 0;
    int aborts_total = 0;
    bit all_results = 1;
    bit no_aborts = 1;
    bit aborts_before = 1;
    int acks_attempt = 0;
    int acks_later = 0;
    int new_partials;
    int protocol;
    int measured_offset = offset;
    longint anchor;
    longint first_new;
    longint first_abort = -1;
    longint start;
    longint partials[$];
    longint acks[$];
    longint found[$];
    longint nacks_in[$];
    tree_cross_class_e kind;
    string seen_text;

    ended = 0;
    nacks_sent = 0;
    answer_at = -1;
    read_counters();
    earlier = values;
    env.hosts[0].write(`KAY_REG_ERR_CLR, 1);
    env.hosts[0].clear_interrupts(32'h7F);
    mark = watch.seen.size();
    foreach (env.members[index]) env.members[index].send(chunk);

    // Parent's answers to the attempt
    if (cause == "timeout") begin
      wait_header(mark, chunk, 2, anchor);
      if (crossing) push_at(result(chunk), anchor + offset);
    end else if (!crossing) begin
      wait_partials(chunk, 1);
      push(result(chunk));
      answer_at = pushed_at;
    end else begin
      longint target;
      wait_partials(chunk, 1);
      if (cause != "drain") begin
        push(nack(chunk));
        wait_partials(chunk, 2);
      end
      target = cycle + lead + beats + 2 + (offset < 0 ? -offset : 0);
      if (offset < 0) begin
        push_at(result(chunk), target + offset);
        push_at(nack(chunk), target);
      end else begin
        push_at(nack(chunk), target);
        push_at(result(chunk), target + offset);
      end
    end

    // Later attempts, answered with the result
    answered = partials_of_attempt;
    start = cycle;
    while (!members_done(chunk) || cycle - start < CROSS_SETTLE) begin
      if (env.parent.partials[chunk] > answered) begin
        answered = env.parent.partials[chunk];
        push(result(chunk));
        if (answer_at < 0) answer_at = pushed_at;
      end
      if (!members_done(chunk) && cycle - start > CROSS_LIMIT) begin
        env.fail($sformatf("chunk %0d, d %0d: the members hold no result after %0d cycles", chunk,
                           offset, CROSS_LIMIT));
        return;
      end
      @(posedge env.clk_if.clk);
    end
    ended = 1;

    // Cycles from a push to the header beat, from the first push of the test
    if (lead < 0) begin
      watch.times(mark, 0, parent_port, `KAY_OP_RESULT, chunk, -1, found);
      if (found.size() == 0 || answer_at < 0) begin
        env.fail("no answer of the parent was taken");
      end else begin
        lead = int'(found[0] - answer_at) - (beats - 1);
        $display("[%0d] a pushed packet's header beat is taken %0d cycles after the push", cycle, lead);
      end
    end

    // Offset as taken
    if (crossing) begin
      watch.times(mark, 0, parent_port, `KAY_OP_RESULT, chunk, -1, found);
      if (cause != "timeout") begin
        tree_packet last_nack = nack(chunk);
        watch.times(mark, 0, parent_port, last_nack.opcode(), chunk, -1, nacks_in);
        if (nacks_in.size() > 0) anchor = nacks_in[nacks_in.size()-1];
      end
      if (found.size() > 0) measured_offset = int'(found[0] - anchor);
      if (measured_offset != offset)
        $display("chunk %0d: the result was taken at d %0d, not %0d", chunk, measured_offset, offset);
      measured[measured_offset] = 1;
    end
    late_nack = crossing && cause != "timeout" && measured_offset < 0;

    // What left the engine
    watch.times(mark, 1, parent_port, `KAY_OP_CONTRIB, chunk, -1, partials);
    watch.times(mark, 1, parent_port, `KAY_OP_ACK, chunk, -1, acks);
    new_partials = partials.size() - partials_of_attempt;
    first_new = new_partials > 0 ? partials[partials_of_attempt] : cycle + 1;
    foreach (acks[index])
      if (acks[index] < first_new) acks_attempt++;
      else acks_later++;
    seen_text = "";
    foreach (env.members[index]) begin
      tree_member member = env.members[index];
      int results = watch.count(mark, 1, member.port, `KAY_OP_RESULT, chunk, member.rank);
      watch.times(mark, 1, member.port, `KAY_OP_NACK_ABORT, chunk, member.rank, found);
      results_total += results;
      aborts_total += found.size();
      all_results &= results == 1;
      no_aborts &= found.size() == 0;
      aborts_before &= found.size() == 1 && found[0] < first_new;
      busy += watch.count(mark, 1, member.port, `KAY_OP_NACK_BUSY, chunk, member.rank);
      if (found.size() > 0 && (first_abort < 0 || found[0] < first_abort)) first_abort = found[0];
      seen_text = {seen_text, $sformatf(", rank %0d %0d results and %0d abort NACKs", member.rank,
                                        results, found.size())};
    end
    foreach (member_ports[index])
      contributions += watch.count(mark, 0, member_ports[index], `KAY_OP_CONTRIB, chunk);
    read_counters();
    protocol = values["parent protocol"] - earlier["parent protocol"];

    // Class of the outcome
    if (acks_attempt == 1 && acks_later == 0 && new_partials == 0 && all_results && no_aborts &&
        protocol == 0)
      kind = CROSS_RESULT_FIRST;
    else if (acks_attempt == 0 && acks_later == 1 && new_partials == 1 && all_results && aborts_before &&
             protocol == crossing)
      kind = CROSS_ABORT_FIRST;
    else kind = CROSS_NEITHER;
    seen_text = $sformatf({"%0d acknowledgements of the attempt and %0d later, %0d new partials, ",
                           "%0d results dropped as protocol%s, group aborted +%0d, tree_error +%0d"},
                          acks_attempt, acks_later, new_partials, protocol, seen_text,
                          values["group aborted"] - earlier["group aborted"],
                          values["group tree_error"] - earlier["group tree_error"]);
    if (crossing && acks.size() > 0)
      seen_text = {seen_text, $sformatf(", first acknowledgement %0d cycles after the %s", acks[0] - anchor,
                                        cause == "timeout" ? "resend's header" : "last NACK")};
    if (crossing && first_abort >= 0)
      seen_text = {seen_text, $sformatf(", first abort NACK %0d cycles after it", first_abort - anchor)};
    if (!crossing) begin
      tree_cross_class_e wanted = cause == "timeout" ? CROSS_ABORT_FIRST : CROSS_RESULT_FIRST;
      if (kind != wanted) begin
        env.fail($sformatf("chunk %0d without a crossing result: %s", chunk, seen_text));
        return;
      end
      if (cause == "timeout") begin
        watch.times(mark, 1, member_ports[0], `KAY_OP_NACK_ABORT, chunk, -1, found);
        abort_point = int'(found[0] - anchor);
        $display("[%0d] chunk %0d: with no result the abort NACKs leave %0d cycles after the resend",
                 cycle, chunk, abort_point);
      end
    end else begin
      string line = $sformatf("chunk %0d, d %0d: %s", chunk, measured_offset,
                              kind == CROSS_RESULT_FIRST ? "result first" :
                              kind == CROSS_ABORT_FIRST ? "abort first" : "neither");
      $display("[%0d] %s", cycle, line);
      if (kind == CROSS_RESULT_FIRST) result_first++;
      else if (kind == CROSS_ABORT_FIRST) abort_first++;
      else begin
        unclassified++;
        env.fail($sformatf("chunk %0d, d %0d: neither order, %s", chunk, measured_offset, seen_text));
        return;
      end
    end
    aborted_total += kind == CROSS_ABORT_FIRST;

    // Counters against the class
    expected.delete();
    expected["parent protocol"] = crossing && kind == CROSS_ABORT_FIRST;
    expected["parent late"] = late_nack;
    expected["parent accepted"] = 0;
    expected["parent partial_sent"] = partials.size();
    expected["parent ack_sent"] = acks.size();
    expected["parent parent_nack"] = nacks_sent - late_nack;
    expected["member accepted"] = contributions - busy;
    expected["member busy"] = busy;
    expected["member duplicate"] = 0;
    expected["member late"] = 0;
    expected["member abort_sent"] = aborts_total;
    expected["member result_sent"] = results_total;
    expected["member nack_sent"] = busy;
    expected["group accepted"] = contributions - busy + 1;
    expected["group fault"] = expected["parent protocol"];
    expected["group redundant"] = late_nack;
    expected["group nacked"] = busy;
    expected["group completed"] = 1;
    expected["group aborted"] = kind == CROSS_ABORT_FIRST;
    expected["group tree_error"] = kind == CROSS_ABORT_FIRST;
    expected["GROUP_DONE"] = 1;
    expected["GROUP_ABRT"] = kind == CROSS_ABORT_FIRST;
    expect_counters(chunk, measured_offset);
    if (contributions != (kind == CROSS_ABORT_FIRST ? 4 : 2) + busy)
      env.fail($sformatf("chunk %0d: %0d contributions with %0d busy NACKs", chunk, contributions, busy));

    expect_capture(chunk, measured_offset, kind == CROSS_ABORT_FIRST,
                   crossing && kind == CROSS_ABORT_FIRST, late_nack);
  endtask

  // First-error capture and interrupt causes of one chunk. An abort first
  // gives a tree error and the protocol drop of the result, and the capture
  // may hold either, because the specification does not order the tree
  // error's event against the later decision.
  task expect_capture(int chunk, int offset, bit tree_error, bit protocol, bit late);
    bit [31:0] info;
    bit [31:0] captured;
    bit [31:0] status;
    bit [31:0] wanted[$];
    bit [31:0] causes = 0;
    bit [31:0] drop = {8'(group.uplink_rank), 8'(group.uplink_group), 5'd0, 3'(parent_port), 8'd0};
    if (tree_error) wanted.push_back({8'd0, 8'(group.gid), 8'd0, 2'b00, 2'd2, 4'd0});
    if (protocol) wanted.push_back(drop | `KAY_RSN_PROTOCOL);
    if (late) wanted.push_back(drop | `KAY_RSN_LATE);
    if (wanted.size() > 0) causes |= 1 << `KAY_INT_FIRST_ERROR;
    if (tree_error) causes |= 1 << `KAY_INT_TREE_ERROR;
    env.hosts[0].read(`KAY_REG_ERR_INFO, info);
    env.hosts[0].read(`KAY_REG_ERR_CHUNK, captured);
    env.hosts[0].interrupts(status);
    if (wanted.size() == 0) begin
      if (info[7])
        env.fail($sformatf("chunk %0d, d %0d: ERR_INFO %08h holds an error", chunk, offset, info));
    end else if (!info[7] || info[6] != (wanted.size() > 1) ||
                 !({info[31:8], 2'b00, info[5:0]} inside {wanted}) || captured[15:0] != 16'(chunk)) begin
      string text = "";
      foreach (wanted[index]) text = {text, $sformatf(" %08h", wanted[index] | 1 << 7)};
      env.fail($sformatf("chunk %0d, d %0d: ERR_INFO %08h ERR_CHUNK %0d, expected one of%s with more %0d",
                         chunk, offset, info, captured[15:0], text, wanted.size() > 1));
    end
    if (status != causes)
      env.fail($sformatf("chunk %0d, d %0d: INT_STATUS %08h, expected %08h", chunk, offset, status, causes));
  endtask

  // --------------------------------------------------------------------------
  // Sweep
  // --------------------------------------------------------------------------

  task run(int reported);
    bit offsets[int];
    int chunk = 0;
    bit ended;
    bit [31:0] value;

    build();
    env.start();
    watch.start();
    env.hosts[0].load(group);

    // Reference chunk, then the offsets
    exchange(chunk++, 0, 0, ended);
    if (!ended || lead < 0 || (cause == "timeout" && abort_point < 0)) begin
      env.fail("the chunk without a crossing result failed, so the sweep stops");
      return;
    end
    if (cause == "timeout") begin
      offsets[20] = 1;
      offsets[60] = 1;
      offsets[100] = 1;
      for (int offset = abort_point - CROSS_SPAN; offset <= abort_point + CROSS_PAST; offset++)
        offsets[offset] = 1;
      if (reported >= 0) offsets[reported] = 1;
    end else begin
      // On one port the result cannot end less than its own length after
      // the NACK's single beat
      for (int offset = CROSS_NACK_FIRST; offset <= CROSS_NACK_LAST; offset++)
        if (offset < 0 || offset >= beats) offsets[offset] = 1;
      $display("d from 0 to %0d cannot be sent on one port with %0d-beat results", beats - 1, beats);
    end
    if (offsets.num() + 1 > env.chunks)
      env.fail($sformatf("the sweep needs %0d chunks, the generator gave %0d", offsets.num() + 1,
                         env.chunks));
    foreach (offsets[offset]) begin
      if (chunk >= env.chunks) break;
      exchange(chunk++, 1, offset, ended);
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
    $display("cause %s: %0d crossing chunks, %0d result first, %0d abort first, %0d neither", cause,
             result_first + abort_first + unclassified, result_first, abort_first, unclassified);
    if (cause == "timeout") begin
      if (result_first == 0 || abort_first == 0)
        env.fail("the parent timeout sweep did not show both orders");
      if (reported >= 0 && !measured.exists(reported))
        env.fail($sformatf("no result was taken at d %0d", reported));
    end

    // Totals, where every chunk has a class
    env.hosts[0].write(`KAY_REG_GROUP_SEL, group.gid);
    env.hosts[0].read(`KAY_REG_GROUP_DONE, value);
    if (value != chunk - !ended) env.fail($sformatf("GROUP_DONE %0d, expected %0d", value, chunk - !ended));
    if (unclassified == 0) begin
      env.hosts[0].read(`KAY_REG_GROUP_ABRT, value);
      if (value != aborted_total) env.fail($sformatf("GROUP_ABRT %0d, expected %0d", value, aborted_total));
      tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, aborted_total, aborted_total, "tree_error");
    end

    env.hosts[0].teardown(group.gid);
    env.hosts[0].wait_free(group.gid, 5000);
  endtask
endclass

task automatic tree_test_cross(tree_env env);
  string cause = "timeout";
  int reported = -1;
  tree_cross sweep;
  void'($value$plusargs("CROSS=%s", cause));
  void'($value$plusargs("REPORTED=%d", reported));
  if (!(cause inside {"timeout", "abort_nack", "busy_nack", "drain"})) begin
    env.fail($sformatf("no crossing cause %s", cause));
    return;
  end
  sweep = new(env, cause);
  sweep.run(reported);
endtask
