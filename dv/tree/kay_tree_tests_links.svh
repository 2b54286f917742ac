// ============================================================================
// kay_tree_tests_links.svh
// Directed second-tree cases on one engine
// ============================================================================

// ----------------------------------------------------------------------------
// Packets leaving engine 0
// ----------------------------------------------------------------------------
// The watch keeps the header beat, port and cycle of every packet that leaves
// engine 0, sampled on the egress handshake as the sinks sample it.

class links_seen;
  longint     at;
  int         port;
  tree_packet packet;
endclass

class links_watch;
  tree_env   env;
  links_seen seen[$];

  function new(tree_env env);
    this.env = env;
  endfunction

  task start();
    for (int port = 0; port < env.ports; port++) begin
      automatic int index = port;
      fork
        watch(index);
      join_none
    end
  endtask

  task watch(int port);
    virtual kay_axis_if vif = egress_ports[0][port];
    tree_packet packet;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        packet = null;
      end else if (vif.tvalid && vif.tready) begin
        if (packet == null) begin
          packet = new();
          packet.beats.push_back(vif.tdata);
          packet.keeps.push_back(vif.tkeep);
          packet.users.push_back(1'b0);
        end
        if (vif.tuser) packet.users[0] = 1'b1;
        if (vif.tlast) begin
          links_seen entry = new();
          entry.at = cycle;
          entry.port = port;
          entry.packet = packet;
          seen.push_back(entry);
          packet = null;
        end
      end
    end
  endtask

  // Packets of an opcode, for one chunk and port where these are not -1
  function int count(int opcode, int chunk = -1, int port = -1, int rank = -1);
    int total = 0;
    foreach (seen[index])
      if (seen[index].packet.opcode() == opcode && (chunk < 0 || seen[index].packet.chunk() == chunk) &&
          (port < 0 || seen[index].port == port) && (rank < 0 || seen[index].packet.rank() == rank))
        total++;
    return total;
  endfunction

  // The packet of that kind at the given place in order, from 0, or null
  function links_seen nth(int opcode, int chunk, int place, int port = -1, int rank = -1);
    int found = 0;
    foreach (seen[index])
      if (seen[index].packet.opcode() == opcode && (chunk < 0 || seen[index].packet.chunk() == chunk) &&
          (port < 0 || seen[index].port == port) && (rank < 0 || seen[index].packet.rank() == rank)) begin
        if (found == place) return seen[index];
        found++;
      end
    return null;
  endfunction

  // Packets of an opcode after a cycle
  function int count_after(int opcode, longint after, int port = -1);
    int total = 0;
    foreach (seen[index])
      if (seen[index].packet.opcode() == opcode && seen[index].at > after && (port < 0 || seen[index].port == port))
        total++;
    return total;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Shared steps
// ----------------------------------------------------------------------------

task automatic links_wait_count(tree_env env, links_watch watch, int opcode, int chunk, int port, int target,
                                int cycles, string what);
  longint start = cycle;
  while (watch.count(opcode, chunk, port) < target) begin
    if (cycle - start > cycles) begin
      env.fail($sformatf("%s did not happen within %0d cycles", what, cycles));
      return;
    end
    @(posedge env.clk_if.clk);
  end
endtask

task automatic links_expect_state(tree_env env, int engine, bit [31:0] link, int toggles, string what);
  bit [31:0] value;
  int count;
  env.hosts[engine].group_link(env.groups[engine].gid, value);
  if (value != link)
    env.fail($sformatf("engine %0d %s: GROUP_LINK %08h, expected %08h", engine, what, value, link));
  env.hosts[engine].group_toggles(env.groups[engine].gid, count);
  if (count != toggles)
    env.fail($sformatf("engine %0d %s: GROUP_TOGGLES %0d, expected %0d", engine, what, count, toggles));
endtask

// GROUP_LINK of a leaf: [0] current uplink, [3:2] generation
function automatic bit [31:0] links_uplink(bit current, int generation);
  return {28'd0, 2'(generation), 1'b0, current};
endfunction

task automatic links_expect_interrupt(tree_env env, bit expected, string what);
  bit [31:0] value;
  env.hosts[0].interrupts(value);
  if (value[`KAY_INT_LINK_TOGGLE] != expected)
    env.fail($sformatf("%s: link_toggle cause %0d, expected %0d", what, value[`KAY_INT_LINK_TOGGLE], expected));
endtask

task automatic links_expect_no_errors(tree_env env, int engine);
  tree_group_counter(env, engine, `KAY_GCNT_TREE_ERROR, 0, 0, "tree_error");
  tree_group_counter(env, engine, `KAY_GCNT_ABORTED, 0, 0, "aborted");
  tree_group_record(env, engine, 3, 0, "tree_error");
endtask

// ----------------------------------------------------------------------------
// One leaf under the test as its parent
// ----------------------------------------------------------------------------
// The leaf's members sit on port 0, its second parent port is 2 and its
// parent port 3. The parent model only records what reaches it, and the test
// answers on the port it chooses.

function automatic void links_leaf(tree_env env, int epoch);
  env.build_single(epoch);
  if (!env.second_links || env.ports != 4) begin
    env.fail("the leaf cases need the generator's second links and four ports");
    env.finish();
  end
  env.groups[0].retries = 2;
  env.groups[0].ptimeout = 1500;
  env.groups[0].quota = 4;
  env.parent.test_answers = 1;
endfunction

task automatic links_start(tree_env env, links_watch watch);
  env.start();
  watch.start();
  env.load_all();
endtask

task automatic links_command(tree_env env, bit uplink);
  bit [31:0] status;
  env.hosts[0].link(env.groups[0].gid, uplink, status);
  if (status[1] || !status[2]) env.fail($sformatf("LINK to uplink %0d ended with CMD_STATUS %08h", uplink, status));
endtask

function automatic int links_up_port(tree_env env, bit second);
  return second ? env.groups[0].parent2_port : env.groups[0].parent_port;
endfunction

// Answer from the parent, pushed into the chosen parent port at once
function automatic void links_answer(tree_env env, int opcode, int chunk, bit second, bit held = 0);
  tree_packet packet = env.parent.reply(opcode, chunk, 0);
  packet.beats[0][`KAY_HDR_HELD] = held;
  env.drivers[0][links_up_port(env, second)].push(packet);
endfunction

function automatic void links_answer_later(tree_env env, int opcode, int chunk, bit second, bit held, int after);
  fork
    begin
      repeat (after) @(posedge env.clk_if.clk);
      links_answer(env, opcode, chunk, second, held);
    end
  join_none
endfunction

function automatic void links_send_chunk(tree_env env, int chunk);
  env.member_at[0][0].send(chunk);
  env.member_at[0][1].send(chunk);
endfunction

// The partial of a chunk at a place in order left on the given link with the
// given generation
function automatic links_seen links_expect_partial(tree_env env, links_watch watch, int chunk, int place, bit second,
                                                   int generation, string what);
  links_seen entry = watch.nth(`KAY_OP_CONTRIB, chunk, place);
  if (entry == null) begin
    env.fail($sformatf("%s: no partial %0d of chunk %0d", what, place, chunk));
    return null;
  end
  if (entry.port != links_up_port(env, second) || entry.packet.link_gen() != generation)
    env.fail($sformatf("%s: partial %0d of chunk %0d on port %0d with generation %0d, expected port %0d and %0d",
                       what, place, chunk, entry.port, entry.packet.link_gen(), links_up_port(env, second),
                       generation));
  return entry;
endfunction

task automatic links_wait_done(tree_env env, int chunk, int cycles);
  longint start = cycle;
  while (!(env.member_at[0][0].done[chunk] && env.member_at[0][1].done[chunk])) begin
    if (cycle - start > cycles) begin
      env.fail($sformatf("chunk %0d not done at both members within %0d cycles", chunk, cycles));
      return;
    end
    @(posedge env.clk_if.clk);
  end
endtask

// The counters of toggles that left each parent port
task automatic links_expect_left(tree_env env, int first, int second);
  env.expect_counter2(0, links_up_port(env, 0), `KAY_CNT2_UPLINK_LEFT, first, first, "uplink_left");
  env.expect_counter2(0, links_up_port(env, 1), `KAY_CNT2_UPLINK_LEFT, second, second, "uplink_left");
endtask

// Two slots time out together: chunk 0's last member on port 0 and chunk 1's
// on port 1 arrive in one cycle, and the parent stays silent
task automatic links_test_timeout_pair(tree_env env);
  links_watch watch = new(env);
  links_seen first;
  links_seen resend;
  links_leaf(env, 40);
  env.groups[0].port_mask[0][1] = 1'b0;
  env.groups[0].port_mask[1][1] = 1'b1;
  env.member_at[0][1].port = 1;
  links_start(env, watch);

  env.member_at[0][1].send(0);
  env.member_at[0][0].send(1);
  tree_wait(env, 100);
  env.member_at[0][0].send(0);
  env.member_at[0][1].send(1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, -1, -1, 2, 2000, "the first partials");
  links_wait_count(env, watch, `KAY_OP_CONTRIB, -1, -1, 4, 2500, "the resends after the parent timeouts");
  tree_wait(env, 100);
  for (int chunk = 0; chunk < 2; chunk++) begin
    first = links_expect_partial(env, watch, chunk, 0, 0, 0, "first send");
    resend = links_expect_partial(env, watch, chunk, 1, 1, 1, "resend after the parent timeout");
    if (first != null && resend != null && resend.at - first.at < env.groups[0].ptimeout)
      env.fail($sformatf("chunk %0d resent %0d cycles after its first send", chunk, resend.at - first.at));
  end
  if (watch.count(`KAY_OP_CONTRIB) != 4) env.fail($sformatf("%0d partials, expected 4", watch.count(`KAY_OP_CONTRIB)));

  for (int chunk = 0; chunk < 2; chunk++) links_answer(env, `KAY_OP_RESULT, chunk, 1);
  for (int chunk = 0; chunk < 2; chunk++) links_wait_done(env, chunk, 2000);
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(1, 1), 1, "after two timeouts");
  links_expect_left(env, 1, 0);
  links_expect_interrupt(env, 1, "after two timeouts");
  if (env.parent.link_acks[0] != 0 || env.parent.link_acks[1] != 2)
    env.fail($sformatf("acknowledgements %0d on the first link and %0d on the second, expected 0 and 2",
                       env.parent.link_acks[0], env.parent.link_acks[1]));
  links_expect_no_errors(env, 0);
endtask

// A parent timeout and an abort with the held flag clear meet: in each round
// the abort of one chunk reaches the engine near the parent timeout of the
// other, and the group toggles once
task automatic links_test_abort_timeout(tree_env env);
  links_watch watch = new(env);
  int offsets[3] = '{-24, 0, 24};
  bit current = 0;
  links_leaf(env, 41);
  links_start(env, watch);
  for (int round = 0; round < 3; round++) begin
    int quiet = 2 * round;
    int aborted = 2 * round + 1;
    links_seen first;
    links_seen other;
    longint toggled;
    links_send_chunk(env, quiet);
    tree_wait(env, 30);
    links_send_chunk(env, aborted);
    links_wait_count(env, watch, `KAY_OP_CONTRIB, aborted, -1, 1, 2000, "the first partial of the aborted chunk");
    first = links_expect_partial(env, watch, quiet, 0, current, round, "first send");
    other = links_expect_partial(env, watch, aborted, 0, current, round, "first send");
    if (first == null || other == null) return;

    // The abort reaches the ingress offset cycles before the parent timeout
    while (cycle < first.at + env.groups[0].ptimeout + offsets[round] - 12) @(posedge env.clk_if.clk);
    links_answer(env, `KAY_OP_NACK_ABORT, aborted, current);
    links_wait_count(env, watch, `KAY_OP_CONTRIB, quiet, -1, 2, 2000, "the resend of the silent chunk");
    links_wait_count(env, watch, `KAY_OP_CONTRIB, aborted, -1, 2, 2000, "the resend of the aborted chunk");
    toggled = cycle;
    current = !current;
    tree_wait(env, 100);
    for (int place = 1; place < watch.count(`KAY_OP_CONTRIB, quiet); place++)
      void'(links_expect_partial(env, watch, quiet, place, current, round + 1, "resend"));
    for (int place = 1; place < watch.count(`KAY_OP_CONTRIB, aborted); place++)
      void'(links_expect_partial(env, watch, aborted, place, current, round + 1, "resend"));
    links_answer(env, `KAY_OP_RESULT, quiet, current);
    links_answer(env, `KAY_OP_RESULT, aborted, current);
    links_wait_done(env, quiet, 2000);
    links_wait_done(env, aborted, 2000);
    links_expect_state(env, 0, links_uplink(current, round + 1), round + 1,
                       $sformatf("after round %0d, abort %0d cycles from the timeout", round, offsets[round]));

    // No partial moves until the hold-off has passed
    while (cycle < toggled + env.groups[0].ptimeout + 200) @(posedge env.clk_if.clk);
    if (watch.count_after(`KAY_OP_CONTRIB, toggled + 100) != 0)
      env.fail($sformatf("round %0d: partials sent after both chunks were done", round));
  end
  links_expect_left(env, 2, 1);
  links_expect_no_errors(env, 0);
endtask

// Busy NACKs beyond the retry limit neither toggle nor count
task automatic links_test_busy(tree_env env);
  links_watch watch = new(env);
  links_leaf(env, 42);
  links_start(env, watch);
  links_send_chunk(env, 0);
  for (int busy = 0; busy < 5; busy++) begin
    links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, busy + 1, 2000, $sformatf("partial %0d", busy));
    links_answer_later(env, `KAY_OP_NACK_BUSY, 0, busy % 2, 0, 30);
  end
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 6, 2000, "the partial after five busy NACKs");
  links_answer(env, `KAY_OP_RESULT, 0, 0);
  links_wait_done(env, 0, 2000);
  for (int place = 0; place < 6; place++) void'(links_expect_partial(env, watch, 0, place, 0, 0, "busy resend"));
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(0, 0), 0, "after busy NACKs");
  links_expect_left(env, 0, 0);
  links_expect_interrupt(env, 0, "after busy NACKs");
  links_expect_no_errors(env, 0);
endtask

// Aborts with the held flag set beyond the retry limit neither toggle nor
// count; an abort with the flag clear then toggles
task automatic links_test_abort_held(tree_env env);
  links_watch watch = new(env);
  links_leaf(env, 43);
  links_start(env, watch);
  links_send_chunk(env, 0);
  for (int abort = 0; abort < 5; abort++) begin
    links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, abort + 1, 2000, $sformatf("partial %0d", abort));
    links_answer_later(env, `KAY_OP_NACK_ABORT, 0, abort % 2, 1, 30);
  end
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 6, 2000, "the partial after five held aborts");
  links_answer(env, `KAY_OP_RESULT, 0, 0);
  links_wait_done(env, 0, 2000);
  for (int place = 0; place < 6; place++) void'(links_expect_partial(env, watch, 0, place, 0, 0, "held resend"));
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(0, 0), 0, "after held aborts");
  links_expect_no_errors(env, 0);

  links_send_chunk(env, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 1, -1, 1, 2000, "the partial of chunk 1");
  links_answer_later(env, `KAY_OP_NACK_ABORT, 1, 0, 0, 30);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 1, -1, 2, 2000, "the resend after an abort");
  void'(links_expect_partial(env, watch, 1, 1, 1, 1, "resend after an abort with the held flag clear"));
  links_answer(env, `KAY_OP_RESULT, 1, 1);
  links_wait_done(env, 1, 2000);
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(1, 1), 1, "after an abort with the held flag clear");
  links_expect_left(env, 1, 0);
  links_expect_interrupt(env, 1, "after an abort with the held flag clear");
endtask

// Chunks 0 and 1 wait on the first link. The abort of chunk 0 toggles the
// group, and the scanner resends chunk 1 on the second link. The parent's
// abort of chunk 1, sent before that resend arrived, finds the slot's last
// send on the current link inside the hold-off and must not toggle back.
task automatic links_test_holdoff(tree_env env);
  links_watch watch = new(env);
  links_seen moved;
  int hold = 0;
  links_leaf(env, 44);
  // Chunk 0 meets three counted aborts
  env.groups[0].retries = 3;
  links_start(env, watch);
  hold = env.groups[0].ptimeout;
  links_send_chunk(env, 0);
  links_send_chunk(env, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, -1, -1, 2, 2000, "the first partials");
  links_answer_later(env, `KAY_OP_NACK_ABORT, 0, 0, 0, 30);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 2, 2000, "the resend of chunk 0");
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 1, -1, 2, 200, "the scanner's resend of chunk 1");
  moved = links_expect_partial(env, watch, 0, 1, 1, 1, "resend after the abort");
  void'(links_expect_partial(env, watch, 1, 1, 1, 1, "scanner resend"));
  if (moved == null) return;

  // The crossing abort of chunk 1, on the old link
  links_answer(env, `KAY_OP_NACK_ABORT, 1, 0);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 1, -1, 3, 200, "the resend after the crossing abort");
  void'(links_expect_partial(env, watch, 1, 2, 1, 1, "resend after the crossing abort"));

  // An abort of chunk 0 late in the hold-off
  while (cycle < moved.at + hold - 300) @(posedge env.clk_if.clk);
  links_answer(env, `KAY_OP_NACK_ABORT, 0, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 3, 200, "the resend after an abort in the hold-off");
  void'(links_expect_partial(env, watch, 0, 2, 1, 1, "resend after an abort in the hold-off"));
  links_answer(env, `KAY_OP_RESULT, 1, 1);
  links_wait_done(env, 1, 2000);
  links_expect_state(env, 0, links_uplink(1, 1), 1, "inside the hold-off");

  // Past the hold-off the next abort toggles back
  while (cycle < moved.at + hold + 100) @(posedge env.clk_if.clk);
  if (watch.count(`KAY_OP_CONTRIB, 0) != 3)
    env.fail($sformatf("%0d partials of chunk 0 before the abort after the hold-off, expected 3",
                       watch.count(`KAY_OP_CONTRIB, 0)));
  links_answer(env, `KAY_OP_NACK_ABORT, 0, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 4, 200, "the resend after the hold-off");
  void'(links_expect_partial(env, watch, 0, 3, 0, 2, "resend after an abort past the hold-off"));
  links_answer(env, `KAY_OP_RESULT, 0, 0);
  links_wait_done(env, 0, 2000);
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(0, 2), 2, "after the hold-off");

  // A LINK starts the same hold-off
  links_command(env, 1);
  links_send_chunk(env, 2);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 2, -1, 1, 2000, "the partial of chunk 2");
  void'(links_expect_partial(env, watch, 2, 0, 1, 3, "first send after LINK"));
  links_answer(env, `KAY_OP_NACK_ABORT, 2, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 2, -1, 2, 200, "the resend after an abort in the hold-off of LINK");
  void'(links_expect_partial(env, watch, 2, 1, 1, 3, "resend after an abort in the hold-off of LINK"));
  links_answer(env, `KAY_OP_RESULT, 2, 1);
  links_wait_done(env, 2, 2000);
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(1, 3), 2, "after an abort in the hold-off of LINK");
  links_expect_left(env, 1, 1);
  links_expect_no_errors(env, 0);
endtask

// A counted event beyond the retry limit ends the chunk locally and does
// not toggle, though it is due: an abort toggles, the parent timeout of the
// resend toggles back, and the next parent timeout is the third counted
// event of a group with two retries
task automatic links_test_retry_limit(tree_env env);
  links_watch watch = new(env);
  links_seen last;
  links_seen aborted;
  links_leaf(env, 49);
  links_start(env, watch);
  links_send_chunk(env, 0);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 1, 2000, "the first partial");
  links_answer_later(env, `KAY_OP_NACK_ABORT, 0, 0, 0, 30);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 2, 300, "the resend after the abort");
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 3, 2000, "the resend after the parent timeout");
  links_wait_count(env, watch, `KAY_OP_NACK_ABORT, 0, -1, 1, 2000, "the local abort");
  void'(links_expect_partial(env, watch, 0, 1, 1, 1, "resend after the abort"));
  last = links_expect_partial(env, watch, 0, 2, 0, 2, "resend after the parent timeout");
  aborted = watch.nth(`KAY_OP_NACK_ABORT, 0, 0);
  if (last != null && aborted != null &&
      (aborted.at - last.at < env.groups[0].ptimeout - 50 || aborted.at - last.at > env.groups[0].ptimeout + 200))
    env.fail($sformatf("local abort %0d cycles after the last resend, expected %0d", aborted.at - last.at,
                       env.groups[0].ptimeout));
  if (aborted != null && watch.count(`KAY_OP_CONTRIB, 0) - watch.count_after(`KAY_OP_CONTRIB, aborted.at) != 3)
    env.fail($sformatf("%0d partials before the local abort, expected 3",
                       watch.count(`KAY_OP_CONTRIB, 0) - watch.count_after(`KAY_OP_CONTRIB, aborted.at)));
  tree_wait(env, 100);
  links_expect_state(env, 0, links_uplink(0, 2), 2, "after the retry limit");
  links_expect_left(env, 1, 1);
  tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, 1, 1, "tree_error");
  tree_group_record(env, 0, 3, 1, "tree_error");

  // The members' resends start a new attempt on the current uplink
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 4, 3000, "the partial of the new attempt");
  void'(links_expect_partial(env, watch, 0, 3, 0, 2, "first send of the new attempt"));
  links_answer_later(env, `KAY_OP_RESULT, 0, 0, 0, 30);
  links_wait_done(env, 0, 3000);
endtask

// Busy NACKs and held aborts, never a result: the slot ends locally at
// (retries + 1) parent timeouts after its first send, not at the retry limit
task automatic links_test_time_bound(tree_env env);
  links_watch watch = new(env);
  links_seen first;
  links_seen aborted;
  longint bound;
  int answered = 0;
  int earlier;
  longint start;
  links_leaf(env, 45);
  links_start(env, watch);
  bound = (env.groups[0].retries + 1) * env.groups[0].ptimeout;
  links_send_chunk(env, 0);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 1, 2000, "the first partial");
  start = cycle;
  first = watch.nth(`KAY_OP_CONTRIB, 0, 0);

  // Answers stop short of the bound, so that none meets the new attempt
  while (watch.count(`KAY_OP_NACK_ABORT, 0) == 0 && cycle - start < bound + 2000) begin
    if (watch.count(`KAY_OP_CONTRIB, 0) > answered && cycle - first.at < bound - 150) begin
      links_answer_later(env, answered % 2 ? `KAY_OP_NACK_ABORT : `KAY_OP_NACK_BUSY, 0, 0, answered % 2, 30);
      answered++;
    end
    @(posedge env.clk_if.clk);
  end
  aborted = watch.nth(`KAY_OP_NACK_ABORT, 0, 0);
  if (aborted == null) begin
    env.fail($sformatf("no local abort within %0d cycles of the first partial", bound + 2000));
    return;
  end
  $display("time bound: %0d partials, local abort %0d cycles after the first, bound %0d", answered,
           aborted.at - first.at, bound);
  if (aborted.at - first.at < bound - 50 || aborted.at - first.at > bound + 200)
    env.fail($sformatf("local abort %0d cycles after the first partial, expected %0d", aborted.at - first.at, bound));
  if (answered <= env.groups[0].retries + 1)
    env.fail($sformatf("%0d partials before the local abort, no more than the retry limit", answered));
  earlier = watch.count(`KAY_OP_CONTRIB, 0) - watch.count_after(`KAY_OP_CONTRIB, aborted.at);
  for (int place = 0; place < earlier; place++) void'(links_expect_partial(env, watch, 0, place, 0, 0, "resend"));

  // The members' resends start a new attempt
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, earlier + 1, 3000, "the partial of the new attempt");
  links_answer_later(env, `KAY_OP_RESULT, 0, 0, 0, 30);
  links_wait_done(env, 0, 3000);
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(0, 0), 0, "after the time bound");
  tree_group_counter(env, 0, `KAY_GCNT_TREE_ERROR, 1, 1, "tree_error");
  tree_group_counter(env, 0, `KAY_GCNT_ABORTED, 1, 1, "aborted");
  tree_group_record(env, 0, 3, 1, "tree_error");
