// ============================================================================
// kay_tree_tests_cross_ecc.svh
// Parent results that cross a local abort for a bad partial
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// Offsets count from the last beat of the errored resend at the parent port
// to the last beat of the parent's result at the leaf. The sweep runs one
// offset per chunk and ends CROSS_AFTER cycles past the abort NACKs. It
// starts where the result is decided just after the resend's header has
// left, taking CROSS_DECIDE cycles from the last beat to the decision,
// because a result decided earlier withholds the resend. Where the chunks
// are too few for steps of one cycle, the last CROSS_COARSE offsets are
// spread evenly up to the end.

localparam int CROSS_AFTER = 8;
localparam int CROSS_DECIDE = 5;
localparam int CROSS_COARSE = 6;
localparam int CROSS_ANSWER = 50;
localparam int CROSS_SETTLE = 400;
localparam int CROSS_WAIT = 3000;

typedef enum int {
  CROSS_RESULT_FIRST,
  CROSS_ABORT_FIRST,
  CROSS_NEITHER
} cross_class_e;

function automatic string tree_cross_label(cross_class_e kind);
  case (kind)
    CROSS_RESULT_FIRST: return "result first";
    CROSS_ABORT_FIRST:  return "abort first";
    default:            return "neither";
  endcase
endfunction

// ----------------------------------------------------------------------------
// Packets seen on one engine port
// ----------------------------------------------------------------------------

class tree_cross_packet;
  int     opcode;
  int     chunk;
  bit     user;
  longint last;
endclass

class tree_cross_watch;
  virtual kay_axis_if vif;
  tree_cross_packet   seen[$];

  function new(virtual kay_axis_if vif);
    this.vif = vif;
  endfunction

  task run();
    tree_cross_packet packet;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || !(vif.tvalid && vif.tready)) continue;
      if (packet == null) begin
        packet        = new();
        packet.opcode = vif.tdata[3:0];
        packet.chunk  = vif.tdata[31:16];
      end
      packet.user |= vif.tuser;
      if (vif.tlast) begin
        packet.last = cycle;
        seen.push_back(packet);
        packet = null;
      end
    end
  endtask

  // Last beat of the first matching packet at or after a cycle, or -1
  function longint find(int opcode, int chunk, longint from, int user = -1);
    foreach (seen[index])
      if (seen[index].opcode == opcode && seen[index].chunk == chunk && seen[index].last >= from &&
          (user < 0 || seen[index].user == user))
        return seen[index].last;
    return -1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Register snapshot of the leaf
// ----------------------------------------------------------------------------

class tree_cross_state;
  int        group[8];
  int        protocol;
  int        late;
  int        uncorrected;
  int        corrected;
  bit [31:0] record;
  bit [31:0] done;
  bit [31:0] aborted;
  bit [31:0] error;
  bit [31:0] causes;
endclass

task automatic tree_cross_read(tree_env env, tree_group group, tree_cross_state state);
  bit [31:0] value;
  for (int index = 0; index < 8; index++) env.hosts[0].group_counter(group.gid, index, state.group[index]);
  env.hosts[0].counter(group.parent_port, `KAY_RSN_PROTOCOL, state.protocol);
  env.hosts[0].counter(group.parent_port, `KAY_RSN_LATE, state.late);
  env.hosts[0].read(`KAY_REG_ECC_UNCORR, value);
  state.uncorrected = value;
  env.hosts[0].read(`KAY_REG_ECC_CORR, value);
  state.corrected = value;
  env.hosts[0].group_record(group.gid, state.record);
  env.hosts[0].read(`KAY_REG_GROUP_DONE, state.done);
  env.hosts[0].read(`KAY_REG_GROUP_ABRT, state.aborted);
  env.hosts[0].read(`KAY_REG_ERR_INFO, state.error);
  env.hosts[0].interrupts(state.causes);
endtask

// ----------------------------------------------------------------------------
// Leaf group
// ----------------------------------------------------------------------------
// The first partial of a chunk is never answered, so the parent timeout
// resends it once and the retry limit of 1 is reached.

function automatic tree_group tree_cross_leaf(tree_env env);
  tree_group group = env.new_group(0, 53, `KAY_ROLE_LEAF, 6);
  void'(env.add_member(0, 0, 0));
  void'(env.add_member(0, 1, env.ports > 2 ? 1 : 0));
  group.parent_port = env.ports - 1;
  group.uplink_group = 230;
  group.uplink_rank = 4;
  group.quota = 2;
  group.timeout = 1000000;
  group.ptimeout = 180;
  group.retries = 1;
  group.retry_delay = 100;
  env.read_partial(0);
  env.parent = new(env, 0, group.parent_port, group);
  env.parent.test_answers = 1;
  return group;
