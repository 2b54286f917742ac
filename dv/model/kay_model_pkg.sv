// ============================================================================
// kay_model_pkg.sv
// Transaction-level model of groups, slots and completion
// ============================================================================

package kay_model_pkg;

`include "kay_defs.vh"

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int MAX_PORTS = 8;
  localparam int MAX_LANES = 128;
  localparam int MAX_DATA_W = 8 * MAX_LANES;
  localparam int COUNTERS = 16;
  localparam int GROUP_COUNTERS = 8;
  localparam int GROUPS = 256;
  localparam int WINDOW = 64;
  localparam int ROWS_MAX = 16;

  localparam int STATUS_FREE = 0;
  localparam int STATUS_ACTIVE = 1;
  localparam int STATUS_DRAINING = 2;

  // Time after the last result of a chunk by which its slot is surely free
  localparam longint FREE_MARGIN = 64;

  // Cycle count, advanced by the testbench on every falling edge
  longint now = 0;

  function automatic string counter_name(int index);
    case (index)
      0: return "accepted";
      1: return "errored";
      2: return "length";
      3: return "keep";
      4: return "protocol";
      5: return "unknown";
      6: return "rank";
      7: return "format";
      8: return "duplicate";
      9: return "late";
      10: return "busy";
      11: return "draining";
      12: return "abort_sent";
      13: return "result_sent";
      14: return "nack_sent";
      15: return "ecc_flagged";
      default: return "?";
    endcase
  endfunction

  function automatic string group_counter_name(int index);
    case (index)
      0: return "accepted";
      1: return "fault";
      2: return "redundant";
      3: return "nacked";
      4: return "completed";
      5: return "aborted";
      6: return "saturated";
      7: return "tree_error";
      default: return "?";
    endcase
  endfunction

  function automatic string port_counter2_name(int index);
    case (index)
      0: return "partial_sent";
      1: return "ack_sent";
      2: return "status_sent";
      3: return "replay_sent";
      4: return "parent_nack";
      5: return "uplink_left";
      default: return $sformatf("reserved %0d", index);
    endcase
  endfunction

  // Payload bytes per element; reserved codes count one byte
  function automatic int format_bytes(int format);
    case (format)
      2: return 4;
      3, 4: return 2;
      default: return 1;
    endcase
  endfunction

  // MX formats carry one E8M0 scale byte per 32 elements in the header beat
  localparam int MX_BLOCK = 32;

  function automatic bit is_mx(int format);
    return format == 5 || format == 6;
  endfunction

  function automatic int scale_bytes(int format, int count);
    return is_mx(format) ? (count + MX_BLOCK - 1) / MX_BLOCK : 0;
  endfunction

  function automatic int popcount64(bit [63:0] value);
    int total = 0;
    for (int index = 0; index < 64; index++) total += value[index];
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Group context
  // --------------------------------------------------------------------------

  class kay_model_context;
    bit [63:0] members;
    bit [63:0] port_mask[MAX_PORTS];
    int        in_fmt;
    int        out_fmt;
    int        sat_policy;
    int        in_scale;
    int        out_scale;
    int        quota;
    int        timeout;
    int        base;
    int        epoch;
    int        reduce;
    int        coll;

    // Element count the test sends; not part of the loaded context
    int        count;

    // The operator with the exact flag in bit 2, as in header bits 74:72
    function bit is_exact();
      return reduce[`KAY_REDUCE_EXACT_BIT];
    endfunction

    // Slots a chunk of the group holds
    function int chunk_slots();
      return is_exact() ? 2 : 1;
    endfunction

    function int port_of(int rank);
      for (int port = 0; port < MAX_PORTS; port++) if (rank < 64 && port_mask[port][rank]) return port;
      return -1;
    endfunction

    function int members_on(int port);
      return popcount64(members & port_mask[port]);
    endfunction

    function int member_count();
      return popcount64(members);
    endfunction

    // ------------------------------------------------------------------------
    // Collectives
    // ------------------------------------------------------------------------
    // A reduce-scatter or all-gather group holds ranks 0 to N - 1, and chunk c
    // belongs to rank c mod N on the 16-bit chunk number.

    function int owner(int chunk);
      return (chunk & 16'hFFFF) % member_count();
    endfunction

    function bit contributes(int rank, int chunk);
      return coll != `KAY_COLL_GATHER || rank == owner(chunk);
    endfunction

    function bit gets_result(int rank, int chunk);
      return coll != `KAY_COLL_SCATTER || rank == owner(chunk);
    endfunction

    function bit gets_abort(int rank, int chunk);
      return coll != `KAY_COLL_GATHER || rank == owner(chunk);
    endfunction

    function int result_count();
      return coll == `KAY_COLL_SCATTER ? 1 : member_count();
    endfunction

    function int contributor_count();
      return coll == `KAY_COLL_GATHER ? 1 : member_count();
    endfunction

    function int contributors_on(int port, int chunk);
      if (coll != `KAY_COLL_GATHER) return members_on(port);
      return port_of(owner(chunk)) == port;
    endfunction
  endclass

  // All-gather contribution dropped as errored, length or keep after a clean
  // header, which the engine answers with an abort NACK to its sender. An
  // answer is maybe when the group's status was changing at the lookup.
  class kay_model_answer;
    int     group;
    int     chunk;
    int     rank;
    int     reason;
    longint last_time;
    longint answer_time = -1;
    bit     maybe;
  endclass

  // Status change whose exact cycle is not seen from outside
  class kay_model_event;
    longint from_time;
    longint to_time;
    int     old_status;
    int     new_status;
  endclass

  // Completion record of one load (GROUP_REC, GROUP_DONE, GROUP_ABRT)
  class kay_model_record;
    int done;
    int aborted;
    bit saturated;
    bit ecc_error;
    bit range_flag;

    // Flags as a status packet carries them (interface 4.4)
    function bit [7:0] flags();
      bit [7:0] value = '0;
      value[`KAY_FLAG_SATURATED] = saturated;
      value[`KAY_FLAG_ECC_ERROR] = ecc_error;
      value[`KAY_FLAG_ABORTED]   = aborted > 0;
      value[`KAY_FLAG_RANGE]     = range_flag;
      return value;
    endfunction

    // GROUP_REC: [0] saturated, [1] ecc_error, [2] aborted, [3] tree_error, [4] range
    function bit [31:0] register();
      return {27'd0, range_flag, 1'b0, aborted > 0, ecc_error, saturated};
    endfunction
  endclass

  class kay_model_group;
    int               id;
    int               status = STATUS_FREE;
    kay_model_context ctx;
    kay_model_event   events[$];
    longint           teardown_time = -1;
    kay_model_record  record = new();

    // Status packets of the last teardown, by rank, and the flags they carried
    int               status_seen[int];
    bit [7:0]         status_flags;
    bit               status_due;
    bit               loaded_once;
  endclass

  // --------------------------------------------------------------------------
  // Packets that passed the ingress checks
  // --------------------------------------------------------------------------

  class kay_model_copy;
    int     port;
    int     group;
    int     chunk;
    int     rank;
    longint last_time;
    longint answer_time;
    bit     refused;
    bit     odd_count;
  endclass

  // --------------------------------------------------------------------------
  // Chunk record, over every attempt
  // --------------------------------------------------------------------------

  class kay_model_chunk;
    int             group;
    int             chunk;
    kay_model_copy  copies[$];
    int             results[int];
    int             aborts[int];
    int             last_rank[int];
    longint         first_result_time = -1;
    longint         last_result_time = -1;
    int             results_total;
    int             result_target;
    longint         attempt_start[$];
    longint         round_time[int];
    bit             counted;
    bit             range_flag;

    function bit complete_seen();
      return result_target > 0 && results_total == result_target;
    endfunction

    function bit surely_done(longint at_time);
      return complete_seen() && last_result_time + FREE_MARGIN <= at_time;
    endfunction

    function bit holds_copy();
      foreach (copies[index]) if (!copies[index].refused) return 1;
      return 0;
    endfunction

    function longint first_copy_time();
      longint first = -1;
      foreach (copies[index])
        if (first < 0 || copies[index].last_time < first) first = copies[index].last_time;
      return first;
    endfunction

    function int abort_rounds();
      int rounds = 0;
      foreach (aborts[rank]) if (aborts[rank] > rounds) rounds = aborts[rank];
      return rounds;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Slot pairs
  // --------------------------------------------------------------------------
  // Allocations and frees as the tracker makes them, for tests that let each
  // decision and each free settle before the next. A pair is known by the
  // chunks it holds rather than by its slot numbers, because the tracker may
  // take any of several equal candidates. When an ordinary chunk could join
  // more than one half-used pair, the later free pairs depend on the choice,
  // so ambiguous is set.

  class kay_model_pairs;
    int first[];
    int second[];
    bit exact[];
    bit ambiguous;

    function new(int slots);
      first = new[slots / 2];
      second = new[slots / 2];
      exact = new[slots / 2];
      clear();
    endfunction

    function void clear();
      foreach (first[pair]) begin
        first[pair] = -1;
        second[pair] = -1;
        exact[pair] = 0;
      end
      ambiguous = 0;
    endfunction

    function int group_slots(int group);
      int total = 0;
      foreach (first[pair]) begin
        if (first[pair] >= 0 && first[pair] / 65536 == group) total++;
        if (second[pair] >= 0 && second[pair] / 65536 == group) total++;
      end
      return total;
    endfunction

    function int free_pairs();
      int total = 0;
      foreach (first[pair]) total += first[pair] < 0 && second[pair] < 0;
      return total;
    endfunction

    function int free_slots();
      int total = 0;
      foreach (first[pair]) total += (first[pair] < 0) + (second[pair] < 0);
      return total;
    endfunction

    function bit holds(int key);
      foreach (first[pair]) if (first[pair] == key || second[pair] == key) return 1;
      return 0;
    endfunction

    // Decision table rows 16 and 17 for a miss; a hit is never refused
    function bit refused(int key, bit exact_chunk, int quota);
      if (holds(key)) return 0;
      if (group_slots(key / 65536) + (exact_chunk ? 2 : 1) > quota) return 1;
      return exact_chunk ? free_pairs() == 0 : free_slots() == 0;
    endfunction

    // Returns 1 when the packet is refused busy, and allocates otherwise
    function bit decide(int key, bit exact_chunk, int quota);
      int half_used[$];
      if (refused(key, exact_chunk, quota)) return 1;
      if (holds(key)) return 0;
      if (exact_chunk) begin
        foreach (first[pair])
          if (first[pair] < 0 && second[pair] < 0) begin
            first[pair] = key;
            second[pair] = key;
            exact[pair] = 1;
            return 0;
          end
      end
      foreach (first[pair]) if ((first[pair] < 0) != (second[pair] < 0)) half_used.push_back(pair);
      if (half_used.size() > 1) ambiguous = 1;
      if (half_used.size() > 0) begin
        if (first[half_used[0]] < 0) first[half_used[0]] = key;
        else second[half_used[0]] = key;
        return 0;
      end
      foreach (first[pair])
        if (first[pair] < 0 && second[pair] < 0) begin
          first[pair] = key;
          return 0;
        end
      return 0;
    endfunction

    function void release_chunk(int key);
      foreach (first[pair]) begin
        if (first[pair] == key) first[pair] = -1;
        if (second[pair] == key) second[pair] = -1;
        if (first[pair] < 0 && second[pair] < 0) exact[pair] = 0;
      end
    endfunction

    function string holder(int key);
      return key < 0 ? "free" : $sformatf("%0d.%0d", key / 65536, key % 65536);
    endfunction

    // Pairs as [group.chunk group.chunk], exact pairs marked
    function string describe();
      string text = "";
      foreach (first[pair])
        text = {text, $sformatf(" [%s%s %s]", exact[pair] ? "exact " : "", holder(first[pair]), holder(second[pair]))};
      return text;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Second tree
  // --------------------------------------------------------------------------
  // LOAD rules of the second-tree fields, in the order of the specification.
  // The host sees only that a LOAD was refused, so the first rule that fails
  // serves the tests' own checks of which case they built.

  typedef enum int {
    LINKS_TAKEN,
    LINKS_ROOT_PARENT2,
    LINKS_PARENT2_RANGE,
    LINKS_PARENT2_IS_PARENT,
    LINKS_PARENT2_MEMBERS,
    LINKS_PARENT2_RETRIES,
    LINKS_ALT_NOT_ONE_CHILD,
    LINKS_ALT_SELF,
    LINKS_ALT_RANGE,
    LINKS_ALT_MEMBERS,
    LINKS_ALT_PARENT,
    LINKS_ALT_SHARED
  } kay_links_refusal_e;

  class kay_model_links_context;
    int        role;
    bit [63:0] members;
    bit [63:0] children;
    bit [63:0] port_mask[MAX_PORTS];
    int        parent_port;
    int        parent2_port;
    bit        parent2_en;
    bit [31:0] alt_ports;
    int        retries;

    function int alt(int port);
      return alt_ports[4*port+:3];
    endfunction

    function bit alt_en(int port);
      return alt_ports[4*port+3];
    endfunction

    function void set_alt(int port, int value, bit enable);
      alt_ports[4*port+:3] = 3'(value);
      alt_ports[4*port+3]  = enable;
    endfunction

    // CFG1 bits 7:4 as READ returns them; a root ignores them
    function bit [3:0] cfg1_parent2();
      return role == `KAY_ROLE_ROOT ? 4'd0 : {parent2_en, 3'(parent2_port)};
    endfunction

    function bit one_child(int port);
      return popcount64(port_mask[port]) == 1 && (port_mask[port] & ~children) == 0;
    endfunction

    function kay_links_refusal_e refusal(int ports);
      bit uplink = role != `KAY_ROLE_ROOT;

      // Second parent port
      if (parent2_en) begin
        if (!uplink) return LINKS_ROOT_PARENT2;
        if (parent2_port >= ports) return LINKS_PARENT2_RANGE;
        if (parent2_port == parent_port) return LINKS_PARENT2_IS_PARENT;
        if (port_mask[parent2_port] != 0) return LINKS_PARENT2_MEMBERS;
        if (retries < 2) return LINKS_PARENT2_RETRIES;
      end

      // Second ports of the ports of child engines. ALT_PORTS keeps no field
      // of a port at or above PORTS.
      for (int port = 0; port < ports; port++)
        if (alt_en(port) && !one_child(port)) return LINKS_ALT_NOT_ONE_CHILD;
      for (int port = 0; port < ports; port++) if (alt_en(port) && alt(port) == port) return LINKS_ALT_SELF;
      for (int port = 0; port < ports; port++) if (alt_en(port) && alt(port) >= ports) return LINKS_ALT_RANGE;
      for (int port = 0; port < ports; port++)
        if (alt_en(port) && port_mask[alt(port)] != 0) return LINKS_ALT_MEMBERS;
      for (int port = 0; port < ports; port++)
        if (alt_en(port) && ((uplink && alt(port) == parent_port) || (parent2_en && alt(port) == parent2_port)))
          return LINKS_ALT_PARENT;
      for (int port = 0; port < ports; port++)
        for (int other = 0; other < ports; other++)
          if (other != port && alt_en(port) && alt_en(other) && alt(port) == alt(other)) return LINKS_ALT_SHARED;
      return LINKS_TAKEN;
    endfunction
  endclass

  // Link state of one group: the current uplink of a leaf or intermediate
  // with a second parent port, and the port bits of a parent
  class kay_model_uplink;
    int     parent_port;
    int     parent2_port;
    bit     parent2_en;
    int     hold_off;
    bit     current;
    int     generation;
    longint last_change;
    longint toggles;
    int     left[MAX_PORTS];
    bit     port_bit[MAX_PORTS];
    int     port_gen[MAX_PORTS];

    function new();
      load(0, 0, 0, 0);
    endfunction

    // LOAD: the first uplink, generation 0, no hold-off, port bits cleared.
    // The uplink_left counters count until COUNTER_CLR.
    function void load(int parent_port, int parent2_port, bit parent2_en, int hold_off);
      this.parent_port = parent_port;
      this.parent2_port = parent2_port;
      this.parent2_en = parent2_en;
      this.hold_off = hold_off;
      current = 0;
      generation = 0;
      last_change = -1;
      toggles = 0;
      for (int port = 0; port < MAX_PORTS; port++) begin
        port_bit[port] = 0;
        port_gen[port] = 0;
      end
    endfunction

    function void counters_cleared();
      for (int port = 0; port < MAX_PORTS; port++) left[port] = 0;
    endfunction

    function int port_of(bit link);
      return link ? parent2_port : parent_port;
    endfunction

    function int current_port();
      return port_of(current);
    endfunction

    function bit holding(longint at_time);
      return last_change >= 0 && at_time - last_change < hold_off;
    endfunction

    // LINK command; returns 1 when it is refused. Naming the current uplink
    // changes nothing.
    function bit link(bit value, longint at_time);
      if (!parent2_en) return 1;
      if (value != current) begin
        current = value;
        generation = (generation + 1) % 4;
        last_change = at_time;
      end
      return 0;
    endfunction

    // Parent timeout, or abort NACK with the held flag clear, at a waiting
    // slot whose last send was on the given uplink. Returns 1 when the group
    // toggles.
    function bit slot_event(bit slot_link, longint at_time);
      if (!parent2_en || slot_link != current || holding(at_time)) return 0;
      left[current_port()]++;
      current = !current;
      generation = (generation + 1) % 4;
      last_change = at_time;
      if (toggles < 64'hFFFF_FFFF) toggles++;
      return 1;
    endfunction

    // Contribution of the child engine of port p that reached the tracker,
    // on p or on alt(p). A generation exactly one behind the stored one is
    // stale and changes nothing.
    function void child_contribution(int port, bit on_alt, int packet_gen);
      if (((port_gen[port] - packet_gen) & 3) == 1) return;
      port_bit[port] = on_alt;
      port_gen[port] = packet_gen & 3;
    endfunction

    // GROUP_LINK: [0] current uplink, [3:2] generation, [8+p] port bits
    function bit [31:0] group_link(int ports);
      bit [31:0] value = '0;
      value[0]   = current;
      value[3:2] = 2'(generation);
      for (int port = 0; port < ports; port++) value[8+port] = port_bit[port];
      return value;
    endfunction

    function bit [31:0] group_toggles();
      return 32'(toggles);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  class kay_model;
    int             ports;
    int             lanes;
    int             slots;
    int             max_members;

    // Cycles between a packet's last beat and its decision that load, teardown
    // and free events are allowed to fall into
    longint         decision_slack = 3000;

    kay_model_group groups[GROUPS];
    kay_model_uplink uplinks[GROUPS];
    kay_model_chunk chunks[int];
    kay_model_pairs pairs;
    kay_model_copy  port_copies[MAX_PORTS][$];
    int             nack_index[MAX_PORTS];

    // All-gather fault answers awaited per port, and the all-chunks busy
    // NACKs seen per port and group, which stand in for answers without a
    // NACK credit
    kay_model_answer fault_answers[MAX_PORTS][$];
    longint          all_chunk_seen[int][$];
    int              gather_answers[GROUPS];

    // Counter bookkeeping, per port
    int             sent[MAX_PORTS];
    int             sure[MAX_PORTS][COUNTERS];
    int             maybe[MAX_PORTS][COUNTERS];
    int             tracked[MAX_PORTS];
    int             seen[MAX_PORTS][COUNTERS];
    int             completed_members[MAX_PORTS];
    int             all_chunks[MAX_PORTS];

    // Copies sent again after all-chunks busy NACKs, which may be dropped as
    // duplicate or late even in a run that repeats nothing of its own
    int             repeats[MAX_PORTS];
    int             aborted_rounds;

    // Per-group counter bookkeeping, by the group in the header
    bit             touched[GROUPS];
    int             fault_low[GROUPS];
    int             fault_high[GROUPS];
    int             group_nacks[GROUPS];
    int             group_all_chunks[GROUPS];
    int             group_repeats[GROUPS];
    int             group_completed[GROUPS];
    int             group_aborted[GROUPS];
    int             group_saturated[GROUPS];
    int             group_members_done[GROUPS];
    int             group_abort_nacks[GROUPS];
    int             status_sent[MAX_PORTS];

    string          errors[$];
    int             error_count;

    // Set when the test places uncorrectable errors, which abort a chunk
    // before its timeout
    bit             early_aborts;

    function new(int ports, int lanes, int slots, int max_members);
      this.ports = ports;
      this.lanes = lanes;
      this.slots = slots;
      this.max_members = max_members;
      pairs = new(slots);
      for (int group = 0; group < GROUPS; group++) begin
        groups[group] = new();
        groups[group].id = group;
        uplinks[group] = new();
      end
      clear_counts();
    endfunction

    function void fail(string text);
      error_count++;
      if (errors.size() < 50) errors.push_back($sformatf("[%0d] %s", now, text));
      $display("model error at cycle %0d: %s", now, text);
    endfunction

    function void clear_counts();
      for (int port = 0; port < MAX_PORTS; port++) begin
        sent[port] = 0;
        tracked[port] = 0;
        completed_members[port] = 0;
        all_chunks[port] = 0;
        repeats[port] = 0;
        for (int index = 0; index < COUNTERS; index++) begin
          sure[port][index] = 0;
          maybe[port][index] = 0;
          seen[port][index] = 0;
        end
      end
      aborted_rounds = 0;
      for (int group = 0; group < GROUPS; group++) begin
        touched[group] = 0;
        fault_low[group] = 0;
        fault_high[group] = 0;
        group_nacks[group] = 0;
        group_all_chunks[group] = 0;
        group_repeats[group] = 0;
        group_completed[group] = 0;
        group_aborted[group] = 0;
        group_saturated[group] = 0;
        group_members_done[group] = 0;
        group_abort_nacks[group] = 0;
        gather_answers[group] = 0;
      end
      for (int port = 0; port < MAX_PORTS; port++) status_sent[port] = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Host side
    // ------------------------------------------------------------------------

    function void reset();
      for (int group = 0; group < GROUPS; group++) begin
        groups[group].status = STATUS_FREE;
        groups[group].ctx = null;
        groups[group].events.delete();
        groups[group].teardown_time = -1;
        groups[group].record = new();
        groups[group].status_seen.delete();
        groups[group].status_due = 0;
        groups[group].loaded_once = 0;
        uplinks[group] = new();
      end
      chunks.delete();
      pairs.clear();
      for (int port = 0; port < MAX_PORTS; port++) begin
        port_copies[port].delete();
        nack_index[port] = 0;
        fault_answers[port].delete();
      end
      all_chunk_seen.delete();
      clear_counts();
    endfunction

    // Counters are cleared only when nothing is in flight
    function void counters_cleared();
      clear_counts();
      foreach (chunks[key]) chunks[key].counted = 1;
      foreach (uplinks[group]) uplinks[group].counters_cleared();
    endfunction

    function void load(int group, kay_model_context ctx, longint write_time);
      kay_model_event change = new();
      kay_model_group record = groups[group];
      change.from_time = write_time;
      change.to_time = now;
      change.old_status = record.status;
      change.new_status = STATUS_ACTIVE;
      record.events.push_back(change);
      record.status = STATUS_ACTIVE;
      record.ctx = ctx;
      record.teardown_time = -1;
      record.record = new();
      record.loaded_once = 1;
      if (record.status_due && record.status_seen.size() < ctx_receivers(record))
        fail($sformatf("group %0d loaded with %0d of its status packets still missing", group,
                       ctx_receivers(record) - record.status_seen.size()));
      record.status_due = 0;
      record.status_seen.delete();

      // Chunks of an older load are forgotten
      forget(group);
    endfunction

    function void forget(int group);
      int keys[$];
      foreach (chunks[key]) if (chunks[key].group == group) keys.push_back(key);
      foreach (keys[index]) chunks.delete(keys[index]);
    endfunction

    function void teardown(int group, longint write_time);
      kay_model_event change = new();
      kay_model_group record = groups[group];
      change.from_time = write_time;
      change.to_time = now;
      change.old_status = record.status;
      change.new_status = STATUS_DRAINING;
      record.events.push_back(change);
      record.status = STATUS_DRAINING;
      record.teardown_time = write_time;
      record.status_due = 1;
      record.status_seen.delete();
    endfunction

    // Members that receive a status packet at the end of a drain
    function int ctx_receivers(kay_model_group record);
      return record.ctx == null ? 0 : record.ctx.member_count();
    endfunction

    // The last status change has taken effect
    function void settled(int group);
      kay_model_group record = groups[group];
      if (record.events.size() > 0) record.events[record.events.size()-1].to_time = now;
    endfunction

    // A draining group was seen free; it became free at some cycle since teardown
    function void freed(int group);
      kay_model_event change = new();
      kay_model_group record = groups[group];
      if (record.status != STATUS_DRAINING) begin
        fail($sformatf("group %0d reported free while not draining", group));
        return;
      end
      change.from_time = record.teardown_time;
      change.to_time = now;
      change.old_status = STATUS_DRAINING;
      change.new_status = STATUS_FREE;
      record.events.push_back(change);
      record.status = STATUS_FREE;
    endfunction

    // Statuses a lookup may see for a packet whose last beat was at last_time
    function bit [2:0] possible_status(int group, longint last_time);
      kay_model_group record = groups[group];
      bit [2:0] result = 0;
      int current = STATUS_FREE;
      foreach (record.events[index]) begin
        kay_model_event change = record.events[index];
        if (change.to_time < last_time) current = change.new_status;
        else if (change.from_time <= last_time + decision_slack) begin
          result[change.old_status] = 1;
          result[change.new_status] = 1;
        end
      end
      result[current] = 1;

      // A drain can end at any cycle before the host sees the group free
      if (result[STATUS_DRAINING]) result[STATUS_FREE] = 1;
      return result;
    endfunction

    // ------------------------------------------------------------------------
    // Ingress
    // ------------------------------------------------------------------------

    // Judge one received packet. Returns the ingress reason when it is sure,
    // 0 when the packet goes to the tracker, and -1 when the group's status
    // was changing.
    function int ingress(int port, bit [MAX_DATA_W-1:0] beats[$], bit [MAX_LANES-1:0] keeps[$], bit users[$],
                         longint last_time);
      bit [127:0] header = beats[0][127:0];
      int opcode = header[3:0];
      int format = header[7:4];
      int group = header[15:8];
      int chunk = header[31:16];
      int rank = header[39:32];
      int count = header[55:40];
      int reduce = header[74:72];
      int coll = header[79:78];
      int payload = beats.size() - 1;
      int bytes = format_bytes(format);
      int need;
      int tail;
      bit [MAX_LANES-1:0] full_keep;
      bit [MAX_LANES-1:0] tail_keep;
      bit [2:0] status;
      kay_model_context ctx;
      int reason = -2;

      sent[port]++;
      full_keep = '0;
      for (int lane = 0; lane < lanes; lane++) full_keep[lane] = 1'b1;

      // errored
      foreach (users[index]) if (users[index]) reason = `KAY_RSN_ERRORED;

      // length; header-only opcodes carry no payload and skip the count.
      // A result or NACK of no uplink group comes from a member, and a
      // member may send only contributions.
      if (reason == -2 && opcode >= `KAY_OP_NACK_BUSY && opcode <= `KAY_OP_STATUS) begin
        if (payload != 0) reason = `KAY_RSN_LENGTH;
        else if (keeps[0][15:0] != 16'hFFFF) reason = `KAY_RSN_KEEP;
        else reason = `KAY_RSN_PROTOCOL;
      end
      if (reason == -2 && opcode > `KAY_OP_STATUS) begin
        if (keeps[0][15:0] != 16'hFFFF) reason = `KAY_RSN_KEEP;
        else reason = `KAY_RSN_PROTOCOL;
      end
      if (reason == -2) begin
        if (count == 0 || count > ROWS_MAX * lanes) reason = `KAY_RSN_LENGTH;
        else begin
          need = (count * bytes + lanes - 1) / lanes;
          if (payload != need) reason = `KAY_RSN_LENGTH;
        end
      end

      // keep
      if (reason == -2) begin
        tail = count * bytes - (payload - 1) * lanes;
        tail_keep = '0;
        for (int lane = 0; lane < tail; lane++) tail_keep[lane] = 1'b1;
        if (keeps[0][15:0] != 16'hFFFF) reason = `KAY_RSN_KEEP;
        for (int lane = 0; lane < scale_bytes(format, count); lane++)
          if (!keeps[0][16+lane]) reason = `KAY_RSN_KEEP;
        for (int index = 1; index < payload; index++)
          if ((keeps[index] & full_keep) != full_keep) reason = `KAY_RSN_KEEP;
        if ((keeps[payload] & full_keep) != tail_keep) reason = `KAY_RSN_KEEP;
      end

      // protocol
      if (reason == -2 && opcode != 0) reason = `KAY_RSN_PROTOCOL;

      touched[group] = 1;
      if (reason != -2) begin
        sure[port][reason]++;
        fault_low[group]++;
        fault_high[group]++;
        if (reason <= `KAY_RSN_KEEP && !users[0] && opcode == `KAY_OP_CONTRIB)
          expect_answer(port, header, reason, last_time);
        return reason;
      end

      // unknown group, then rank, format and operator against the context
      status = possible_status(group, last_time);
      ctx = groups[group].ctx;
      if (status == 3'b001 || ctx == null) begin
        sure[port][`KAY_RSN_UNKNOWN]++;
        fault_low[group]++;
        fault_high[group]++;
        return `KAY_RSN_UNKNOWN;
      end
      if (!header_rank_ok(ctx, port, chunk, rank)) reason = `KAY_RSN_RANK;
      else if (format != ctx.in_fmt || reduce != ctx.reduce || coll != ctx.coll) reason = `KAY_RSN_FORMAT;

      if (status[STATUS_FREE]) begin
        // The lookup may fall on either side of a status change
        maybe[port][`KAY_RSN_UNKNOWN]++;
        fault_high[group]++;
        if (reason != -2) begin
          maybe[port][reason]++;
          fault_low[group]++;
        end else track(port, group, chunk, rank, count, last_time);
        return -1;
      end

      if (reason != -2) begin
        sure[port][reason]++;
        fault_low[group]++;
        fault_high[group]++;
        return reason;
      end
      track(port, group, chunk, rank, count, last_time);
      return 0;
    endfunction

    // Rank check of a contribution, the all-gather owner included
    function bit header_rank_ok(kay_model_context ctx, int port, int chunk, int rank);
      if (rank >= max_members || !ctx.members[rank] || ctx.port_of(rank) != port) return 0;
      return ctx.coll != `KAY_COLL_GATHER || rank == ctx.owner(chunk);
    endfunction

    // An all-gather contribution dropped as errored, length or keep whose
    // header passes the protocol, group, rank and format checks is answered
    // with an abort NACK
    function void expect_answer(int port, bit [127:0] header, int reason, longint last_time);
      int group = header[15:8];
      int chunk = header[31:16];
      int rank = header[39:32];
      kay_model_context ctx = groups[group].ctx;
      bit [2:0] status = possible_status(group, last_time);
      kay_model_answer answer;
      if (ctx == null || ctx.coll != `KAY_COLL_GATHER || status == 3'b001) return;
      if (!header_rank_ok(ctx, port, chunk, rank)) return;
      if (header[7:4] != ctx.in_fmt || header[74:72] != ctx.reduce || header[79:78] != ctx.coll) return;
      answer = new();
      answer.group = group;
      answer.chunk = chunk;
      answer.rank = rank;
      answer.reason = reason;
      answer.last_time = last_time;
      answer.maybe = status[STATUS_FREE];
      fault_answers[port].push_back(answer);
    endfunction

    // Answers still awaited on a port, the maybe ones left out
    function int answers_open(int port);
      int total = 0;
      for (int index = 0; index < fault_answers[port].size(); index++)
        total += fault_answers[port][index].answer_time < 0 && !fault_answers[port][index].maybe;
      return total;
    endfunction

    function kay_model_chunk chunk_record(int group, int chunk);
      int key = group * 65536 + chunk;
      if (!chunks.exists(key)) begin
        chunks[key] = new();
        chunks[key].group = group;
        chunks[key].chunk = chunk;
        if (groups[group].ctx != null) chunks[key].result_target = groups[group].ctx.result_count();
      end
      return chunks[key];
    endfunction

    function void track(int port, int group, int chunk, int rank, int count, longint last_time);
      kay_model_copy copy = new();
      kay_model_chunk record = chunk_record(group, chunk);
      copy.port = port;
      copy.group = group;
      copy.chunk = chunk;
      copy.rank = rank;
      copy.last_time = last_time;
      copy.odd_count = groups[group].ctx != null && count != groups[group].ctx.count;
      record.copies.push_back(copy);
      port_copies[port].push_back(copy);
      if (record.attempt_start.size() == 0) record.attempt_start.push_back(last_time);
      tracked[port]++;
    endfunction

    // ------------------------------------------------------------------------
    // Slot estimates
    // ------------------------------------------------------------------------

    // Oldest chunk of the group that may not be done at the given time
    function int base_floor(int group, longint at_time);
      kay_model_context ctx = groups[group].ctx;
      int chunk = ctx.base;
      for (int step = 0; step < 65536; step++) begin
        int key = group * 65536 + chunk;
        if (!chunks.exists(key) || !chunks[key].surely_done(at_time)) return chunk;
        chunk = (chunk + 1) & 16'hFFFF;
      end
      return chunk;
    endfunction

    // Chunks that may hold slots at some time from at_time to now: the slots
    // of the group and of all groups, and the chunks among all, each of which
    // takes one pair or part of one
    function void holders(int group, longint at_time, output int in_group, output int in_all,
                          output int in_chunks);
      in_group = 0;
      in_all = 0;
      in_chunks = 0;
      foreach (chunks[key]) begin
        kay_model_chunk record = chunks[key];
        kay_model_context ctx = groups[record.group].ctx;
        int width = ctx == null ? 1 : ctx.chunk_slots();
        int held = 0;
        if (record.holds_copy() && !record.surely_done(at_time)) held++;

        // An aborted slot counts until it is freed, shortly after its abort NACKs
        foreach (record.round_time[round]) if (record.round_time[round] + FREE_MARGIN > at_time) held++;
        in_chunks += held;
        in_all += held * width;
        if (record.group == group) in_group += held * width;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Egress
    // ------------------------------------------------------------------------

    // Busy or draining NACK on a port; answers the oldest open copy that matches
    function void nack(int port, int opcode, int group, int chunk, int rank);
      kay_model_copy copy;
      int found = -1;
      int offset;
      int in_group;
      int in_all;
      int in_chunks;
      int base;
      kay_model_context ctx = groups[group].ctx;
      string kind = opcode == `KAY_OP_NACK_BUSY ? "busy" : "draining";

      for (int index = nack_index[port]; index < port_copies[port].size(); index++) begin
        copy = port_copies[port][index];
        if (!copy.refused && copy.group == group && copy.chunk == chunk && copy.rank == rank) begin
          found = index;
          break;
        end
      end
      if (opcode == `KAY_OP_NACK_BUSY) seen[port][`KAY_RSN_BUSY]++;
      else seen[port][`KAY_RSN_DRAINING]++;
      seen[port][`KAY_CNT_NACK_SENT]++;
      group_nacks[group]++;
      if (found < 0) begin
        fail($sformatf("%s NACK on port %0d for group %0d chunk %0d rank %0d answers no open contribution",
                       kind, port, group, chunk, rank));
        return;
      end
      copy = port_copies[port][found];
      copy.refused = 1;
      copy.answer_time = now;
      nack_index[port] = found + 1;
      if (ctx == null) return;

      if (opcode == `KAY_OP_NACK_DRAIN) begin
        if (groups[group].teardown_time < 0 || groups[group].teardown_time > now)
          fail($sformatf("draining NACK for group %0d chunk %0d before any teardown", group, chunk));
        return;
      end

      // A busy NACK needs the quota, the slots or the window to be exhausted
      if (groups[group].teardown_time >= 0 && groups[group].teardown_time + decision_slack < copy.last_time) begin
        fail($sformatf("busy NACK for group %0d chunk %0d while the group was draining", group, chunk));
        return;
      end
      base = base_floor(group, copy.last_time);
      offset = (chunk - base) & 16'hFFFF;
      if (offset >= 32768) begin
        fail($sformatf("busy NACK for group %0d chunk %0d before the window base %0d", group, chunk, base));
        return;
      end
      if (offset >= WINDOW) return;
      holders(group, copy.last_time, in_group, in_all, in_chunks);

      // An exact miss needs two slots of the quota and a wholly free pair,
      // which is sure to exist while fewer chunks than pairs are held
      if (ctx.is_exact()) begin
        if (in_group + 2 <= ctx.quota && in_chunks < slots / 2)
          fail($sformatf(
               "busy NACK for exact group %0d chunk %0d rank %0d with at most %0d of quota %0d and %0d chunks in %0d pairs held",
               group, chunk, rank, in_group, ctx.quota, in_chunks, slots / 2));
      end else if (in_group < ctx.quota && in_all < slots) begin
        fail($sformatf(
             "busy NACK for group %0d chunk %0d rank %0d with at most %0d of quota %0d and %0d of %0d slots held",
             group, chunk, rank, in_group, ctx.quota, in_all, slots));
      end
    endfunction

    // Busy NACK with the all-chunks flag: answers refusals that held no NACK
    // credit, so it matches no single packet. Those refusals stay open, and a
    // later NACK of a resend may be matched to one of them, which only makes
    // the order check more lenient.
    function void busy_all(int port, int group, int chunk, int rank);
      kay_model_context ctx = groups[group].ctx;
      seen[port][`KAY_CNT_NACK_SENT]++;
      all_chunks[port]++;
      group_all_chunks[group]++;
      if (chunk != 0) fail($sformatf("all-chunks busy NACK for group %0d carries chunk %0d", group, chunk));
      if (ctx == null) begin
        fail($sformatf("all-chunks busy NACK for group %0d, which is not loaded", group));
        return;
      end
      if (rank >= 64 || !ctx.members[rank] || ctx.port_of(rank) != port)
        fail($sformatf("all-chunks busy NACK for group %0d to rank %0d on port %0d, not a member there", group,
                       rank, port));
      all_chunk_seen[port*GROUPS+group].push_back(now);
    endfunction

    // Answers of the port's faulted all-gather contributions of a group that
    // are still awaited, which an all-chunks busy NACK may stand in for
    function int answers_waiting(int port, int group);
      int total = 0;
      for (int index = 0; index < fault_answers[port].size(); index++)
        total += fault_answers[port][index].group == group && fault_answers[port][index].answer_time < 0;
      return total;
    endfunction

    // Abort NACK of an all-gather chunk: only the owner gets one, and only in
    // answer to its own faulted contribution, the oldest of the port that matches
    function void gather_abort(int port, int group, int chunk, int rank);
      kay_model_context ctx = groups[group].ctx;
      gather_answers[group]++;
      if (rank != ctx.owner(chunk)) begin
        fail($sformatf("abort NACK of all-gather group %0d chunk %0d to rank %0d, the owner is rank %0d", group, chunk,
                       rank, ctx.owner(chunk)));
        return;
      end
      for (int index = 0; index < fault_answers[port].size(); index++) begin
        kay_model_answer answer = fault_answers[port][index];
        if (answer.answer_time < 0 && answer.group == group && answer.chunk == chunk && answer.rank == rank) begin
          answer.answer_time = now;
          return;
        end
      end
      fail($sformatf("abort NACK of all-gather group %0d chunk %0d to rank %0d on port %0d answers no faulted contribution",
                     group, chunk, rank, port));
    endfunction

    // Every faulted all-gather contribution got its abort NACK, or an
    // all-chunks busy NACK of its group on its port followed it
    function void check_answers();
      for (int port = 0; port < MAX_PORTS; port++)
        for (int index = 0; index < fault_answers[port].size(); index++) begin
          kay_model_answer answer = fault_answers[port][index];
          longint times[$];
          bit covered = 0;
          if (answer.answer_time >= 0 || answer.maybe) continue;
          if (all_chunk_seen.exists(port * GROUPS + answer.group)) times = all_chunk_seen[port*GROUPS+answer.group];
          foreach (times[seen_index]) covered |= times[seen_index] > answer.last_time;
          if (!covered)
            fail($sformatf("all-gather group %0d chunk %0d rank %0d on port %0d, dropped as %s at cycle %0d, got no abort NACK and no all-chunks busy NACK",
                           answer.group, answer.chunk, answer.rank, port, counter_name(answer.reason),
                           answer.last_time));
        end
    endfunction

    function void abort(int port, int group, int chunk, int rank);
      kay_model_chunk record;
      kay_model_context ctx = groups[group].ctx;
      int round;
      longint start;
      seen[port][`KAY_CNT_ABORT_SENT]++;
      if (ctx == null) begin
        fail($sformatf("abort NACK for group %0d, which is not loaded", group));
        return;
      end
      if (rank >= 64 || !ctx.members[rank] || ctx.port_of(rank) != port) begin
        fail($sformatf("abort NACK for group %0d chunk %0d to rank %0d on port %0d, not a member there",
                       group, chunk, rank, port));
        return;
      end
      if (ctx.coll == `KAY_COLL_GATHER) begin
        gather_abort(port, group, chunk, rank);
        return;
      end
      record = chunk_record(group, chunk);
      if (record.copies.size() == 0) begin
        fail($sformatf("abort NACK for group %0d chunk %0d, which was never sent", group, chunk));
        return;
      end
      // NACKs and results of different attempts may cross, so an abort NACK
      // may follow the member's result
      round = record.aborts.exists(rank) ? record.aborts[rank] : 0;
      record.aborts[rank] = round + 1;
      group_abort_nacks[group]++;
      if (!record.round_time.exists(round)) begin
        record.round_time[round] = now;
        aborted_rounds++;
        group_aborted[group]++;
        groups[group].record.aborted++;
        while (record.attempt_start.size() <= round + 1)
          record.attempt_start.push_back(record.attempt_start[record.attempt_start.size() - 1] + ctx.timeout);
        start = record.attempt_start[round];
        if (now - start < ctx.timeout && !early_aborts)
          fail($sformatf("abort of group %0d chunk %0d after %0d cycles, timeout is %0d", group, chunk,
                         now - start, ctx.timeout));
      end
    endfunction

    // One result packet; the payload is checked by the scoreboard
    function void result(int port, int group, int chunk, int rank, longint first_time, bit ecc,
                         bit saturated = 0, bit range_flag = 0);
      kay_model_chunk record;
      kay_model_context ctx = groups[group].ctx;
      seen[port][`KAY_CNT_RESULT_SENT]++;
      if (ecc) seen[port][`KAY_CNT_ECC_FLAGGED]++;
      if (ctx == null) begin
        fail($sformatf("result for group %0d chunk %0d rank %0d on port %0d, group not loaded", group, chunk, rank,
                       port));
        return;
      end
      if (rank >= 64 || !ctx.members[rank] || ctx.port_of(rank) != port) begin
        fail($sformatf("result of group %0d chunk %0d to rank %0d on port %0d, not a member there", group, chunk,
                       rank, port));
        return;
      end
      if (!ctx.gets_result(rank, chunk)) begin
        fail($sformatf("reduce-scatter result of group %0d chunk %0d to rank %0d, the owner is rank %0d", group, chunk,
                       rank, ctx.owner(chunk)));
        return;
      end
      record = chunk_record(group, chunk);
      if (record.results.exists(rank)) begin
        fail($sformatf("second result of group %0d chunk %0d to rank %0d", group, chunk, rank));
        return;
      end
      if (record.last_rank.exists(port) && record.last_rank[port] > rank)
        fail($sformatf("results of group %0d chunk %0d on port %0d out of rank order (%0d after %0d)", group, chunk,
                       port, rank, record.last_rank[port]));
      record.last_rank[port] = rank;
      // The chunk's contributors are counted at its first result
      if (record.results_total == 0 && !record.counted) begin
        group_members_done[group] += ctx.contributor_count();
        for (int index = 0; index < ports; index++) completed_members[index] += ctx.contributors_on(index, chunk);
      end
      if (record.results_total == 0) begin
        group_completed[group]++;
        groups[group].record.done++;
        if (saturated) begin
          group_saturated[group]++;
          groups[group].record.saturated = 1;
        end
        record.range_flag = range_flag;
        if (range_flag) groups[group].record.range_flag = 1;
      end else if (range_flag != record.range_flag) begin
        fail($sformatf("range flag %0d in the result of group %0d chunk %0d to rank %0d, %0d in an earlier one",
                       range_flag, group, chunk, rank, record.range_flag));
      end
      if (ecc) groups[group].record.ecc_error = 1;
      record.results[rank] = 1;
      record.results_total++;
      record.result_target = ctx.result_count();
      if (record.first_result_time < 0) record.first_result_time = first_time;
      record.last_result_time = now;
    endfunction

    // Status packet at the end of a drain
    function void status(int port, int group, int chunk, int rank, int flags);
      kay_model_group record = groups[group];
      kay_model_context ctx = record.ctx;
      bit [7:0] expected;
      status_sent[port]++;
      if (ctx == null || record.teardown_time < 0) begin
        fail($sformatf("status packet for group %0d rank %0d, which was not torn down", group, rank));
        return;
      end
      if (chunk != 0) fail($sformatf("status packet for group %0d carries chunk %0d", group, chunk));
      if (rank >= 64 || !ctx.members[rank] || ctx.port_of(rank) != port) begin
        fail($sformatf("status packet for group %0d to rank %0d on port %0d, not a member there", group, rank,
                       port));
        return;
      end
      if (record.status_seen.exists(rank)) begin
        fail($sformatf("second status packet for group %0d rank %0d", group, rank));
        return;
      end
      record.status_seen[rank] = now;
      expected = record.record.flags();
      if (flags != expected)
        fail($sformatf("status packet for group %0d rank %0d with flags %02h, completion record %02h", group,
                       rank, flags, expected));
      record.status_flags = flags;
    endfunction

    // An uncorrectable error the test placed in a chunk of the group
    function void ecc_found(int group);
      groups[group].record.ecc_error = 1;
    endfunction

    // Compare one group's eight counters with what was seen
    function void check_group_counters(int group, int counters[GROUP_COUNTERS], bit calm);
      int low = group_members_done[group];
      int high = low + group_abort_nacks[group] + unfinished_group_members(group);
      int extra;
      string name = $sformatf("group %0d", group);
      if (counters[`KAY_GCNT_ACCEPTED] < low || counters[`KAY_GCNT_ACCEPTED] > high)
        fail($sformatf("%s: accepted counter %0d, expected %0d to %0d", name, counters[`KAY_GCNT_ACCEPTED], low,
                       high));
      high = fault_high[group] + odd_group_copies(group);
      if (counters[`KAY_GCNT_FAULT] < fault_low[group] || counters[`KAY_GCNT_FAULT] > high)
        fail($sformatf("%s: fault counter %0d, expected %0d to %0d", name, counters[`KAY_GCNT_FAULT],
                       fault_low[group], high));
      if (calm && counters[`KAY_GCNT_REDUNDANT] > group_repeats[group])
        fail($sformatf("%s: redundant counter %0d in a run without repeats, %0d copies resent after all-chunks NACKs",
                       name, counters[`KAY_GCNT_REDUNDANT], group_repeats[group]));
      extra = counters[`KAY_GCNT_NACKED] - group_nacks[group];
      if (extra < 0)
        fail($sformatf("%s: nacked counter %0d, below the %0d NACKs seen", name, counters[`KAY_GCNT_NACKED],
                       group_nacks[group]));
      if (extra > 0 && group_all_chunks[group] == 0)
        fail($sformatf("%s: %0d refusals without a NACK and no all-chunks busy NACK", name, extra));
      if (counters[`KAY_GCNT_COMPLETED] != group_completed[group])
        fail($sformatf("%s: completed counter %0d, %0d chunks completed", name, counters[`KAY_GCNT_COMPLETED],
                       group_completed[group]));
      if (counters[`KAY_GCNT_ABORTED] != group_aborted[group])
        fail($sformatf("%s: aborted counter %0d, %0d chunks aborted", name, counters[`KAY_GCNT_ABORTED],
                       group_aborted[group]));
      if (counters[`KAY_GCNT_SATURATED] != group_saturated[group])
        fail($sformatf("%s: saturated counter %0d, %0d completed chunks saturated", name,
                       counters[`KAY_GCNT_SATURATED], group_saturated[group]));
      if (counters[`KAY_GCNT_TREE_ERROR] != 0)
        fail($sformatf("%s: tree_error counter %0d in flat mode", name, counters[`KAY_GCNT_TREE_ERROR]));
    endfunction

    // The second set: only status_sent moves in flat mode
    function void check_counters2(int port, int counters[COUNTERS]);
      for (int index = 0; index < COUNTERS; index++) begin
        int expected = index == `KAY_CNT2_STATUS_SENT ? status_sent[port] : 0;
        if (counters[index] != expected)
          fail($sformatf("port %0d: %s counter %0d, expected %0d", port, port_counter2_name(index),
                         counters[index], expected));
      end
    endfunction

    function void check_record(int group, bit [31:0] flags, bit [31:0] done, bit [31:0] aborted);
      kay_model_record record = groups[group].record;
      if (flags != record.register() || done != record.done || aborted != record.aborted)
        fail($sformatf("group %0d completion record: GROUP_REC %0h DONE %0d ABRT %0d, expected %0h %0d %0d", group,
                       flags, done, aborted, record.register(), record.done, record.aborted));
    endfunction

    // Every member of a group seen free got its status packet
    function void check_status(int group);
      kay_model_group record = groups[group];
      if (!record.status_due || record.status != STATUS_FREE) return;
      for (int rank = 0; rank < 64; rank++)
        if (record.ctx.members[rank] && !record.status_seen.exists(rank))
          fail($sformatf("group %0d rank %0d got no status packet after the drain", group, rank));
    endfunction

    function int odd_group_copies(int group);
      int total = 0;
      foreach (chunks[key]) begin
        kay_model_chunk record = chunks[key];
        bit odd = 0;
        if (record.group != group) continue;
        foreach (record.copies[index]) odd |= record.copies[index].odd_count;
        if (odd) total += record.copies.size();
      end
      return total;
    endfunction

    function int unfinished_group_members(int group);
      int total = 0;
      foreach (chunks[key]) begin
        kay_model_chunk record = chunks[key];
        kay_model_context ctx = groups[record.group].ctx;
        if (record.group == group && ctx != null && record.results_total == 0 && record.holds_copy() &&
            !record.counted)
          total += ctx.contributor_count();
      end
      return total;
    endfunction

    // ------------------------------------------------------------------------
    // End of test
    // ------------------------------------------------------------------------

    function void check_chunks();
      check_answers();
      foreach (chunks[key]) begin
        kay_model_chunk record = chunks[key];
        kay_model_context ctx = groups[record.group].ctx;
        int rounds = record.abort_rounds();
        if (ctx == null) continue;
        if (record.results_total > 0 && !record.complete_seen())
          fail($sformatf("group %0d chunk %0d reached %0d of %0d members", record.group, record.chunk,
                         record.results_total, record.result_target));
        for (int rank = 0; rank < 64; rank++) begin
          int sent_before = 0;
          if (!ctx.members[rank]) continue;
          if (rounds > 0 && ctx.gets_abort(rank, record.chunk) &&
              (!record.aborts.exists(rank) || record.aborts[rank] != rounds))
            fail($sformatf("group %0d chunk %0d rank %0d got %0d abort NACKs, another member %0d", record.group,
                           record.chunk, rank, record.aborts.exists(rank) ? record.aborts[rank] : 0, rounds));
          if (record.results_total == 0 || !ctx.contributes(rank, record.chunk)) continue;
          foreach (record.copies[index])
            if (record.copies[index].rank == rank && !record.copies[index].refused &&
                record.copies[index].last_time < record.first_result_time)
              sent_before++;
          if (sent_before == 0)
            fail($sformatf("group %0d chunk %0d completed without a contribution from rank %0d", record.group,
                           record.chunk, rank));
        end
      end
    endfunction

    // Compare the per-port counters read at the end with what was seen
    function void check_counters(int port, int counters[COUNTERS], bit calm);
      int total = 0;
      int extra;
      for (int index = 0; index <= `KAY_RSN_DRAINING; index++) total += counters[index];
      if (total != sent[port])
        fail($sformatf("port %0d: counters 0 to 11 add up to %0d, %0d packets were sent", port, total, sent[port]));

      for (int index = `KAY_RSN_ERRORED; index <= `KAY_RSN_FORMAT; index++) begin
        int low = sure[port][index];
        int high = sure[port][index] + maybe[port][index];
        if (index == `KAY_RSN_LENGTH) high += odd_copies(port);
        if (counters[index] < low || counters[index] > high)
          fail($sformatf("port %0d: %s counter %0d, expected %0d to %0d", port, counter_name(index),
                         counters[index], low, high));
      end

      for (int index = `KAY_CNT_ABORT_SENT; index < COUNTERS; index++)
        if (counters[index] != seen[port][index])
          fail($sformatf("port %0d: %s counter %0d, %0d seen at the egress", port, counter_name(index),
                         counters[index], seen[port][index]));

      // Refusals without a NACK credit are counted but answered only by an
      // all-chunks busy NACK to the group's members on the port
      for (int index = `KAY_RSN_BUSY; index <= `KAY_RSN_DRAINING; index++)
        if (counters[index] < seen[port][index])
          fail($sformatf("port %0d: %s counter %0d, below the %0d NACKs seen", port, counter_name(index),
                         counters[index], seen[port][index]));
      extra = counters[`KAY_RSN_BUSY] + counters[`KAY_RSN_DRAINING] - seen[port][`KAY_RSN_BUSY] -
          seen[port][`KAY_RSN_DRAINING];
      if (extra > 0 && all_chunks[port] == 0)
        fail($sformatf("port %0d: %0d refusals without a NACK and no all-chunks busy NACK", port, extra));
      if (extra == 0 && all_chunks[port] > 0 && answers_open(port) == 0)
        fail($sformatf("port %0d: %0d all-chunks busy NACKs without a refusal or fault answer that lacked a NACK",
                       port, all_chunks[port]));

      extra = counters[`KAY_RSN_ACCEPTED] - completed_members[port];
      if (extra < 0 || extra > seen[port][`KAY_CNT_ABORT_SENT] + unfinished_members(port))
        fail($sformatf("port %0d: accepted %0d, %0d members completed, %0d abort NACKs", port,
                       counters[`KAY_RSN_ACCEPTED], completed_members[port], seen[port][`KAY_CNT_ABORT_SENT]));
      if (calm && counters[`KAY_RSN_DUPLICATE] + counters[`KAY_RSN_LATE] > repeats[port])
        fail($sformatf("port %0d: %0d duplicate and %0d late drops in a run without repeats, %0d copies resent after all-chunks NACKs",
                       port, counters[`KAY_RSN_DUPLICATE], counters[`KAY_RSN_LATE], repeats[port]));
    endfunction

    // Copies on a port that share a chunk with a copy of another count
    function int odd_copies(int port);
      int total = 0;
      foreach (chunks[key]) begin
        kay_model_chunk record = chunks[key];
        bit odd = 0;
        foreach (record.copies[index]) odd |= record.copies[index].odd_count;
        if (odd) foreach (record.copies[index]) total += record.copies[index].port == port;
      end
      return total;
    endfunction

    // Members of chunks left without a result that may hold an acceptance
    function int unfinished_members(int port);
      int total = 0;
      foreach (chunks[key]) begin
        kay_model_chunk record = chunks[key];
        kay_model_context ctx = groups[record.group].ctx;
        if (ctx != null && record.results_total == 0 && record.holds_copy() && !record.counted)
          total += ctx.contributors_on(port, record.chunk);
      end
      return total;
    endfunction

    function void check_totals(int accepted_all);
      int completed = 0;
      for (int port = 0; port < ports; port++) completed += completed_members[port];
      if (accepted_all < completed + aborted_rounds)
        fail($sformatf("%0d contributions accepted, fewer than %0d completed members plus %0d aborted attempts",
                       accepted_all, completed, aborted_rounds));
    endfunction
  endclass

endpackage