endtask

// A result on the link that is not current is taken, and its
// acknowledgement leaves on the current uplink
task automatic links_test_result_other(tree_env env);
  links_watch watch = new(env);
  links_leaf(env, 46);
  links_start(env, watch);
  links_send_chunk(env, 0);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 1, 2000, "the partial of chunk 0");
  links_answer_later(env, `KAY_OP_RESULT, 0, 1, 0, 30);
  links_wait_done(env, 0, 2000);
  links_wait_count(env, watch, `KAY_OP_ACK, 0, -1, 1, 200, "the acknowledgement of chunk 0");

  links_command(env, 1);
  links_send_chunk(env, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 1, -1, 1, 2000, "the partial of chunk 1");
  void'(links_expect_partial(env, watch, 1, 0, 1, 1, "first send after LINK"));
  links_answer_later(env, `KAY_OP_RESULT, 1, 0, 0, 30);
  links_wait_done(env, 1, 2000);
  links_wait_count(env, watch, `KAY_OP_ACK, 1, -1, 1, 200, "the acknowledgement of chunk 1");
  tree_wait(env, 200);

  if (watch.count(`KAY_OP_ACK, 0, links_up_port(env, 0)) != 1 || watch.count(`KAY_OP_ACK, 0) != 1)
    env.fail($sformatf("chunk 0: %0d acknowledgements, %0d on the first link; expected one, there",
                       watch.count(`KAY_OP_ACK, 0), watch.count(`KAY_OP_ACK, 0, links_up_port(env, 0))));
  if (watch.count(`KAY_OP_ACK, 1, links_up_port(env, 1)) != 1 || watch.count(`KAY_OP_ACK, 1) != 1)
    env.fail($sformatf("chunk 1: %0d acknowledgements, %0d on the second link; expected one, there",
                       watch.count(`KAY_OP_ACK, 1), watch.count(`KAY_OP_ACK, 1, links_up_port(env, 1))));
  env.expect_counter2(0, links_up_port(env, 0), `KAY_CNT2_ACK_SENT, 1, 1, "ack_sent");
  env.expect_counter2(0, links_up_port(env, 1), `KAY_CNT2_ACK_SENT, 1, 1, "ack_sent");
  links_expect_state(env, 0, links_uplink(1, 1), 0, "after results on the other link");
  links_expect_no_errors(env, 0);
