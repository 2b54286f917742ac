// ============================================================================
// kay_tree_ports.svh
// Tree packets, ingress drivers and egress sinks
// ============================================================================

// ----------------------------------------------------------------------------
// Packet
// ----------------------------------------------------------------------------

class tree_packet;
  bit     [MAX_DATA_W-1:0] beats     [$];
  bit     [ MAX_LANES-1:0] keeps     [$];
  bit                      users     [$];
  longint                  time_first;
  longint                  time_done;

  function int opcode();
    return beats[0][3:0];
  endfunction
  function int format();
    return beats[0][7:4];
  endfunction
  function int group();
    return beats[0][15:8];
  endfunction
  function int chunk();
    return beats[0][31:16];
  endfunction
  function int rank();
    return beats[0][39:32];
  endfunction
  function int count();
    return beats[0][55:40];
  endfunction
  function int flags();
    return beats[0][63:56];
  endfunction
  function int epoch();
    return beats[0][71:64];
  endfunction
  function int reduce();
    return beats[0][74:72];
  endfunction
  function int out_fmt();
    return beats[0][77:75];
  endfunction
  function bit held();
    return beats[0][`KAY_HDR_HELD];
  endfunction
  function int link_gen();
    return beats[0][`KAY_HDR_LINK_GEN];
  endfunction
  function bit errored();
    foreach (users[index]) if (users[index]) return 1;
    return 0;
  endfunction

  function void set_flags(int value);
    beats[0][63:56] = value;
  endfunction

  // Element bytes of the payload, low byte first
  function void payload(int lanes, output byte unsigned data[$]);
    data.delete();
    for (int beat = 1; beat < beats.size(); beat++)
    for (int lane = 0; lane < lanes; lane++) data.push_back(beats[beat][lane*8+:8]);
  endfunction

  function string describe();
    return $sformatf(
        "op %0d fmt %0d group %0d chunk %0d rank %0d count %0d flags %0h epoch %0d reduce %0d out_fmt %0d%s, %0d beats%s",
        opcode(),
        format(),
        group(),
        chunk(),
        rank(),
        count(),
        flags(),
        epoch(),
        reduce(),
        out_fmt(),
        held() || link_gen() != 0 ? $sformatf(
            " held %0d link_gen %0d", held(), link_gen()
        ) : "",
        beats.size(),
        errored() ? ", tuser" : ""
    );
  endfunction

  function tree_packet copy();
    tree_packet other = new();
    other.beats = beats;
    other.keeps = keeps;
    other.users = users;
    return other;
  endfunction
endclass

function automatic int tree_format_bytes(int format);
  case (format)
    `KAY_FMT_FP32: return 4;
    `KAY_FMT_BF16, FMT_FP16: return 2;
    default: return 1;
  endcase
endfunction

function automatic bit [MAX_LANES-1:0] tree_low_mask(int bits);
  bit [MAX_LANES-1:0] mask = '0;
  for (int index = 0; index < bits && index < MAX_LANES; index++) mask[index] = 1'b1;
  return mask;
endfunction

function automatic tree_packet tree_make(
    int lanes, int opcode, int format, int group, int chunk, int rank, int count, int flags,
    int epoch, byte unsigned data[$], input int reduce = 0, input int out_fmt = 0);
  tree_packet packet = new();
  bit [MAX_DATA_W-1:0] beat = '0;
  int beats_needed = (data.size() + lanes - 1) / lanes;

  beat[3:0]   = opcode;
  beat[7:4]   = format;
  beat[15:8]  = group;
  beat[31:16] = chunk;
  beat[39:32] = rank;
  beat[55:40] = count;
  beat[63:56] = flags;
  beat[71:64] = epoch;
  beat[74:72] = reduce;
  beat[77:75] = out_fmt;
  packet.beats.push_back(beat);
  packet.keeps.push_back(tree_low_mask(lanes));
  packet.users.push_back(1'b0);

  for (int index = 0; index < beats_needed; index++) begin
    int bytes_here = (index == beats_needed - 1) ? data.size() - index * lanes : lanes;
    beat = '0;
    for (int lane = 0; lane < bytes_here; lane++) beat[lane*8+:8] = data[index*lanes+lane];
    packet.beats.push_back(beat);
    packet.keeps.push_back(tree_low_mask(bytes_here));
    packet.users.push_back(1'b0);
  end
  return packet;
endfunction

// ----------------------------------------------------------------------------
// Ingress driver of one engine port
// ----------------------------------------------------------------------------

class tree_driver;
  int                 engine;
  int                 port;
  virtual kay_axis_if vif;
  tree_packet         queue        [$];
  int                 gap_permille;
  int                 sent;
  int                 cut;
  longint             header_times [$];
  bit                 trace;

  function new(int engine, int port, virtual kay_axis_if vif);
    this.engine = engine;
    this.port = port;
    this.vif = vif;
    trace = $test$plusargs("TRACE");
  endfunction

  function void push(tree_packet packet);
    queue.push_back(packet);
  endfunction

  // A reset cuts the packet on the wires, and a header presented during
  // reset is taken in the first cycle after it
  task run();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= 1'b0;
    forever begin
      tree_packet packet;
      int beat = 0;
      while (queue.size() == 0) @(posedge vif.clk);
      packet = queue.pop_front();
      while (beat < packet.beats.size()) begin
        if (gap_permille > 0 && $urandom_range(999, 0) < gap_permille) begin
          vif.tvalid <= 1'b0;
          @(posedge vif.clk);
          continue;
        end
        vif.tdata  <= packet.beats[beat];
        vif.tkeep  <= packet.keeps[beat];
        vif.tuser  <= packet.users[beat];
        vif.tlast  <= beat == packet.beats.size() - 1;
        vif.tvalid <= 1'b1;
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (beat > 0) begin
            cut++;
            break;
          end
        end else if (vif.tready) begin
          if (beat == 0) header_times.push_back(cycle);
          beat++;
        end
      end
      if (beat == packet.beats.size()) begin
        sent++;
        if (trace)
          $display("[%0d] engine %0d port %0d takes %s", cycle, engine, port, packet.describe());
      end
      vif.tvalid <= 1'b0;
      vif.tlast  <= 1'b0;
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// Switch-core egress port of one engine
// ----------------------------------------------------------------------------

typedef enum int {
  TREE_READY_OPEN,
  TREE_READY_RANDOM,
  TREE_READY_HELD
} tree_ready_e;

typedef class tree_env;

class tree_sink;
  int                 engine;
  int                 port;
  virtual kay_axis_if vif;
  tree_env            env;
  tree_ready_e        mode           = TREE_READY_OPEN;
  int                 ready_permille = 600;
  tree_packet         current;
  int                 packets;

  function new(int engine, int port, virtual kay_axis_if vif, tree_env env);
    this.engine = engine;
    this.port = port;
    this.vif = vif;
    this.env = env;
  endfunction

  function bit next_ready();
    case (mode)
      TREE_READY_OPEN: return 1'b1;
      TREE_READY_RANDOM: return $urandom_range(999, 0) < ready_permille;
      default: return 1'b0;
    endcase
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current = null;
      end else if (vif.tvalid && vif.tready) begin
        if (current == null) begin
          current = new();
          current.time_first = cycle;
        end
        current.beats.push_back(vif.tdata);
        current.keeps.push_back(vif.tkeep);
        current.users.push_back(vif.tuser);
        if (vif.tlast) begin
          current.time_done = cycle;
          packets++;
          env.route(engine, port, current);
          current = null;
        end
      end
      vif.tready <= next_ready();
    end
  endtask
endclass
