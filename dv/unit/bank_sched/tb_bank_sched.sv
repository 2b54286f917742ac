// ============================================================================
// tb_bank_sched.sv
// Self-checking testbench for kay_bank_sched
// ============================================================================

`include "kay_defs.vh"

module tb_bank_sched #(
    parameter PORTS = 8,
    parameter LANES = 128,
    parameter SLOTS = 64
);

  localparam int RPB = (`KAY_ROWS_MAX + PORTS - 1) / PORTS;
  localparam int ADDR_W = $clog2(SLOTS * RPB);
  localparam int DATA_W = LANES * 8;
  localparam int SIDE_W = LANES / 4;
  localparam int SCALES_PER_ROW = LANES / `KAY_MX_BLOCK;
  localparam int ROW_W = LANES * 32;
  localparam int ROWS = `KAY_ROWS_MAX;
  localparam int BLOCKS = `KAY_PB_BLOCKS;
  localparam int BLOCK_BEATS = `KAY_PB_BLOCK_BEATS;
  localparam int BLOCKS_W = `KAY_PB_PKT_BLOCKS * `KAY_PB_BLOCK_W;
  localparam int WINDOW = 4;
  localparam int MAX_REPORTS = 20;

  // Cycles from a choice to the bank input, and from a choice to its retire
  localparam int ISSUE_LEAD = 3;
  localparam int RETIRE_LEAD = 1;

  // Margins after which a decided packet is surely inside the window
  localparam int ENTRY_AFTER_DECISION = 4;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [PORTS-1:0] rec_valid = '0;
  logic [PORTS*BLOCKS_W-1:0] rec_blocks = '0;
  logic [PORTS*`KAY_COUNT_W-1:0] rec_count = '0;
  logic [PORTS*`KAY_FMT_W-1:0] rec_fmt = '0;
  logic [PORTS*`KAY_SCALE_W-1:0] rec_in_scale = '0;
  logic [PORTS*`KAY_MEMBERS_W-1:0] rec_member_count = '0;
  logic [PORTS*`KAY_FMT_W-1:0] rec_out_fmt = '0;
  logic [PORTS*`KAY_SCALE_W-1:0] rec_out_scale = '0;
  logic [PORTS*`KAY_REDUCE_W-1:0] rec_reduce = '0;
  logic [PORTS-1:0] rec_kind = '0;
  logic [PORTS-1:0] rec_range = '0;

  logic dec_valid = 1'b0;
  logic [`KAY_PORT_W-1:0] dec_port = '0;
  logic [`KAY_REASON_W-1:0] dec_outcome = '0;
  logic [3:0] dec_opcode = '0;
  logic [`KAY_SLOT_W-1:0] dec_slot = '0;
  logic [`KAY_ALLOC_W-1:0] dec_alloc = '0;
  logic dec_fault = 1'b0;

  wire [PORTS-1:0] pb_rd_en;
  wire [PORTS*`KAY_PB_BLOCK_W-1:0] pb_rd_block;
  wire [PORTS*`KAY_PB_BEAT_W-1:0] pb_rd_beat;
  logic [PORTS*4*DATA_W-1:0] pb_rd_data;
  logic [PORTS*4*SIDE_W-1:0] pb_rd_side;
  wire [PORTS*BLOCKS-1:0] pb_free_mask;

  wire [PORTS-1:0] op_valid;
  wire [PORTS-1:0] op_kind;
  wire [PORTS*`KAY_SLOT_W-1:0] op_slot;
  wire [PORTS*`KAY_ALLOC_W-1:0] op_alloc;
  wire [PORTS*`KAY_ROW_W-1:0] op_row;
  wire [PORTS*ADDR_W-1:0] op_addr;
  wire [PORTS*`KAY_MEMBERS_W-1:0] op_member_count;
  wire [PORTS*`KAY_FMT_W-1:0] op_out_fmt;
  wire [PORTS*`KAY_SCALE_W-1:0] op_out_scale;
  wire [PORTS*`KAY_SCALE_W-1:0] op_in_scale;
  wire [PORTS*`KAY_REDUCE_W-1:0] op_reduce;
  wire [PORTS-1:0] op_range;
  wire [PORTS*ROW_W-1:0] op_data;
  wire [PORTS-1:0] retire_valid;
  wire [PORTS*`KAY_SLOT_W-1:0] retire_slot;

  always #5 clk = ~clk;

  // Rotation phase, zero in the first cycle after reset
  logic [`KAY_PORT_W-1:0] phase = '0;

  always @(posedge clk) begin
    if (!rst_n || phase == PORTS - 1) phase <= '0;
    else phase <= phase + 1'b1;
  end

  kay_bank_sched #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (phase),
      .lane_phase      ({PORTS{phase}}),
      .rec_valid       (rec_valid),
      .rec_blocks      (rec_blocks),
      .rec_count       (rec_count),
      .rec_fmt         (rec_fmt),
      .rec_in_scale    (rec_in_scale),
      .rec_member_count(rec_member_count),
      .rec_out_fmt     (rec_out_fmt),
      .rec_out_scale   (rec_out_scale),
      .rec_reduce      (rec_reduce),
      .rec_kind        (rec_kind),
      .rec_range       (rec_range),
      .dec_valid       (dec_valid),
      .dec_port        (dec_port),
      .dec_opcode      (dec_opcode),
      .dec_outcome     (dec_outcome),
      .dec_slot        (dec_slot),
      .dec_alloc       (dec_alloc),
      .dec_fault       (dec_fault),
      .pb_rd_en        (pb_rd_en),
      .pb_rd_block     (pb_rd_block),
      .pb_rd_beat      (pb_rd_beat),
      .pb_rd_data      (pb_rd_data),
      .pb_rd_side      (pb_rd_side),
      .pb_free_mask    (pb_free_mask),
      .op_valid        (op_valid),
      .op_kind         (op_kind),
      .op_slot         (op_slot),
      .op_alloc        (op_alloc),
      .op_row          (op_row),
      .op_addr         (op_addr),
      .op_member_count (op_member_count),
      .op_out_fmt      (op_out_fmt),
      .op_out_scale    (op_out_scale),
      .op_in_scale     (op_in_scale),
      .op_reduce       (op_reduce),
      .op_range        (op_range),
      .op_data         (op_data),
      .retire_valid    (retire_valid),
      .retire_slot     (retire_slot)
  );

  // ==========================================================================
  // Packet buffer model
  // ==========================================================================

  logic [DATA_W-1:0] buffer[PORTS][BLOCKS*BLOCK_BEATS];
  logic [SIDE_W-1:0] side  [PORTS][BLOCKS*BLOCK_BEATS];

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (pb_rd_en[port]) begin
        automatic int block = pb_rd_block[port*`KAY_PB_BLOCK_W+:`KAY_PB_BLOCK_W];
        automatic int group = pb_rd_beat[port*`KAY_PB_BEAT_W+:`KAY_PB_BEAT_W] / 4;
        for (int way = 0; way < 4; way++) begin
          pb_rd_data[(port*4+way)*DATA_W+:DATA_W] <= buffer[port][block*BLOCK_BEATS+group*4+way];
          pb_rd_side[(port*4+way)*SIDE_W+:SIDE_W] <= side[port][block*BLOCK_BEATS+group*4+way];
        end
      end
    end
  end

  // ==========================================================================
  // Reference upcast
  // ==========================================================================

  localparam logic [31:0] DEFAULT_NAN = 32'h7FC0_0000;

  localparam logic [30:0] LARGEST_FINITE = 31'h7F7F_FFFF;

  // Exact value m * 2^e as fp32 under the range rule, with the range flag
  // above it. m is below 2^11 and never zero.
  function automatic logic [32:0] make_fp32(input bit sign, input int mantissa, input int exponent);
    int top = 0;
    logic [22:0] fraction;
    for (int k = 0; k < 11; k++) if (mantissa >> k) top = k;
    if (top + exponent < -126) return {1'b1, sign, 31'h0};
    if (top + exponent > 127) return {1'b1, sign, LARGEST_FINITE};
    fraction = 23'((mantissa << (23 - top)) & 32'h7F_FFFF);
    return {1'b0, sign, 8'(top + exponent + 127), fraction};
  endfunction

  function automatic bit is_mx(input logic [`KAY_FMT_W-1:0] fmt);
    return fmt inside {`KAY_FMT_MX_E4M3, `KAY_FMT_MX_E5M2};
  endfunction

  function automatic bit is_half(input logic [`KAY_FMT_W-1:0] fmt);
    return fmt inside {`KAY_FMT_BF16, `KAY_FMT_FP16};
  endfunction

  function automatic int element_bytes(input logic [`KAY_FMT_W-1:0] fmt);
    if (fmt == `KAY_FMT_FP32) return 4;
    return is_half(fmt) ? 2 : 1;
  endfunction

  // One element as {range, fp32}. The metacomment keeps this function out of
  // line in Verilator, where its copies in the unrolled monitor loops gave
  // over 400 MB of C++.
  function automatic logic [32:0] ref_upcast(
      input logic [15:0] value, input logic [`KAY_FMT_W-1:0] fmt, input logic [6:0] scale,
      input logic [7:0] block_scale);
    /*verilator no_inline_task*/
    bit e4m3 = fmt inside {`KAY_FMT_E4M3, `KAY_FMT_MX_E4M3};
    int exp_bits = e4m3 ? 4 : (fmt == `KAY_FMT_BF16) ? 8 : 5;
    int man_bits = e4m3 ? 3 : (fmt == `KAY_FMT_BF16) ? 7 : (fmt == `KAY_FMT_FP16) ? 10 : 2;
    int bias = (1 << (exp_bits - 1)) - 1;
    int exp_field = (value >> man_bits) & ((1 << exp_bits) - 1);
    int man_field = value & ((1 << man_bits) - 1);
    bit all_ones = (exp_field == (1 << exp_bits) - 1);
    bit sign = value[exp_bits+man_bits];
    int shift = $signed(scale);
    if (is_mx(fmt)) begin
      if (block_scale == 8'hFF) return {1'b0, DEFAULT_NAN};
      shift += int'(block_scale) - 127;
    end

    // E4M3 has no infinity and one NaN code per sign
    if (e4m3 && all_ones && man_field == 7) return {1'b0, DEFAULT_NAN};
    if (!e4m3 && all_ones) return {1'b0, (man_field == 0) ? {sign, 8'hFF, 23'h0} : DEFAULT_NAN};
    if (exp_field == 0 && man_field == 0) return {1'b0, sign, 31'h0};
    if (exp_field == 0) return make_fp32(sign, man_field, 1 - bias - man_bits + shift);
    return make_fp32(sign, (1 << man_bits) + man_field, exp_field - bias - man_bits + shift);
  endfunction

  // ==========================================================================
  // Packets, chunks and slots
  // ==========================================================================

  typedef struct {
    int port;
    int slot;
    int alloc;
    int chunk;
    int count;
    logic [`KAY_FMT_W-1:0] fmt;
    logic [6:0] in_scale;
    int members;
    logic [`KAY_FMT_W-1:0] out_fmt;
    logic [6:0] out_scale;
    logic [2:0] reduce;
    bit kind;
    logic [3:0] opcode;
    int blocks[4];
    int block_count;
    int rows;
    int beats;
    logic [DATA_W-1:0] payload[$];
    logic [7:0] block_scales[$];
    bit range;
    int record_cycle;
    bit decided;
    bit accepted;
    int decision_cycle;
    int order;
    int entry_cycle;
    bit [ROWS-1:0] issued;
    int issued_count;
    bit done;
  } packet_t;

  typedef struct {
    int slot;
    int alloc;
    int count;
    logic [`KAY_FMT_W-1:0] fmt;
    logic [6:0] in_scale;
    int members;
    logic [`KAY_FMT_W-1:0] out_fmt;
    logic [6:0] out_scale;
    logic [2:0] reduce;
    bit kind;
    int open_packets;
  } chunk_t;

  packet_t packets[$];
  chunk_t chunks[$];

  int send_queue[PORTS][$];
  int undecided[PORTS][$];
  int window_list[PORTS][$];
  int block_owner[PORTS][BLOCKS];
  int next_send[PORTS];
  int slot_free[$];
  int slot_alloc[SLOTS];
  int retire_seen[PORTS][$];
  int retire_slot_seen[PORTS][$];

  int bank_addr_history[PORTS][3];
  bit bank_valid_history[PORTS][3];

  int cycle = 0;
  int errors = 0;
  int ops_seen = 0;
  int stalls = 0;
  int offered = 0;
  int younger_passes = 0;
  int idle_checks = 0;
  int lane_bank_ops[PORTS][PORTS];
  int decision_port = 0;
  int decided_count[PORTS];
  int header_only_decided = 0;
  int result_ops = 0;
  int wide_add_ops = 0;
  int reduce_rotation_ops[PORTS][8];
  int mixed_window_ops = 0;
  int format_ops[8];
  int upcast_range_ops = 0;
  int record_range_ops = 0;
  int lane_last_cycle[PORTS];
  logic [`KAY_FMT_W-1:0] lane_last_fmt[PORTS];
  int format_switches = 0;
  int mx_then_e4m3 = 0;
  int half_wide_switches = 0;
  int mixed_format_window_ops = 0;

  localparam logic [`KAY_REDUCE_W-1:0] OPERATORS[4] = '{
      `KAY_REDUCE_SUM,
      `KAY_REDUCE_MIN,
      `KAY_REDUCE_MAX,
      `KAY_REDUCE_EXACT
  };

  // Operator of the next chunk, or a random one when negative
  int next_reduce = -1;

  task automatic fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: cycle %0d: %s", cycle, text);
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at cycle %0d", cycle);
      $finish;
    end
  endtask

  function automatic int rows_of(input int count);
    return (count + LANES - 1) / LANES;
  endfunction

  // A chunk on a free slot, with its members queued on the given ports
  function automatic int new_chunk(input int count, input logic [`KAY_FMT_W-1:0] fmt,
                                   input bit kind, input int member_ports[$]);
    chunk_t chunk;
    int slot_index;
    if (slot_free.size() == 0) return -1;
    slot_index = $urandom_range(0, slot_free.size() - 1);
    chunk.slot = slot_free[slot_index];
    slot_free.delete(slot_index);
    slot_alloc[chunk.slot] = (slot_alloc[chunk.slot] + 1) % 16;
    chunk.alloc = slot_alloc[chunk.slot];
    chunk.count = count;
    chunk.fmt = fmt;
    chunk.in_scale = 7'($urandom_range(0, 127));
    chunk.members = member_ports.size();
    chunk.out_fmt = `KAY_FMT_W'($urandom_range(`KAY_FMT_E4M3, `KAY_FMT_FP16));
    chunk.out_scale = 7'($urandom_range(0, 127));
    chunk.reduce = (next_reduce < 0) ? OPERATORS[$urandom_range(0, 3)] : 3'(next_reduce);
    chunk.kind = kind;
    chunk.open_packets = member_ports.size();
    chunks.push_back(chunk);
    foreach (member_ports[k]) begin
      packet_t packet;
      packet.port = member_ports[k];
      packet.chunk = chunks.size() - 1;
      packet.slot = chunk.slot;
      packet.alloc = chunk.alloc;
      packet.count = count;
      packet.fmt = fmt;
      packet.in_scale = chunk.in_scale;
      packet.members = chunk.members;
      packet.out_fmt = chunk.out_fmt;
      packet.out_scale = chunk.out_scale;
      packet.reduce = chunk.reduce;
      packet.kind = kind;
      if (count == 0) packet.opcode = 4'($urandom_range(`KAY_OP_NACK_BUSY, `KAY_OP_ACK));
      else if (kind == `KAY_OPK_RESULT) packet.opcode = `KAY_OP_RESULT;
      else packet.opcode = `KAY_OP_CONTRIB;
      packet.rows = rows_of(count);
      packet.beats = (count * element_bytes(fmt) + LANES - 1) / LANES;
      packet.range = ($urandom_range(0, 7) == 0);
      packet.block_count = (packet.beats + BLOCK_BEATS - 1) / BLOCK_BEATS;
      packet.decided = 0;
      packet.accepted = 0;
      packet.entry_cycle = 0;
      packet.issued = '0;
      packet.issued_count = 0;
      packet.done = 0;
      packets.push_back(packet);
      send_queue[member_ports[k]].push_back(packets.size() - 1);
    end
    return chunks.size() - 1;
  endfunction

  function automatic void close_packet(input int id);
    int chunk = packets[id].chunk;
    packets[id].done = 1;
    chunks[chunk].open_packets--;
    if (chunks[chunk].open_packets == 0) slot_free.push_back(chunks[chunk].slot);
  endfunction

  function automatic int free_blocks(input int port);
    int free = 0;
    for (int block = 0; block < BLOCKS; block++) if (block_owner[port][block] < 0) free++;
    return free;
  endfunction

  // E8M0 scales, a third of them at the ends of their range and NaN
  function automatic logic [7:0] random_block_scale();
    logic [7:0] edges[7] = '{8'd0, 8'd1, 8'd126, 8'd127, 8'd128, 8'd254, 8'd255};
    if ($urandom_range(0, 2) == 0) return edges[$urandom_range(0, 6)];
    return 8'($urandom_range(100, 154));
  endfunction

  // ==========================================================================
  // Ingress model
  // ==========================================================================

  // Takes blocks, writes the payload and presents the record. A port sends
  // at most one packet per payload beat plus the header.
  task automatic send_records();
    rec_valid <= '0;
    for (int port = 0; port < PORTS; port++) begin
      int id;
      int taken = 0;
      if (send_queue[port].size() == 0 || cycle < next_send[port]) continue;
      id = send_queue[port][0];
      if (free_blocks(port) < packets[id].block_count) begin
        stalls++;
        continue;
      end
      void'(send_queue[port].pop_front());
      for (int block = 0; block < BLOCKS && taken < packets[id].block_count; block++) begin
        if (block_owner[port][block] < 0) begin
          block_owner[port][block]  = id;
          packets[id].blocks[taken] = block;
          taken++;
        end
      end
      // A header-only record names block 0, which another packet may hold
      for (int k = taken; k < 4; k++) begin
        packets[id].blocks[k] = (packets[id].count == 0) ? 0 : $urandom_range(0, BLOCKS - 1);
      end
      for (int beat = 0; beat < packets[id].beats; beat++) begin
        logic [DATA_W-1:0] data;
        logic [SIDE_W-1:0] scales;
        int place = packets[id].blocks[beat/BLOCK_BEATS] * BLOCK_BEATS + beat % BLOCK_BEATS;
        for (int word = 0; word < DATA_W / 32; word++) data[word*32+:32] = $urandom;
        // The side column of a beat holds its row's block scales, and junk
        // for formats other than MX
        for (int k = 0; k < SCALES_PER_ROW; k++) begin
          scales[k*8+:8] = is_mx(packets[id].fmt) ? random_block_scale() : 8'($urandom);
          packets[id].block_scales.push_back(scales[k*8+:8]);
        end
        packets[id].payload.push_back(data);
        buffer[port][place] = data;
        side[port][place]   = scales;
      end
      packets[id].record_cycle = cycle;
      undecided[port].push_back(id);
      next_send[port] = cycle + packets[id].beats + 1;
      offered++;

      rec_valid[port] <= 1'b1;
      for (int k = 0; k < 4; k++) begin
        rec_blocks[port*BLOCKS_W+k*`KAY_PB_BLOCK_W+:`KAY_PB_BLOCK_W] <= `KAY_PB_BLOCK_W'(packets[id].blocks[k]);
      end
      rec_count[port*`KAY_COUNT_W+:`KAY_COUNT_W] <= `KAY_COUNT_W'(packets[id].count);
      rec_fmt[port*`KAY_FMT_W+:`KAY_FMT_W] <= packets[id].fmt;
      rec_in_scale[port*`KAY_SCALE_W+:`KAY_SCALE_W] <= packets[id].in_scale;
      rec_member_count[port*`KAY_MEMBERS_W+:`KAY_MEMBERS_W] <= `KAY_MEMBERS_W'(packets[id].members);
      rec_out_fmt[port*`KAY_FMT_W+:`KAY_FMT_W] <= packets[id].out_fmt;
      rec_out_scale[port*`KAY_SCALE_W+:`KAY_SCALE_W] <= packets[id].out_scale;
      rec_reduce[port*`KAY_REDUCE_W+:`KAY_REDUCE_W] <= packets[id].reduce;
      rec_kind[port] <= packets[id].kind;
      rec_range[port] <= packets[id].range;
    end
  endtask

  // ==========================================================================
  // Tracker model
  // ==========================================================================

  int drop_percent = 20;
  int decision_delay_max = 6;

  localparam logic [`KAY_REASON_W-1:0] DROP_REASONS[7] = '{
      `KAY_RSN_DUPLICATE,
      `KAY_RSN_LATE,
      `KAY_RSN_LENGTH,
      `KAY_RSN_UNKNOWN,
      `KAY_RSN_BUSY,
      `KAY_RSN_DRAINING,
      `KAY_RSN_PROTOCOL
  };

  // Fault decisions: contributions dropped by the ingress after a clean
  // header, which carry no record and must leave the lanes untouched
  int fault_percent = 0;
  int fault_decided = 0;

  localparam logic [`KAY_REASON_W-1:0] FAULT_REASONS[3] = '{
      `KAY_RSN_ERRORED,
      `KAY_RSN_LENGTH,
      `KAY_RSN_KEEP
  };

  // One decision per cycle, round robin over ports, each port in order
  task automatic send_decision();
    dec_valid <= 1'b0;
    dec_fault <= 1'b0;
    if (fault_percent > 0 && $urandom_range(0, 99) < fault_percent) begin
      dec_valid   <= 1'b1;
      dec_fault   <= 1'b1;
      dec_port    <= `KAY_PORT_W'($urandom_range(0, PORTS - 1));
      dec_opcode  <= `KAY_OP_CONTRIB;
      dec_outcome <= FAULT_REASONS[$urandom_range(0, 2)];
      dec_slot    <= `KAY_SLOT_W'($urandom_range(0, SLOTS - 1));
      dec_alloc   <= `KAY_ALLOC_W'($urandom_range(0, 15));
      fault_decided++;
      return;
    end
    for (int step = 0; step < PORTS; step++) begin
      int port = (decision_port + step) % PORTS;
      int id;
      if (undecided[port].size() == 0) continue;
      id = undecided[port][0];
      if (cycle < packets[id].record_cycle + 2 + $urandom_range(0, decision_delay_max)) continue;
      void'(undecided[port].pop_front());
      packets[id].decided = 1;
      packets[id].decision_cycle = cycle;
      packets[id].order = decided_count[port]++;
      packets[id].accepted = ($urandom_range(0, 99) >= drop_percent);
      dec_valid <= 1'b1;
      dec_port  <= `KAY_PORT_W'(port);
      dec_opcode <= packets[id].opcode;
      if (packets[id].accepted) dec_outcome <= `KAY_RSN_ACCEPTED;
      else dec_outcome <= DROP_REASONS[$urandom_range(0, 6)];
      dec_slot  <= `KAY_SLOT_W'(packets[id].slot);
      dec_alloc <= `KAY_ALLOC_W'(packets[id].alloc);
      // A header-only record leaves the lane at its decision
      if (packets[id].rows == 0) begin
        header_only_decided++;
        close_packet(id);
      end else if (packets[id].accepted) begin
        window_list[port].push_back(id);
      end
      decision_port = (port + 1) % PORTS;
      break;
    end
  endtask

  // ==========================================================================
  // Window entry estimate
  // ==========================================================================

  // A packet is surely in the window a few cycles after its decision, one
  // cycle after the window had room for it, and one cycle per decision
  // after the accepted packet ahead of it.
  function automatic void update_entries(input int port);
    int previous_entry = 0;
    int previous_order = 0;
    for (int k = 0; k < window_list[port].size() && k < WINDOW; k++) begin
      int id = window_list[port][k];
      if (packets[id].entry_cycle == 0) begin
        int entry = packets[id].decision_cycle + ENTRY_AFTER_DECISION;
        if (entry < cycle + 1) entry = cycle + 1;
        if (k > 0 && entry < previous_entry + packets[id].order - previous_order) begin
          entry = previous_entry + packets[id].order - previous_order;
        end
        packets[id].entry_cycle = entry;
      end
      previous_entry = packets[id].entry_cycle;
      previous_order = packets[id].order;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  function automatic int bank_row(input int slot, input int row);
    return slot * RPB + row / PORTS;
  endfunction

  function automatic bit blocked(input int bank, input int addr);
    return (bank_valid_history[bank][1] && bank_addr_history[bank][1] == addr) ||
           (bank_valid_history[bank][2] && bank_addr_history[bank][2] == addr);
  endfunction

  // Lowest pending row of a packet for a bank that was not blocked
  function automatic int open_row(input int id, input int bank);
    for (int row = bank; row < packets[id].rows; row += PORTS) begin
      if (!packets[id].issued[row] && !blocked(bank, bank_row(packets[id].slot, row))) return row;
    end
    return -1;
  endfunction

  function automatic bit any_blocked_row(input int id, input int bank);
    for (int row = bank; row < packets[id].rows; row += PORTS) begin
      if (!packets[id].issued[row] && blocked(bank, bank_row(packets[id].slot, row))) return 1;
    end
    return 0;
  endfunction

  // Upcast row and its range flag, which the packet's own flag joins
  function automatic void expected_row(input int id, input int row, output logic [ROW_W-1:0] data,
                                       output bit range);
    int valid = packets[id].count - row * LANES;
    int bytes = element_bytes(packets[id].fmt);
    int per_beat = LANES / bytes;
    data  = '0;
    range = packets[id].range;
    if (valid > LANES) valid = LANES;
    for (int lane = 0; lane < valid; lane++) begin
      int beat = row * bytes + lane / per_beat;
      int place = lane % per_beat;
      logic [32:0] value;
      if (packets[id].fmt == `KAY_FMT_FP32) begin
        value = {1'b0, packets[id].payload[beat][place*32+:32]};
      end else if (is_half(packets[id].fmt)) begin
        value = ref_upcast(packets[id].payload[beat][place*16+:16], packets[id].fmt,
                           packets[id].in_scale, 8'd0);
      end else begin
        value = ref_upcast({8'd0, packets[id].payload[beat][place*8+:8]}, packets[id].fmt,
                           packets[id].in_scale,
                           packets[id].block_scales[(row*LANES+lane)/`KAY_MX_BLOCK]);
      end
      data[lane*32+:32] = value[31:0];
      range |= value[32];
    end
  endfunction

  task automatic check_op(input int bank);
    int lane = (bank - phase + PORTS) % PORTS;
    int slot = op_slot[bank*`KAY_SLOT_W+:`KAY_SLOT_W];
    int row = op_row[bank*`KAY_ROW_W+:`KAY_ROW_W];
    int addr = op_addr[bank*ADDR_W+:ADDR_W];
    int id = -1;
    int position = -1;
    int lowest;
    logic [ROW_W-1:0] want;
    bit want_range;

    ops_seen++;
    lane_bank_ops[lane][bank]++;
    if (op_kind[bank] == `KAY_OPK_RESULT) result_ops++;

    // Oldest window packet of the lane with this row still pending
    for (int k = 0; k < window_list[lane].size(); k++) begin
      int candidate = window_list[lane][k];
      if (packets[candidate].slot == slot && row < packets[candidate].rows &&
          !packets[candidate].issued[row]) begin
        id = candidate;
        position = k;
        break;
      end
    end
    if (id < 0) begin
      fail($sformatf(
           "bank %0d: slot %0d row %0d is no pending row of lane %0d", bank, slot, row, lane));
      return;
    end

    if (packets[id].kind == `KAY_OPK_ADD && packets[id].fmt == `KAY_FMT_FP32) wide_add_ops++;
    format_ops[packets[id].fmt]++;
    count_format_switch(lane, packets[id].fmt);

    // Geometry and fields
    if (row % PORTS != bank) fail($sformatf("row %0d reached bank %0d", row, bank));
    if (addr != bank_row(slot, row))
      fail($sformatf("row %0d of slot %0d at bank row %0d", row, slot, addr));
    if (blocked(bank, addr)) fail($sformatf("bank %0d row %0d issued within 2 cycles", bank, addr));
    if (op_kind[bank] !== packets[id].kind ||
        op_alloc[bank*`KAY_ALLOC_W+:`KAY_ALLOC_W] != packets[id].alloc ||
        op_member_count[bank*`KAY_MEMBERS_W+:`KAY_MEMBERS_W] != packets[id].members ||
        op_out_fmt[bank*`KAY_FMT_W+:`KAY_FMT_W] !== packets[id].out_fmt ||
        op_out_scale[bank*`KAY_SCALE_W+:`KAY_SCALE_W] !== packets[id].out_scale ||
        op_in_scale[bank*`KAY_SCALE_W+:`KAY_SCALE_W] !== packets[id].in_scale) begin
      fail($sformatf("bank %0d: op fields of packet %0d differ", bank, id));
    end
    if (op_reduce[bank*`KAY_REDUCE_W+:`KAY_REDUCE_W] !== packets[id].reduce) begin
      fail($sformatf("bank %0d: operator %0d on packet %0d of operator %0d", bank,
                     op_reduce[bank*`KAY_REDUCE_W+:`KAY_REDUCE_W], id, packets[id].reduce));
    end else begin
      reduce_rotation_ops[(bank-lane+PORTS)%PORTS][packets[id].reduce]++;
    end

    // Operators and formats of the packets in the lane's window
    for (int k = 1; k < window_list[lane].size() && k < WINDOW; k++) begin
      if (packets[window_list[lane][k]].reduce != packets[window_list[lane][0]].reduce) begin
        mixed_window_ops++;
        break;
      end
    end
    for (int k = 1; k < window_list[lane].size() && k < WINDOW; k++) begin
      if (packets[window_list[lane][k]].fmt != packets[window_list[lane][0]].fmt) begin
        mixed_format_window_ops++;
        break;
      end
    end

    expected_row(id, row, want, want_range);
    if (op_range[bank] !== want_range) begin
      fail($sformatf(
           "packet %0d row %0d: range flag %b, expected %b", id, row, op_range[bank], want_range));
    end
    if (packets[id].range) record_range_ops++;
    else if (want_range) upcast_range_ops++;
    if (op_data[bank*ROW_W+:ROW_W] !== want) begin
      for (int k = 0; k < LANES; k++) begin
        logic [31:0] got = op_data[bank*ROW_W+k*32+:32];
        if (got !== want[k*32+:32]) begin
          fail($sformatf(
               "packet %0d row %0d lane %0d: %h, expected %h", id, row, k, got, want[k*32+:32]));
          break;
        end
      end
    end

    // Oldest packet first, then lowest row
    for (int k = 0; k < position && k < WINDOW; k++) begin
      int older = window_list[lane][k];
      int open = open_row(older, bank);
      if (open >= 0) begin
        fail($sformatf(
             "lane %0d took packet %0d before row %0d of older packet %0d", lane, id, open, older));
      end
      if (any_blocked_row(older, bank)) younger_passes++;
    end
    lowest = open_row(id, bank);
    if (lowest != row) begin
      fail($sformatf("lane %0d took row %0d of packet %0d before row %0d", lane, row, id, lowest));
    end

    packets[id].issued[row] = 1'b1;
    packets[id].issued_count++;
    if (packets[id].issued_count == packets[id].rows) begin
      bit found = 0;
      for (int k = 0; k < retire_seen[lane].size(); k++) begin
        if (retire_seen[lane][k] == cycle - ISSUE_LEAD + RETIRE_LEAD &&
            retire_slot_seen[lane][k] == slot) begin
          retire_seen[lane].delete(k);
          retire_slot_seen[lane].delete(k);
          found = 1;
          break;
        end
      end
      if (!found) fail($sformatf("lane %0d: no retire for packet %0d", lane, id));
      window_list[lane].delete(position);
      close_packet(id);
    end
  endtask

  // Rows of different formats that one lane chose in consecutive cycles
  function automatic void count_format_switch(input int lane, input logic [`KAY_FMT_W-1:0] fmt);
    logic [`KAY_FMT_W-1:0] last = lane_last_fmt[lane];
    if (lane_last_cycle[lane] == cycle - 1 && last != fmt) begin
      format_switches++;
      if (is_mx(last) && fmt == `KAY_FMT_E4M3) mx_then_e4m3++;
      if ((is_half(last) && fmt == `KAY_FMT_FP32) || (last == `KAY_FMT_FP32 && is_half(fmt))) begin
        half_wide_switches++;
      end
    end
    lane_last_cycle[lane] = cycle;
    lane_last_fmt[lane]   = fmt;
  endfunction

  // A lane with no op must have had no open row for its bank
  task automatic check_idle(input int lane);
    int bank = (lane + phase) % PORTS;
    if (op_valid[bank]) return;
    for (int k = 0; k < window_list[lane].size() && k < WINDOW; k++) begin
      int id = window_list[lane][k];
      int open;
      if (packets[id].entry_cycle == 0 || packets[id].entry_cycle > cycle - ISSUE_LEAD) break;
      open = open_row(id, bank);
      idle_checks++;
      if (open >= 0) begin
        fail($sformatf("lane %0d idle with row %0d of packet %0d open", lane, open, id));
      end
    end
  endtask

  task automatic check_frees();
    for (int port = 0; port < PORTS; port++) begin
      if (retire_valid[port]) begin
        retire_seen[port].push_back(cycle);
        retire_slot_seen[port].push_back(retire_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W]);
      end
      for (int block = 0; block < BLOCKS; block++) begin
        int id;
        if (!pb_free_mask[port*BLOCKS+block]) continue;
        id = block_owner[port][block];
        if (id < 0) begin
          fail($sformatf("port %0d freed block %0d twice", port, block));
          continue;
        end
        if (!packets[id].decided) begin
          fail($sformatf("port %0d freed block %0d of undecided packet %0d", port, block, id));
        end else if (packets[id].accepted && !retire_valid[port]) begin
          fail($sformatf("port %0d freed block %0d of packet %0d without a retire", port, block, id
               ));
        end else if (packets[id].accepted && packets[id].rows - packets[id].issued_count > 2) begin
          fail($sformatf(
               "port %0d freed block %0d of packet %0d with rows to issue", port, block, id));
        end
        block_owner[port][block] = -1;
        if (!packets[id].accepted && !packets[id].done) close_packet(id);
      end
    end
  endtask

  task automatic monitor();
    for (int bank = 0; bank < PORTS; bank++) if (op_valid[bank]) check_op(bank);
    for (int lane = 0; lane < PORTS; lane++) check_idle(lane);
    for (int bank = 0; bank < PORTS; bank++) begin
      bank_valid_history[bank][2] = bank_valid_history[bank][1];
      bank_addr_history[bank][2]  = bank_addr_history[bank][1];
      bank_valid_history[bank][1] = op_valid[bank];
      bank_addr_history[bank][1]  = op_addr[bank*ADDR_W+:ADDR_W];
    end
    check_frees();
    for (int port = 0; port < PORTS; port++) update_entries(port);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  function automatic int random_count();
    case ($urandom_range(
        0, 3
    ))
      0: return ROWS * LANES;
      1: return $urandom_range(1, 2 * LANES);
      default: return $urandom_range(1, ROWS * LANES);
    endcase
  endfunction

  function automatic logic [`KAY_FMT_W-1:0] random_member_format();
    logic [`KAY_FMT_W-1:0] formats[6] = '{
        `KAY_FMT_E4M3,
        `KAY_FMT_E5M2,
        `KAY_FMT_BF16,
        `KAY_FMT_FP16,
        `KAY_FMT_MX_E4M3,
        `KAY_FMT_MX_E5M2
    };
    return formats[$urandom_range(0, 5)];
  endfunction

  // Random chunks, members on any port and several on one port
  task automatic run_mixed(input int length);
    int stop = cycle + length;
    drop_percent = 20;
    decision_delay_max = 6;
    while (cycle < stop) begin
      if ($urandom_range(0, 5) == 0) begin
        int member_ports[$];
        int members = $urandom_range(1, 8);
        bit wide = ($urandom_range(0, 4) == 0);
        bit kind = wide && ($urandom_range(0, 3) == 0);
        logic [`KAY_FMT_W-1:0] fmt = wide ? `KAY_FMT_FP32 : random_member_format();
        for (int k = 0; k < members; k++) member_ports.push_back($urandom_range(0, PORTS - 1));
        void'(new_chunk(random_count(), fmt, kind, member_ports));
      end else if ($urandom_range(0, 15) == 0) begin
        // Acknowledgements and NACKs: records with count 0 and no blocks
        int member_ports[$];
        int members = $urandom_range(1, 3);
        for (int k = 0; k < members; k++) member_ports.push_back($urandom_range(0, PORTS - 1));
        void'(new_chunk(0, `KAY_FMT_W'($urandom_range(0, 6)), `KAY_OPK_ADD, member_ports));
      end
      step();
    end
  endtask

  // Full chunks with one member per port, sent back to back. With no skew
  // every member of a chunk reaches its lane in the same cycle.
  task automatic run_throughput(input int length, input int skew, input logic [`KAY_FMT_W-1:0] fmt);
    int stop = cycle + length;
    drop_percent = 0;
    decision_delay_max = 2;
    for (int port = 0; port < PORTS; port++) next_send[port] = cycle + port * skew;
    while (cycle < stop) begin
      if (send_queue[PORTS-1].size() < 2) begin
        int member_ports[$];
        for (int k = 0; k < PORTS; k++) member_ports.push_back(k);
        void'(new_chunk(ROWS * LANES, fmt, `KAY_OPK_ADD, member_ports));
      end
      step();
    end
  endtask

  // A run of header-only records behind full fp32 packets on one port. The
  // lane must keep pairing them in order while its window is full.
  task automatic run_header_burst(input int records);
    int member_ports[$];
    int sent = 0;
    int stop = cycle + 4000;
    drop_percent = 10;
    decision_delay_max = 2;
    member_ports.push_back(0);
    for (int k = 0; k < 4; k++) begin
      void'(new_chunk(ROWS * LANES / 4, `KAY_FMT_FP32, `KAY_OPK_ADD, member_ports));
    end
    while (sent < records && cycle < stop) begin
      if (new_chunk(0, `KAY_FMT_E4M3, `KAY_OPK_ADD, member_ports) >= 0) sent++;
      step();
    end
    if (sent != records) fail($sformatf("header burst sent %0d of %0d records", sent, records));
  endtask

  // Full fp32 packets of every operator queued on one port, so that the
  // lane's window holds several operators at once
  task automatic run_operator_mix(input int rounds);
    int member_ports[$];
    int codes[5] = '{
        `KAY_REDUCE_MIN, `KAY_REDUCE_SUM, `KAY_REDUCE_EXACT, `KAY_REDUCE_MAX, `KAY_REDUCE_MIN
    };
    drop_percent = 0;
    decision_delay_max = 2;
    member_ports.push_back(PORTS - 1);
    for (int round = 0; round < rounds; round++) begin
      foreach (codes[k]) begin
        next_reduce = codes[k];
        void'(new_chunk(ROWS * LANES / 4, `KAY_FMT_FP32, `KAY_OPK_ADD, member_ports));
      end
      drain();
    end
    next_reduce = -1;
  endtask

  // Packets of every format queued on one lane, which keep its window mixed.
  // A one-row MX packet ahead of a full E4M3 one gives the lane an MX row for
  // bank 0 and, in the next cycle, an E4M3 row for bank 1.
  task automatic run_format_mix(input int rounds);
    int member_ports[$];
    drop_percent = 0;
    decision_delay_max = 2;
    for (int round = 0; round < rounds; round++) begin
      int port = $urandom_range(0, PORTS - 1);
      bit kind = ($urandom_range(0, 3) == 0);
      logic [`KAY_FMT_W-1:0] mx = ($urandom_range(0, 1) == 0) ? `KAY_FMT_MX_E4M3 : `KAY_FMT_MX_E5M2;
      logic [`KAY_FMT_W-1:0] half = ($urandom_range(0, 1) == 0) ? `KAY_FMT_BF16 : `KAY_FMT_FP16;
      member_ports = '{port};
      void'(new_chunk($urandom_range(1, LANES), mx, `KAY_OPK_ADD, member_ports));
      void'(new_chunk(ROWS * LANES, `KAY_FMT_E4M3, `KAY_OPK_ADD, member_ports));
      void'(new_chunk(random_count(), half, `KAY_OPK_ADD, member_ports));
      void'(new_chunk(random_count(), `KAY_FMT_FP32, kind, member_ports));
      void'(new_chunk(random_count(), random_member_format(), `KAY_OPK_ADD, member_ports));
      for (int turn = 0; turn < 1000 && send_queue[port].size() > 2; turn++) step();
    end
    drain();
  endtask

  function automatic bit all_done();
    for (int port = 0; port < PORTS; port++) begin
      if (send_queue[port].size() != 0 || undecided[port].size() != 0 ||
          window_list[port].size() != 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic drain();
    int limit = cycle + 4000;
    while (cycle < limit && !all_done()) step();
    repeat (8) step();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic step();
    @(negedge clk);
    monitor();
    send_records();
    send_decision();
    @(posedge clk);
    cycle++;
  endtask

  initial begin
    int throughput_start;
    int ops_start;
    int stalls_start;
    int offered_start;

    for (int port = 0; port < PORTS; port++) begin
      for (int block = 0; block < BLOCKS; block++) block_owner[port][block] = -1;
      next_send[port] = 0;
      decided_count[port] = 0;
    end
    for (int bank = 0; bank < PORTS; bank++) begin
      for (int k = 0; k < 3; k++) begin
        bank_valid_history[bank][k] = 0;
        bank_addr_history[bank][k]  = 0;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_free.push_back(slot);
      slot_alloc[slot] = $urandom_range(0, 15);
    end
    for (int port = 0; port < PORTS; port++) begin
      for (int beat = 0; beat < BLOCKS * BLOCK_BEATS; beat++) begin
        buffer[port][beat] = '0;
        side[port][beat]   = '0;
      end
      lane_last_cycle[port] = -2;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_mixed(3000);
    drain();
    fault_percent = 15;
    run_mixed(2000);
    drain();
    fault_percent = 0;
    run_header_burst(40);
    drain();
    run_operator_mix(3);
    run_format_mix(40);

    throughput_start = cycle;
    ops_start = ops_seen;
    stalls_start = stalls;
    offered_start = offered;
    run_throughput(3000, 0, `KAY_FMT_E4M3);
    run_throughput(3000, 3, `KAY_FMT_E4M3);
    run_throughput(1500, 0, `KAY_FMT_MX_E4M3);
    run_throughput(1500, 0, `KAY_FMT_BF16);
    $display("throughput: %0d rows in %0d cycles on %0d banks, %0d records offered, %0d stalls",
             ops_seen - ops_start, cycle - throughput_start, PORTS, offered - offered_start,
             stalls - stalls_start);

    // When PORTS divides the chunk rows every bank takes an equal share, and
    // the lanes must keep up with the offered load
    if (ROWS % PORTS == 0 && stalls != stalls_start) begin
      fail($sformatf("ingress stalled %0d times for lack of blocks", stalls - stalls_start));
    end
    drain();

    // Everything decided, issued, retired and freed
    for (int port = 0; port < PORTS; port++) begin
      if (free_blocks(port) != BLOCKS)
        fail($sformatf("port %0d holds %0d blocks at the end", port, BLOCKS - free_blocks(port)));
      if (retire_seen[port].size() != 0)
        fail($sformatf("port %0d has %0d unmatched retires", port, retire_seen[port].size()));
      if (window_list[port].size() != 0)
        fail($sformatf("port %0d has %0d packets left", port, window_list[port].size()));
      for (int bank = 0; bank < PORTS; bank++) begin
        if (lane_bank_ops[port][bank] == 0)
          fail($sformatf("lane %0d never reached bank %0d", port, bank));
      end
    end
    foreach (packets[id]) begin
      if (!packets[id].done) fail($sformatf("packet %0d never finished", id));
    end
    if (younger_passes == 0) fail("no younger packet went past a blocked older one");
    if (header_only_decided == 0) fail("no header-only record was decided");
    if (fault_decided == 0) fail("no fault decision was made");
    if (result_ops == 0) fail("no result-write op was issued");
    if (wide_add_ops == 0) fail("no fp32 partial was added");
    if (mixed_window_ops == 0) fail("no lane window held packets of different operators");
    if (mixed_format_window_ops == 0) fail("no lane window held packets of different formats");
    for (int fmt = `KAY_FMT_E4M3; fmt <= `KAY_FMT_MX_E5M2; fmt++) begin
      if (format_ops[fmt] == 0) fail($sformatf("no op of format %0d", fmt));
    end
    if (mx_then_e4m3 == 0) fail("no lane chose an E4M3 row in the cycle after an MX row");
    if (half_wide_switches == 0) fail("no lane chose 16-bit and fp32 rows in consecutive cycles");
    if (upcast_range_ops == 0) fail("no op took its range flag from the upcast");
    if (record_range_ops == 0) fail("no op took its range flag from the record");
    for (int rotation = 0; rotation < PORTS; rotation++) begin
      foreach (OPERATORS[code]) begin
        if (reduce_rotation_ops[rotation][OPERATORS[code]] == 0)
          fail($sformatf("no op of operator %0d at rotation %0d", OPERATORS[code], rotation));
      end
    end

    $display("%0d packets, %0d row ops, %0d idle checks, %0d younger packets past blocked rows",
             packets.size(), ops_seen, idle_checks, younger_passes);
    $display("%0d header-only records, %0d result-write ops, %0d fp32 add ops", header_only_decided,
             result_ops, wide_add_ops);
    $display("%0d fault decisions ignored", fault_decided);
    $display("%0d ops with several operators in the lane's window", mixed_window_ops);
    $display("%0d ops with several formats in the lane's window, %0d format changes between",
             mixed_format_window_ops, format_switches);
    $display("  consecutive rows of a lane (%0d MX to E4M3, %0d between 16-bit and fp32)",
             mx_then_e4m3, half_wide_switches);
    $display("%0d ops with the range flag from the upcast, %0d from the record", upcast_range_ops,
             record_range_ops);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