endtask

// A result sent again for a completed chunk is acknowledged on both parent
// ports, whichever port it came in on
task automatic links_test_reack(tree_env env);
  links_watch watch = new(env);
  links_leaf(env, 47);
  links_start(env, watch);
  links_send_chunk(env, 0);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 1, 2000, "the partial of chunk 0");
  links_answer_later(env, `KAY_OP_RESULT, 0, 0, 0, 30);
  links_wait_done(env, 0, 2000);
  links_wait_count(env, watch, `KAY_OP_ACK, 0, -1, 1, 200, "the acknowledgement");
  tree_wait(env, 100);

  links_answer(env, `KAY_OP_RESULT, 0, 0);
  links_wait_count(env, watch, `KAY_OP_ACK, 0, -1, 3, 300, "the acknowledgements of a result on the first link");
  tree_wait(env, 100);
  links_answer(env, `KAY_OP_RESULT, 0, 1);
  links_wait_count(env, watch, `KAY_OP_ACK, 0, -1, 5, 300, "the acknowledgements of a result on the second link");
  tree_wait(env, 200);

  if (watch.count(`KAY_OP_ACK, 0, links_up_port(env, 0)) != 3 ||
      watch.count(`KAY_OP_ACK, 0, links_up_port(env, 1)) != 2)
    env.fail($sformatf("%0d acknowledgements on the first link and %0d on the second, expected 3 and 2",
                       watch.count(`KAY_OP_ACK, 0, links_up_port(env, 0)),
                       watch.count(`KAY_OP_ACK, 0, links_up_port(env, 1))));
  env.expect_counter(0, links_up_port(env, 0), `KAY_RSN_LATE, 1, 1, "late");
  env.expect_counter(0, links_up_port(env, 1), `KAY_RSN_LATE, 1, 1, "late");
  env.expect_counter2(0, links_up_port(env, 0), `KAY_CNT2_ACK_SENT, 3, 3, "ack_sent");
  env.expect_counter2(0, links_up_port(env, 1), `KAY_CNT2_ACK_SENT, 2, 2, "ack_sent");
  foreach (env.members[index])
    if (env.members[index].results[0] != 1)
      env.fail($sformatf("rank %0d: %0d results of chunk 0", env.members[index].rank, env.members[index].results[0]));
  links_expect_state(env, 0, links_uplink(0, 0), 0, "after results sent again");
  links_expect_no_errors(env, 0);
