// ============================================================================
// kay_tb_scenario.svh
// Groups, payload pool and expected results from the generator
// ============================================================================

class kay_group_cfg;
  int        gid;
  int        in_fmt;
  int        out_fmt;
  int        sat;
  int        in_scale;
  int        out_scale;
  int        quota;
  int        timeout;
  int        base;
  int        count;
  int        chunks;
  int        pool_line;
  int        entries;
  int        expect_line;
  int        faulty;
  int        reduce;
  int        lanes;
  int        epoch;
  int        coll;
  int        ranks[$];
  int        port_of[int];
  int        sat_flag[int];
  int        range_flag[int];
  int        marks[int];
  int        scale_line = -1;
  bit [63:0] members;
  bit [63:0] port_mask[MAX_PORTS];

  function void copy_from(kay_group_cfg other);
    gid = other.gid;
    in_fmt = other.in_fmt;
    out_fmt = other.out_fmt;
    sat = other.sat;
    in_scale = other.in_scale;
    out_scale = other.out_scale;
    quota = other.quota;
    timeout = other.timeout;
    base = other.base;
    count = other.count;
    chunks = other.chunks;
    epoch = other.epoch;
    reduce = other.reduce;
    coll = other.coll;
    members = other.members;
    ranks = other.ranks;
    port_of = other.port_of;
    for (int port = 0; port < MAX_PORTS; port++) port_mask[port] = other.port_mask[port];
  endfunction

  function int chunk_at(int index);
    return (base + index) & 16'hFFFF;
  endfunction

  function int index_of(int chunk);
    return (chunk - base) & 16'hFFFF;
  endfunction

  function int entry_of(int chunk);
    return (index_of(chunk) + gid) % entries;
  endfunction

  // Rank that owns a chunk of a reduce-scatter or all-gather group
  function int owner(int chunk);
    return (chunk & 16'hFFFF) % ranks.size();
  endfunction

  function bit gather();
    return coll == `KAY_COLL_GATHER;
  endfunction

  // Expected result of a chunk: its entry, and for all-gather also its owner,
  // whose own contribution comes back
  function int expect_key(int chunk);
    if (gather()) return entry_of(chunk) * ranks.size() + member_index(owner(chunk));
    return entry_of(chunk);
  endfunction

  function int member_index(int rank);
    foreach (ranks[index]) if (ranks[index] == rank) return index;
    return -1;
  endfunction

  function int in_bytes();
    return format_bytes(in_fmt);
  endfunction

  function int in_beats();
    return (count * in_bytes() + lanes - 1) / lanes;
  endfunction

  // Payload bytes kept on the last beat
  function int in_tail();
    return count * in_bytes() - (in_beats() - 1) * lanes;
  endfunction

  // Another input format of the same element size and header
  function int other_format();
    case (in_fmt)
      3: return 4;
      4: return 3;
      5: return 6;
      6: return 5;
      default: return in_fmt ^ 1;
    endcase
  endfunction

  function int out_beats();
    return (count * format_bytes(out_fmt) + lanes - 1) / lanes;
  endfunction

  function kay_model_context model_context();
    kay_model_context ctx = new();
    ctx.members = members;
    for (int port = 0; port < MAX_PORTS; port++) ctx.port_mask[port] = port_mask[port];
    ctx.in_fmt = in_fmt;
    ctx.out_fmt = out_fmt;
    ctx.sat_policy = sat;
    ctx.in_scale = in_scale;
    ctx.out_scale = out_scale;
    ctx.quota = quota;
    ctx.timeout = timeout;
    ctx.base = base;
    ctx.epoch = epoch;
    ctx.reduce = reduce;
    ctx.coll = coll;
    ctx.count = count;
    return ctx;
  endfunction

  // CFG0 register value
  function bit [31:0] cfg0();
    bit [31:0] value = '0;
    value[3:2]   = in_fmt[1:0];
    value[5:4]   = out_fmt[1:0];
    value[6]     = sat;
    value[14:8]  = in_scale;
    value[22:16] = out_scale;
    value[30:24] = quota;
    return value;
  endfunction

  // CFG2 register value, with bit 2 of each format, the exact flag and the
  // collective
  function bit [31:0] cfg2();
    bit [31:0] value = 32'(reduce & 3);
    value[4]   = in_fmt[2];
    value[5]   = out_fmt[2];
    value[6]   = reduce[`KAY_REDUCE_EXACT_BIT];
    value[9:8] = coll;
    return value;
  endfunction

  function bit exact();
    return reduce == `KAY_REDUCE_EXACT;
  endfunction
endclass

class kay_scenario;
  int                  ports;
  int                  lanes;
  int                  slots;
  int                  max_members;
  int                  free_group;
  kay_group_cfg        groups[$];
  kay_group_cfg        by_id[int];
  bit [MAX_DATA_W-1:0] pool[$];
  bit [MAX_DATA_W-1:0] expect_low[$];
  bit [MAX_DATA_W-1:0] expect_high[$];
  bit [MAX_DATA_W-1:0] scales[$];

  // Share of header beats sent with only the header bytes and any scale bytes kept
  int                  short_header_permille;

  function new(int ports, int lanes, int slots, int max_members);
    this.ports = ports;
    this.lanes = lanes;
    this.slots = slots;
    this.max_members = max_members;
  endfunction

  // --------------------------------------------------------------------------
  // Files
  // --------------------------------------------------------------------------

  function bit read_hex(string path, ref bit [MAX_DATA_W-1:0] lines[$]);
    int handle = $fopen(path, "r");
    bit [MAX_DATA_W-1:0] value;
    if (handle == 0) return 0;
    while ($fscanf(handle, "%h", value) == 1) lines.push_back(value);
    $fclose(handle);
    return 1;
  endfunction

  function string load(string folder);
    int handle;
    string word;
    int values[16];
    int file_ports, file_lanes, file_slots, file_members;
    kay_group_cfg cfg;

    handle = $fopen({folder, "/scenario.txt"}, "r");
    if (handle == 0) return {"cannot open ", folder, "/scenario.txt"};
    while ($fscanf(handle, "%s", word) == 1) begin
      if (word == "end") break;
      if (word == "params") begin
        void'($fscanf(handle, "%d %d %d %d", file_ports, file_lanes, file_slots, file_members));
        if (file_ports != ports || file_lanes != lanes || file_slots != slots || file_members != max_members)
          return $sformatf("scenario is for PORTS %0d LANES %0d SLOTS %0d MAX_MEMBERS %0d", file_ports,
                           file_lanes, file_slots, file_members);
      end else if (word == "group") begin
        void'($fscanf(handle, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", values[0], values[1], values[2],
                      values[3], values[4], values[5], values[6], values[7], values[8], values[9], values[10],
                      values[11], values[12], values[13], values[14], values[15]));
        cfg = new();
        cfg.gid = values[0];
        cfg.in_fmt = values[1];
        cfg.out_fmt = values[2];
        cfg.sat = values[3];
        cfg.in_scale = values[4];
        cfg.out_scale = values[5];
        cfg.quota = values[6];
        cfg.timeout = values[7];
        cfg.base = values[8];
        cfg.count = values[9];
        cfg.chunks = values[10];
        cfg.pool_line = values[11];
        cfg.entries = values[12];
        cfg.expect_line = values[13];
        cfg.faulty = values[14];
        cfg.reduce = values[15];
        cfg.lanes = lanes;
        cfg.members = '0;
        for (int port = 0; port < MAX_PORTS; port++) cfg.port_mask[port] = '0;
        groups.push_back(cfg);
        by_id[cfg.gid] = cfg;
      end else if (word == "rank") begin
        void'($fscanf(handle, "%d %d %d", values[0], values[1], values[2]));
        cfg = by_id[values[0]];
        cfg.ranks.push_back(values[1]);
        cfg.port_of[values[1]] = values[2];
        cfg.members[values[1]] = 1'b1;
        cfg.port_mask[values[2]][values[1]] = 1'b1;
      end else if (word == "flag") begin
        void'($fscanf(handle, "%d %d %d", values[0], values[1], values[2]));
        by_id[values[0]].sat_flag[values[1]] = values[2];
      end else if (word == "mark") begin
        void'($fscanf(handle, "%d %d %d", values[0], values[1], values[2]));
        by_id[values[0]].marks[values[1]] = values[2];
      end else if (word == "range") begin
        void'($fscanf(handle, "%d %d %d", values[0], values[1], values[2]));
        by_id[values[0]].range_flag[values[1]] = values[2];
      end else if (word == "coll") begin
        void'($fscanf(handle, "%d %d", values[0], values[1]));
        by_id[values[0]].coll = values[1];
      end else if (word == "scales") begin
        void'($fscanf(handle, "%d %d", values[0], values[1]));
        by_id[values[0]].scale_line = values[1];
      end else if (word == "free") begin
        void'($fscanf(handle, "%d", free_group));
      end else begin
        $fclose(handle);
        return {"unexpected word ", word, " in scenario.txt"};
      end
    end
    $fclose(handle);

    if (!read_hex({folder, "/pool.hex"}, pool)) return "cannot read pool.hex";
    if (!read_hex({folder, "/expect_low.hex"}, expect_low)) return "cannot read expect_low.hex";
    if (!read_hex({folder, "/expect_high.hex"}, expect_high)) return "cannot read expect_high.hex";
    foreach (groups[index])
      if (groups[index].scale_line >= 0 && !read_hex({folder, "/scales.hex"}, scales)) return "cannot read scales.hex";
    return "";
  endfunction

  // --------------------------------------------------------------------------
  // Packets
  // --------------------------------------------------------------------------

  // Block scales of an MX contribution in its header beat, above the header
  function void put_scales(kay_packet packet, kay_group_cfg cfg, int entry, int rank);
    bit [MAX_DATA_W-1:0] line;
    if (cfg.scale_line < 0) return;
    line = scales[cfg.scale_line+entry*cfg.ranks.size()+cfg.member_index(rank)];
    for (int block = 0; block < scale_bytes(cfg.in_fmt, cfg.count); block++)
      packet.beats[0][128+8*block+:8] = line[8*block+:8];
  endfunction

  function kay_packet contribution(kay_group_cfg cfg, int rank, int chunk);
    kay_packet packet = new();
    int entry = cfg.entry_of(chunk);
    int row = (entry * cfg.ranks.size() + cfg.member_index(rank)) * cfg.in_beats();
    int tail = cfg.in_tail();
    bit [MAX_DATA_W-1:0] beat;

    // Header, with noise above the header and its scales that ingress ignores
    beat = random_beat();
    beat[127:0] = make_header(`KAY_OP_CONTRIB, cfg.in_fmt, cfg.gid, chunk, rank, cfg.count, 0, cfg.reduce, cfg.coll);
    packet.beats.push_back(beat);
    packet.keeps.push_back($urandom_range(999, 0) < short_header_permille ?
                           low_mask(16 + scale_bytes(cfg.in_fmt, cfg.count)) : low_mask(lanes));
    packet.users.push_back(1'b0);
    put_scales(packet, cfg, entry, rank);

    // Payload, with noise above the last element
    for (int index = 0; index < cfg.in_beats(); index++) begin
      beat = pool[cfg.pool_line+row+index];
      if (index == cfg.in_beats() - 1) begin
        bit [MAX_DATA_W-1:0] noise = random_beat();
        for (int bit_index = tail * 8; bit_index < MAX_DATA_W; bit_index++) beat[bit_index] = noise[bit_index];
        packet.keeps.push_back(low_mask(tail));
      end else begin
        packet.keeps.push_back(low_mask(lanes));
      end
      packet.beats.push_back(beat);
      packet.users.push_back(1'b0);
    end
    packet.chunk = chunk;
    return packet;
  endfunction

  // Payload and scales of another member or entry in place of a packet's own
  function void put_payload(kay_packet packet, kay_group_cfg cfg, int entry, int rank);
    int row = (entry * cfg.ranks.size() + cfg.member_index(rank)) * cfg.in_beats();
    for (int index = 0; index < cfg.in_beats(); index++) packet.beats[index+1] = pool[cfg.pool_line+row+index];
    put_scales(packet, cfg, entry, rank);
  endfunction

  // Turn a good contribution into one with the given fault; returns the fault
  // actually applied, which differs when the group cannot carry the one asked
  function kay_fault_e spoil(kay_packet packet, kay_group_cfg cfg, kay_fault_e fault, int port);
    int payload = packet.beats.size() - 1;
    int tail = cfg.in_tail();
    int pick;
    int others[$];

    if (fault == FAULT_KEEP_MIDDLE && payload < 2) fault = FAULT_KEEP_LAST;
    if (fault == FAULT_KEEP_SCALE && !is_mx(cfg.in_fmt)) fault = FAULT_KEEP_HEADER;

    // A sender that does not own the chunk keeps its rank; the owner takes
    // the rank of another member, on its own port where one is
    if (fault == FAULT_NOT_OWNER && packet.rank() == cfg.owner(packet.chunk)) begin
      foreach (cfg.ranks[index])
        if (cfg.ranks[index] != packet.rank() && cfg.port_of[cfg.ranks[index]] == port) others.push_back(cfg.ranks[index]);
      if (others.size() == 0)
        foreach (cfg.ranks[index]) if (cfg.ranks[index] != packet.rank()) others.push_back(cfg.ranks[index]);
      if (others.size() == 0) fault = FAULT_RANK_BITMAP;
    end
    if (fault == FAULT_RANK_PORT) begin
      foreach (cfg.ranks[index]) if (cfg.port_of[cfg.ranks[index]] != port) others.push_back(cfg.ranks[index]);
      if (others.size() == 0) fault = FAULT_RANK_BITMAP;
    end
    if (fault == FAULT_RANK_BITMAP) begin
      others.delete();
      for (int rank = 0; rank < max_members; rank++) if (!cfg.members[rank]) others.push_back(rank);
      if (others.size() == 0) fault = FAULT_RANK_RANGE;
    end

    case (fault)
      // On the beat the request names, the header included, or on any beat
      FAULT_ERRORED:
      packet.users[packet.fault_beat >= 0 && packet.fault_beat <= payload ? packet.fault_beat :
                   $urandom_range(payload, 0)] = 1'b1;
      FAULT_LENGTH_EXTRA: begin
        packet.keeps[payload] = low_mask(lanes);
        packet.beats.push_back(random_beat());
        packet.keeps.push_back(low_mask(lanes));
        packet.users.push_back(1'b0);
      end
      FAULT_LENGTH_SHORT: begin
        void'(packet.beats.pop_back());
        void'(packet.keeps.pop_back());
        void'(packet.users.pop_back());
      end
      FAULT_LENGTH_ZERO: packet.beats[0][55:40] = 0;
      FAULT_LENGTH_BIG: packet.beats[0][55:40] = ROWS_MAX * lanes + 1 + $urandom_range(200, 0);
      FAULT_KEEP_HEADER: packet.keeps[0][$urandom_range(15, 0)] = 1'b0;
      FAULT_KEEP_SCALE: packet.keeps[0][16+$urandom_range(scale_bytes(cfg.in_fmt, cfg.count)-1, 0)] = 1'b0;
      FAULT_KEEP_MIDDLE: packet.keeps[$urandom_range(payload - 1, 1)][$urandom_range(lanes - 1, 0)] = 1'b0;
      FAULT_KEEP_LAST: begin
        if (tail < lanes) packet.keeps[payload][tail] = 1'b1;
        else packet.keeps[payload][$urandom_range(lanes - 1, 0)] = 1'b0;
      end
      // Header-only opcodes with a payload are length faults, and a result
      // is taken for a parent's packet
      FAULT_PROTOCOL: packet.beats[0][3:0] = ($urandom_range(9, 0) == 0) ? 4'd1 : 4'($urandom_range(15, 7));
      FAULT_UNKNOWN: packet.beats[0][15:8] = free_group;
      FAULT_RANK_RANGE: packet.beats[0][39:32] = $urandom_range(255, max_members);
      FAULT_RANK_BITMAP, FAULT_RANK_PORT: packet.beats[0][39:32] = others[$urandom_range(others.size() - 1, 0)];
      FAULT_FORMAT: packet.beats[0][7:4] = cfg.other_format();

      // Another operator or collective, and another entry's data where the
      // group has one, so that a copy taken in error also spoils the result
      FAULT_REDUCE: begin
        pick = $urandom_range(2, 0);
        packet.beats[0][73:72] = 2'((cfg.reduce + 1 + pick) % 4);
        put_payload(packet, cfg, (cfg.entry_of(packet.chunk) + 1) % cfg.entries, packet.rank());
      end
      FAULT_COLL: begin
        pick = $urandom_range(2, 0);
        packet.beats[0][79:78] = 2'((cfg.coll + 1 + pick) % 4);
        put_payload(packet, cfg, (cfg.entry_of(packet.chunk) + 1) % cfg.entries, packet.rank());
      end

      // The sender's own data, which the owner's result must not carry
      FAULT_NOT_OWNER: begin
        if (others.size() > 0) packet.beats[0][39:32] = others[$urandom_range(others.size() - 1, 0)];
        put_payload(packet, cfg, cfg.entry_of(packet.chunk), packet.rank());
      end
      FAULT_COUNT: begin
        pick = cfg.count - 1;
        if (pick < 1 || (pick * cfg.in_bytes() + lanes - 1) / lanes != cfg.in_beats()) pick = cfg.count + 1;
        packet.beats[0][55:40] = pick;
        packet.keeps[0] |= low_mask(16 + scale_bytes(cfg.in_fmt, pick));
        packet.keeps[payload] = low_mask(pick * cfg.in_bytes() - (cfg.in_beats() - 1) * lanes);
      end
      FAULT_LOST_TLAST: packet.drop_last = 1'b1;
      default: ;
    endcase
    packet.fault = fault;
    return fault;
  endfunction

  // --------------------------------------------------------------------------
  // Expected results
  // --------------------------------------------------------------------------

  function int expect_index(kay_group_cfg cfg, int chunk, int beat);
    return cfg.expect_line + cfg.expect_key(chunk) * cfg.out_beats() + beat;
  endfunction
endclass