endfunction

function automatic int tree_cross_aborts(tree_env env);
  int total = 0;
  foreach (env.members[index]) total += env.members[index].abort_nacks;
  return total;
endfunction

function automatic bit tree_cross_done(tree_env env, int chunk);
  foreach (env.members[index]) if (!env.members[index].done[chunk]) return 0;
  return 1;
endfunction

// The parent timeout is checked by a scanner, so a resend leaves on a fixed
// phase of SLOTS cycles. Every chunk starts on one phase, so that each
// resend follows its first partial by the same number of cycles.
task automatic tree_cross_send(tree_env env, int chunk, int phase);
  while (cycle % env.slots != phase) @(posedge env.clk_if.clk);
  @(negedge env.clk_if.clk);
  foreach (env.members[index]) env.members[index].send(chunk);
endtask

task automatic tree_cross_push(tree_env env, int chunk);
  @(negedge env.clk_if.clk);
  env.drivers[0][env.groups[0].parent_port].push(env.parent.reply(`KAY_OP_RESULT, chunk, 0));
  env.parent.results_sent[chunk]++;
endtask

// Waits for the new attempt's partial or the members' results, and answers
// a partial as the parent's replay would
task automatic tree_cross_finish(tree_env env, int chunk, output bit answered, output int acks_before);
  longint start = cycle;
  answered = 0;
  while (!tree_cross_done(env, chunk) && env.parent.partials[chunk] < 3 && cycle - start < CROSS_WAIT)
    @(posedge env.clk_if.clk);
  acks_before = env.parent.acks[chunk];
  if (!tree_cross_done(env, chunk) && env.parent.partials[chunk] >= 3) begin
    tree_wait(env, CROSS_ANSWER);
    tree_cross_push(env, chunk);
    answered = 1;
  end
  start = cycle;
  while (!tree_cross_done(env, chunk) && cycle - start < CROSS_WAIT) @(posedge env.clk_if.clk);
  if (!tree_cross_done(env, chunk))
    env.fail($sformatf("chunk %0d: no result at every member (%0d partials at the parent)", chunk,
                       env.parent.partials[chunk]));
  tree_wait(env, CROSS_SETTLE);
endtask

// ----------------------------------------------------------------------------
// Result against the local abort
// ----------------------------------------------------------------------------

task automatic tree_test_cross_ecc(tree_env env);
  tree_group group;
  tree_cross_watch parent_out;
  tree_cross_watch parent_in;
  tree_cross_watch member_out[int];
  tree_cross_state earlier = new();
  tree_cross_state later = new();
  int parent_port;
  int calibration;
  int sweep;
  int beats;
  int lead;
  int resend_after;
  int nacks_after;
  int offsets[$];
  int phase;
  int last_offset;
  int classes[3];
  int partials;
  int expected;
  int members_on[int];
  int attempts;
  int aborts_seen;
  int aborts_counted;
  bit answered;
  int acks_before;
  bit [7:0] flags_seen;
  bit [7:0] flags_open;
  longint first_out;
  longint resend_out;
  longint result_in;
  longint nack_out;
  string line;

  if (env.chunks < 8) env.fail($sformatf("the generator gave %0d chunks, the test needs 8 or more", env.chunks));
  group = tree_cross_leaf(env);
  parent_port = group.parent_port;
  calibration = env.chunks - 1;
  sweep = env.chunks - 1;
  beats = 1 + (4 * env.count + env.lanes - 1) / env.lanes;
  lead = beats + 1;
  foreach (env.members[index]) members_on[env.members[index].port]++;

  // Port watches
  env.start();
  parent_out = new(egress_ports[0][parent_port]);
  parent_in = new(ingress_ports[0][parent_port]);
  foreach (members_on[port]) member_out[port] = new(egress_ports[0][port]);
  fork
    parent_out.run();
    parent_in.run();
  join_none
  foreach (member_out[port]) begin
    automatic tree_cross_watch watch = member_out[port];
    fork
      watch.run();
    join_none
  end
  env.hosts[0].load(group);

  // --------------------------------------------------------------------------
  // Abort NACKs of a chunk without a result
  // --------------------------------------------------------------------------

  phase = int'(cycle % env.slots);
  tree_cross_send(env, calibration, phase);
  tree_wait_until(env, TREE_PARENT_PARTIALS, calibration, 1, CROSS_WAIT,
                  "the first partial of the measured chunk");
  first_out = parent_out.find(`KAY_OP_CONTRIB, calibration, 0);
  tree_flip(env, 0, "u_result_ram");
  tree_wait_until(env, TREE_PARENT_PARTIALS, calibration, 2, CROSS_WAIT, "the resend of the measured chunk");
  resend_out = parent_out.find(`KAY_OP_CONTRIB, calibration, first_out + 1, 1);
  tree_cross_finish(env, calibration, answered, acks_before);
  nack_out = -1;
  foreach (member_out[port]) begin
    longint out = member_out[port].find(`KAY_OP_NACK_ABORT, calibration, resend_out);
    if (out >= 0 && (nack_out < 0 || out < nack_out)) nack_out = out;
  end
  if (first_out < 0 || resend_out < 0 || nack_out < 0) begin
    env.fail($sformatf("measured chunk: first partial at %0d, errored resend at %0d, abort NACK at %0d", first_out,
                       resend_out, nack_out));
    env.finish();
  end
  resend_after = int'(resend_out - first_out);
  nacks_after = int'(nack_out - resend_out);
  $display("measured chunk %0d: errored resend %0d cycles after the first partial, abort NACKs %0d after the resend",
           calibration, resend_after, nacks_after);
  if (!answered || acks_before != 0 || env.parent.acks[calibration] != 1)
    env.fail($sformatf("measured chunk: new attempt answered %0d, %0d acknowledgements before it, %0d in all",
                       answered, acks_before, env.parent.acks[calibration]));
  foreach (env.members[index])
    if (env.members[index].abort_nacks != 1)
      env.fail($sformatf("measured chunk: rank %0d got %0d abort NACKs, expected 1", env.members[index].rank,
                         env.members[index].abort_nacks));
  tree_cross_read(env, group, later);
  if (later.uncorrected != 1) env.fail($sformatf("measured chunk: ECC_UNCORR %0d, expected 1", later.uncorrected));
  if (later.group[`KAY_GCNT_ABORTED] != 1 || later.group[`KAY_GCNT_TREE_ERROR] != 1)
    env.fail($sformatf("measured chunk: group counters aborted %0d and tree_error %0d, expected 1 and 1",
                       later.group[`KAY_GCNT_ABORTED], later.group[`KAY_GCNT_TREE_ERROR]));
  if (later.record[3:1] != 3'b111)
    env.fail($sformatf("measured chunk: GROUP_REC %08h, expected ecc_error, aborted and tree_error", later.record));

  // A new epoch clears the record and the counters for the sweep
  env.hosts[0].teardown(group.gid);
  env.hosts[0].wait_free(group.gid, 5000);
  tree_next_epoch(env);
  env.hosts[0].clear_interrupts(32'h7F);
  env.hosts[0].load(group);

  // --------------------------------------------------------------------------
  // Sweep
  // --------------------------------------------------------------------------

  offsets.push_back(1 - beats - CROSS_DECIDE);
  last_offset = nacks_after + CROSS_AFTER;
  while (offsets.size() < sweep && offsets[$] < last_offset) begin
    int left = sweep - offsets.size();
    if (left <= CROSS_COARSE && last_offset - offsets[$] > left)
      offsets.push_back(offsets[$] + (last_offset - offsets[$]) / left);
    else offsets.push_back(offsets[$] + 1);
  end
  sweep = offsets.size();
  $display("sweep of %0d chunks, offsets %0d to %0d", sweep, offsets[0], offsets[$]);
  if (offsets[$] < last_offset)
    env.fail($sformatf("the sweep ends at offset %0d, before %0d", offsets[$], last_offset));

  for (int chunk = 0; chunk < sweep; chunk++) begin
    int offset = offsets[chunk];
    int nacks[$];
    int flagged = 0;
    bit each_nacked = 1;
    bit none_nacked = 1;
    int acks;
    int offset_seen;
    longint push_at;
    longint ack_out;
    cross_class_e kind;
    bit [31:0] record;
    bit [31:0] known;

    foreach (env.members[index]) begin
      flagged -= env.members[index].ecc_flags;
      nacks.push_back(env.members[index].abort_nacks);
    end
    tree_cross_read(env, group, earlier);
    env.hosts[0].write(`KAY_REG_ERR_CLR, 1);
    env.hosts[0].clear_interrupts(32'h7F);

    // First partial, then the planted error
    tree_cross_send(env, chunk, phase);
    tree_wait_until(env, TREE_PARENT_PARTIALS, chunk, 1, CROSS_WAIT,
                    $sformatf("the first partial of chunk %0d", chunk));
    first_out = parent_out.find(`KAY_OP_CONTRIB, chunk, 0);
    tree_flip(env, 0, "u_result_ram");

    // Result at the chosen offset from the expected resend
    push_at = first_out + resend_after + offset - lead;
    if (push_at <= cycle) env.fail($sformatf("chunk %0d: offset %0d cannot be reached", chunk, offset));
    while (cycle < push_at) @(posedge env.clk_if.clk);
    push_at = cycle;
    tree_cross_push(env, chunk);
    tree_cross_finish(env, chunk, answered, acks_before);

    // Arrivals
    resend_out = parent_out.find(`KAY_OP_CONTRIB, chunk, first_out + 1, 1);
    result_in = parent_in.find(`KAY_OP_RESULT, chunk, push_at);
    ack_out = parent_out.find(`KAY_OP_ACK, chunk, first_out);
    nack_out = -1;
    foreach (member_out[port]) begin
      longint out = member_out[port].find(`KAY_OP_NACK_ABORT, chunk, first_out);
      if (out >= 0 && (nack_out < 0 || out < nack_out)) nack_out = out;
    end
    if (result_in >= 0) lead = int'(result_in - push_at);
    if (resend_out < 0 || result_in < 0) begin
      env.fail($sformatf("chunk %0d: errored resend at %0d, result at %0d, so the offset was not met", chunk,
                         resend_out, result_in));
      offset_seen = offset;
    end else begin
      offset_seen = int'(result_in - resend_out);
    end

    // Outcome
    tree_cross_read(env, group, later);
    foreach (env.members[index]) flagged += env.members[index].ecc_flags;
    acks = env.parent.acks[chunk];
    foreach (env.members[index]) begin
      each_nacked &= env.members[index].abort_nacks == nacks[index] + 1;
      none_nacked &= env.members[index].abort_nacks == nacks[index];
    end
    kind = CROSS_NEITHER;
    if (!answered && acks == 1 && none_nacked && env.parent.partials[chunk] == 2 &&
        later.protocol == earlier.protocol)
      kind = CROSS_RESULT_FIRST;
    else if (answered && acks_before == 0 && acks == 1 && each_nacked && env.parent.partials[chunk] == 3 &&
             later.protocol == earlier.protocol + 1)
      kind = CROSS_ABORT_FIRST;
    classes[kind]++;
    line = $sformatf("chunk %0d: offset %0d, first partial at %0d, errored resend at %0d, result last beat at %0d",
                     chunk, offset_seen, first_out, resend_out, result_in);
    if (ack_out >= 0) line = {line, $sformatf(", acknowledgement at %0d", ack_out)};
    if (nack_out >= 0) line = {line, $sformatf(", abort NACKs at %0d", nack_out)};
    $display("%s: %s", line, tree_cross_label(kind));
    if (kind == CROSS_NEITHER)
      env.fail($sformatf({"chunk %0d, offset %0d: %0d acknowledgements (%0d before the new attempt), ",
                          "%0d abort NACKs, %0d partials, %0d protocol drops, new attempt answered %0d"},
                         chunk, offset_seen, acks, acks_before, tree_cross_aborts(env) - nacks.sum(),
                         env.parent.partials[chunk], later.protocol - earlier.protocol, answered));
    if (flagged != 0) env.fail($sformatf("chunk %0d: %0d results with ecc_error at the members", chunk, flagged));

    // Counters and record of the chunk. After a chunk without a class the
    // aborted chunks are taken as counted, to keep the later chunks apart.
    if (kind == CROSS_NEITHER) begin
      aborts_counted = later.aborted;
      aborts_seen += later.aborted != earlier.aborted;
    end else begin
      bit abort = kind == CROSS_ABORT_FIRST;
      int deltas[8];
      aborts_seen += abort;
      aborts_counted += abort;
      flags_seen |= env.chunk_flags[chunk] & env.flag_mask[chunk];
      flags_open |= ~env.flag_mask[chunk];
      deltas[`KAY_GCNT_ACCEPTED] = env.members.size() * (abort ? 2 : 1) + 1;
      deltas[`KAY_GCNT_FAULT] = abort;
      deltas[`KAY_GCNT_REDUNDANT] = 0;
      deltas[`KAY_GCNT_NACKED] = 0;
      deltas[`KAY_GCNT_COMPLETED] = 1;
      deltas[`KAY_GCNT_ABORTED] = abort;
      deltas[`KAY_GCNT_SATURATED] = env.saturated[chunk];
      deltas[`KAY_GCNT_TREE_ERROR] = abort;
      for (int index = 0; index < 8; index++)
        if (later.group[index] - earlier.group[index] != deltas[index])
          env.fail($sformatf("chunk %0d: group counter %s rose by %0d, expected %0d", chunk,
                             tree_group_counter_label(index), later.group[index] - earlier.group[index],
                             deltas[index]));
      if (later.late != earlier.late)
        env.fail($sformatf("chunk %0d: %0d late drops on the parent port", chunk, later.late - earlier.late));
      if (later.uncorrected - earlier.uncorrected != 1 || later.corrected != earlier.corrected)
        env.fail($sformatf("chunk %0d: ECC_UNCORR rose by %0d and ECC_CORR by %0d, expected 1 and 0", chunk,
                           later.uncorrected - earlier.uncorrected, later.corrected - earlier.corrected));
      // Saturated and range are compared where the generator knows them
      record = 0;
      record[0] = flags_seen[`KAY_FLAG_SATURATED];
      record[1] = aborts_seen > 0;
      record[2] = aborts_seen > 0;
      record[3] = aborts_seen > 0;
      record[4] = flags_seen[FLAG_RANGE];
      known = {27'h7FFFFFF, !flags_open[FLAG_RANGE] | flags_seen[FLAG_RANGE], 3'b111,
               !flags_open[`KAY_FLAG_SATURATED] | flags_seen[`KAY_FLAG_SATURATED]};
      if ((later.record & known) != record)
        env.fail($sformatf("chunk %0d: GROUP_REC %08h, expected %08h", chunk, later.record, record));
      if (later.done != chunk + 1 || later.aborted != aborts_counted)
        env.fail($sformatf("chunk %0d: GROUP_DONE %0d and GROUP_ABRT %0d, expected %0d and %0d", chunk, later.done,
                           later.aborted, chunk + 1, aborts_counted));

      // The partial's error is captured first, and a local abort adds its
      // tree error and the dropped result
      if (!later.error[7] || later.error[5:4] != 1 || later.error[10:8] != parent_port || later.error[6] != abort)
        env.fail($sformatf("chunk %0d: ERR_INFO %08h, expected the uncorrectable error on port %0d%s", chunk,
                           later.error, parent_port, abort ? " and more" : " alone"));
      if (!later.causes[`KAY_INT_ECC_UNCORR] || later.causes[`KAY_INT_TREE_ERROR] != abort)
        env.fail($sformatf("chunk %0d: INT_STATUS %08h, expected ecc_uncorr%s", chunk, later.causes,
                           abort ? " and tree_error" : " without tree_error"));
    end
  end

  // --------------------------------------------------------------------------
  // Totals
  // --------------------------------------------------------------------------

  $display("%0d chunks with the result first, %0d with the abort first, %0d neither",
           classes[CROSS_RESULT_FIRST], classes[CROSS_ABORT_FIRST], classes[CROSS_NEITHER]);
  if (classes[CROSS_RESULT_FIRST] == 0 || classes[CROSS_ABORT_FIRST] == 0)
    env.fail("the sweep did not show both outcomes");
  for (int chunk = 0; chunk < sweep; chunk++)
    foreach (env.members[index])
      if (!env.members[index].done[chunk] || env.members[index].results[chunk] != 1)
        env.fail($sformatf("rank %0d: %0d results of chunk %0d", env.members[index].rank,
                           env.members[index].results[chunk], chunk));

  // Per-port counters, once every chunk has a class
  if (classes[CROSS_NEITHER] == 0) begin
    attempts = sweep + classes[CROSS_ABORT_FIRST];
    for (int chunk = 0; chunk < sweep; chunk++) partials += env.parent.partials[chunk];
    for (int port = 0; port < env.ports; port++) begin
      int members = members_on.exists(port) ? members_on[port] : 0;
      for (int index = 0; index < 16; index++) begin
        expected = 0;
        if (index == `KAY_RSN_ACCEPTED) expected = members * attempts;
        if (index == `KAY_CNT_ABORT_SENT) expected = members * classes[CROSS_ABORT_FIRST];
        if (index == `KAY_CNT_RESULT_SENT) expected = members * sweep;
        if (port == parent_port && index == `KAY_RSN_PROTOCOL) expected = classes[CROSS_ABORT_FIRST];
        env.expect_counter(0, port, index, expected, expected, tree_counter_label(0, index));
      end
      for (int index = 0; index < 16; index++) begin
        expected = 0;
        if (port == parent_port && index == `KAY_CNT2_PARTIAL_SENT) expected = partials;
        if (port == parent_port && index == `KAY_CNT2_ACK_SENT) expected = sweep;
        env.expect_counter2(0, port, index, expected, expected, tree_counter_label(1, index));
      end
    end
  end

  env.hosts[0].teardown(group.gid);
  env.hosts[0].wait_free(group.gid, 5000);
endtask