endtask

// The link generation in partials: 0 after LOAD, one more at each toggle
// and each LINK that changes the uplink, modulo 4. A LINK moves a waiting
// slot to the new uplink at once.
task automatic links_test_generation(tree_env env);
  links_watch watch = new(env);
  links_leaf(env, 48);
  links_start(env, watch);
  links_send_chunk(env, 0);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 0, -1, 1, 2000, "the partial of chunk 0");
  void'(links_expect_partial(env, watch, 0, 0, 0, 0, "after LOAD"));
  links_answer_later(env, `KAY_OP_RESULT, 0, 0, 0, 30);
  links_wait_done(env, 0, 2000);

  // LINK, then a parent timeout
  links_command(env, 1);
  links_expect_state(env, 0, links_uplink(1, 1), 0, "after LINK to the second uplink");
  links_send_chunk(env, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 1, -1, 2, 2500, "the resend of chunk 1 after its parent timeout");
  void'(links_expect_partial(env, watch, 1, 0, 1, 1, "after LINK"));
  void'(links_expect_partial(env, watch, 1, 1, 0, 2, "after a toggle"));
  links_answer_later(env, `KAY_OP_RESULT, 1, 0, 0, 30);
  links_wait_done(env, 1, 2000);

  // LINK, then a busy NACK keeps the generation
  links_command(env, 1);
  links_send_chunk(env, 2);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 2, -1, 1, 2000, "the partial of chunk 2");
  links_answer_later(env, `KAY_OP_NACK_BUSY, 2, 1, 0, 30);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 2, -1, 2, 2000, "the resend of chunk 2 after a busy NACK");
  void'(links_expect_partial(env, watch, 2, 0, 1, 3, "after the second LINK"));
  void'(links_expect_partial(env, watch, 2, 1, 1, 3, "busy resend"));
  links_answer_later(env, `KAY_OP_RESULT, 2, 1, 0, 30);
  links_wait_done(env, 2, 2000);

  // The generation wraps, and a LINK to the current uplink changes nothing
  links_command(env, 0);
  links_command(env, 0);
  links_expect_state(env, 0, links_uplink(0, 0), 1, "after the generation wrapped");
  links_send_chunk(env, 3);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 3, -1, 1, 2000, "the partial of chunk 3");
  void'(links_expect_partial(env, watch, 3, 0, 0, 0, "after the wrap"));
  links_answer_later(env, `KAY_OP_RESULT, 3, 0, 0, 30);
  links_wait_done(env, 3, 2000);

  // A LINK while chunk 4 waits resends it on the new uplink at once
  links_send_chunk(env, 4);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 4, -1, 1, 2000, "the partial of chunk 4");
  void'(links_expect_partial(env, watch, 4, 0, 0, 0, "first send before LINK"));
  links_command(env, 1);
  links_wait_count(env, watch, `KAY_OP_CONTRIB, 4, -1, 2, 300, "the resend of chunk 4 after LINK");
  void'(links_expect_partial(env, watch, 4, 1, 1, 1, "resend after LINK"));
  links_answer_later(env, `KAY_OP_RESULT, 4, 1, 0, 30);
  links_wait_done(env, 4, 2000);
  tree_wait(env, 200);
  links_expect_state(env, 0, links_uplink(1, 1), 1, "after the last LINK");
  links_expect_left(env, 0, 1);
  links_expect_no_errors(env, 0);

  // LOAD starts again at generation 0 on the first uplink
  env.hosts[0].teardown(env.groups[0].gid);
  env.hosts[0].wait_free(env.groups[0].gid, 5000);
  env.hosts[0].load(env.groups[0]);
  links_expect_state(env, 0, links_uplink(0, 0), 0, "after a new LOAD");
endtask

// ----------------------------------------------------------------------------
// A root whose two child engines the test plays
// ----------------------------------------------------------------------------
// The root (engine 0, the pair's root with second links) has child A (rank 0)
// on port 0 with second port 2 and child B (rank 1) on port 1 with second
// port 3. Packets to the children reach drivers that nothing runs, and the
// test takes them from their queues.

class links_child;
  tree_env    env;
  int         engine;
  int         rank;
  bit         acknowledge = 1;
  tree_packet got[$];
  bit         got_second[$];
  longint     got_at[$];

  function new(tree_env env, int engine);
    this.env = env;
    this.engine = engine;
    rank = env.groups[engine].uplink_rank;
  endfunction

  function int root_port(bit second);
    int port = env.port_of(0, rank);
    return second ? env.groups[0].alt_port[port] : port;
  endfunction

  function tree_packet partial(int chunk, int generation);
    byte unsigned bytes[$];
    tree_packet packet;
    int offset = 16'(chunk - env.groups[0].base);
    for (int index = 0; index < env.count; index++) begin
      bit [31:0] word = env.partial[engine][offset*env.count+index];
      for (int part = 0; part < 4; part++) bytes.push_back(word[part*8+:8]);
    end
    packet = tree_make(env.lanes, `KAY_OP_CONTRIB, `KAY_FMT_FP32, env.groups[0].gid, chunk, rank, env.count,
                       env.partial_flags[engine][offset], env.groups[0].epoch, bytes, env.groups[0].reduce_code(),
                       env.groups[0].out_fmt);
    packet.beats[0][`KAY_HDR_LINK_GEN] = 2'(generation);
    return packet;
  endfunction

  function tree_packet header(int opcode, int chunk);
    byte unsigned none[$];
    return tree_make(env.lanes, opcode, 0, env.groups[0].gid, chunk, rank, 0, 0, env.groups[0].epoch, none,
                     env.groups[0].reduce_code());
  endfunction

  // Up the first or second link, through the switch's link model
  function void send(tree_packet packet, bit second);
    env.forward(0, root_port(second), packet, env.link_delay, env.links[engine][second], 0);
  endfunction

  function void send_partial(int chunk, bit second, int generation);
    send(partial(chunk, generation), second);
  endfunction

  task start();
    fork
      forever begin
        @(posedge env.clk_if.clk);
        for (int second = 0; second < 2; second++) begin
          int port = second ? env.groups[engine].parent2_port : env.groups[engine].parent_port;
          while (env.drivers[engine][port].queue.size() > 0) take(env.drivers[engine][port].queue.pop_front(), second);
        end
      end
    join_none
  endtask

  function void take(tree_packet packet, bit second);
    got.push_back(packet);
    got_second.push_back(second);
    got_at.push_back(cycle);
    if (acknowledge && packet.opcode() == `KAY_OP_RESULT && !packet.errored())
      send(header(`KAY_OP_ACK, packet.chunk()), second);
  endfunction

  function int count(int opcode, int chunk, int second = -1);
    int total = 0;
    foreach (got[index])
      if (got[index].opcode() == opcode && got[index].chunk() == chunk && (second < 0 || got_second[index] == second))
        total++;
    return total;
  endfunction

  function int last(int opcode, int chunk);
    for (int index = got.size() - 1; index >= 0; index--)
      if (got[index].opcode() == opcode && got[index].chunk() == chunk) return index;
    return -1;
  endfunction
