// ============================================================================
// kay_tree_nodes.svh
// Member endpoints and the parent-engine model
// ============================================================================

// ----------------------------------------------------------------------------
// Member of a group in one engine
// ----------------------------------------------------------------------------

class tree_member;
  tree_env env;
  int engine;
  int rank;
  int port;
  tree_group group;
  int chunks;
  int count;
  bit [31:0] data[$];  // element codes of every chunk
  bit [31:0] scales[$];  // block scales of every chunk in the MX formats
  int skew;
  int silence;  // resend when nothing came back for this long, 0 never
  int errored_permille;
  int errored_sent;
  bit resend_on_abort = 1;
  int spacing;  // cycles between the first sends of consecutive chunks

  bit done[];
  bit refused[];
  int results[];
  int attempts[];
  longint last_sent[];
  longint first_sent[];
  longint result_time[];
  longint result_first[];  // first beat of the result
  int busy_nacks;
  int abort_nacks;
  int drain_nacks;
  int ecc_flags;
  int statuses;
  int status_flags;

  function new(tree_env env, int engine, int rank, int port, tree_group group, int chunks,
               int count);
    this.env = env;
    this.engine = engine;
    this.rank = rank;
    this.port = port;
    this.group = group;
    this.chunks = chunks;
    this.count = count;
    restart();
  endfunction

  function void restart();
    done = new[chunks];
    refused = new[chunks];
    results = new[chunks];
    attempts = new[chunks];
    last_sent = new[chunks];
    first_sent = new[chunks];
    result_time = new[chunks];
    result_first = new[chunks];
    statuses = 0;
    status_flags = 0;
  endfunction

  // Chunks of the current job
  function bit active(int chunk);
    return chunk >= env.job_first && chunk < env.job_first + env.job_count;
  endfunction

  function bit finished();
    foreach (done[chunk]) if (active(chunk) && !done[chunk] && !refused[chunk]) return 0;
    return 1;
  endfunction

  function int completed();
    int total = 0;
    foreach (done[chunk]) total += done[chunk];
    return total;
  endfunction

  function int blocks();
    return (count + MX_BLOCK - 1) / MX_BLOCK;
  endfunction

  // Elements little endian, and MX scales in the header beat above the header
  function tree_packet contribution(int chunk);
    byte unsigned bytes[$];
    tree_packet packet;
    int width = tree_format_bytes(group.in_fmt);
    for (int index = 0; index < count; index++)
    for (int part = 0; part < width; part++) bytes.push_back(data[chunk*count+index][part*8+:8]);
    packet = tree_make(
        env.lanes,
        `KAY_OP_CONTRIB,
        group.in_fmt,
        group.gid,
        group.base + chunk,
        rank,
        count,
        0,
        group.epoch,
        bytes,
        group.reduce_code()
    );
    if (group.in_fmt inside {FMT_MX_E4M3, FMT_MX_E5M2})
      for (int block = 0; block < blocks(); block++)
      packet.beats[0][`KAY_HDR_BITS+8*block+:8] = scales[chunk*blocks()+block];
    return packet;
  endfunction

  function void send(int chunk);
    if (done[chunk] || refused[chunk]) return;
    if (attempts[chunk] == 0) first_sent[chunk] = cycle;
    attempts[chunk]++;
    last_sent[chunk] = cycle;
    if (errored_permille > 0 && $urandom_range(999, 0) < errored_permille) begin
      tree_packet bad = contribution(chunk);
      bad.users[$urandom_range(bad.users.size()-1, 0)] = 1'b1;
      env.drivers[engine][port].push(bad);
      errored_sent++;
    end
    env.drivers[engine][port].push(contribution(chunk));
  endfunction

  function automatic void send_later(int chunk, int low, int high);
    fork
      begin
        repeat ($urandom_range(high, low)) @(posedge env.clk_if.clk);
        send(chunk);
      end
    join_none
  endfunction

  task start();
    fork
      begin
        bit first = 1;
        repeat (skew) @(posedge env.clk_if.clk);
        for (int chunk = 0; chunk < chunks; chunk++)
        if (active(chunk)) begin
          if (!first) repeat (spacing) @(posedge env.clk_if.clk);
          send(chunk);
          first = 0;
        end
      end
      if (silence > 0) begin
        forever begin
          repeat (100) @(posedge env.clk_if.clk);
          for (int chunk = 0; chunk < chunks; chunk++)
          if (attempts[chunk] > 0 && !done[chunk] && !refused[chunk] && cycle - last_sent[chunk] > silence)
            send(chunk);
        end
      end
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Packets from the engine
  // --------------------------------------------------------------------------

  function void take(tree_packet packet);
    int chunk = 16'(packet.chunk() - group.base);
    // a status packet names chunk 0 whatever the window
    bit status = packet.opcode() == `KAY_OP_STATUS;
    if (packet.group() != group.gid || !(active(chunk) || status)) begin
      env.fail($sformatf(
               "engine %0d rank %0d: packet for another group or chunk, %s",
               engine,
               rank,
               packet.describe()
               ));
      return;
    end
    if (packet.epoch() != group.epoch)
      env.fail(
          $sformatf(
          "engine %0d rank %0d: epoch %0d, expected %0d", engine, rank, packet.epoch(), group.epoch
          ));
    case (packet.opcode())
      `KAY_OP_RESULT: take_result(chunk, packet);
      `KAY_OP_NACK_BUSY: begin
        busy_nacks++;
        if (packet.flags() [`KAY_FLAG_ALL_CHUNKS]) begin
          for (int other = 0; other < chunks; other++)
          if (attempts[other] > 0) send_later(other, 40, 300);
        end else if (!done[chunk]) send_later(chunk, 40, 300);
      end
      `KAY_OP_NACK_ABORT: begin
        abort_nacks++;
        if (resend_on_abort && attempts[chunk] > 0 && !done[chunk]) send_later(chunk, 2, 40);
      end
      `KAY_OP_NACK_DRAIN: begin
        drain_nacks++;
        if (!done[chunk]) refused[chunk] = 1;
      end
      // the drain has ended, so a chunk without a result never gets one
      `KAY_OP_STATUS: begin
        statuses++;
        status_flags = packet.flags();
        for (int other = 0; other < chunks; other++) if (!done[other]) refused[other] = 1;
      end
      default:
      env.fail($sformatf("engine %0d rank %0d: unexpected %s", engine, rank, packet.describe()));
    endcase
  endfunction

  function void take_result(int chunk, tree_packet packet);
    byte unsigned bytes[$];
    int width;
    if (packet.errored()) begin
      env.fail($sformatf(
               "engine %0d rank %0d: result with tuser, %s", engine, rank, packet.describe()));
      return;
    end
    if (refused[chunk])
      env.fail(
          $sformatf(
          "engine %0d rank %0d: result for chunk %0d after a draining NACK", engine, rank, chunk));
    // a flagged result carries the parent's damaged words
    if (packet.flags() [`KAY_FLAG_ECC_ERROR]) begin
      ecc_flags++;
      results[chunk]++;
      done[chunk] = 1;
      return;
    end
    packet.payload(env.lanes, bytes);
    width = tree_format_bytes(group.out_fmt);
    if (packet.count() != count || packet.format() != group.out_fmt || bytes.size() < count * width) begin
      env.fail($sformatf("engine %0d rank %0d: result shape, %s", engine, rank, packet.describe()));
      return;
    end
    check_codes(chunk, bytes);
    if (!env.flags_match(chunk, packet.flags()))
      env.fail($sformatf(
               "engine %0d rank %0d chunk %0d: flags %02h, expected %02h under mask %02h",
               engine,
               rank,
               chunk,
               packet.flags(),
               env.chunk_flags[chunk],
               env.flag_mask[chunk]
               ));
    results[chunk]++;
    if (results[chunk] > 1)
      env.fail($sformatf("engine %0d rank %0d: second result for chunk %0d", engine, rank, chunk));
    done[chunk] = 1;
    result_time[chunk] = cycle;
    result_first[chunk] = packet.time_first;
    env.progress = cycle;
  endfunction

  function void check_codes(int chunk, byte unsigned bytes[$]);
    int width = tree_format_bytes(group.out_fmt);
    int wrong = 0;
    int first = -1;
    bit [31:0] codes[$];
    for (int index = 0; index < count; index++) begin
      bit [31:0] code = 0;
      int at = chunk * count + index;
      for (int part = 0; part < width; part++) code[part*8+:8] = bytes[width*index+part];
      codes.push_back(code);
      if (!env.code_inside(code, env.out_codes[at], env.out_high[at], 8 * width)) begin
        if (first < 0) first = index;
        wrong++;
      end
    end
    if (wrong > 0)
      env.fail($sformatf(
               "engine %0d rank %0d chunk %0d: %0d wrong elements, first %0d is %0h, expected %s",
               engine,
               rank,
               chunk,
               wrong,
               first,
               codes[first],
               env.expected_text(
                   env.out_codes, env.out_high, chunk * count + first
               )
               ));
    env.same_copy("member result", chunk, codes, env.output_seen);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Parent engine model on the parent port of one engine
