// ============================================================================
// kay_tree_env.svh
// Switch core, tree scoreboard and test environment
// ============================================================================

// ----------------------------------------------------------------------------
// Link fault applied by the switch core
// ----------------------------------------------------------------------------

typedef enum int {
  LINK_DROP,
  LINK_TUSER,
  LINK_DELAY,
  LINK_HOLD
} link_action_e;

class tree_link_rule;
  int           from_engine;
  int           opcode;
  int           chunk                                        = -1;  // any chunk
  int           rank                                         = -1;  // any rank
  int           skip;  // matching packets let through first
  int           times                                        = 1;
  link_action_e action;
  int           cycles;  // delay
  int           hits;
endclass

// ----------------------------------------------------------------------------
// Link between a child engine and its parent
// ----------------------------------------------------------------------------
// Way 0 carries packets up from the child, way 1 down from the parent. A way
// is failed inside any of its windows, and a packet is lost when its way is
// failed as it enters the link or as it leaves it. A way given a latency of
// its own is a FIFO with that latency, so no packet overtakes another on it.

typedef enum int {
  LINK_UP   = 1,
  LINK_DOWN = 2,
  LINK_BOTH = 3
} link_ways_e;

class tree_link;
  int     child;
  bit     second;
  longint fail_from      [2]                                   [$];
  longint fail_until     [2]                                   [$];  // -1 until repaired
  int     latency        [2];  // -1 for the switch's own delay
  longint last_out       [2];
  int     carried        [2];
  int     lost           [2];
  int     lost_partials;
  int     lost_results;
  int     lost_acks;
  int     lost_aborts;

  // The next packet of this opcode (and chunk) on the given way fails the
  // link in the given ways, and is lost itself
  int     trigger_opcode;
  int     trigger_way;
  int     trigger_chunk;
  int     trigger_ways;
  longint triggered_at;

  // Partials carried up, and the cycles of the first and the last
  int     partials_up;
  longint first_partial;
  longint last_partial;

  function new(int child, bit second);
    this.child     = child;
    this.second    = second;
    latency        = '{-1, -1};
    trigger_opcode = -1;
    trigger_chunk  = -1;
    triggered_at   = -1;
    first_partial  = -1;
    last_partial   = -1;
  endfunction

  function bit failed(int way);
    for (int index = 0; index < fail_from[way].size(); index++)
    if (cycle >= fail_from[way][index] && (fail_until[way][index] < 0 || cycle < fail_until[way][index]))
      return 1;
    return 0;
  endfunction

  function void schedule(int ways, longint start, longint finish = -1);
    for (int way = 0; way < 2; way++)
    if (ways[way]) begin
      fail_from[way].push_back(start);
      fail_until[way].push_back(finish);
    end
  endfunction

  function void fail(int ways);
    schedule(ways, cycle);
  endfunction

  function void repair(int ways);
    for (int way = 0; way < 2; way++)
    if (ways[way])
      for (int index = 0; index < fail_from[way].size(); index++)
      if (fail_until[way][index] < 0 || fail_until[way][index] > cycle)
        fail_until[way][index] = cycle;
  endfunction

  function void fail_on(int opcode, int way, int ways, int chunk = -1);
    trigger_opcode = opcode;
    trigger_way    = way;
    trigger_chunk  = chunk;
    trigger_ways   = ways;
  endfunction

  // Cycles from now until the packet leaves, given the switch's own delay
  function int delay(int way, int cycles, int switch_delay);
    longint out;
    if (latency[way] < 0) return cycles;
    out = cycle + latency[way] + cycles - switch_delay;
    if (out <= last_out[way]) out = last_out[way] + 1;
    last_out[way] = out;
    return int'(out - cycle);
  endfunction

  // Returns 0 when the packet is lost as it enters
  function bit enter(int way, tree_packet packet);
    if (trigger_opcode == packet.opcode() && trigger_way == way &&
        (trigger_chunk < 0 || trigger_chunk == packet.chunk())) begin
      fail(trigger_ways);
      triggered_at   = cycle;
      trigger_opcode = -1;
    end
    carried[way]++;
    if (way == 0 && packet.opcode() == `KAY_OP_CONTRIB && !failed(way)) begin
      partials_up++;
      if (first_partial < 0) first_partial = cycle;
      last_partial = cycle;
    end
    return !failed(way);
  endfunction

  function void lose(int way, tree_packet packet);
    lost[way]++;
    case (packet.opcode())
      `KAY_OP_CONTRIB: lost_partials++;
      `KAY_OP_RESULT: lost_results++;
      `KAY_OP_ACK: lost_acks++;
      `KAY_OP_NACK_ABORT: lost_aborts++;
      default: ;
    endcase
  endfunction
endclass

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------

class tree_env;
  int                          engines;
  int                          ports;
  int                          lanes;
  int                          slots;
  int                          max_members;
  string                       folder;
  virtual kay_axil_if          clk_if;

  tree_driver                  drivers            [MAX_ENGINES]      [MAX_PORTS];
  tree_sink                    sinks              [MAX_ENGINES]      [MAX_PORTS];
  tree_host                    hosts              [MAX_ENGINES];
  tree_group                   groups             [MAX_ENGINES];
  tree_member                  members            [          $];
  tree_member                  member_at          [MAX_ENGINES]      [       64];
  tree_parent                  parent;
  tree_link                    links              [MAX_ENGINES]      [        2];
  tree_link_rule               rules              [          $];

  // Packets held in the switch until the test releases them
  tree_packet                  held               [          $];
  int                          held_engine        [          $];
  int                          held_port          [          $];

  // parent of each engine (-1 for the root), and the child engine of each rank
  int                          parent_engine      [MAX_ENGINES];
  int                          child_engine       [MAX_ENGINES]      [       64];

  // expected values, and the data chunks of the current job
  int                          chunks;
  int                          count;
  int                          job_first;
  int                          job_count;
  int                          in_fmt                                             = `KAY_FMT_E4M3;
  int                          out_fmt                                            = `KAY_FMT_E4M3;
  int                          reduce                                             = `KAY_REDUCE_SUM;
  int                          in_scale;
  int                          out_scale;
  int                          engine_reduce[int];
  int                          engine_fmt[int];
  bit                          exact;
  bit                          second_links;
  int                          engine_scale[int];
  int                          engine_out[int];

  // Output format and scale of each job of an exact tree, which take equal
  // shares of the chunks
  int                          jobs                                               = 1;
  int                          job_fmt[int];
  int                          job_scale[int];

  // Lowest and highest value of each element, equal where the sum is exact,
  // and the flags of each chunk with the bits that are known
  bit                   [31:0] out_codes          [          $];
  bit                   [31:0] out_high           [          $];
  bit                   [31:0] result             [          $];
  bit                   [31:0] result_high        [          $];
  bit                   [31:0] partial            [MAX_ENGINES]      [        $];
  bit                   [31:0] partial_high       [MAX_ENGINES]      [        $];
  bit                   [31:0] partial_flags      [MAX_ENGINES]      [        $];
  bit                          saturated          [          $];
  bit                   [ 7:0] chunk_flags        [          $];
  bit                   [ 7:0] flag_mask          [          $];

  // First result words to a child and first member codes of each chunk,
  // which every later copy in the epoch must repeat
  bit                   [31:0] result_seen[int]                      [        $];
  bit                   [31:0] output_seen[int]                      [        $];

  int                          link_delay                                         = 20;

  // Port bit and its link generation of the child of each port at every
  // parent, by the rule of the specification, from the partials delivered
  bit                          port_bit           [MAX_ENGINES]      [MAX_PORTS];
  int                          port_gen           [MAX_ENGINES]      [MAX_PORTS];

  // Partials delivered to the parent by each child engine, per chunk, and
  // uplink changes made by LINK commands since each engine's LOAD
  int                          delivered          [MAX_ENGINES][int];
  int                          link_changes       [MAX_ENGINES];
  int                          last_gen           [MAX_ENGINES];
  int                          stale_partials     [MAX_ENGINES];

  int                          stale_delivered;
  int                          errors;
  longint                      progress;
  int                          partials_seen      [MAX_ENGINES];
  int                          results_down       [MAX_ENGINES];
  int                          nacks_down         [MAX_ENGINES];
  int                          limit                                              = 300000;
  bit                          trace;

  // Partials sent by each engine and results sent to each child, per chunk
  int                          partials_sent      [MAX_ENGINES][int];
  int                          results_sent       [MAX_ENGINES][int];
  kay_cover_tree_links         cover_links;
  kay_cover_tree_events        cover_events;
  kay_cover_tree_range         cover_range;

  function new(int engines, int ports, int lanes, int slots, int max_members, string folder);
    this.engines = engines;
    this.ports = ports;
    this.lanes = lanes;
    this.slots = slots;
    this.max_members = max_members;
    this.folder = folder;
    trace = $test$plusargs("TRACE");
    cover_links = new();
    cover_events = new();
    cover_range = new();
    clk_if = control_ports[0];
    for (int engine = 0; engine < engines; engine++) begin
      parent_engine[engine] = -1;
      for (int rank = 0; rank < 64; rank++) child_engine[engine][rank] = -1;
      hosts[engine] = new(engine, control_ports[engine], this);
      for (int port = 0; port < ports; port++) begin
        drivers[engine][port] = new(engine, port, ingress_ports[engine][port]);
        sinks[engine][port]   = new(engine, port, egress_ports[engine][port], this);
      end
    end
    read_expected();
  endfunction


  function void fail(string message);
    errors++;
    $display("ERROR: [%0d] %s", cycle, message);
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at cycle %0d", cycle);
      $finish;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Expected values from the generator
  // --------------------------------------------------------------------------

  function automatic void read_words(string name, int width, ref bit [31:0] words[$]);
    int handle = $fopen({folder, "/", name}, "r");
    bit [31:0] word;
    words.delete();
    if (handle == 0) begin
      fail($sformatf("no file %s/%s", folder, name));
      return;
    end
    while ($fscanf(handle, "%h", word) == 1) words.push_back(word);
    $fclose(handle);
  endfunction

  function void read_expected();
    bit    [31:0] words                                       [$];
    string        key;
    int           value;
    int           engine;
    int           handle = $fopen({folder, "/tree.txt"}, "r");
    if (handle == 0) begin
      fail($sformatf("no file %s/tree.txt", folder));
      return;
    end
    void'($fscanf(handle, "%s %s", key, key));
    while ($fscanf(
        handle, "%s %d", key, value
    ) == 2) begin
      if (key == "chunks") chunks = value;
      else if (key == "count") count = value;
      else if (key == "in_format") in_fmt = value;
      else if (key == "out_format") out_fmt = value;
      else if (key == "reduce") reduce = value;
      else if (key == "in_scale") in_scale = value;
      else if (key == "out_scale") out_scale = value;
      else if (key == "exact") exact = value;
      else if (key == "jobs") jobs = value;
      else if (key == "second_links") second_links = value;
      else if ($sscanf(key, "reduce_%d", engine) == 1) engine_reduce[engine] = value;
      else if ($sscanf(key, "in_format_%d", engine) == 1) engine_fmt[engine] = value;
      else if ($sscanf(key, "in_scale_%d", engine) == 1) engine_scale[engine] = value;
      else if ($sscanf(key, "out_format_%d", engine) == 1) engine_out[engine] = value;
      else if ($sscanf(key, "job_out_format_%d", engine) == 1) job_fmt[engine] = value;
      else if ($sscanf(key, "job_out_scale_%d", engine) == 1) job_scale[engine] = value;
      else fail($sformatf("tree.txt: unknown setting %s", key));
    end
    $fclose(handle);
    job_first = 0;
    job_count = chunks;
    read_words("result.hex", 32, result);
    read_words("result_high.hex", 32, result_high);
    read_words("output.hex", 32, out_codes);
    read_words("output_high.hex", 32, out_high);
    read_words("flags.hex", 8, words);
    foreach (words[index]) chunk_flags.push_back(words[index][7:0]);
    foreach (words[index]) saturated.push_back(words[index][`KAY_FLAG_SATURATED]);
    read_words("flags_mask.hex", 8, words);
    foreach (words[index]) flag_mask.push_back(words[index][7:0]);
    if (result.size() != chunks * count || result_high.size() != chunks * count ||
        out_codes.size() != chunks * count || out_high.size() != chunks * count ||
        chunk_flags.size() != chunks || flag_mask.size() != chunks)
      fail("expected files do not match the chunk count");
  endfunction

  function void read_partial(int engine);
    read_words($sformatf("partial_%0d.hex", engine), 32, partial[engine]);
    read_words($sformatf("partial_%0d_high.hex", engine), 32, partial_high[engine]);
    read_words($sformatf("partial_flags_%0d.hex", engine), 8, partial_flags[engine]);
  endfunction

  function int input_format(int engine);
    return engine_fmt.exists(engine) ? engine_fmt[engine] : in_fmt;
  endfunction

  function void member_data(tree_member member);
    read_words($sformatf("member_%0d_%0d.hex", member.engine, member.rank), 32, member.data);
    if (member.data.size() != chunks * count)
      fail($sformatf("member %0d.%0d data size", member.engine, member.rank));
    if (input_format(member.engine) inside {FMT_MX_E4M3, FMT_MX_E5M2}) begin
      read_words($sformatf("scale_%0d_%0d.hex", member.engine, member.rank), 8, member.scales);
      if (member.scales.size() != chunks * member.blocks())
        fail($sformatf("member %0d.%0d scale count", member.engine, member.rank));
    end
  endfunction

  // Flags of a chunk's results as the generator knows them
  function bit flags_match(int chunk, int flags);
    return ((flags ^ chunk_flags[chunk]) & flag_mask[chunk]) == 0;
  endfunction

  // Flags of the completion records after the current job, and the bits
  // that the generator knows; only saturated and range can be open
  function void record_flags(output bit [7:0] flags, output bit [7:0] known);
    bit [7:0] open = 0;
    flags = 0;
    for (int chunk = job_first; chunk < job_first + job_count; chunk++) begin
      flags |= chunk_flags[chunk] & flag_mask[chunk];
      open |= ~flag_mask[chunk] & (8'd1 << `KAY_FLAG_SATURATED | 8'd1 << FLAG_RANGE);
    end
    known = ~open | flags;
  endfunction

  // --------------------------------------------------------------------------
  // Topology
  // --------------------------------------------------------------------------

  function tree_member add_member(int engine, int rank, int port);
    tree_member member = new(this, engine, rank, port, groups[engine], chunks, count);
    groups[engine].attach(rank, port);
    member_data(member);
    member.skew = $urandom_range(200, 0);
    members.push_back(member);
    member_at[engine][rank] = member;
    return member;
  endfunction

  // Child engine below a parent rank, reached through the child's parent port
  function void add_child(int engine, int rank, int port, int child, int child_port);
    groups[engine].attach(rank, port);
    groups[engine].children[rank] = 1'b1;
    child_engine[engine][rank] = child;
    parent_engine[child] = engine;
    groups[child].parent_port = child_port;
    if (second_links) void'(link(child, 0));
    groups[child].uplink_rank  = rank;
    groups[child].uplink_group = groups[engine].gid;
    read_partial(child);
  endfunction

  // Second link of the edge from a parent rank to its child engine: the
  // parent's second port of the rank's port, and the child's second parent
  // port. Both are enabled; a test can clear the enables before the LOAD.
  function void add_second_link(int engine, int rank, int alt_port, int child, int child_port);
    int port = port_of(engine, rank);
    groups[engine].alt_port[port] = alt_port;
    groups[engine].alt_en[port] = 1'b1;
    groups[child].parent2_port = child_port;
    groups[child].parent2_en = 1'b1;
    void'(link(child, 1));
  endfunction

  // Link of a child engine, made when first asked for. Trees without second
  // links make none at build time, which would draw on the random numbers of
  // the member skews and change the released tests' timing.
  function tree_link link(int child, bit second);
    if (links[child][second] == null) links[child][second] = new(child, second);
    return links[child][second];
  endfunction

  function tree_group new_group(int engine, int gid, int role, int epoch);
    tree_group group = new();
    group.engine = engine;
    group.gid = gid;
    group.role = role;
    group.epoch = epoch;
    group.in_fmt = input_format(engine);
    group.out_fmt = engine_out.exists(engine) ? engine_out[engine] : out_fmt;
    group.in_scale = engine_scale.exists(engine) ? engine_scale[engine] : in_scale;
    group.out_scale = out_scale;
    group.reduce = engine_reduce.exists(engine) ? engine_reduce[engine] : reduce;
    group.exact = exact;
    groups[engine] = group;
    return group;
  endfunction

  // Two leaves (engines 1 and 2, ranks 0 and 1 on port 0) under a root
  // (engine 0) whose ports carry one child and one member each. With second
  // links the root has no members, and ports 2 and 3 are the second ports of
  // its children, which use port 2 as their second parent port.
  function void build_pair(int epoch);
    void'(new_group(0, 7, `KAY_ROLE_ROOT, epoch));
    void'(new_group(1, 3, `KAY_ROLE_LEAF, epoch));
    void'(new_group(2, 4, `KAY_ROLE_LEAF, epoch));
    for (int leaf = 1; leaf <= 2; leaf++) begin
      void'(add_member(leaf, 0, 0));
      void'(add_member(leaf, 1, 0));
    end
    add_child(0, 0, 0, 1, ports - 1);
    add_child(0, 1, 1, 2, ports - 1);
    if (second_links) begin
      add_second_link(0, 0, 2, 1, ports - 2);
      add_second_link(0, 1, 3, 2, ports - 2);
    end else begin
      void'(add_member(0, 2, 0));
      void'(add_member(0, 3, 1));
    end
  endfunction

  // Root (engine 0) over an intermediate (engine 1) over a leaf (engine 2),
  // with one member on port 1 of the root and of the intermediate. With
  // second links the intermediate has no member, port 1 of the intermediate
  // and port 2 of the root are the second ports of their children, and the
  // children use port 2 as their second parent port.
  function void build_chain(int epoch);
    void'(new_group(0, 9, `KAY_ROLE_ROOT, epoch));
    void'(new_group(1, 5, `KAY_ROLE_INTER, epoch));
    void'(new_group(2, 2, `KAY_ROLE_LEAF, epoch));
    void'(add_member(2, 0, 0));
    void'(add_member(2, 1, 1));
    add_child(1, 0, 0, 2, ports - 1);
    if (!second_links) void'(add_member(1, 1, 1));
    add_child(0, 0, 0, 1, ports - 1);
    void'(add_member(0, 1, 1));
    if (second_links) begin
      add_second_link(1, 0, 1, 2, ports - 2);
      add_second_link(0, 0, 2, 1, ports - 2);
    end
  endfunction

  // A root without children, which is a flat group
  function void build_flat(int epoch);
    void'(new_group(0, 1, `KAY_ROLE_ROOT, epoch));
    for (int rank = 0; rank < 4; rank++) void'(add_member(0, rank, rank % ports));
  endfunction

  // One leaf (engine 0) under the parent model
  function void build_single(int epoch);
    tree_group group = new_group(0, 6, `KAY_ROLE_LEAF, epoch);
    void'(add_member(0, 0, 0));
    void'(add_member(0, 1, 0));
    group.parent_port  = ports - 1;
    group.uplink_rank  = 2;
    group.uplink_group = 11;
    read_partial(0);
    parent = new(this, 0, ports - 1, group);
    if (second_links) begin
      group.parent2_port = ports - 2;
      group.parent2_en = 1'b1;
      parent.port2 = ports - 2;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Switch core
  // --------------------------------------------------------------------------

  function tree_link_rule add_rule(int from_engine, int opcode, link_action_e action,
                                   int chunk = -1, int skip = 0, int times = 1, int cycles = 0);
    tree_link_rule rule = new();
    rule.from_engine = from_engine;
    rule.opcode = opcode;
    rule.action = action;
    rule.chunk = chunk;
    rule.skip = skip;
    rule.times = times;
    rule.cycles = cycles;
    rules.push_back(rule);
    return rule;
  endfunction

  // Returns 0 when the packet is dropped or held, and the extra delay in
  // out_delay. A held packet keeps its destination for the release.
  function bit apply_rules(int from_engine, tree_packet packet, output int out_delay,
                           input int to_engine = -1, input int to_port = -1);
    out_delay = 0;
    foreach (rules[index]) begin
      tree_link_rule rule = rules[index];
      if (rule.from_engine != from_engine || rule.opcode != packet.opcode()) continue;
      if (rule.chunk >= 0 && rule.chunk != packet.chunk()) continue;
      if (rule.rank >= 0 && rule.rank != packet.rank()) continue;
      if (rule.skip > 0) begin
        rule.skip--;
        continue;
      end
      if (rule.hits >= rule.times) continue;
      rule.hits++;
      case (rule.action)
        LINK_DROP: return 0;
        LINK_HOLD: begin
          if (to_engine < 0) begin
            fail($sformatf("engine %0d: a packet to a member cannot be held", from_engine));
            return 0;
          end
          held.push_back(packet);
          held_engine.push_back(to_engine);
          held_port.push_back(to_port);
          return 0;
        end
        LINK_TUSER: packet.users[packet.users.size()-1] = 1'b1;
        default: out_delay += rule.cycles;
      endcase
    end
    return 1;
  endfunction

  function void release_held();
    foreach (held[index]) forward(held_engine[index], held_port[index], held[index], link_delay);
    held.delete();
    held_engine.delete();
    held_port.delete();
  endfunction

  function automatic void forward(int engine, int port, tree_packet packet, int cycles,
                                  input tree_link link = null, input int way = 0);
    if (link != null) begin
      if (!link.enter(way, packet)) begin
        lose(link, way, packet);
        return;
      end
      cycles = link.delay(way, cycles, link_delay);
    end
    fork
      begin
        repeat (cycles) @(posedge clk_if.clk);
        if (link != null && link.failed(way)) begin
          lose(link, way, packet);
        end else begin
          if (groups[engine] != null && packet.epoch() != groups[engine].epoch) begin
            cover_events.sample(TREE_COVER_EPOCH_IN_FLIGHT);
            stale_delivered++;
          end
          if (link != null && way == 0) deliver_up(engine, port, link, packet);
          drivers[engine][port].push(packet);
        end
      end
    join_none
  endfunction

  function void lose(tree_link link, int way, tree_packet packet);
    link.lose(way, packet);
    if (trace)
      $display(
          "[%0d] %s link of engine %0d loses on its way %s %s",
          cycle,
          link.second ? "second" : "first",
          link.child,
          way == 0 ? "up" : "down",
          packet.describe()
      );
  endfunction

  // A partial that reaches the parent moves the port bit of its child's port
  // unless its generation is exactly one behind the stored one
  function void deliver_up(int engine, int port, tree_link link, tree_packet packet);
    tree_group group = groups[engine];
    int first_port = link.second ? group.alt_of(port) : port;
    int generation = packet.link_gen();
    int chunk = packet.chunk();
    if (packet.opcode() != `KAY_OP_CONTRIB || packet.errored() || packet.epoch() != group.epoch)
      return;
    delivered[link.child][chunk]++;
    if (first_port < 0 || !group.alt_en[first_port]) return;
    if (2'(port_gen[engine][first_port] - generation) == 2'd1) begin
      stale_partials[engine]++;
      return;
    end
    port_bit[engine][first_port] = link.second;
    port_gen[engine][first_port] = generation;
  endfunction

  // LOAD of an engine's group clears its link state
  function void loaded(int engine);
    for (int port = 0; port < MAX_PORTS; port++) begin
      port_bit[engine][port] = 0;
      port_gen[engine][port] = 0;
    end
    link_changes[engine] = 0;
    delivered[engine].delete();
  endfunction

  function void route(int engine, int port, tree_packet packet);
    int extra;
    int rank = packet.rank();
    tree_group group = groups[engine];
    if (trace)
      $display("[%0d] engine %0d port %0d sends %s", cycle, engine, port, packet.describe());
    if (group != null) check_header(engine, port, group, packet);

    // up the tree, on the first or the second link
    if (group != null && group.role != `KAY_ROLE_ROOT &&
        (port == group.parent_port || port == group.parent2_port)) begin
      bit second = port == group.parent2_port;
      int to_port;
      if (second && !group.parent2_en)
        fail($sformatf(
             "engine %0d: packet on the disabled second parent port, %s", engine, packet.describe()
             ));
      if (packet.opcode() == `KAY_OP_CONTRIB) begin
        partials_seen[engine]++;
        if (partials_sent[engine].exists(packet.chunk())) cover_events.sample(TREE_COVER_RESEND);
        partials_sent[engine][packet.chunk()]++;
        cover_links.sample(group.role, TREE_MSG_PARTIAL);
        if (packet.flags() [FLAG_RANGE]) cover_range.sample(TREE_MSG_PARTIAL);
      end
      if (packet.opcode() == `KAY_OP_ACK) cover_links.sample(group.role, TREE_MSG_ACK);
      if (parent != null && parent.child == engine) begin
        parent.take(packet, second);
        return;
      end
      if (parent_engine[engine] < 0) begin
        fail($sformatf(
             "engine %0d: packet on a parent port with no parent, %s", engine, packet.describe()));
        return;
      end
      if (packet.opcode() == `KAY_OP_CONTRIB && !packet.errored()) check_partial(engine, packet);
      to_port = port_of(parent_engine[engine], group.uplink_rank);
      if (second) to_port = groups[parent_engine[engine]].alt_port[to_port];
      if (!apply_rules(engine, packet, extra, parent_engine[engine], to_port)) return;
      forward(parent_engine[engine], to_port, packet, link_delay + extra, links[engine][second], 0);
      return;
    end

    // down to a child engine, on the rank's port or its second port
    if (rank < 64 && child_engine[engine][rank] >= 0) begin
      int child = child_engine[engine][rank];
      int first_port = port_of(engine, rank);
      bit second = port != first_port && port == group.alt_port[first_port];
      int to_port = second ? groups[child].parent2_port : groups[child].parent_port;
      if (port != first_port && !second)
        fail($sformatf(
             "engine %0d port %0d: packet to the child engine of port %0d, %s",
             engine,
             port,
             first_port,
             packet.describe()
             ));
      else if (second && !group.alt_en[first_port])
        fail($sformatf(
             "engine %0d: packet on the disabled second port %0d, %s",
             engine,
             port,
             packet.describe()
             ));
      if (packet.opcode() == `KAY_OP_NACK_BUSY || packet.opcode() == `KAY_OP_NACK_ABORT)
        nacks_down[child]++;
      if (packet.held() && !delivered[child].exists(packet.chunk()))
        fail($sformatf(
             "engine %0d: abort with the held flag to engine %0d, which never delivered a partial of the chunk, %s",
             engine,
             child,
             packet.describe()
             ));
      sample_down(group.role, child, packet);
      if (packet.opcode() == `KAY_OP_RESULT) begin
        results_down[child]++;
        if (!packet.errored()) check_result(engine, packet);
      end
      if (!apply_rules(engine, packet, extra, child, to_port)) return;
      forward(child, to_port, packet, link_delay + extra, links[child][second], 1);
      return;
    end

    // to a member
    if (rank < 64 && member_at[engine][rank] != null) begin
      if (!apply_rules(engine, packet, extra)) return;
      member_at[engine][rank].take(packet);
      return;
    end
    fail($sformatf("engine %0d port %0d: packet for nobody, %s", engine, port, packet.describe()));
  endfunction

  // Operator and exact flag of the group in every packet an engine sends,
  // and its output format in results and partials (zero in the others).
  // The held flag is set only in abort NACKs to the child engine of a port
  // with an enabled second port, and the link
  // generation is zero except in partials. A group's uplink and generation
  // change together, so the generation's low bit names the link a partial
  // leaves on.
  function void check_header(int engine, int port, tree_group group, tree_packet packet);
    int out_fmt = packet.opcode() inside {`KAY_OP_CONTRIB, `KAY_OP_RESULT} ? group.out_fmt : 0;
    bit up = group.role != `KAY_ROLE_ROOT && (port == group.parent_port || port == group.parent2_port);
    bit to_child = !up && packet.rank() < 64 && child_engine[engine][packet.rank()] >= 0 &&
        group.alt_en[port_of(
        engine, packet.rank()
    )];
    bit partial = up && packet.opcode() == `KAY_OP_CONTRIB;
    if (packet.beats[0][127:83] != 0)
      fail($sformatf(
           "engine %0d port %0d: reserved header bits %0h, %s",
           engine,
           port,
           packet.beats[0][127:83],
           packet.describe()
           ));
    if (packet.held() && !(to_child && packet.opcode() == `KAY_OP_NACK_ABORT))
      fail($sformatf("engine %0d port %0d: held flag set, %s", engine, port, packet.describe()));
    if (partial && group.parent2_en) begin
      if (packet.link_gen() % 2 != (port == group.parent2_port))
        fail($sformatf(
             "engine %0d: partial on the %s link with generation %0d, %s",
             engine,
             port == group.parent2_port ? "second" : "first",
             packet.link_gen(),
             packet.describe()
             ));
      last_gen[engine] = packet.link_gen();
    end else if (packet.link_gen() != 0)
      fail($sformatf(
           "engine %0d port %0d: link generation %0d, %s",
           engine,
           port,
           packet.link_gen(),
           packet.describe()
           ));
    if (packet.reduce() != group.reduce_code() || packet.out_fmt() != out_fmt)
      fail($sformatf(
           "engine %0d port %0d: reduce %0d out_fmt %0d, expected %0d and %0d, %s",
           engine,
           port,
           packet.reduce(),
           packet.out_fmt(),
           group.reduce_code(),
           out_fmt,
           packet.describe()
           ));
  endfunction

  // Sets the chunks, output format and output scale of one job of an exact
  // tree in every group, with the window based on the job's first chunk
  function void set_job(int job);
    job_count = chunks / jobs;
    job_first = job * job_count;
    for (int engine = 0; engine < engines; engine++) begin
      if (groups[engine] == null) continue;
      groups[engine].out_fmt = engine_out.exists(engine) ? engine_out[engine] : job_fmt[job];
      groups[engine].out_scale = job_scale[job];
      groups[engine].base = 16'(-job_first);
    end
  endfunction

  // A second result of a chunk to the same child is a replay
  function void sample_down(int role, int child, tree_packet packet);
    case (packet.opcode())
      `KAY_OP_RESULT: begin
        tree_message_e message = results_sent[child].exists(
            packet.chunk()
        ) ? TREE_MSG_REPLAY : TREE_MSG_RESULT;
        cover_links.sample(role, message);
        if (packet.flags() [FLAG_RANGE]) cover_range.sample(message);
        results_sent[child][packet.chunk()]++;
      end
      `KAY_OP_NACK_BUSY: cover_links.sample(role, TREE_MSG_PARENT_BUSY);
      `KAY_OP_NACK_ABORT: cover_links.sample(role, TREE_MSG_PARENT_ABORT);
      `KAY_OP_NACK_DRAIN: cover_links.sample(role, TREE_MSG_PARENT_DRAIN);
      default: ;
    endcase
  endfunction

  function int port_of(int engine, int rank);
    for (int port = 0; port < ports; port++) if (groups[engine].port_mask[port][rank]) return port;
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Tree scoreboard
  // --------------------------------------------------------------------------

  // Order of fp32 words and of narrower codes, with -0 just below +0
  function longint code_order(bit [31:0] code, int bits);
    longint magnitude = code & ((64'd1 << (bits - 1)) - 1);
    return code[bits-1] ? -magnitude - 1 : magnitude;
  endfunction

  function bit code_inside(bit [31:0] code, bit [31:0] low, bit [31:0] high, int bits);
    return code == low || (code_order(code, bits) >= code_order(low, bits) &&
                           code_order(code, bits) <= code_order(high, bits));
  endfunction

  function void check_fp32(string what, tree_packet packet, int chunk, ref bit [31:0] low[$],
                           ref bit [31:0] high[$], output bit [31:0] words[$]);
    byte unsigned bytes[$];
    int wrong = 0;
    int first = -1;
    bit [31:0] word;
    words.delete();
    packet.payload(lanes, bytes);
    if (packet.format() != `KAY_FMT_FP32 || packet.count() != count || bytes.size() < 4 * count) begin
      fail($sformatf("%s shape, %s", what, packet.describe()));
      return;
    end
    for (int index = 0; index < count; index++) begin
      word = {bytes[4*index+3], bytes[4*index+2], bytes[4*index+1], bytes[4*index]};
      words.push_back(word);
      if (!code_inside(word, low[chunk*count+index], high[chunk*count+index], 32)) begin
        if (first < 0) first = index;
        wrong++;
      end
    end
    if (wrong > 0)
      fail($sformatf(
           "%s chunk %0d: %0d wrong elements, first %0d is %08h, expected %s",
           what,
           chunk,
           wrong,
           first,
           words[first],
           expected_text(
               low, high, chunk * count + first
           )
           ));
  endfunction

  function string expected_text(ref bit [31:0] low[$], ref bit [31:0] high[$], input int at);
    if (low[at] == high[at]) return $sformatf("%0h", low[at]);
    return $sformatf("%0h to %0h", low[at], high[at]);
  endfunction

  function void check_partial(int engine, tree_packet packet);
    int chunk = 16'(packet.chunk() - groups[engine].base);
    bit [31:0] words[$];
    if (chunk >= chunks) begin
      fail($sformatf("engine %0d: partial of chunk %0d", engine, packet.chunk()));
      return;
    end
    if (packet.flags() != partial_flags[engine][chunk])
      fail($sformatf(
           "engine %0d: partial with flags %02h, expected %02h, %s",
           engine,
           packet.flags(),
           partial_flags[engine][chunk],
           packet.describe()
           ));
    check_fp32($sformatf("engine %0d partial", engine), packet, chunk, partial[engine],
               partial_high[engine], words);
  endfunction

  function void check_result(int engine, tree_packet packet);
    int chunk = 16'(packet.chunk() - groups[engine].base);
    bit [31:0] words[$];
    if (chunk >= chunks) begin
      fail($sformatf("engine %0d: result of chunk %0d", engine, packet.chunk()));
      return;
    end
    if (packet.flags() [FLAG_RANGE] != chunk_flags[chunk][FLAG_RANGE])
      fail($sformatf(
           "engine %0d: result to a child with range flag %0d, expected %0d, %s",
           engine,
           packet.flags() [FLAG_RANGE],
           chunk_flags[chunk][FLAG_RANGE],
           packet.describe()
           ));
    check_fp32($sformatf("engine %0d result to a child", engine), packet, chunk, result,
               result_high, words);
    same_copy($sformatf("engine %0d result to a child", engine), chunk, words, result_seen);
  endfunction

  // Every result of a chunk carries the root's one sum, so copies agree
  // even where the generator gives a range
  function void same_copy(string what, int chunk, bit [31:0] words[$], ref bit [31:0] seen[int][$]);
    if (!seen.exists(chunk)) seen[chunk] = words;
    else if (seen[chunk] != words)
      fail($sformatf("%s chunk %0d differs from its first copy", what, chunk));
  endfunction

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------

  task start();
    for (int engine = 0; engine < engines; engine++) begin
      hosts[engine].idle();
      for (int port = 0; port < ports; port++) begin
        automatic tree_driver driver = drivers[engine][port];
        automatic tree_sink   sink = sinks[engine][port];
        fork
          driver.run();
          sink.run();
        join_none
      end
    end
    repeat (10) @(posedge clk_if.clk);
    for (int engine = 0; engine < engines; engine++) control_ports[engine].rst_n <= 1'b1;
    @(posedge clk_if.clk);
    fork
      forever begin
        @(posedge clk_if.clk);
        if (cycle > limit) begin
          fail($sformatf("cycle limit %0d reached", limit));
          finish();
        end
      end
    join_none
  endtask

  task load_all();
    for (int engine = engines - 1; engine >= 0; engine--)
      if (groups[engine] != null) hosts[engine].load(groups[engine]);
  endtask

  task start_members();
    foreach (members[index]) members[index].start();
  endtask

  // Waits until every member holds every result or was refused
  task wait_members(int cycles);
    longint start = cycle;
    forever begin
      bit all = 1;
      foreach (members[index]) all &= members[index].finished();
      if (all) return;
      if (cycle - start > cycles) begin
        foreach (members[index])
        for (int chunk = 0; chunk < chunks; chunk++)
        if (members[index].active(
                chunk
            ) && !members[index].done[chunk] && !members[index].refused[chunk])
          fail($sformatf(
               "engine %0d rank %0d: chunk %0d never ended (%0d attempts)",
               members[index].engine,
               members[index].rank,
               chunk,
               members[index].attempts[chunk]
               ));
        return;
      end
      repeat (50) @(posedge clk_if.clk);
    end
  endtask

  task expect_counter(int engine, int port, int index, int low, int high, string name);
    int value;
    hosts[engine].counter(port, index, value);
    if (value < low || value > high)
      fail($sformatf(
           "engine %0d port %0d counter %s is %0d, expected %0d to %0d",
           engine,
           port,
           name,
           value,
           low,
           high
           ));
  endtask

  task expect_counter2(int engine, int port, int index, int low, int high, string name);
    int value;
    hosts[engine].counter2(port, index, value);
    if (value < low || value > high)
      fail($sformatf(
           "engine %0d port %0d counter %s is %0d, expected %0d to %0d",
           engine,
           port,
           name,
           value,
           low,
           high
           ));
  endtask

  function void finish();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endfunction
endclass