endclass

task automatic links_root(tree_env env, output links_child child_a, output links_child child_b, input int epoch,
                         input int timeout = 3000);
  env.build_pair(epoch);
  if (!env.second_links || env.ports != 4 || env.engines != 1) begin
    env.fail("the root cases need the generator's second links, four ports and one engine");
    env.finish();
  end
  for (int child = 1; child <= 2; child++)
    for (int port = 0; port < env.ports; port++) env.drivers[child][port] = new(child, port, null);
  env.groups[0].quota = 2;
  env.groups[0].timeout = timeout;
  child_a = new(env, 1);
  child_b = new(env, 2);
  env.start();
  env.load_all();
  child_a.start();
  child_b.start();
endtask

task automatic links_wait_child(tree_env env, links_child child, int opcode, int chunk, int second, int target,
                                int cycles, string what);
  longint start = cycle;
  while (child.count(opcode, chunk, second) < target) begin
    if (cycle - start > cycles) begin
      env.fail($sformatf("%s did not happen within %0d cycles", what, cycles));
      return;
    end
    @(posedge env.clk_if.clk);
  end
endtask

// GROUP_LINK port bits of the root against the switch's model of them
task automatic links_expect_bits(tree_env env, string what);
  bit [31:0] expected = '0;
  for (int port = 0; port < env.ports; port++) expected[8+port] = env.port_bit[0][port];
  links_expect_state(env, 0, expected, 0, what);