// ----------------------------------------------------------------------------

typedef enum int {
  PARENT_RESULT,
  PARENT_RESULT_TUSER,
  PARENT_RESULT_ECC,
  PARENT_RESULT_TWICE,
  PARENT_BUSY,
  PARENT_ABORT,
  PARENT_ABORT_THEN_RESULT,
  PARENT_DRAIN,
  PARENT_SILENT
} parent_action_e;

class tree_parent;
  tree_env env;
  int child;  // engine index below
  int port;  // its parent port
  int port2 = -1;  // its second parent port
  bit answer_second;  // answers go to the second parent port
  int link_partials[2];
  int link_acks[2];
  tree_group group;  // the child's group
  int delay = 100;
  bit test_answers;
  parent_action_e script[int][$];
  int partials[1 << 16];
  int acks[1 << 16];
  int results_sent[1 << 16];
  int unexpected;

  function new(tree_env env, int child, int port, tree_group group);
    this.env   = env;
    this.child = child;
    this.port  = port;
    this.group = group;
  endfunction

  function tree_packet reply(int opcode, int chunk, int flags);
    int offset = 16'(chunk - group.base);
    byte unsigned bytes[$];
    int words = opcode == `KAY_OP_RESULT ? env.count : 0;
    for (int index = 0; index < words; index++) begin
      bit [31:0] word = env.result[(chunk-group.base)*env.count+index];
      for (int part = 0; part < 4; part++) bytes.push_back(word[part*8+:8]);
    end
    // the parent's chunk holds the range flag of the whole tree
    if (opcode == `KAY_OP_RESULT) flags |= env.chunk_flags[offset] & 8'd1 << FLAG_RANGE;
    return tree_make(
        env.lanes,
        opcode,
        opcode == `KAY_OP_RESULT ? `KAY_FMT_FP32 : 0,
        group.uplink_group,
        chunk,
        group.uplink_rank,
        opcode == `KAY_OP_RESULT ? env.count : 0,
        flags,
        group.epoch,
        bytes,
        group.reduce_code(),
        opcode == `KAY_OP_RESULT ? group.out_fmt : 0
    );
  endfunction

  function automatic void answer(tree_packet packet, int after);
    fork
      begin
        repeat (after) @(posedge env.clk_if.clk);
        if (packet.epoch() != group.epoch) env.cover_events.sample(TREE_COVER_EPOCH_IN_FLIGHT);
        env.sample_down(-1, child, packet);
        env.drivers[child][answer_second?port2 : port].push(packet);
      end
    join_none
  endfunction

  function void take(tree_packet packet, bit second = 0);
    int chunk = packet.chunk();
    parent_action_e action = PARENT_RESULT;
    tree_packet out;

    if (packet.group() != group.uplink_group || packet.rank() != group.uplink_rank ||
        packet.epoch() != group.epoch) begin
      unexpected++;
      env.fail($sformatf("parent: packet with wrong group, rank or epoch, %s", packet.describe()));
      return;
    end
    if (packet.opcode() == `KAY_OP_ACK) begin
      acks[chunk]++;
      link_acks[second]++;
      return;
    end
    if (packet.opcode() != `KAY_OP_CONTRIB) begin
      unexpected++;
      env.fail($sformatf("parent: unexpected %s", packet.describe()));
      return;
    end

    partials[chunk]++;
    link_partials[second]++;
    if (packet.errored()) return;
    env.check_partial(child, packet);
    if (test_answers) return;
    if (script.exists(chunk) && script[chunk].size() > 0) action = script[chunk].pop_front();

    case (action)
      PARENT_RESULT, PARENT_RESULT_TWICE: begin
        answer(reply(`KAY_OP_RESULT, chunk, 0), delay);
        results_sent[chunk]++;
        if (action == PARENT_RESULT_TWICE) begin
          answer(reply(`KAY_OP_RESULT, chunk, 0), delay + 300);
          results_sent[chunk]++;
        end
      end
      PARENT_RESULT_TUSER: begin
        out = reply(`KAY_OP_RESULT, chunk, 0);
        out.users[out.users.size()-1] = 1'b1;
        answer(out, delay);
      end
      PARENT_RESULT_ECC: begin
        answer(reply(`KAY_OP_RESULT, chunk, 1 << `KAY_FLAG_ECC_ERROR), delay);
        results_sent[chunk]++;
      end
      PARENT_BUSY: answer(reply(`KAY_OP_NACK_BUSY, chunk, 0), delay);
      PARENT_ABORT: answer(reply(`KAY_OP_NACK_ABORT, chunk, 0), delay);
      PARENT_ABORT_THEN_RESULT: begin
        // The result follows the abort so closely that it meets the resend
        answer(reply(`KAY_OP_NACK_ABORT, chunk, 0), delay);
        answer(reply(`KAY_OP_RESULT, chunk, 0), delay + 2);
        results_sent[chunk]++;
      end
      PARENT_DRAIN: answer(reply(`KAY_OP_NACK_DRAIN, chunk, 0), delay);
      default: ;
    endcase
  endfunction
endclass