endtask

task automatic links_expect_only(tree_env env, links_child child, int opcode, int chunk, bit second, string what);
  if (child.count(opcode, chunk, second) == 0 || child.count(opcode, chunk, !second) != 0)
    env.fail($sformatf("rank %0d chunk %0d: %s, %0d on the first link and %0d on the second", child.rank, chunk, what,
                       child.count(opcode, chunk, 0), child.count(opcode, chunk, 1)));
endtask

// Results to a child follow the port its partial last came in on, with a
// generation not one behind the stored one, and replays leave on both of its
// ports; busy NACKs leave on the port of the refused packet
task automatic links_test_replay_port(tree_env env);
  links_child child_a;
  links_child child_b;
  links_root(env, child_a, child_b, 50);
  child_a.acknowledge = 0;

  // Chunk 0 on the first links, then child A's partial again on its second
  child_a.send_partial(0, 0, 0);
  child_b.send_partial(0, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 0, 0, 1, 2000, "the result of chunk 0 to child A");
  links_expect_only(env, child_b, `KAY_OP_RESULT, 0, 0, "result on its first link");
  links_expect_bits(env, "after chunk 0");
  tree_wait(env, 100);
  child_a.send_partial(0, 1, 1);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 0, 1, 1, 2000, "the replay of chunk 0 on the second link");
  tree_wait(env, 100);
  if (child_a.count(`KAY_OP_RESULT, 0, 0) != 2 || child_a.count(`KAY_OP_RESULT, 0, 1) != 1)
    env.fail($sformatf("child A: %0d results of chunk 0 on the first link and %0d on the second, expected 2 and 1",
                       child_a.count(`KAY_OP_RESULT, 0, 0), child_a.count(`KAY_OP_RESULT, 0, 1)));
  env.expect_counter2(0, child_a.root_port(1), `KAY_CNT2_REPLAY_SENT, 1, 1, "replay_sent");
  env.expect_counter2(0, child_a.root_port(0), `KAY_CNT2_REPLAY_SENT, 1, 1, "replay_sent");
  links_expect_bits(env, "after the replay on the second link");
  child_a.acknowledge = 1;
  child_a.send(child_a.header(`KAY_OP_ACK, 0), 1);

  // Chunk 1 follows the bit to the second link
  child_a.send_partial(1, 1, 1);
  child_b.send_partial(1, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 1, -1, 1, 2000, "the result of chunk 1 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 1, 1, "result on the second link");

  // A partial one generation behind leaves the bit alone
  child_a.send_partial(2, 0, 0);
  child_b.send_partial(2, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 2, -1, 1, 2000, "the result of chunk 2 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 2, 1, "result on the second link after a stale partial");
  links_expect_bits(env, "after a stale partial");

  // A newer generation moves it back
  child_a.send_partial(3, 0, 2);
  child_b.send_partial(3, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 3, -1, 1, 2000, "the result of chunk 3 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 3, 0, "result on the first link after a newer generation");
  links_expect_bits(env, "after a newer partial on the first link");

  // Loaded again with a quota of one, chunk 4 holds it while chunk 5 comes
  // in on the second link: the busy NACK leaves on that port, and the bit
  // moves there. Chunk 0 is the window's base and never comes.
  tree_wait(env, 300);
  env.groups[0].quota = 1;
  env.hosts[0].teardown(env.groups[0].gid);
  env.hosts[0].wait_free(env.groups[0].gid, 5000);
  env.hosts[0].load(env.groups[0]);
  child_a.send_partial(4, 0, 0);
  tree_wait(env, 100);
  child_a.send_partial(5, 1, 1);
  links_wait_child(env, child_a, `KAY_OP_NACK_BUSY, 5, -1, 1, 2000, "the busy NACK of chunk 5");
  links_expect_only(env, child_a, `KAY_OP_NACK_BUSY, 5, 1, "busy NACK on the second link");
  links_expect_bits(env, "after a refused partial on the second link");
  child_b.send_partial(4, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 4, -1, 1, 2000, "the result of chunk 4 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 4, 1, "result on the second link after a busy NACK there");
  tree_wait(env, 300);
  child_a.send_partial(5, 1, 1);
  child_b.send_partial(5, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 5, -1, 1, 2000, "the result of chunk 5 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 5, 1, "result on the second link");
  tree_wait(env, 300);
  links_expect_no_errors(env, 0);
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, 6, 6, "completed");
endtask

// A result queued on a held port stays there when the child's bit moves
task automatic links_test_queued_item(tree_env env);
  links_child child_a;
  links_child child_b;
  links_root(env, child_a, child_b, 51);
  env.sinks[0][child_a.root_port(0)].mode = TREE_READY_HELD;
  child_a.send_partial(0, 0, 0);
  child_b.send_partial(0, 0, 0);
  links_wait_child(env, child_b, `KAY_OP_RESULT, 0, -1, 1, 2000, "the result of chunk 0 to child B");
  tree_wait(env, 100);
  child_a.send_partial(1, 1, 1);
  child_b.send_partial(1, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 1, -1, 1, 2000, "the result of chunk 1 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 1, 1, "result on the second link");
  if (child_a.count(`KAY_OP_RESULT, 0) != 0) env.fail("child A has chunk 0 while its first port is held");
  links_expect_bits(env, "with chunk 0 queued on the held port");
  tree_wait(env, 200);
  env.sinks[0][child_a.root_port(0)].mode = TREE_READY_OPEN;
  links_wait_child(env, child_a, `KAY_OP_RESULT, 0, -1, 1, 2000, "the result of chunk 0 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 0, 0, "queued result on its first link");
  tree_wait(env, 300);
  links_expect_no_errors(env, 0);
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, 2, 2, "completed");
endtask

// The held flag of an abort NACK to a child engine is set exactly when the
// aborted attempt had accepted that child's partial, and the abort follows
// the child's port bit
task automatic links_test_held_flag(tree_env env);
  links_child child_a;
  links_child child_b;
  links_child sender;
  links_child silent;
  int index;
  links_root(env, child_a, child_b, 52, 1000);
  for (int chunk = 0; chunk < 3; chunk++) begin
    bit second = chunk == 2;
    sender = chunk == 1 ? child_b : child_a;
    silent = chunk == 1 ? child_a : child_b;
    sender.send_partial(chunk, second, second);
    links_wait_child(env, silent, `KAY_OP_NACK_ABORT, chunk, -1, 1, 3000,
                     $sformatf("the abort of chunk %0d to the silent child", chunk));
    links_wait_child(env, sender, `KAY_OP_NACK_ABORT, chunk, -1, 1, 200,
                     $sformatf("the abort of chunk %0d to the sending child", chunk));
    index = sender.last(`KAY_OP_NACK_ABORT, chunk);
    if (index >= 0 && (!sender.got[index].held() || sender.got_second[index] != second))
      env.fail($sformatf("chunk %0d: abort to rank %0d with held %0d on link %0d, expected held 1 on link %0d", chunk,
                         sender.rank, sender.got[index].held(), sender.got_second[index], second));
    index = silent.last(`KAY_OP_NACK_ABORT, chunk);
    if (index >= 0 && (silent.got[index].held() || silent.got_second[index]))
      env.fail($sformatf("chunk %0d: abort to rank %0d with held %0d on link %0d, expected held 0 on link 0", chunk,
                         silent.rank, silent.got[index].held(), silent.got_second[index]));

    // Both resend and the second attempt completes
    tree_wait(env, 100);
    sender.send_partial(chunk, second, second);
    silent.send_partial(chunk, 0, 0);
    links_wait_child(env, child_a, `KAY_OP_RESULT, chunk, -1, 1, 2000, $sformatf("the result of chunk %0d", chunk));
    links_wait_child(env, child_b, `KAY_OP_RESULT, chunk, -1, 1, 2000, $sformatf("the result of chunk %0d", chunk));
  end
  tree_wait(env, 300);
  tree_group_counter(env, 0, `KAY_GCNT_ABORTED, 3, 3, "aborted");
  tree_group_counter(env, 0, `KAY_GCNT_COMPLETED, 3, 3, "completed");
endtask

// Busy and draining NACKs leave on the port of the refused packet, a second
// port included, and a refusal there without a NACK credit marks the group
// on that port for an all-chunks busy NACK to the child engine
task automatic links_test_refusal_port(tree_env env);
  links_child child_a;
  links_child child_b;
  int flagged = 0;
  int plain = 0;
  links_root(env, child_a, child_b, 53);
  env.groups[0].quota = 1;
  env.hosts[0].teardown(env.groups[0].gid);
  env.hosts[0].wait_free(env.groups[0].gid, 5000);
  env.hosts[0].load(env.groups[0]);

  // Chunk 0 holds the quota; chunks 1 to 10 come in on A's held second port
  env.sinks[0][child_a.root_port(1)].mode = TREE_READY_HELD;
  child_a.send_partial(0, 0, 0);
  tree_wait(env, 100);
  for (int chunk = 1; chunk <= 10; chunk++) begin
    child_a.send_partial(chunk, 1, 1);
    tree_wait(env, 30);
  end
  tree_wait(env, 200);
  if (child_a.got.size() != 0) env.fail("child A got a packet through its held second port");
  links_expect_bits(env, "with refusals on the held second port");
  env.sinks[0][child_a.root_port(1)].mode = TREE_READY_OPEN;
  tree_wait(env, 300);
  foreach (child_a.got[index])
    if (child_a.got[index].opcode() == `KAY_OP_NACK_BUSY) begin
      if (!child_a.got_second[index])
        env.fail($sformatf("busy NACK to child A on its first link, %s", child_a.got[index].describe()));
      if (child_a.got[index].flags() [`KAY_FLAG_ALL_CHUNKS]) flagged++;
      else plain++;
    end
  // Up to one all-chunks busy NACK for each of the two refusals without a credit
  if (plain != 8 || flagged < 1 || flagged > 2)
    env.fail($sformatf("child A: %0d busy NACKs and %0d all-chunks busy NACKs, expected 8 and 1 or 2", plain,
                       flagged));

  // A miss of the draining group on the second port
  env.hosts[0].teardown(env.groups[0].gid);
  child_a.send_partial(11, 1, 1);
  links_wait_child(env, child_a, `KAY_OP_NACK_DRAIN, 11, -1, 1, 1000, "the draining NACK of chunk 11");
  links_expect_only(env, child_a, `KAY_OP_NACK_DRAIN, 11, 1, "draining NACK on the second link");
  child_b.send_partial(0, 0, 0);
  links_wait_child(env, child_a, `KAY_OP_RESULT, 0, -1, 1, 2000, "the result of chunk 0 to child A");
  links_expect_only(env, child_a, `KAY_OP_RESULT, 0, 1, "result on the second link");
  env.hosts[0].wait_free(env.groups[0].gid, 5000);
  env.expect_counter(0, child_a.root_port(1), `KAY_RSN_BUSY, 10, 10, "busy");
  env.expect_counter(0, child_a.root_port(1), `KAY_RSN_DRAINING, 1, 1, "draining");
  env.expect_counter(0, child_a.root_port(1), `KAY_CNT_NACK_SENT, plain + flagged + 1, plain + flagged + 1,
                     "nack_sent");
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------

function automatic bit tree_links_named(string name);
  case (name)
    "child_link_timeout_pair", "child_link_abort_timeout", "child_link_busy", "child_link_abort_held",
    "child_link_holdoff", "child_link_time_bound", "child_link_result_other", "child_link_reack",
    "child_link_generation", "child_link_retry_limit", "parent_link_replay_port", "parent_link_queued_item",
    "parent_link_held_flag", "parent_link_refusal_port":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic tree_links_run(string name, tree_env env);
  case (name)
    "child_link_timeout_pair": links_test_timeout_pair(env);
    "child_link_abort_timeout": links_test_abort_timeout(env);
    "child_link_busy": links_test_busy(env);
    "child_link_abort_held": links_test_abort_held(env);
    "child_link_holdoff": links_test_holdoff(env);
    "child_link_time_bound": links_test_time_bound(env);
    "child_link_result_other": links_test_result_other(env);
    "child_link_reack": links_test_reack(env);
    "child_link_generation": links_test_generation(env);
    "child_link_retry_limit": links_test_retry_limit(env);
    "parent_link_replay_port": links_test_replay_port(env);
    "parent_link_queued_item": links_test_queued_item(env);
    "parent_link_held_flag": links_test_held_flag(env);
    "parent_link_refusal_port": links_test_refusal_port(env);
    default: env.fail($sformatf("no test named %s", name));
  endcase
  env.finish();
endtask
