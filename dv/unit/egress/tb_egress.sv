// ============================================================================
// tb_egress.sv
// Replicator, result crossbar and egress ports against a reference
// ============================================================================

`include "kay_defs.vh"

module tb_egress;

  parameter int PORTS = 8;
  parameter int LANES = 128;
  parameter int SLOTS = 64;
  parameter int MAX_MEMBERS = 64;

  localparam int MM = MAX_MEMBERS;
  localparam int DATA_W = LANES * 8;
  localparam int CODE_W = LANES * `KAY_ECC_W;
  localparam int RPB = (`KAY_ROWS_MAX + PORTS - 1) / PORTS;
  localparam int BANK_ROWS = SLOTS * RPB;
  localparam int ADDR_W = $clog2(BANK_ROWS);
  localparam int GROUPS_USED = 12;
  localparam int HEADER_LATENCY_LIMIT = 4;
  localparam int LINE_RATE_CHUNKS = 12;
  localparam int RANDOM_CHUNKS = 60;
  localparam int DRAIN_LIMIT = 200000;
  localparam int GROUPS = `KAY_GROUPS;

  // Group roles in the tables below
  localparam int G_ALL = 0;
  localparam int G_PORT0 = 1;
  localparam int G_LINE = 2;
  localparam int G_NOT0 = 3;
  localparam int G_RAND1 = 4;
  localparam int G_RAND2 = 5;
  localparam int G_TREE = 6;
  localparam int G_LEAF = 7;
  localparam int G_SCATTER = 8;
  localparam int G_GATHER = 9;
  localparam int G_ALT = 10;
  localparam int G_LEAF2 = 11;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic [        `KAY_PORT_W-1:0] phase;

  logic                           rep_valid = 1'b0;
  wire                            rep_ready;
  logic [        `KAY_SLOT_W-1:0] rep_slot = '0;
  logic [       `KAY_ALLOC_W-1:0] rep_alloc = '0;
  logic [        `KAY_WORK_W-1:0] rep_kind = '0;
  logic [       `KAY_GROUP_W-1:0] rep_group = '0;
  logic [       `KAY_CHUNK_W-1:0] rep_chunk = '0;
  logic [       `KAY_COUNT_W-1:0] rep_count = '0;
  logic [         `KAY_FMT_W-1:0] rep_out_fmt = '0;
  logic [       `KAY_SCALE_W-1:0] rep_out_scale = '0;
  logic                           rep_sat_policy = 1'b0;
  logic [                    7:0] rep_flags = '0;
  logic [                 MM-1:0] rep_members = '0;
  logic [        `KAY_RANK_W-1:0] rep_owner = '0;
  logic                           rep_link = 1'b0;
  logic [    `KAY_LINK_GEN_W-1:0] rep_link_gen = '0;
  logic [                 MM-1:0] rep_ranks = '0;
  logic                           rep_seq = 1'b0;
  logic                           rep_wr_valid = 1'b0;
  logic [       `KAY_GROUP_W-1:0] rep_wr_group = '0;
  logic [           PORTS*MM-1:0] rep_wr_port_members = '0;
  logic [                 MM-1:0] rep_wr_children = '0;
  logic [        `KAY_PORT_W-1:0] rep_wr_parent_port = '0;
  logic [        `KAY_PORT_W-1:0] rep_wr_parent2_port = '0;
  logic                           rep_wr_parent2_en = 1'b0;
  logic [   PORTS*`KAY_ALT_W-1:0] rep_wr_alt = '0;
  logic                           pbit_wr_valid = 1'b0;
  logic [       `KAY_GROUP_W-1:0] pbit_wr_group = '0;
  logic [              PORTS-1:0] pbit_wr_bits = '0;
  logic [            2*PORTS-1:0] pbit_wr_gens = '0;
  logic [                    1:0] rep_wr_role = '0;
  logic [       `KAY_GROUP_W-1:0] rep_wr_uplink_group = '0;
  logic [        `KAY_RANK_W-1:0] rep_wr_uplink_rank = '0;
  logic [       `KAY_EPOCH_W-1:0] rep_wr_epoch = '0;
  logic [      `KAY_REDUCE_W-1:0] rep_wr_reduce = '0;
  logic [        `KAY_COLL_W-1:0] rep_wr_coll = '0;
  logic                           status_valid = 1'b0;
  logic [       `KAY_GROUP_W-1:0] status_group = '0;
  logic [                    7:0] status_flags = '0;
  wire  [        `KAY_GROUPS-1:0] status_pending;

  wire  [              PORTS-1:0] work_valid;
  wire  [              PORTS-1:0] work_ready;
  wire  [  PORTS*`KAY_SLOT_W-1:0] work_slot;
  wire  [  PORTS*`KAY_WORK_W-1:0] work_kind;
  wire  [ PORTS*`KAY_GROUP_W-1:0] work_group;
  wire  [ PORTS*`KAY_CHUNK_W-1:0] work_chunk;
  wire  [ PORTS*`KAY_COUNT_W-1:0] work_count;
  wire  [   PORTS*`KAY_FMT_W-1:0] work_out_fmt;
  wire  [ PORTS*`KAY_SCALE_W-1:0] work_out_scale;
  wire  [              PORTS-1:0] work_sat_policy;
  wire  [            PORTS*8-1:0] work_flags;
  wire  [           PORTS*MM-1:0] work_members;
  wire  [           PORTS*MM-1:0] work_children;
  wire  [ PORTS*`KAY_EPOCH_W-1:0] work_epoch;
  wire  [PORTS*`KAY_REDUCE_W-1:0] work_reduce;
  wire  [  PORTS*`KAY_COLL_W-1:0] work_coll;
  wire  [ PORTS*`KAY_GROUP_W-1:0] work_uplink_group;
  wire  [  PORTS*`KAY_RANK_W-1:0] work_uplink_rank;
  wire  [PORTS*`KAY_LINK_GEN_W-1:0] work_link_gen;
  wire  [              PORTS-1:0] work_held;
  wire  [              PORTS-1:0] work_partial;
  logic [              SLOTS-1:0] partial_void = '0;
  wire  [              PORTS-1:0] copy_taken_valid;
  wire  [  PORTS*`KAY_SLOT_W-1:0] copy_taken_slot;
  wire  [              PORTS-1:0] copy_taken_ecc;

  wire                            copied_valid;
  wire  [        `KAY_SLOT_W-1:0] copied_slot;
  wire                            copied_ecc;
  wire                            copied_seq;
  wire  [              SLOTS-1:0] partial_owed;

  wire  [              PORTS-1:0] rq_en;
  wire  [       PORTS*ADDR_W-1:0] rq_addr;
  wire  [       PORTS*CODE_W-1:0] rs_data;
  wire  [              PORTS-1:0] rb_rd_en;
  wire  [       PORTS*ADDR_W-1:0] rb_rd_addr;
  logic [       PORTS*CODE_W-1:0] rb_rd_data;

  logic                           dec_valid = 1'b0;
  logic [        `KAY_PORT_W-1:0] dec_port = '0;
  logic [      `KAY_REASON_W-1:0] dec_outcome = '0;
  logic [       `KAY_GROUP_W-1:0] dec_group = '0;
  logic [       `KAY_GROUP_W-1:0] dec_wire_group = '0;
  logic [                    3:0] dec_opcode = '0;
  logic [       `KAY_EPOCH_W-1:0] dec_epoch = '0;
  logic [      `KAY_REDUCE_W-1:0] dec_reduce = '0;
  logic [        `KAY_COLL_W-1:0] dec_coll = '0;
  logic                           dec_fault = 1'b0;
  logic [       `KAY_CHUNK_W-1:0] dec_chunk = '0;
  logic [        `KAY_RANK_W-1:0] dec_rank = '0;
  logic                           dec_credited = 1'b0;
  logic                           dec_ack_mirror = 1'b0;
  logic [        `KAY_PORT_W-1:0] dec_ack_port = '0;
  logic                           dec_ack_moved = 1'b0;
  wire  [              PORTS-1:0] credit_egress;

  wire  [       PORTS*DATA_W-1:0] m_axis_tdata;
  wire  [        PORTS*LANES-1:0] m_axis_tkeep;
  wire  [              PORTS-1:0] m_axis_tlast;
  wire  [              PORTS-1:0] m_axis_tuser;
  wire  [              PORTS-1:0] m_axis_tvalid;
  logic [              PORTS-1:0] m_axis_tready = '0;
  wire  [              PORTS-1:0] ev_result_sent;
  wire  [              PORTS-1:0] ev_abort_sent;
  wire  [              PORTS-1:0] ev_nack_sent;
  wire  [              PORTS-1:0] ev_ecc_flagged;
  wire  [              PORTS-1:0] ev_partial_sent;
  wire  [              PORTS-1:0] ev_ack_sent;
  wire  [              PORTS-1:0] ev_status_sent;
  wire  [              PORTS-1:0] ev_replay_sent;
  wire  [              PORTS-1:0] status_done;
  wire  [              PORTS-1:0] ecc_corr;
  wire  [              PORTS-1:0] ecc_uncorr;

  // Room in each port's queue of acknowledgement copies
  wire  [              PORTS-1:0] mirror_room;

  // Rotation phase, 0 to PORTS-1 and round again
  always @(posedge clk) begin
    if (!rst_n || phase == PORTS - 1) phase <= '0;
    else phase <= phase + 1'b1;
  end

  kay_replicator #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_replicator (
      .clk                (clk),
      .rst_n              (rst_n),
      .rep_valid          (rep_valid),
      .rep_ready          (rep_ready),
      .rep_slot           (rep_slot),
      .rep_alloc          (rep_alloc),
      .rep_kind           (rep_kind),
      .rep_group          (rep_group),
      .rep_chunk          (rep_chunk),
      .rep_count          (rep_count),
      .rep_out_fmt        (rep_out_fmt),
      .rep_out_scale      (rep_out_scale),
      .rep_sat_policy     (rep_sat_policy),
      .rep_flags          (rep_flags),
      .rep_members        (rep_members),
      .rep_owner          (rep_owner),
      .rep_link           (rep_link),
      .rep_link_gen       (rep_link_gen),
      .rep_ranks          (rep_ranks),
      .rep_seq            (rep_seq),
      .rep_wr_valid       (rep_wr_valid),
      .rep_wr_group       (rep_wr_group),
      .rep_wr_port_members(rep_wr_port_members),
      .rep_wr_children    (rep_wr_children),
      .rep_wr_parent_port (rep_wr_parent_port),
      .rep_wr_parent2_port(rep_wr_parent2_port),
      .rep_wr_parent2_en  (rep_wr_parent2_en),
      .rep_wr_alt         (rep_wr_alt),
      .rep_wr_role        (rep_wr_role),
      .rep_wr_uplink_group(rep_wr_uplink_group),
      .rep_wr_uplink_rank (rep_wr_uplink_rank),
      .rep_wr_epoch       (rep_wr_epoch),
      .rep_wr_reduce      (rep_wr_reduce),
      .rep_wr_coll        (rep_wr_coll),
      .status_valid       (status_valid),
      .status_group       (status_group),
      .status_flags       (status_flags),
      .status_pending     (status_pending),
      .status_done        (status_done),
      .dec_valid          (dec_valid),
      .dec_port           (dec_port),
      .dec_outcome        (dec_outcome),
      .dec_group          (dec_group),
      .dec_credited       (dec_credited),
      .dec_fault          (dec_fault),
      .pbit_wr_valid      (pbit_wr_valid),
      .pbit_wr_group      (pbit_wr_group),
      .pbit_wr_bits       (pbit_wr_bits),
      .pbit_wr_gens       (pbit_wr_gens),
      .work_valid         (work_valid),
      .work_ready         (work_ready),
      .work_slot          (work_slot),
      .work_kind          (work_kind),
      .work_group         (work_group),
      .work_chunk         (work_chunk),
      .work_count         (work_count),
      .work_out_fmt       (work_out_fmt),
      .work_out_scale     (work_out_scale),
      .work_sat_policy    (work_sat_policy),
      .work_flags         (work_flags),
      .work_members       (work_members),
      .work_children      (work_children),
      .work_epoch         (work_epoch),
      .work_reduce        (work_reduce),
      .work_coll          (work_coll),
      .work_uplink_group  (work_uplink_group),
      .work_uplink_rank   (work_uplink_rank),
      .work_link_gen      (work_link_gen),
      .work_held          (work_held),
      .work_partial       (work_partial),
      .copy_taken_valid   (copy_taken_valid),
      .copy_taken_slot    (copy_taken_slot),
      .copy_taken_ecc     (copy_taken_ecc),
      .copied_valid       (copied_valid),
      .copied_slot        (copied_slot),
      .copied_ecc         (copied_ecc),
      .copied_seq         (copied_seq),
      .partial_owed       (partial_owed)
  );

  kay_result_xbar #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_result_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .rq_en     (rq_en),
      .rq_addr   (rq_addr),
      .rs_data   (rs_data),
      .rb_rd_en  (rb_rd_en),
      .rb_rd_addr(rb_rd_addr),
      .rb_rd_data(rb_rd_data)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    kay_egress #(
        .PORTS      (PORTS),
        .LANES      (LANES),
        .SLOTS      (SLOTS),
        .MAX_MEMBERS(MAX_MEMBERS),
        .PORT_INDEX (port)
    ) u_egress (
        .clk              (clk),
        .rst_n            (rst_n),
        .phase            (phase),
        .work_valid       (work_valid[port]),
        .work_ready       (work_ready[port]),
        .work_slot        (work_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W]),
        .work_kind        (work_kind[port*`KAY_WORK_W+:`KAY_WORK_W]),
        .work_group       (work_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
        .work_chunk       (work_chunk[port*`KAY_CHUNK_W+:`KAY_CHUNK_W]),
        .work_count       (work_count[port*`KAY_COUNT_W+:`KAY_COUNT_W]),
        .work_out_fmt     (work_out_fmt[port*`KAY_FMT_W+:`KAY_FMT_W]),
        .work_out_scale   (work_out_scale[port*`KAY_SCALE_W+:`KAY_SCALE_W]),
        .work_sat_policy  (work_sat_policy[port]),
        .work_flags       (work_flags[port*8+:8]),
        .work_members     (work_members[port*MM+:MM]),
        .work_children    (work_children[port*MM+:MM]),
        .work_epoch       (work_epoch[port*`KAY_EPOCH_W+:`KAY_EPOCH_W]),
        .work_reduce      (work_reduce[port*`KAY_REDUCE_W+:`KAY_REDUCE_W]),
        .work_coll        (work_coll[port*`KAY_COLL_W+:`KAY_COLL_W]),
        .work_uplink_group(work_uplink_group[port*`KAY_GROUP_W+:`KAY_GROUP_W]),
        .work_uplink_rank (work_uplink_rank[port*`KAY_RANK_W+:`KAY_RANK_W]),
        .work_link_gen    (work_link_gen[port*`KAY_LINK_GEN_W+:`KAY_LINK_GEN_W]),
        .work_held        (work_held[port]),
        .work_partial     (work_partial[port]),
        .partial_void     (partial_void),
        .copy_taken_valid (copy_taken_valid[port]),
        .copy_taken_slot  (copy_taken_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W]),
        .copy_taken_ecc   (copy_taken_ecc[port]),
        .rq_en            (rq_en[port]),
        .rq_addr          (rq_addr[port*ADDR_W+:ADDR_W]),
        .rs_data          (rs_data[port*CODE_W+:CODE_W]),
        .dec_valid        (dec_valid),
        .dec_port         (dec_port),
        .dec_outcome      (dec_outcome),
        .dec_opcode       (dec_opcode),
        .dec_epoch        (dec_epoch),
        .dec_reduce       (dec_reduce),
        .dec_coll         (dec_coll),
        .dec_fault        (dec_fault),
        .dec_wire_group   (dec_wire_group),
        .dec_chunk        (dec_chunk),
        .dec_rank         (dec_rank),
        .dec_credited     (dec_credited),
        .dec_ack_mirror   (dec_ack_mirror),
        .dec_ack_port     (dec_ack_port),
        .dec_ack_moved    (dec_ack_moved),
        .credit_egress    (credit_egress[port]),
        .m_axis_tdata     (m_axis_tdata[port*DATA_W+:DATA_W]),
        .m_axis_tkeep     (m_axis_tkeep[port*LANES+:LANES]),
        .m_axis_tlast     (m_axis_tlast[port]),
        .m_axis_tuser     (m_axis_tuser[port]),
        .m_axis_tvalid    (m_axis_tvalid[port]),
        .m_axis_tready    (m_axis_tready[port]),
        .ev_result_sent   (ev_result_sent[port]),
        .ev_abort_sent    (ev_abort_sent[port]),
        .ev_nack_sent     (ev_nack_sent[port]),
        .ev_ecc_flagged   (ev_ecc_flagged[port]),
        .ev_partial_sent  (ev_partial_sent[port]),
        .ev_ack_sent      (ev_ack_sent[port]),
        .ev_status_sent   (ev_status_sent[port]),
        .ev_replay_sent   (ev_replay_sent[port]),
        .status_done      (status_done[port]),
        .ecc_corr         (ecc_corr[port]),
        .ecc_uncorr       (ecc_uncorr[port])
    );

    assign mirror_room[port] = u_egress.mirror_in_ready;
  end

  // ==========================================================================
  // Errors
  // ==========================================================================

  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    // Stop at the first error, so a stalled mutant does not run to the watchdog
    if (errors == 1) begin
      $display("TEST FAILED: first error at cycle %0d", cycle);
      $finish;
    end
  endfunction

  // ==========================================================================
  // Chunk data from the generator
  // ==========================================================================

  int        ds_fmt    [$];
  int        ds_scale  [$];
  int        ds_policy [$];
  int        ds_count  [$];
  bit        ds_sat    [$];
  int        ds_base   [$];
  bit [31:0] all_values[$];
  bit [31:0] all_codes [$];
  bit [31:0] all_wide  [$];

  task automatic load_chunks(input string path);
    int fd;
    int total;
    int fmt, scale, policy, count, sat;
    bit [31:0] value, code, wide;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    void'($fscanf(fd, "%h\n", total));
    for (int chunk = 0; chunk < total; chunk++) begin
      if ($fscanf(fd, "%h %h %h %h %h\n", fmt, scale, policy, count, sat) != 5) begin
        $display("TEST FAILED: %s is short at chunk %0d", path, chunk);
        $finish;
      end
      ds_fmt.push_back(fmt);
      ds_scale.push_back(scale);
      ds_policy.push_back(policy);
      ds_count.push_back(count);
      ds_sat.push_back(sat != 0);
      ds_base.push_back(all_values.size());
      for (int element = 0; element < count; element++) begin
        void'($fscanf(fd, "%h %h %h\n", value, code, wide));
        all_values.push_back(value);
        all_codes.push_back(code);
        all_wide.push_back(wide);
      end
    end
    $fclose(fd);
    if (ds_count[0] != `KAY_ROWS_MAX * LANES) begin
      $display("TEST FAILED: chunk file made for another LANES (first count %0d)", ds_count[0]);
      $finish;
    end
  endtask

  // ==========================================================================
  // SECDED code words, same layout as the encoder
  // ==========================================================================

  function automatic bit [38:0] secded_encode(input bit [31:0] data);
    bit [38:0] code;
    int index;
    code  = '0;
    index = 0;
    for (int position = 1; position < 39; position++) begin
      if ((position & (position - 1)) != 0) begin
        code[position] = data[index];
        index++;
      end
    end
    for (int k = 0; k < 6; k++) begin
      bit parity = 1'b0;
      for (int position = 1; position < 39; position++) begin
        if ((position >> k) & 1) parity ^= code[position];
      end
      code[1<<k] = parity;
    end
    code[0] = ^code[38:1];
    return code;
  endfunction

  // ==========================================================================
  // Result slices
  // ==========================================================================

  logic [CODE_W-1:0] slice_mem[PORTS] [BANK_ROWS];
  bit                slot_busy[SLOTS];

  always @(posedge clk) begin
    for (int bank = 0; bank < PORTS; bank++) begin
      if (rst_n && rb_rd_en[bank]) begin
        int address;
        address = rb_rd_addr[bank*ADDR_W+:ADDR_W];
        rb_rd_data[bank*CODE_W+:CODE_W] <= slice_mem[bank][address];
        if (address >= BANK_ROWS || !slot_busy[address/RPB]) begin
          fail($sformatf("slice %0d read at row %0d of a slot not in use", bank, address));
        end
      end
    end
  end

  // ==========================================================================
  // Groups
  // ==========================================================================

  int          group_id          [GROUPS_USED];
  bit [MM-1:0] group_mask        [GROUPS_USED] [PORTS];
  bit [MM-1:0] group_children    [GROUPS_USED];
  int          group_parent      [GROUPS_USED];
  int          group_role        [GROUPS_USED];
  bit [   7:0] group_epoch       [GROUPS_USED];
  bit [   2:0] group_reduce      [GROUPS_USED];
  bit [   7:0] group_uplink_group[GROUPS_USED];
  bit [   5:0] group_uplink_rank [GROUPS_USED];
  bit [   1:0] group_coll        [GROUPS_USED];
  int          group_parent2     [GROUPS_USED];
  bit          group_parent2_en  [GROUPS_USED];
  int          group_alt         [GROUPS_USED] [PORTS];
  bit          group_alt_en      [GROUPS_USED] [PORTS];
  bit [PORTS-1:0] group_bits     [GROUPS_USED];

  localparam bit [`KAY_REDUCE_W-1:0] OPERATORS[4] = '{
      `KAY_REDUCE_SUM,
      `KAY_REDUCE_MIN,
      `KAY_REDUCE_MAX,
      `KAY_REDUCE_EXACT
  };

  // The operators, exact sum included, rotate over the groups, so every port
  // carries all four
  function automatic void make_groups();
    int reduce_base;
    group_id    = '{17, 3, 42, 100, 200, 255, 77, 150, 9, 230, 60, 120};
    reduce_base = $urandom_range(3);
    for (int g = 0; g < GROUPS_USED; g++) begin
      for (int p = 0; p < PORTS; p++) group_mask[g][p] = '0;
      group_children[g]     = '0;
      group_parent[g]       = 0;
      group_role[g]         = `KAY_ROLE_ROOT;
      group_epoch[g]        = $urandom;
      group_reduce[g]       = OPERATORS[(g+reduce_base)%4];
      group_uplink_group[g] = $urandom;
      group_uplink_rank[g]  = $urandom;
      group_coll[g]         = `KAY_COLL_ALLREDUCE;
      group_parent2[g]      = 0;
      group_parent2_en[g]   = 1'b0;
      group_bits[g]         = '0;
      for (int p = 0; p < PORTS; p++) begin
        group_alt[g][p]    = 0;
        group_alt_en[g][p] = 1'b0;
      end
    end
    for (int rank = 0; rank < MM; rank++) begin
      // Every third rank, spread over the ports
      if (rank % 3 == 0) group_mask[G_ALL][rank%PORTS][rank] = 1'b1;
    end
    group_mask[G_PORT0][0][1]    = 1'b1;
    group_mask[G_PORT0][0][5]    = 1'b1;
    group_mask[G_PORT0][0][MM-1] = 1'b1;
    for (int p = 0; p < PORTS; p++) group_mask[G_LINE][p][PORTS-1-p] = 1'b1;
    for (int rank = 0; rank < MM; rank += 2) begin
      group_mask[G_NOT0][1+(rank/2)%(PORTS-1)][rank] = 1'b1;
    end
    for (int g = G_RAND1; g <= G_RAND2; g++) begin
      for (int rank = 0; rank < MM; rank++) begin
        if ($urandom_range(3) == 0) group_mask[g][$urandom_range(PORTS-1)][rank] = 1'b1;
      end
      group_mask[g][$urandom_range(PORTS-1)][$urandom_range(MM-1)] = 1'b1;
    end

    // Root with children: a child alone on port 0, a member and a child on
    // port 1, and more ranks of either kind spread over the ports
    group_mask[G_TREE][0][1]  = 1'b1;
    group_mask[G_TREE][1][2]  = 1'b1;
    group_mask[G_TREE][1][3]  = 1'b1;
    group_children[G_TREE][1] = 1'b1;
    group_children[G_TREE][3] = 1'b1;
    for (int rank = 6; rank < MM; rank += 3) begin
      group_mask[G_TREE][(rank/3)%PORTS][rank] = 1'b1;
      if (rank % 2 == 0) group_children[G_TREE][rank] = 1'b1;
    end

    // Leaf: members on every port but the parent port
    group_role[G_LEAF]   = `KAY_ROLE_LEAF;
    group_parent[G_LEAF] = PORTS - 1;
    for (int rank = 0; rank < MM; rank++) begin
      if (rank % 3 == 1 || rank == 0) group_mask[G_LEAF][rank%(PORTS-1)][rank] = 1'b1;
    end

    // Reduce-scatter and all-gather: ranks 0 to N-1, at least one on every
    // port, the rest on random ports. All-gather sums.
    for (int g = G_SCATTER; g <= G_GATHER; g++) begin
      int size;
      size = PORTS + $urandom_range(MM - PORTS);
      for (int rank = 0; rank < size; rank++) begin
        int port;
        port = (rank < PORTS) ? (rank + g) % PORTS : $urandom_range(PORTS - 1);
        group_mask[g][port][rank] = 1'b1;
      end
    end
    group_coll[G_SCATTER]  = `KAY_COLL_SCATTER;
    group_coll[G_GATHER]   = `KAY_COLL_GATHER;
    group_reduce[G_GATHER] = `KAY_REDUCE_SUM;

    // Intermediate with second ports: a child alone on port 0 whose second
    // port is the last port, and with four ports or more a child alone on
    // port 1 whose second port is port PORTS-2. A member and a child share
    // port 2 when there is one besides those. The parent port is the last
    // but two, or port 0 in a build of fewer than four ports, where the
    // group is a root.
    group_role[G_ALT] = `KAY_ROLE_ROOT;
    group_mask[G_ALT][0][1] = 1'b1;
    group_children[G_ALT][1] = 1'b1;
    group_alt[G_ALT][0] = PORTS - 1;
    group_alt_en[G_ALT][0] = 1'b1;
    if (PORTS >= 4) begin
      group_mask[G_ALT][1][4] = 1'b1;
      group_children[G_ALT][4] = 1'b1;
      group_alt[G_ALT][1] = PORTS - 2;
      group_alt_en[G_ALT][1] = 1'b1;
    end
    if (PORTS >= 6) begin
      group_role[G_ALT] = `KAY_ROLE_INTER;
      group_parent[G_ALT] = PORTS - 3;
      group_mask[G_ALT][2][2] = 1'b1;
      group_mask[G_ALT][2][3] = 1'b1;
      group_children[G_ALT][3] = 1'b1;
    end

    // Leaf with a second parent port: the parent on the last port, the
    // second on port 0, members on the ports between
    group_role[G_LEAF2]       = `KAY_ROLE_LEAF;
    group_parent[G_LEAF2]     = PORTS - 1;
    group_parent2[G_LEAF2]    = 0;
    group_parent2_en[G_LEAF2] = 1'b1;
    for (int rank = 0; rank < MM && PORTS > 2; rank += 2) begin
      group_mask[G_LEAF2][1+(rank/2)%(PORTS-2)][rank] = 1'b1;
    end
  endfunction

  // Owner of a chunk: the rank at place c mod N among the group's N ranks,
  // which for ranks 0 to N-1 is rank c mod N
  function automatic int group_size(input int g);
    int size;
    size = 0;
    for (int p = 0; p < PORTS; p++) size += $countones(group_mask[g][p]);
    return size;
  endfunction

  function automatic int owner_of(input int g, input bit [15:0] chunk);
    int index;
    index = int'(chunk) % group_size(g);
    for (int rank = 0; rank < MM; rank++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!group_mask[g][p][rank]) continue;
        if (index == 0) return rank;
        index--;
      end
    end
    return 0;
  endfunction

  function automatic int port_of(input int g, input int rank);
    for (int p = 0; p < PORTS; p++) begin
      if (group_mask[g][p][rank]) return p;
    end
    return -1;
  endfunction

  task automatic load_group(input int g);
    @(posedge clk);
    rep_wr_valid <= 1'b1;
    rep_wr_group <= group_id[g];
    for (int p = 0; p < PORTS; p++) rep_wr_port_members[p*MM+:MM] <= group_mask[g][p];
    rep_wr_children     <= group_children[g];
    rep_wr_parent_port  <= group_parent[g];
    rep_wr_parent2_port <= group_parent2[g];
    rep_wr_parent2_en   <= group_parent2_en[g];
    for (int p = 0; p < PORTS; p++) begin
      rep_wr_alt[p*`KAY_ALT_W+:`KAY_ALT_W] <= {group_alt_en[g][p], 3'(group_alt[g][p])};
    end
    rep_wr_role         <= group_role[g];
    rep_wr_uplink_group <= group_uplink_group[g];
    rep_wr_uplink_rank  <= group_uplink_rank[g];
    rep_wr_epoch        <= group_epoch[g];
    rep_wr_reduce       <= group_reduce[g];
    rep_wr_coll         <= group_coll[g];
    // The tracker clears the port bits of a loaded group
    pbit_wr_valid       <= 1'b1;
    pbit_wr_group       <= group_id[g];
    pbit_wr_bits        <= '0;
    pbit_wr_gens        <= '0;
    group_bits[g]       = '0;
    @(posedge clk);
    rep_wr_valid  <= 1'b0;
    pbit_wr_valid <= 1'b0;
  endtask

  // A port-bit word of the tracker, written at the next edge
  task automatic write_bits(input int g, input bit [PORTS-1:0] bits);
    @(posedge clk);
    pbit_wr_valid <= 1'b1;
    pbit_wr_group <= group_id[g];
    pbit_wr_bits  <= bits;
    pbit_wr_gens  <= (2 * PORTS)'($urandom);
    group_bits[g] = bits;
    @(posedge clk);
    pbit_wr_valid <= 1'b0;
  endtask

  task automatic load_groups();
    for (int g = 0; g < GROUPS_USED; g++) load_group(g);
  endtask

  // ==========================================================================
  // Expected traffic
  // ==========================================================================

  typedef struct {
    bit [3:0]            opcode;
    bit [7:0]            group;
    bit [15:0]           chunk;
    bit [5:0]            rank;
    bit [`KAY_FMT_W-1:0] fmt;
    bit [11:0]           count;
    bit [7:0]            flags;
    bit [7:0]            epoch;
    bit [2:0]            reduce;
    bit [2:0]            out_fmt;
    bit [1:0]            coll;
    bit                  ecc;
    bit                  first;
    bit                  child;
    bit                  wide;
    bit                  replay;
    bit                  held;
    bit [1:0]            link_gen;
    int                  ds;
    int                  skip;
    int                  slot;
    int                  issued;
  } packet_t;

  // Member results and aborts, results to children, partials, status
  packet_t                    expect_q              [PORTS] [$];
  packet_t                    child_q               [PORTS] [$];
  packet_t                    partial_q             [PORTS] [$];
  packet_t                    status_q              [PORTS] [$];
  packet_t                    nack_q                [PORTS] [$];

  int                         expect_result         [PORTS];
  int                         expect_replay         [PORTS];
  int                         expect_partial        [PORTS];
  int                         expect_status         [PORTS];
  int                         expect_ack            [PORTS];
  int                         expect_abort          [PORTS];
  int                         expect_fault          [PORTS];
  int                         expect_nack           [PORTS];
  int                         expect_flagged        [PORTS];
  int                         flag_optional         [PORTS];
  int                         expect_corr           [PORTS];
  int                         expect_uncorr         [PORTS];
  int                         seen_result           [PORTS];
  int                         seen_replay           [PORTS];
  int                         seen_partial          [PORTS];
  int                         seen_status           [PORTS];
  int                         seen_ack              [PORTS];
  int                         seen_abort            [PORTS];
  int                         seen_fault            [PORTS];
  int                         seen_nack             [PORTS];
  int                         seen_flagged          [PORTS];
  int                         seen_corr             [PORTS];
  int                         seen_uncorr           [PORTS];
  int                         seen_credit           [PORTS];
  int                         expect_copies         [PORTS];
  int                         seen_copies           [PORTS];
  int                         packets_done          [PORTS];

  bit      [`KAY_ALLOC_W-1:0] slot_alloc            [SLOTS];
  int                         slots_in_use = 0;
  int                         frees_seen = 0;
  int                         reps_sent = 0;
  int                         copied_ecc_seen = 0;
  bit      [            15:0] next_chunk = 16'hFFF0;
  int                         items_moved = 0;
  int                         held_items = 0;

  // Requests of each slot not yet covered by a copied report, oldest first,
  // and a voided partial passed by a later request while its ports still
  // owe copies. ecc is the error of the copy as read, taken_ecc the OR of
  // the errors reported with its copies.
  typedef struct {
    bit             seq;
    bit [PORTS-1:0] ports;
    bit             ecc;
    int             stage;
    bit             partial;
    bit             taken_ecc;
    bit             passed;
  } slot_request_t;

  slot_request_t              slot_requests         [SLOTS] [$];
  bit                         slot_seq              [SLOTS];
  bit      [            15:0] slot_chunk            [SLOTS];
  bit                         slot_kept             [SLOTS];
  int                         last_slot = 0;
  int                         next_gap = 0;
  int                         earlier_reports = 0;
  int                         passed_reports = 0;
  int                         report_before_stage = 0;
  int                         report_at_stage = 0;
  int                         void_clean_copies = 0;
  int                         partial_error_reports = 0;
  int                         owed_cycles = 0;
  int                         void_cycle            [SLOTS];

  // Beats of a payload of count elements of the given format
  function automatic int element_bytes(input int fmt);
    case (fmt)
      `KAY_FMT_FP32: return 4;
      `KAY_FMT_BF16, `KAY_FMT_FP16: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic bit is_child(input int id, input int rank);
    for (int g = 0; g < GROUPS_USED; g++) begin
      if (group_id[g] == id) return group_children[g][rank];
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Work driver
  // ==========================================================================

  localparam int ERR_NONE = 0;
  localparam int ERR_SINGLE = 1;
  localparam int ERR_DOUBLE = 2;
  localparam int ERR_BOTH = 3;

  typedef struct {
    bit [`KAY_SLOT_W-1:0]  slot;
    bit [`KAY_ALLOC_W-1:0] alloc;
    bit [`KAY_WORK_W-1:0]  kind;
    bit [`KAY_GROUP_W-1:0] group;
    bit [`KAY_CHUNK_W-1:0] chunk;
    bit [`KAY_COUNT_W-1:0] count;
    bit [`KAY_FMT_W-1:0]   fmt;
    bit [`KAY_SCALE_W-1:0] scale;
    bit                    policy;
    bit [7:0]              flags;
    bit [MM-1:0]           members;
    bit [5:0]              owner;
    bit                    link;
    bit [1:0]              link_gen;
    bit [MM-1:0]           ranks;
    bit                    seq;
    int                    gap;
  } request_t;

  bit       hold_requests = 1'b0;
  request_t rep_q                [$];
  int       rep_cycle = 0;
  int       rep_wait_run = 0;
  int       rep_wait_longest = 0;
  int       rep_idle = 0;

  // One request per cycle at most, the next one right after a transfer or
  // after the idle cycles that it asks for
  always @(posedge clk) begin
    bit waiting;
    waiting = rep_valid && !rep_ready;
    if (rep_valid && rep_ready) begin
      int index;
      void'(rep_q.pop_front());
      rep_cycle <= cycle;
      rep_idle = 0;
      // The request stage follows in the next cycle
      index = -1;
      for (int i = 0; i < slot_requests[rep_slot].size(); i++) begin
        if (index < 0 && slot_requests[rep_slot][i].stage < 0) index = i;
      end
      if (index < 0) fail($sformatf("request for slot %0d taken that was never sent", rep_slot));
      else slot_requests[rep_slot][index].stage = cycle + 1;
    end else if (!rep_valid) begin
      rep_idle++;
    end
    if (rep_valid && !rep_ready) begin
      rep_wait_run++;
      if (rep_wait_run > rep_wait_longest) rep_wait_longest = rep_wait_run;
    end else begin
      rep_wait_run = 0;
    end
    if (rep_q.size() != 0 && !hold_requests && (waiting || rep_idle >= rep_q[0].gap)) begin
      rep_valid      <= 1'b1;
      rep_slot       <= rep_q[0].slot;
      rep_alloc      <= rep_q[0].alloc;
      rep_kind       <= rep_q[0].kind;
      rep_group      <= rep_q[0].group;
      rep_chunk      <= rep_q[0].chunk;
      rep_count      <= rep_q[0].count;
      rep_out_fmt    <= rep_q[0].fmt;
      rep_out_scale  <= rep_q[0].scale;
      rep_sat_policy <= rep_q[0].policy;
      rep_flags      <= rep_q[0].flags;
      rep_members    <= rep_q[0].members;
      rep_owner      <= rep_q[0].owner;
      rep_link       <= rep_q[0].link;
      rep_link_gen   <= rep_q[0].link_gen;
      rep_ranks      <= rep_q[0].ranks;
      rep_seq        <= rep_q[0].seq;
    end else begin
      rep_valid <= 1'b0;
    end
  end

  task automatic wait_slot(output int slot);
    slot = -1;
    while (slot < 0) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!slot_busy[s]) begin
          slot = s;
          break;
        end
      end
      if (slot < 0) @(posedge clk);
    end
  endtask

  // Packets of one copy to the given ranks, in ascending rank
  task automatic expect_copy(input int p, input packet_t base, input bit [MM-1:0] ranks,
                             input bit to_child);
    packet_t packet;
    bit first;
    first = 1'b1;
    for (int rank = 0; rank < MM; rank++) begin
      if (!ranks[rank]) continue;
      packet       = base;
      packet.rank  = rank;
      packet.first = first;
      first        = 1'b0;
      if (to_child) child_q[p].push_back(packet);
      else expect_q[p].push_back(packet);
      if (base.replay) expect_replay[p]++;
      else expect_result[p]++;
      if (base.ecc || base.flags[`KAY_FLAG_ECC_ERROR]) expect_flagged[p]++;
      if (base.ecc && !base.flags[`KAY_FLAG_ECC_ERROR] && packet.first) flag_optional[p]++;
    end
  endtask

  // A completion request and the packets the specification asks for: a
  // result to members in the output format and to children in fp32 without
  // scale, an abort NACK to members and children, a partial to the parent on
  // the parent port, a replay to the named children. A reduce-scatter result
  // and an all-gather abort go to the chunk's owner alone. Unless an owner is
  // given, a group of another collective takes the chunk's owner, and an
  // allreduce group a random rank, which must not matter.

  // A port that carries a child engine with a second link, on either end
  function automatic bit second_side(int g, int p);
    if (group_alt_en[g][p]) return 1'b1;
    for (int q = 0; q < PORTS; q++) begin
      if (group_alt_en[g][q] && group_alt[g][q] == p) return 1'b1;
    end
    return 1'b0;
  endfunction
  task automatic send_chunk(input int kind, input int g, input int ds, input int err_mode,
                            input bit [MM-1:0] replay_set = '1, input bit passed_ecc = 1'b0,
                            input int owner = -1, input bit link = 1'b0,
                            input bit [1:0] link_gen = '0, input bit [MM-1:0] ranks = '0,
                            input int pass_slot = -1, input bit voided = 1'b0);
    int slot;
    int count;
    int rows;
    int single_row;
    int double_row;
    int double_lane;
    int skip;
    bit ecc;
    bit has_copy;
    bit range;
    bit owner_only;
    bit [MM-1:0] owner_hot;
    bit [MM-1:0] port_members[PORTS];
    bit [MM-1:0] port_kids[PORTS];
    bit [MM-1:0] moved_members[PORTS];
    bit [MM-1:0] moved_kids[PORTS];
    bit port_valid[PORTS];
    bit moved_valid[PORTS];
    int partial_port;
    packet_t packet;
    request_t request;
    slot_request_t owed;

    // A request that passes a voided partial of the same slot and chunk is
    // sent with pass_slot, and the slot stays allocated for it after the
    // partial's report. A new allocation clears partial_void.
    if (pass_slot >= 0) begin
      slot = pass_slot;
      slot_kept[slot] = 1'b0;
    end else begin
      wait_slot(slot);
      slot_busy[slot] = 1'b1;
      slots_in_use++;
      slot_alloc[slot]++;
      next_chunk++;
      slot_chunk[slot] = next_chunk;
      slot_kept[slot] = voided;
      partial_void[slot] <= 1'b0;
    end
    last_slot = slot;
    if (owner < 0) begin
      owner = (group_coll[g] == `KAY_COLL_ALLREDUCE) ? $urandom_range(63) :
          owner_of(g, slot_chunk[slot]);
    end
    owner_only = (kind == `KAY_WORK_RESULT && group_coll[g] == `KAY_COLL_SCATTER) ||
        (kind == `KAY_WORK_ABORT && group_coll[g] == `KAY_COLL_GATHER);
    owner_hot = '0;
    if (owner < MM) owner_hot[owner] = 1'b1;
    count       = ds_count[ds];
    rows        = (count + LANES - 1) / LANES;
    has_copy    = (kind != `KAY_WORK_ABORT);
    range       = has_copy && $urandom_range(1);

    // Rows into the slices, with injected errors
    single_row  = -1;
    double_row  = -1;
    double_lane = -1;
    skip        = -1;
    if (has_copy) begin
      if (err_mode == ERR_SINGLE || err_mode == ERR_BOTH) single_row = $urandom_range(rows - 1);
      if (err_mode == ERR_DOUBLE || err_mode == ERR_BOTH) begin
        double_row = $urandom_range(rows - 1);
        if (double_row == single_row) double_row = -1;
      end
      for (int row = 0; row < rows; row++) begin
        logic [CODE_W-1:0] word;
        int lanes_here;
        lanes_here = (row == rows - 1) ? count - row * LANES : LANES;
        for (int lane = 0; lane < LANES; lane++) begin
          bit [31:0] value;
          value = (lane < lanes_here) ? all_values[ds_base[ds]+row*LANES+lane] : 32'h0;
          word[lane*`KAY_ECC_W+:`KAY_ECC_W] = secded_encode(value);
        end
        if (row == single_row) begin
          word[$urandom_range(LANES-1)*`KAY_ECC_W+$urandom_range(38)] ^= 1'b1;
        end
        if (row == double_row) begin
          int first_bit, second_bit;
          double_lane = $urandom_range(lanes_here - 1);
          first_bit   = $urandom_range(38);
          second_bit  = (first_bit + 1 + $urandom_range(37)) % 39;
          word[double_lane*`KAY_ECC_W+first_bit] ^= 1'b1;
          word[double_lane*`KAY_ECC_W+second_bit] ^= 1'b1;
          skip = row * LANES + double_lane;
        end
        slice_mem[row%PORTS][slot*RPB+row/PORTS] = word;
      end
    end
    ecc                = (double_row >= 0);

    // Receivers on each port. A partial leaves on the uplink named, and the
    // item of a port whose child was last heard on its second port moves
    // there whole.
    partial_port = (link && group_parent2_en[g]) ? group_parent2[g] : group_parent[g];
    for (int p = 0; p < PORTS; p++) begin
      port_members[p] = group_mask[g][p] & ~group_children[g];
      port_kids[p]    = group_mask[g][p] & group_children[g];
      if (owner_only) begin
        port_members[p] &= owner_hot;
        port_kids[p] &= owner_hot;
      end
      if (kind == `KAY_WORK_PARTIAL) begin
        port_members[p] = '0;
        port_kids[p]    = '0;
        port_valid[p]   = (p == partial_port);
      end else begin
        if (kind == `KAY_WORK_REPLAY) begin
          port_members[p] = '0;
          port_kids[p]    = port_kids[p] & replay_set;
        end
        port_valid[p] = (port_members[p] | port_kids[p]) != '0;
      end
      moved_members[p] = port_members[p];
      moved_kids[p]    = port_kids[p];
      moved_valid[p]   = port_valid[p];
    end
    // A replay to a child with a second port goes out on both ports
    if (kind != `KAY_WORK_PARTIAL) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!group_alt_en[g][p] || !group_bits[g][p] || kind == `KAY_WORK_REPLAY) continue;
        moved_members[p] = '0;
        moved_kids[p]    = '0;
        moved_valid[p]   = 1'b0;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (!group_alt_en[g][p] || (!group_bits[g][p] && kind != `KAY_WORK_REPLAY)) continue;
        moved_members[group_alt[g][p]] |= port_members[p];
        moved_kids[group_alt[g][p]] |= port_kids[p];
        moved_valid[group_alt[g][p]] |= port_valid[p];
        if (port_valid[p]) items_moved++;
      end
    end

    // Expected packets on every port that receives the request. A voided
    // partial sends nothing, but its port still reports the item taken.
    owed = '{
        seq: !slot_seq[slot],
        ports: '0,
        ecc: 1'b0,
        stage: -1,
        partial: kind == `KAY_WORK_PARTIAL,
        taken_ecc: 1'b0,
        passed: 1'b0
    };
    slot_seq[slot] = owed.seq;
    for (int p = 0; p < PORTS; p++) begin
      bit [MM-1:0] members;
      bit [MM-1:0] kids;
      int copies;
      if (!moved_valid[p]) continue;
      members = moved_members[p];
      kids    = moved_kids[p];
      owed.ports[p] = 1'b1;
      expect_copies[p]++;
      if (has_copy && ecc) owed.ecc = 1'b1;

      packet        = '{default: 0};
      packet.group  = group_id[g];
      packet.chunk  = slot_chunk[slot];
      packet.slot   = slot;
      packet.issued = cycle;
      packet.count  = count;
      packet.epoch  = group_epoch[g];
      packet.reduce = group_reduce[g];
      packet.coll   = group_coll[g];
      packet.ecc    = ecc;
      packet.ds     = ds;
      packet.skip   = skip;
      copies        = 0;
      case (kind)
        `KAY_WORK_ABORT: begin
          bit held;
          packet.opcode = `KAY_OP_NACK_ABORT;
          // With the held flag, the members' NACKs go first and only the
          // children's carry the flag
          held = (ranks & kids) != '0 && second_side(g, p);
          if (held) held_items++;
          for (int turn = 0; turn < 2; turn++) begin
            for (int rank = 0; rank < MM; rank++) begin
              if (held ? !(turn == 0 ? members[rank] : kids[rank]) :
                  (turn != 0 || !(members[rank] || kids[rank]))) begin
                continue;
              end
              packet.rank = rank;
              packet.held = held && kids[rank];
              expect_q[p].push_back(packet);
              expect_abort[p]++;
            end
          end
        end
        `KAY_WORK_PARTIAL: begin
          packet.opcode = `KAY_OP_CONTRIB;
          packet.fmt    = `KAY_FMT_FP32;
          packet.out_fmt = ds_fmt[ds];
          packet.group  = group_uplink_group[g];
          packet.rank   = group_uplink_rank[g];
          packet.wide   = 1'b1;
          packet.first  = 1'b1;
          packet.link_gen = link_gen;
          packet.flags[`KAY_FLAG_RANGE] = range;
          if (!voided) begin
            partial_q[p].push_back(packet);
            expect_partial[p]++;
          end
          copies = 1;
        end
        default: begin
          packet.opcode = `KAY_OP_RESULT;
          packet.out_fmt = ds_fmt[ds];
          packet.replay = (kind == `KAY_WORK_REPLAY);
          packet.flags[`KAY_FLAG_ECC_ERROR] = passed_ecc;
          packet.flags[`KAY_FLAG_RANGE] = range;
          if (members != '0) begin
            packet.fmt = ds_fmt[ds];
            packet.flags[`KAY_FLAG_SATURATED] = ds_sat[ds];
            expect_copy(p, packet, members, 1'b0);
            copies++;
          end
          if (kids != '0) begin
            packet.fmt = `KAY_FMT_FP32;
            packet.flags[`KAY_FLAG_SATURATED] = 1'b0;
            packet.wide = 1'b1;
            packet.child = 1'b1;
            expect_copy(p, packet, kids, 1'b1);
            copies++;
          end
        end
      endcase
      if (single_row >= 0) expect_corr[p] += copies;
      if (double_row >= 0) expect_uncorr[p] += copies;
    end
    slot_requests[slot].push_back(owed);

    // Completion request, driven by the clocked driver above
    request.slot    = slot;
    request.alloc   = slot_alloc[slot];
    request.kind    = kind;
    request.group   = group_id[g];
    request.chunk   = slot_chunk[slot];
    request.count   = has_copy ? count : $urandom;
    request.fmt     = ds_fmt[ds];
    request.scale   = ds_scale[ds];
    request.policy  = ds_policy[ds];
    request.flags   = {2'b0, range, 3'b0, passed_ecc, ds_sat[ds]};
    request.members = (kind == `KAY_WORK_REPLAY) ? replay_set & group_children[g] : '0;
    request.owner   = owner;
    request.link    = link;
    request.link_gen = link_gen;
    request.ranks   = (kind == `KAY_WORK_ABORT) ? ranks : '0;
    request.seq     = owed.seq;
    request.gap     = next_gap;
    next_gap        = 0;
    rep_q.push_back(request);
    reps_sent++;
    while (rep_q.size() > 1 && !hold_requests) @(posedge clk);
  endtask

  // ==========================================================================
  // Decision bus: busy, draining and abort NACKs and acknowledgements within
  // the ingress credits, and refusals and faults without a credit, which mark
  // their group on the port
  // ==========================================================================

  typedef struct {
    int        port;
    int        outcome;
    bit [3:0]  opcode;
    bit        credited;
    bit [7:0]  group;
    bit [7:0]  wire_group;
    bit [15:0] chunk;
    bit [5:0]  rank;
    bit [7:0]  epoch;
    bit [2:0]  reduce;
    bit [1:0]  coll;
    bit        fault;
    bit        mirror;
    int        mirror_port;
    bit        moved;
  } decision_t;

  int        credits          [PORTS];
  int        nack_rate = 0;
  int        defer_pct = 0;
  bit        nack_hold = 1'b0;
  int        defers_sent = 0;
  decision_t dec_q            [    $];
  int        reply_turn       [   16];

  // The egress answers a credited decision when it is a fault, a busy or
  // draining refusal, an acknowledgement again, or an accepted result from
  // the parent
  function automatic bit replies(input int outcome, input bit [3:0] opcode, input bit fault);
    return fault || outcome == `KAY_RSN_BUSY || outcome == `KAY_RSN_DRAINING ||
        outcome == `KAY_RSN_REACK || (outcome == `KAY_RSN_ACCEPTED && opcode == `KAY_OP_RESULT);
  endfunction

  // A fault decision is an all-gather contribution dropped after a clean
  // header, with its drop reason as the outcome
  function automatic int fault_reason();
    int pick;
    pick = $urandom_range(2);
    case (pick)
      0: return `KAY_RSN_ERRORED;
      1: return `KAY_RSN_LENGTH;
      default: return `KAY_RSN_KEEP;
    endcase
  endfunction

  task automatic decide(input int p, input int outcome, input bit credited = 1'b1,
                        input bit [3:0] opcode = `KAY_OP_CONTRIB, input bit fault = 1'b0,
                        input bit mirror = 1'b0, input int mirror_port = 0,
                        input bit moved = 1'b0);
    decision_t decision;
    packet_t   packet;
    decision.mirror      = mirror;
    decision.mirror_port = mirror_port;
    decision.moved       = moved;
    decision.port       = p;
    decision.outcome    = outcome;
    decision.opcode     = opcode;
    decision.credited   = credited;
    decision.group      = $urandom;
    decision.wire_group = $urandom;
    decision.chunk      = $urandom;
    decision.rank       = $urandom;
    decision.epoch      = $urandom;
    decision.reduce     = OPERATORS[$urandom_range(3)];
    decision.coll       = fault ? `KAY_COLL_GATHER : $urandom_range(2);
    decision.fault      = fault;
    if (credited && replies(outcome, opcode, fault) && !fault) begin
      // Successive replies of one kind take each collective in turn
      decision.coll = reply_turn[outcome] % 3;
      reply_turn[outcome]++;
    end
    dec_q.push_back(decision);
    if (credited && replies(outcome, opcode, fault) && !moved) begin
      packet = '{default: 0};
      packet.group = decision.wire_group;
      packet.chunk = decision.chunk;
      packet.rank = decision.rank;
      packet.epoch = decision.epoch;
      packet.reduce = decision.reduce;
      packet.coll = decision.coll;
      packet.opcode = fault ? `KAY_OP_NACK_ABORT : (outcome == `KAY_RSN_BUSY) ? `KAY_OP_NACK_BUSY :
          (outcome == `KAY_RSN_DRAINING) ? `KAY_OP_NACK_DRAIN : `KAY_OP_ACK;
      nack_q[p].push_back(packet);
      if (packet.opcode == `KAY_OP_ACK) expect_ack[p]++;
      else if (fault) begin
        expect_abort[p]++;
        expect_fault[p]++;
      end else expect_nack[p]++;
      credits[p]--;
    end
  endtask

  // A refusal or fault without a credit names one of the loaded groups
  task automatic defer(input int p, input int g, input int outcome, input bit fault = 1'b0);
    decision_t decision;
    decision.port       = p;
    decision.outcome    = outcome;
    decision.opcode     = `KAY_OP_CONTRIB;
    decision.credited   = 1'b0;
    decision.group      = group_id[g];
    decision.wire_group = group_id[g];
    decision.chunk      = $urandom;
    decision.rank       = $urandom;
    decision.epoch      = $urandom;
    decision.reduce     = OPERATORS[$urandom_range(3)];
    decision.coll       = group_coll[g];
    decision.fault      = fault;
    decision.mirror     = 1'b0;
    decision.mirror_port = 0;
    decision.moved      = 1'b0;
    dec_q.push_back(decision);
    defers_sent++;
  endtask

  // One decision per cycle
  always @(posedge clk) begin
    if (dec_q.size() != 0 && !hold_requests) begin
      dec_valid      <= 1'b1;
      dec_port       <= dec_q[0].port;
      dec_outcome    <= dec_q[0].outcome;
      dec_opcode     <= dec_q[0].opcode;
      dec_credited   <= dec_q[0].credited;
      dec_group      <= dec_q[0].group;
      dec_wire_group <= dec_q[0].wire_group;
      dec_chunk      <= dec_q[0].chunk;
      dec_rank       <= dec_q[0].rank;
      dec_epoch      <= dec_q[0].epoch;
      dec_reduce     <= dec_q[0].reduce;
      dec_coll       <= dec_q[0].coll;
      dec_fault      <= dec_q[0].fault;
      dec_ack_mirror <= dec_q[0].mirror;
      dec_ack_port   <= dec_q[0].mirror_port;
      dec_ack_moved  <= dec_q[0].moved;
      void'(dec_q.pop_front());
    end else begin
      dec_valid      <= 1'b0;
      dec_ack_mirror <= 1'b0;
      dec_ack_moved  <= 1'b0;
    end
  end

  // An acknowledgement copy is queued on its port when there is room, and
  // is dropped otherwise
  packet_t mirror_q       [PORTS] [$];
  int      expect_mirror  [PORTS];
  int      seen_mirror    [PORTS];
  int      mirror_dropped = 0;
  int      mirror_taken = 0;

  always @(posedge clk) begin
    if (rst_n && dec_valid && dec_ack_mirror) begin
      if (mirror_room[dec_ack_port]) begin
        packet_t packet;
        packet        = '{default: 0};
        packet.opcode = `KAY_OP_ACK;
        packet.group  = dec_wire_group;
        packet.chunk  = dec_chunk;
        packet.rank   = dec_rank;
        packet.epoch  = dec_epoch;
        packet.reduce = dec_reduce;
        packet.coll   = dec_coll;
        mirror_q[dec_ack_port].push_back(packet);
        expect_mirror[dec_ack_port]++;
        mirror_taken++;
      end else begin
        mirror_dropped++;
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && credit_egress[p]) begin
        credits[p]++;
        seen_credit[p]++;
      end
    end
  end

  initial begin : nack_driver
    for (int p = 0; p < PORTS; p++) credits[p] = 8;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (!nack_hold && $urandom_range(99) < nack_rate) begin
        int p;
        int outcome;
        bit [3:0] opcode;
        bit fault;
        bit refusal;
        p      = $urandom_range(PORTS - 1);
        opcode = `KAY_OP_CONTRIB;
        fault  = 1'b0;
        case ($urandom_range(
            6
        ))
          0: outcome = `KAY_RSN_BUSY;
          1: outcome = `KAY_RSN_DRAINING;
          2: outcome = `KAY_RSN_ACCEPTED;
          3: outcome = `KAY_RSN_REACK;
          4: begin
            outcome = fault_reason();
            fault   = 1'b1;
          end
          default: outcome = `KAY_RSN_LATE;
        endcase
        refusal = fault || outcome == `KAY_RSN_BUSY || outcome == `KAY_RSN_DRAINING;
        if (!refusal) begin
          opcode = ($urandom_range(1) == 0) ? `KAY_OP_RESULT : $urandom_range(5);
        end
        if (refusal && (credits[p] == 0 || $urandom_range(99) < defer_pct)) begin
          defer(p, fault ? G_GATHER : $urandom_range(GROUPS_USED - 1), outcome, fault);
        end else if (refusal) begin
          decide(p, outcome, 1'b1, opcode, fault);
        end else begin
          // Other outcomes come with a credit while one is left
          decide(p, outcome, credits[p] > 0 && $urandom_range(1), opcode);
        end
      end
    end
  end

  // ==========================================================================
  // Group busy marks, against the replicator's own
  // ==========================================================================
  // The model applies every refusal and fault without a credit and every
  // serve seen in the replicator, the refusal winning, and must equal the
  // marks in every cycle. A serve owes one all-chunks busy NACK to each member of the group
  // on the port, in ascending rank.

  bit      [PORTS*GROUPS-1:0] model_mark = '0;
  packet_t                    busy_q               [PORTS] [$];
  int                         expect_all_chunks    [PORTS];
  int                         seen_all_chunks      [PORTS];
  int                         serves = 0;
  int                         empty_serves = 0;
  int                         collisions = 0;
  int                         load_clears = 0;
  int                         faults_marked = 0;
  int                         alt_serves = 0;
  bit                         mark_mismatch = 1'b0;

  function automatic int group_index(input int id);
    for (int g = 0; g < GROUPS_USED; g++) begin
      if (group_id[g] == id) return g;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_mark = '0;
    end else begin
      if (u_replicator.busy_marks !== model_mark && !mark_mismatch) begin
        fail("replicator group marks differ from the model");
        mark_mismatch = 1'b1;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (u_replicator.serve_busy[p]) begin
          int id;
          int g;
          int members;
          bit [MM-1:0] ranks_here;
          packet_t packet;
          id = u_replicator.busy_cand_group[p*`KAY_GROUP_W+:`KAY_GROUP_W];
          g  = group_index(id);
          if (!model_mark[p*GROUPS+id] || g < 0) begin
            fail($sformatf("port %0d: group %0d served without a mark", p, id));
          end
          model_mark[p*GROUPS+id] = 1'b0;
          serves++;
          members = 0;
          ranks_here = (g >= 0) ? group_mask[g][p] : '0;
          // A mark on a second port answers the child of its port
          for (int source = 0; source < PORTS && g >= 0; source++) begin
            if (group_alt_en[g][source] && group_alt[g][source] == p) begin
              ranks_here |= group_mask[g][source];
              alt_serves++;
            end
          end
          for (int rank = 0; rank < MM && g >= 0; rank++) begin
            if (!ranks_here[rank]) continue;
            packet        = '{default: 0};
            packet.opcode = `KAY_OP_NACK_BUSY;
            packet.group  = id;
            packet.rank   = rank;
            packet.epoch  = group_epoch[g];
            packet.reduce = group_reduce[g];
            packet.coll   = group_coll[g];
            busy_q[p].push_back(packet);
            expect_all_chunks[p]++;
            members++;
          end
          if (members == 0) empty_serves++;
        end
      end
      if (dec_valid && !dec_credited &&
          (dec_fault || dec_outcome == `KAY_RSN_BUSY || dec_outcome == `KAY_RSN_DRAINING)) begin
        if (dec_fault) faults_marked++;
        if (u_replicator.serve_busy[dec_port] &&
            u_replicator.busy_cand_group[dec_port*`KAY_GROUP_W+:`KAY_GROUP_W] == dec_group) begin
          collisions++;
        end
        model_mark[dec_port*GROUPS+dec_group] = 1'b1;
      end
      // A LOAD clears the group's marks on every port
      if (rep_wr_valid) begin
        for (int p = 0; p < PORTS; p++) begin
          if (model_mark[p*GROUPS+rep_wr_group]) load_clears++;
          model_mark[p*GROUPS+rep_wr_group] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Status requests
  // ==========================================================================
  // Every member of the group that is not a child receives one status packet
  // on its port, in ascending rank. status_pending shows the group from the
  // cycle after the request until its items have left the replicator.

  int status_left[GROUPS];
  int status_sent_total = 0;

  task automatic send_status(input int g, input bit [7:0] flags);
    packet_t packet;
    @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      for (int rank = 0; rank < MM; rank++) begin
        if (!group_mask[g][p][rank] || group_children[g][rank]) continue;
        packet        = '{default: 0};
        packet.opcode = `KAY_OP_STATUS;
        packet.group  = group_id[g];
        packet.rank   = rank;
        packet.flags  = flags;
        packet.epoch  = group_epoch[g];
        packet.reduce = group_reduce[g];
        packet.coll   = group_coll[g];
        status_q[p].push_back(packet);
        expect_status[p]++;
        status_left[group_id[g]]++;
        status_request_cycle[group_id[g]] = cycle;
      end
    end
    status_valid <= 1'b1;
    status_group <= group_id[g];
    status_flags <= flags;
    @(posedge clk);
    status_valid <= 1'b0;
  endtask

  // status_pending follows the packets owed, one cycle after the request
  // and up to two cycles after the last packet left
  int status_request_cycle[GROUPS];
  int status_idle[GROUPS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (status_left[group] != 0 && cycle >= status_request_cycle[group] + 2 &&
            !status_pending[group]) begin
          fail($sformatf("group %0d owes status packets and is not pending", group));
        end
        status_idle[group] = (status_pending[group] && status_left[group] == 0) ?
            status_idle[group] + 1 : 0;
        if (status_idle[group] > 2) begin
          fail($sformatf("group %0d pending with no status packet owed", group));
        end
      end
    end
  end

  // ==========================================================================
  // Stream sinks and packet checks
  // ==========================================================================

  int ready_pct[PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      m_axis_tready[p] <= ($urandom_range(99) < ready_pct[p]);
    end
  end

  bit [     82:0] mon_header       [PORTS];
  bit             mon_inside       [PORTS];
  int             mon_beats        [PORTS];
  bit [      7:0] mon_bytes        [PORTS] [$];
  bit [LANES-1:0] mon_last_keep    [PORTS];
  bit             mon_user         [PORTS];
  int             mon_first_header [PORTS];
  int             mon_first_payload[PORTS];
  int             mon_header_cycle [PORTS];
  int             partial_latency  [PORTS];

  // Completed copies, dropped partial items and partial jobs removed at
  // their start, seen inside each egress port
  int             copy_done_cycle  [PORTS] [SLOTS];
  int             copy_start_cycle [PORTS] [SLOTS];
  int             last_issue_cycle [PORTS];
  int             queue_peak       [PORTS];
  int             drops_seen = 0;
  int             removals_seen = 0;

  for (genvar port = 0; port < PORTS; port++) begin : g_watch
    always @(posedge clk) begin
      if (rst_n) begin
        if (g_port[port].u_egress.done_valid) begin
          copy_done_cycle[port][g_port[port].u_egress.done_slot] = cycle;
        end
        if (g_port[port].u_egress.u_copy.issue_last) last_issue_cycle[port] = cycle;
        if (g_port[port].u_egress.u_copy.load) begin
          copy_start_cycle[port][g_port[port].u_egress.copy_slot] = cycle;
        end
        if (u_replicator.g_port[port].u_port.queue_level > queue_peak[port]) begin
          queue_peak[port] = u_replicator.g_port[port].u_port.queue_level;
        end
        if (work_valid[port] && work_ready[port] && g_port[port].u_egress.drop) drops_seen++;
        if (g_port[port].u_egress.u_sender.skip_job && g_port[port].u_egress.u_sender.partial_drop)
        begin
          removals_seen++;
        end
      end
    end
  end

  // Operator changes between successive packets of a port
  bit [      2:0] last_reduce      [PORTS];
  int             reduce_switches  [PORTS];
  int             reduce_seen      [    8];

  // Copies whose output format field differs from their element format, by
  // opcode and exact flag
  int             out_fmt_apart    [    2] [2];

  // Packets with another collective than 0, by header kind: member result,
  // child result, replay, partial, abort, abort from a fault, busy, draining,
  // all-chunks busy, acknowledgement and status
  localparam int HEADER_KINDS = 11;
  localparam int HK_RESULT = 0;
  localparam int HK_CHILD = 1;
  localparam int HK_REPLAY = 2;
  localparam int HK_PARTIAL = 3;
  localparam int HK_ABORT = 4;
  localparam int HK_FAULT = 5;
  localparam int HK_BUSY = 6;
  localparam int HK_DRAIN = 7;
  localparam int HK_ALL_CHUNKS = 8;
  localparam int HK_ACK = 9;
  localparam int HK_STATUS = 10;

  int coll_kinds[HEADER_KINDS][4];
  int held_seen[PORTS];
  int link_gen_seen[PORTS];

  // The output format field is zero in every packet without a copy. Every
  // packet carries the collective of its group or of the refused packet.
  function automatic void check_reduce(input string where, input bit [2:0] reduce,
                                       input bit [2:0] out_fmt, input bit [1:0] coll,
                                       input packet_t want, input int header_kind);
    coll_kinds[header_kind][coll]++;
    if (coll != want.coll) begin
      fail($sformatf("%s: collective %0d, expected %0d", where, coll, want.coll));
    end
    if (reduce != want.reduce) begin
      fail($sformatf("%s: operator %0d, expected %0d", where, reduce, want.reduce));
    end
    if (out_fmt != want.out_fmt) begin
      fail($sformatf("%s: output format field %0d, expected %0d", where, out_fmt, want.out_fmt));
    end
  endfunction

  function automatic void check_packet(input int p);
    bit [3:0] opcode;
    bit [3:0] fmt;
    bit [7:0] flags;
    bit [15:0] count;
    bit [7:0] epoch;
    bit [2:0] reduce;
    bit [2:0] out_fmt;
    bit [1:0] coll;
    bit held;
    bit [1:0] link_gen;
    packet_t want;
    string where;
    held = mon_header[p][`KAY_HDR_HELD];
    link_gen = mon_header[p][`KAY_HDR_LINK_GEN];
    opcode = mon_header[p][`KAY_HDR_OPCODE];
    coll = mon_header[p][`KAY_HDR_COLL];
    fmt = mon_header[p][`KAY_HDR_FORMAT];
    flags = mon_header[p][`KAY_HDR_FLAGS];
    count = mon_header[p][`KAY_HDR_COUNT];
    epoch = mon_header[p][`KAY_HDR_EPOCH];
    reduce = mon_header[p][`KAY_HDR_REDUCE];
    out_fmt = mon_header[p][`KAY_HDR_OUT_FMT];
    where = $sformatf(
        "port %0d group %0d chunk %04h rank %0d opcode %0d",
        p,
        mon_header[p][`KAY_HDR_GROUP],
        mon_header[p][`KAY_HDR_CHUNK],
        mon_header[p][`KAY_HDR_RANK],
        opcode
    );
    packets_done[p]++;
    reduce_seen[reduce]++;
    if (packets_done[p] > 1 && reduce != last_reduce[p]) reduce_switches[p]++;
    last_reduce[p] = reduce;

    // All-chunks busy NACKs, in serve order and ascending rank
    if (opcode == `KAY_OP_NACK_BUSY && flags[`KAY_FLAG_ALL_CHUNKS]) begin
      seen_all_chunks[p]++;
      if (busy_q[p].size() == 0) begin
        fail({where, ": all-chunks NACK not expected"});
        return;
      end
      want = busy_q[p].pop_front();
      check_reduce(where, reduce, out_fmt, coll, want, HK_ALL_CHUNKS);
      if (mon_header[p][`KAY_HDR_GROUP] != want.group || mon_header[p][`KAY_HDR_RANK] != want.rank)
      begin
        fail($sformatf(
             "%s: expected all-chunks NACK group %0d rank %0d", where, want.group, want.rank));
      end
      if (mon_header[p][`KAY_HDR_CHUNK] != 0 || fmt != 0 || count != 0 ||
          flags != (8'd1 << `KAY_FLAG_ALL_CHUNKS) || mon_beats[p] != 0 || epoch != want.epoch ||
          held || link_gen != 0) begin
        fail({where, ": all-chunks NACK with chunk, format, count, other flags, epoch or payload"});
      end
      return;
    end

    // Bits 82:80 are zero in every reply and copy
    if ((opcode == `KAY_OP_ACK || opcode == `KAY_OP_NACK_BUSY || opcode == `KAY_OP_NACK_DRAIN ||
         opcode == `KAY_OP_STATUS) && (held || link_gen != 0)) begin
      fail({where, ": held flag or link generation in a reply or status packet"});
    end

    // Acknowledgement copies, in the order of their decisions
    if (opcode == `KAY_OP_ACK && mirror_q[p].size() != 0 &&
        mon_header[p][`KAY_HDR_GROUP] == mirror_q[p][0].group &&
        mon_header[p][`KAY_HDR_CHUNK] == mirror_q[p][0].chunk &&
        mon_header[p][`KAY_HDR_RANK] == mirror_q[p][0].rank) begin
      want = mirror_q[p].pop_front();
      seen_mirror[p]++;
      check_reduce(where, reduce, out_fmt, coll, want, HK_ACK);
      if (epoch != want.epoch || fmt != 0 || count != 0 || flags != 0 || mon_beats[p] != 0 ||
          mon_user[p]) begin
        fail({where, ": acknowledgement copy with another epoch, format, count, flags or payload"});
      end
      return;
    end

    // Busy, draining and abort NACKs and acknowledgements, in decision order.
    // An abort NACK is a reply when it matches the head of the reply queue,
    // else it comes from an abort work item.
    if (opcode inside {`KAY_OP_NACK_BUSY, `KAY_OP_NACK_DRAIN, `KAY_OP_ACK} ||
        (opcode == `KAY_OP_NACK_ABORT && nack_q[p].size() != 0 &&
         nack_q[p][0].opcode == `KAY_OP_NACK_ABORT &&
         mon_header[p][`KAY_HDR_GROUP] == nack_q[p][0].group &&
         mon_header[p][`KAY_HDR_CHUNK] == nack_q[p][0].chunk &&
         mon_header[p][`KAY_HDR_RANK] == nack_q[p][0].rank && epoch == nack_q[p][0].epoch &&
         reduce == nack_q[p][0].reduce && coll == nack_q[p][0].coll && !held)) begin
      int header_kind;
      case (opcode)
        `KAY_OP_ACK: begin
          seen_ack[p]++;
          header_kind = HK_ACK;
        end
        `KAY_OP_NACK_ABORT: begin
          seen_abort[p]++;
          seen_fault[p]++;
          header_kind = HK_FAULT;
        end
        `KAY_OP_NACK_DRAIN: begin
          seen_nack[p]++;
          header_kind = HK_DRAIN;
        end
        default: begin
          seen_nack[p]++;
          header_kind = HK_BUSY;
        end
      endcase
      if (nack_q[p].size() == 0) begin
        fail({where, ": reply not expected"});
        return;
      end
      want = nack_q[p].pop_front();
      check_reduce(where, reduce, out_fmt, coll, want, header_kind);
      if (opcode != want.opcode || mon_header[p][`KAY_HDR_GROUP] != want.group
          || mon_header[p][`KAY_HDR_CHUNK] != want.chunk
          || mon_header[p][`KAY_HDR_RANK] != want.rank || epoch != want.epoch) begin
        fail($sformatf(
             "%s epoch %0d: expected reply opcode %0d group %0d chunk %04h rank %0d epoch %0d",
             where,
             epoch,
             want.opcode,
             want.group,
             want.chunk,
             want.rank,
             want.epoch
             ));
      end
      if (fmt != 0 || count != 0 || flags != 0 || mon_beats[p] != 0 || mon_user[p]) begin
        fail({where, ": reply with format, count, flags, tuser or payload"});
      end
      return;
    end

    // Status packets, ascending rank within each group
    if (opcode == `KAY_OP_STATUS) begin
      int index;
      seen_status[p]++;
      index = -1;
      for (int i = 0; i < status_q[p].size(); i++) begin
        if (status_q[p][i].group == mon_header[p][`KAY_HDR_GROUP]) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        fail({where, ": status packet not expected"});
        return;
      end
      want = status_q[p][index];
      status_q[p].delete(index);
      check_reduce(where, reduce, out_fmt, coll, want, HK_STATUS);
      status_left[want.group]--;
      status_sent_total++;
      if (mon_header[p][`KAY_HDR_RANK] != want.rank || flags != want.flags || epoch != want.epoch)
      begin
        fail($sformatf(
             "%s flags %02h epoch %0d: expected rank %0d flags %02h epoch %0d",
             where,
             flags,
             epoch,
             want.rank,
             want.flags,
             want.epoch
             ));
      end
      if (mon_header[p][`KAY_HDR_CHUNK] != 0 || fmt != 0 || count != 0 || mon_beats[p] != 0 ||
          mon_user[p]) begin
        fail({where, ": status packet with chunk, format, count, tuser or payload"});
      end
      return;
    end

    // Partials to the parent, in work order, each header after its whole copy
    if (opcode == `KAY_OP_CONTRIB) begin
      seen_partial[p]++;
      if (partial_q[p].size() == 0) begin
        fail({where, ": partial not expected"});
        return;
      end
      want = partial_q[p].pop_front();
      partial_latency[p] = mon_header_cycle[p] - want.issued;
    end else if (opcode == `KAY_OP_RESULT && is_child(
            mon_header[p][`KAY_HDR_GROUP], mon_header[p][`KAY_HDR_RANK]
        )) begin
      // Results and replays to children, in work order and ascending rank
      if (child_q[p].size() == 0) begin
        fail({where, ": result to a child not expected"});
        return;
      end
      want = child_q[p].pop_front();
      if (want.replay) seen_replay[p]++;
      else seen_result[p]++;
    end else begin
      // Member results and abort NACKs, in work order and ascending rank
      if (expect_q[p].size() == 0) begin
        fail({where, ": packet not expected"});
        return;
      end
      want = expect_q[p].pop_front();
      if (opcode == `KAY_OP_RESULT) seen_result[p]++;
    end
    check_reduce(where, reduce, out_fmt, coll, want,
                 (opcode == `KAY_OP_CONTRIB) ? HK_PARTIAL : (opcode == `KAY_OP_NACK_ABORT) ?
                 HK_ABORT : want.replay ? HK_REPLAY : want.child ? HK_CHILD : HK_RESULT);
    if (opcode != want.opcode || mon_header[p][`KAY_HDR_GROUP] != want.group
        || mon_header[p][`KAY_HDR_CHUNK] != want.chunk
        || mon_header[p][`KAY_HDR_RANK] != want.rank || epoch != want.epoch) begin
      fail($sformatf(
           "%s epoch %0d: expected opcode %0d group %0d chunk %04h rank %0d epoch %0d",
           where,
           epoch,
           want.opcode,
           want.group,
           want.chunk,
           want.rank,
           want.epoch
           ));
      return;
    end
    if (held != want.held || link_gen != want.link_gen) begin
      fail($sformatf(
           "%s: held %0d link generation %0d, expected %0d and %0d",
           where,
           held,
           link_gen,
           want.held,
           want.link_gen
           ));
      return;
    end
    if (opcode == `KAY_OP_NACK_ABORT && held) held_seen[p]++;
    if (opcode == `KAY_OP_CONTRIB && link_gen != 0) link_gen_seen[p]++;

    if (opcode == `KAY_OP_NACK_ABORT) begin
      seen_abort[p]++;
      if (fmt != 0 || count != 0 || flags != 0 || mon_beats[p] != 0) begin
        fail({where, ": abort NACK with format, count, flags or payload"});
      end
      return;
    end

    if (opcode == `KAY_OP_RESULT && flags[`KAY_FLAG_ECC_ERROR]) seen_flagged[p]++;
    if (out_fmt != fmt) out_fmt_apart[opcode==`KAY_OP_RESULT][reduce[`KAY_REDUCE_EXACT_BIT]]++;
    if (fmt != want.fmt || count != want.count) begin
      fail($sformatf(
           "%s: format %0d count %0d, expected %0d and %0d", where, fmt, count, want.fmt, want.count
           ));
      return;
    end

    // Flags other than the copy's error are fixed. A copy's error shows as
    // follows. To a member: tuser on the last beat, and the flag unless the
    // header of the copy's first packet left before the error was found. To
    // a child: the flag without tuser, or for the copy's first packet tuser
    // without the flag, unless the request already carried the flag, in which
    // case every packet has the flag and no tuser. To the parent: tuser, and
    // no flag.
    begin
      bit [7:0] fixed;
      bit flag;
      fixed = flags;
      fixed[`KAY_FLAG_ECC_ERROR] = want.flags[`KAY_FLAG_ECC_ERROR];
      flag = flags[`KAY_FLAG_ECC_ERROR];
      if (fixed != want.flags) begin
        fail($sformatf("%s: flags %02h, expected %02h besides ecc_error", where, flags, want.flags
             ));
      end
      if (!want.ecc) begin
        if (flag != want.flags[`KAY_FLAG_ECC_ERROR] || mon_user[p]) begin
          fail($sformatf("%s: ecc flag %0d tuser %0d without a copy error", where, flag, mon_user[p]
               ));
        end
      end else if (opcode == `KAY_OP_CONTRIB) begin
        if (flag || !mon_user[p]) begin
          fail($sformatf("%s: partial with ecc flag %0d tuser %0d", where, flag, mon_user[p]));
        end
      end else if (want.child) begin
        if (want.flags[`KAY_FLAG_ECC_ERROR] ? !flag || mon_user[p] :
            want.first ? !(flag || mon_user[p]) || (mon_user[p] && flag) : !flag || mon_user[p]) begin
          fail($sformatf(
               "%s: child result with ecc flag %0d tuser %0d, first %0d",
               where,
               flag,
               mon_user[p],
               want.first
               ));
        end
      end else begin
        if (!mon_user[p] || (!flag && !want.first)) begin
          fail($sformatf(
               "%s: member result with ecc flag %0d tuser %0d, first %0d",
               where,
               flag,
               mon_user[p],
               want.first
               ));
        end
      end
    end

    // Payload beats, last keep and elements
    begin
      int bytes;
      int beats;
      int last_bytes;
      bit [LANES-1:0] keep;
      bytes      = element_bytes(want.fmt);
      beats      = (want.count * bytes + LANES - 1) / LANES;
      last_bytes = want.count * bytes - (beats - 1) * LANES;
      keep       = '0;
      for (int i = 0; i < last_bytes; i++) keep[i] = 1'b1;
      if (mon_beats[p] != beats) begin
        fail($sformatf("%s: %0d payload beats, expected %0d", where, mon_beats[p], beats));
        return;
      end
      if (mon_last_keep[p] != keep) begin
        fail($sformatf("%s: last tkeep %h, expected %h", where, mon_last_keep[p], keep));
      end
      for (int element = 0; element < want.count; element++) begin
        bit [31:0] got;
        bit [31:0] code;
        if (element == want.skip) continue;
        got = '0;
        for (int b = 0; b < bytes; b++) got[8*b+:8] = mon_bytes[p][element*bytes+b];
        code = want.wide ? all_wide[ds_base[want.ds]+element] : all_codes[ds_base[want.ds]+element];
        if (got != code) begin
          fail($sformatf(
               "%s: element %0d is %h, expected %h (fp32 %h, format %0d scale %0d)",
               where,
               element,
               got,
               code,
               all_values[ds_base[want.ds]+element],
               want.fmt,
               want.wide ? 0 : ds_scale[want.ds]
               ));
          return;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (m_axis_tvalid[p] && m_axis_tready[p]) begin
          bit [DATA_W-1:0] data;
          bit [ LANES-1:0] keep;
          data = m_axis_tdata[p*DATA_W+:DATA_W];
          keep = m_axis_tkeep[p*LANES+:LANES];
          if (!mon_inside[p]) begin
            // Header beat
            if (mon_first_header[p] < 0) mon_first_header[p] = cycle;
            mon_header_cycle[p] = cycle;
            // A partial's header leaves after its whole copy
            if (data[`KAY_HDR_OPCODE] == `KAY_OP_CONTRIB && partial_q[p].size() != 0 &&
                (copy_done_cycle[p][partial_q[p][0].slot] < partial_q[p][0].issued ||
                 copy_done_cycle[p][partial_q[p][0].slot] >= cycle)) begin
              fail($sformatf("port %0d: partial header before its copy was complete", p));
            end
            if (keep != '1) fail($sformatf("port %0d: header tkeep %h", p, keep));
            if (data[DATA_W-1:83] != '0) fail($sformatf("port %0d: header upper bits set", p));
            mon_header[p] = data[82:0];
            mon_beats[p]  = 0;
            mon_user[p]   = 1'b0;
            mon_bytes[p].delete();
            if (m_axis_tuser[p]) fail($sformatf("port %0d: tuser on a header beat", p));
            mon_inside[p] = !m_axis_tlast[p];
          end else begin
            if (mon_first_payload[p] < 0) mon_first_payload[p] = cycle;
            mon_beats[p]++;
            for (int b = 0; b < LANES; b++) mon_bytes[p].push_back(data[8*b+:8]);
            if (!m_axis_tlast[p] && keep != '1)
              fail($sformatf("port %0d: partial tkeep mid-packet", p));
            if (!m_axis_tlast[p] && m_axis_tuser[p])
              fail($sformatf("port %0d: tuser mid-packet", p));
            mon_last_keep[p] = keep;
            mon_user[p]      = m_axis_tuser[p];
            mon_inside[p]    = !m_axis_tlast[p];
          end
          if (m_axis_tlast[p]) check_packet(p);
        end
      end
    end
  end

  // ==========================================================================
  // Events, copies and frees
  // ==========================================================================

  // partial_owed of a slot is set from the cycle after the stage of a
  // request that passed a voided partial until that partial's last copy is
  // taken. Checked before the copies and reports of the same cycle.
  function automatic void check_owed();
    for (int s = 0; s < SLOTS; s++) begin
      bit owed;
      bit later;
      owed  = 1'b0;
      later = 1'b0;
      for (int i = slot_requests[s].size() - 1; i >= 0; i--) begin
        if ((later || slot_requests[s][i].passed) && slot_requests[s][i].ports != '0) owed = 1'b1;
        if (slot_requests[s][i].stage >= 0 && slot_requests[s][i].stage <= cycle - 1) later = 1'b1;
      end
      if (partial_owed[s] != owed) begin
        fail($sformatf("slot %0d: partial_owed %0d, expected %0d", s, partial_owed[s], owed));
      end
      if (owed) owed_cycles++;
      if (!partial_void[s]) void_cycle[s] = -1;
      else if (void_cycle[s] < 0) void_cycle[s] = cycle;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) void_cycle[s] = -1;
    end else begin
      check_owed();
      for (int p = 0; p < PORTS; p++) begin
        if (ev_result_sent[p] + ev_abort_sent[p] + ev_nack_sent[p] + ev_partial_sent[p] +
            ev_ack_sent[p] + ev_status_sent[p] + ev_replay_sent[p] > 1) begin
          fail($sformatf("port %0d: two send events in one cycle", p));
        end
        if (ev_ecc_flagged[p] && !ev_result_sent[p] && !ev_replay_sent[p])
          fail($sformatf("port %0d: ecc event alone", p));
        if (ecc_corr[p]) seen_corr[p]++;
        if (ecc_uncorr[p]) seen_uncorr[p]++;
        if (copy_taken_valid[p]) begin
          int s;
          int owner;
          bit want_ecc;
          seen_copies[p]++;
          s = copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W];
          owner = -1;
          if (s < SLOTS) begin
            for (int i = 0; i < slot_requests[s].size(); i++) begin
              if (owner < 0 && slot_requests[s][i].ports[p]) owner = i;
            end
          end
          if (s >= SLOTS || !slot_busy[s] || owner < 0) begin
            fail($sformatf("port %0d: copy taken for slot %0d that owes none", p, s));
          end else begin
            // A partial's copy completes in the cycle before its report, and
            // its error is left out when partial_void of its slot was set in
            // an earlier cycle. A dropped item has no copy and no error.
            want_ecc = slot_requests[s][owner].ecc;
            if (slot_requests[s][owner].partial && void_cycle[s] >= 0 &&
                void_cycle[s] < cycle - 1) begin
              if (want_ecc) void_clean_copies++;
              want_ecc = 1'b0;
            end
            if (copy_taken_ecc[p] != want_ecc) begin
              fail($sformatf(
                   "port %0d: copy of slot %0d taken with ecc %0d, expected %0d",
                   p,
                   s,
                   copy_taken_ecc[p],
                   want_ecc
                   ));
            end
            slot_requests[s][owner].ports[p] = 1'b0;
            slot_requests[s][owner].taken_ecc |= copy_taken_ecc[p];
            if (slot_requests[s][owner].passed && slot_requests[s][owner].ports == '0) begin
              slot_requests[s].delete(owner);
              release_slot(s);
            end
          end
        end
      end

      // A report granted in cycle t covers the slot's last request staged
      // before t, with its own ports, error and sequence bit. Earlier
      // requests of the slot are voided partials, which keep the copies
      // they still owe and are not reported.
      if (copied_valid) begin
        int s;
        int last;
        s = copied_slot;
        last = -1;
        if (s < SLOTS) begin
          for (int i = 0; i < slot_requests[s].size(); i++) begin
            if (!slot_requests[s][i].passed && slot_requests[s][i].stage >= 0 &&
                slot_requests[s][i].stage <= cycle - 2) begin
              last = i;
            end
          end
        end
        if (s >= SLOTS || !slot_busy[s] || last < 0) begin
          fail($sformatf("copied report for slot %0d not in use", s));
        end else begin
          if (slot_requests[s][last].ports != '0) begin
            fail($sformatf("slot %0d reported copied before ports %b took their copy", s,
                           slot_requests[s][last].ports));
          end
          if (copied_ecc != slot_requests[s][last].taken_ecc) begin
            fail($sformatf("slot %0d reported copied with ecc %0d, expected %0d", s, copied_ecc,
                           slot_requests[s][last].taken_ecc));
          end
          if (copied_seq != slot_requests[s][last].seq) begin
            fail($sformatf("slot %0d reported with sequence bit %0d, expected %0d", s, copied_seq,
                           slot_requests[s][last].seq));
          end
          if (last + 1 < slot_requests[s].size()) begin
            earlier_reports++;
            if (slot_requests[s][last+1].stage == cycle) report_before_stage++;
            if (slot_requests[s][last+1].stage == cycle - 1) report_at_stage++;
          end
          if (copied_ecc) copied_ecc_seen++;
          if (copied_ecc && slot_requests[s][last].partial) partial_error_reports++;
          for (int i = last; i >= 0; i--) begin
            if (slot_requests[s][i].passed) continue;
            if (i < last && !slot_requests[s][i].partial) begin
              fail($sformatf("slot %0d: a request of another kind than a partial was passed", s));
            end
            frees_seen++;
            if (i < last && slot_requests[s][i].ports != '0) begin
              slot_requests[s][i].passed = 1'b1;
              passed_reports++;
            end else begin
              slot_requests[s].delete(i);
            end
          end
          release_slot(s);
        end
      end
    end
  end

  // A slot is free once every request is reported and every copy of a
  // passed partial is taken, unless it is kept for a later request
  function automatic void release_slot(input int s);
    if (slot_busy[s] && slot_requests[s].size() == 0 && !slot_kept[s]) begin
      slot_busy[s] = 1'b0;
      slots_in_use--;
    end
  endfunction

  int ev_result_count [PORTS];
  int ev_abort_count  [PORTS];
  int ev_nack_count   [PORTS];
  int ev_ecc_count    [PORTS];
  int ev_partial_count[PORTS];
  int ev_ack_count    [PORTS];
  int ev_status_count [PORTS];
  int ev_replay_count [PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) continue;
      ev_partial_count[p] += ev_partial_sent[p];
      ev_ack_count[p] += ev_ack_sent[p];
      ev_status_count[p] += ev_status_sent[p];
      ev_replay_count[p] += ev_replay_sent[p];
      ev_result_count[p] += ev_result_sent[p];
      ev_abort_count[p] += ev_abort_sent[p];
      ev_nack_count[p] += ev_nack_sent[p];
      ev_ecc_count[p] += ev_ecc_flagged[p];
    end
  end


  // ==========================================================================
  // Line-rate run
  // ==========================================================================

  bit line_run = 1'b0;
  int line_bubbles[PORTS];
  int line_target[PORTS];
  int line_start[PORTS];

  always @(posedge clk) begin
    if (line_run) begin
      for (int p = 0; p < PORTS; p++) begin
        int done;
        done = packets_done[p] - line_start[p];
        if (done >= 1 && done < line_target[p] && !m_axis_tvalid[p]) line_bubbles[p]++;
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  function automatic bit traffic_left();
    for (int p = 0; p < PORTS; p++) begin
      if (expect_q[p].size() != 0 || nack_q[p].size() != 0 || busy_q[p].size() != 0 ||
          child_q[p].size() != 0 || partial_q[p].size() != 0 || status_q[p].size() != 0 ||
          mirror_q[p].size() != 0 || mon_inside[p])
        return 1'b1;
    end
    return slots_in_use != 0 || model_mark != '0 || dec_q.size() != 0;
  endfunction

  task automatic drain(input string step);
    int waited;
    waited = 0;
    while (traffic_left() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (traffic_left()) begin
      for (int p = 0; p < PORTS; p++) begin
        if (expect_q[p].size() != 0 || nack_q[p].size() != 0 || busy_q[p].size() != 0 ||
            child_q[p].size() != 0 || partial_q[p].size() != 0 || status_q[p].size() != 0) begin
          fail($sformatf(
               "%s: port %0d still owes %0d+%0d+%0d packets, %0d replies, %0d all-chunks, %0d status",
               step,
               p,
               expect_q[p].size(),
               child_q[p].size(),
               partial_q[p].size(),
               nack_q[p].size(),
               busy_q[p].size(),
               status_q[p].size()
               ));
        end
      end
      if (model_mark != '0) fail($sformatf("%s: group marks never served", step));
      fail($sformatf("%s: %0d slots never freed", step, slots_in_use));
    end
  endtask

  task automatic set_ready(input int pct);
    for (int p = 0; p < PORTS; p++) ready_pct[p] = pct;
  endtask

  // Packet, event, copy and credit totals against the model
  task automatic check_totals(input string step);
    for (int p = 0; p < PORTS; p++) begin
      if (seen_result[p] != expect_result[p] || ev_result_count[p] != expect_result[p]) begin
        fail($sformatf(
             "%s: port %0d: %0d results seen, %0d events, %0d expected",
             step,
             p,
             seen_result[p],
             ev_result_count[p],
             expect_result[p]
             ));
      end
      if (seen_abort[p] != expect_abort[p] || ev_abort_count[p] != expect_abort[p]) begin
        fail($sformatf(
             "%s: port %0d: %0d abort NACKs seen, %0d events, %0d expected",
             step,
             p,
             seen_abort[p],
             ev_abort_count[p],
             expect_abort[p]
             ));
      end
      if (seen_fault[p] != expect_fault[p]) begin
        fail($sformatf(
             "%s: port %0d: %0d abort NACKs for faults seen, %0d expected",
             step,
             p,
             seen_fault[p],
             expect_fault[p]
             ));
      end
      if (seen_nack[p] != expect_nack[p] || seen_all_chunks[p] != expect_all_chunks[p]
          || ev_nack_count[p] != expect_nack[p] + expect_all_chunks[p]
          || seen_credit[p] != expect_nack[p] + expect_ack[p] + expect_fault[p]) begin
        fail($sformatf(
             "%s: port %0d: %0d+%0d NACKs seen, %0d events, %0d credits, %0d+%0d expected",
             step,
             p,
             seen_nack[p],
             seen_all_chunks[p],
             ev_nack_count[p],
             seen_credit[p],
             expect_nack[p],
             expect_all_chunks[p]
             ));
      end
      if (seen_ack[p] != expect_ack[p] || ev_ack_count[p] != expect_ack[p] + expect_mirror[p] ||
          seen_mirror[p] != expect_mirror[p] ||
          seen_replay[p] != expect_replay[p] || ev_replay_count[p] != expect_replay[p] ||
          seen_partial[p] != expect_partial[p] || ev_partial_count[p] != expect_partial[p] ||
          seen_status[p] != expect_status[p] || ev_status_count[p] != expect_status[p]) begin
        fail($sformatf(
             {
               "%s: port %0d: seen, events and expected: acknowledgements %0d %0d %0d, ",
               "replays %0d %0d %0d, partials %0d %0d %0d, status %0d %0d %0d"
             },
             step,
             p,
             seen_ack[p],
             ev_ack_count[p],
             expect_ack[p],
             seen_replay[p],
             ev_replay_count[p],
             expect_replay[p],
             seen_partial[p],
             ev_partial_count[p],
             expect_partial[p],
             seen_status[p],
             ev_status_count[p],
             expect_status[p]
             ));
      end
      if (seen_copies[p] != expect_copies[p]) begin
        fail($sformatf(
             "%s: port %0d: %0d copies reported, %0d expected",
             step,
             p,
             seen_copies[p],
             expect_copies[p]
             ));
      end
      // The first packet of a copy with an error may leave without the flag
      if (ev_ecc_count[p] != seen_flagged[p] || seen_flagged[p] > expect_flagged[p] ||
          seen_flagged[p] < expect_flagged[p] - flag_optional[p]) begin
        fail($sformatf(
             "%s: port %0d: %0d flagged results seen, %0d events, %0d to %0d expected",
             step,
             p,
             seen_flagged[p],
             ev_ecc_count[p],
             expect_flagged[p] - flag_optional[p],
             expect_flagged[p]
             ));
      end
      if (seen_corr[p] != expect_corr[p] || seen_uncorr[p] != expect_uncorr[p]) begin
        fail($sformatf(
             "%s: port %0d: ecc pulses %0d corrected %0d uncorrectable, expected %0d and %0d",
             step,
             p,
             seen_corr[p],
             seen_uncorr[p],
             expect_corr[p],
             expect_uncorr[p]
             ));
      end
    end
    if (frees_seen != reps_sent) begin
      fail($sformatf("%s: %0d copied reports for %0d requests", step, frees_seen, reps_sent));
    end
  endtask

  // Everything in flight is lost in a reset
  task automatic clear_model();
    for (int p = 0; p < PORTS; p++) begin
      expect_q[p].delete();
      child_q[p].delete();
      partial_q[p].delete();
      status_q[p].delete();
      nack_q[p].delete();
      busy_q[p].delete();
      mirror_q[p].delete();
      expect_mirror[p]     = 0;
      seen_mirror[p]       = 0;
      mon_inside[p]        = 1'b0;
      credits[p]           = 8;
      expect_result[p]     = 0;
      expect_replay[p]     = 0;
      expect_partial[p]    = 0;
      expect_status[p]     = 0;
      expect_ack[p]        = 0;
      expect_abort[p]      = 0;
      expect_fault[p]      = 0;
      expect_nack[p]       = 0;
      expect_flagged[p]    = 0;
      flag_optional[p]     = 0;
      expect_corr[p]       = 0;
      expect_uncorr[p]     = 0;
      expect_copies[p]     = 0;
      expect_all_chunks[p] = 0;
      seen_result[p]       = 0;
      seen_replay[p]       = 0;
      seen_partial[p]      = 0;
      seen_status[p]       = 0;
      seen_ack[p]          = 0;
      seen_abort[p]        = 0;
      seen_fault[p]        = 0;
      seen_nack[p]         = 0;
      seen_flagged[p]      = 0;
      seen_corr[p]         = 0;
      seen_uncorr[p]       = 0;
      seen_credit[p]       = 0;
      seen_copies[p]       = 0;
      seen_all_chunks[p]   = 0;
      ev_result_count[p]   = 0;
      ev_abort_count[p]    = 0;
      ev_nack_count[p]     = 0;
      ev_ecc_count[p]      = 0;
      ev_partial_count[p]  = 0;
      ev_ack_count[p]      = 0;
      ev_status_count[p]   = 0;
      ev_replay_count[p]   = 0;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot] = 1'b0;
      slot_kept[slot] = 1'b0;
      slot_requests[slot].delete();
    end
    partial_void = '0;
    for (int group = 0; group < GROUPS; group++) status_left[group] = 0;
    slots_in_use = 0;
    frees_seen   = 0;
    reps_sent    = 0;
    rep_q.delete();
    dec_q.delete();
  endtask

  int line_first_ds[$];

  // A random rank of the group on the port
  function automatic int rank_on(input int g, input int p);
    int ranks[$];
    int pick;
    for (int rank = 0; rank < MM; rank++) begin
      if (group_mask[g][p][rank]) ranks.push_back(rank);
    end
    pick = $urandom_range(ranks.size() - 1);
    return (ranks.size() == 0) ? -1 : ranks[pick];
  endfunction

  // One request with the given owner, and the packets per port against the
  // owner rule: the owner's port alone, or every member on every port
  task automatic send_owned(input int kind, input int g, input int owner, input bit owner_only);
    int sent_before[PORTS];
    string step;
    step = $sformatf("kind %0d group %0d owner %0d", kind, group_id[g], owner);
    for (int p = 0; p < PORTS; p++) sent_before[p] = packets_done[p];
    send_chunk(kind, g, $urandom_range(ds_count.size() - 1), ERR_NONE, '1, 1'b0, owner);
    drain(step);
    for (int p = 0; p < PORTS; p++) begin
      int want;
      want = owner_only ? int'(port_of(g, owner) == p) : $countones(group_mask[g][p]);
      if (packets_done[p] - sent_before[p] != want) begin
        fail($sformatf(
             "%s: port %0d sent %0d packets, expected %0d",
             step,
             p,
             packets_done[p] - sent_before[p],
             want
             ));
      end
    end
  endtask

  // No request waiting or in the replicator's request stage
  task automatic settle();
    while (rep_q.size() != 0 || rep_valid) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // A port-bit write in the very cycle that the replicator takes a request
  // of the group, which the request must already follow
  int forward_hits = 0;

  always @(posedge clk) begin
    if (rst_n && rep_valid && rep_ready && pbit_wr_valid && pbit_wr_group == rep_group) begin
      forward_hits++;
    end
  end

  task automatic send_with_bits(input int kind, input int g, input bit [PORTS-1:0] bits);
    settle();
    hold_requests = 1'b1;
    group_bits[g] = bits;
    send_chunk(kind, g, $urandom_range(ds_count.size() - 1), ERR_NONE, '1, 1'b0, -1, 1'b0, '0,
               group_children[g]);
    @(negedge clk);
    hold_requests = 1'b0;
    @(posedge clk);
    pbit_wr_valid <= 1'b1;
    pbit_wr_group <= group_id[g];
    pbit_wr_bits  <= bits;
    @(posedge clk);
    pbit_wr_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Voided partials
  // ==========================================================================

  // partial_void of a slot rises at the next edge, as after an accepted
  // result of the parent
  task automatic void_slot(input int slot);
    @(posedge clk);
    partial_void[slot] <= 1'b1;
  endtask

  // Every port but the held one sends what it owes
  task automatic wait_open_ports(input int held, input string step);
    bit done;
    done = 1'b0;
    for (int waited = 0; waited < DRAIN_LIMIT && !done; waited++) begin
      @(posedge clk);
      done = rep_q.size() == 0 && !rep_valid;
      for (int p = 0; p < PORTS; p++) begin
        if (p != held && (expect_q[p].size() != 0 || child_q[p].size() != 0 || mon_inside[p])) begin
          done = 1'b0;
        end
      end
    end
    if (!done) fail($sformatf("%s: packets of open ports held back behind port %0d", step, held));
  endtask

  // Every request of the slot reported, a passed partial aside
  function automatic bit reported(input int s);
    foreach (slot_requests[s][i]) begin
      if (!slot_requests[s][i].passed) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The request after a voided partial at a held port is reported once its
  // own copies are taken, while the partial still owes its copy
  task automatic expect_passed(input int s, input int held, input string step);
    for (int waited = 0; waited < 20 && !reported(s); waited++) @(posedge clk);
    if (!reported(s)) fail($sformatf("%s: report of slot %0d held behind port %0d", step, s, held));
    if (!partial_owed[s]) begin
      fail($sformatf("%s: slot %0d owes no copy while port %0d is held", step, s, held));
    end
  endtask

  // Partials of group g on the uplink named, to a held port, the last one
  // voided while six others ahead of it fill the egress queues, so that its
  // item is dropped at intake once the port opens. Its result passes it,
  // leaves on the open ports and is reported first.
  task automatic drop_behind_held(input int g, input bit link, input string step);
    int port;
    int voided;
    int drops_before;
    int removals_before;
    port = (link && group_parent2_en[g]) ? group_parent2[g] : group_parent[g];
    ready_pct[port] = 0;
    repeat (4) @(posedge clk);
    drops_before    = drops_seen;
    removals_before = removals_seen;
    for (int n = 0; n < 6; n++) begin
      send_chunk(`KAY_WORK_PARTIAL, g, n % 4, ERR_NONE, '1, 1'b0, -1, link, 2'(n));
    end
    send_chunk(`KAY_WORK_PARTIAL, g, 1, ERR_NONE, '1, 1'b0, -1, link, 2'd3, '0, -1, 1'b1);
    voided = last_slot;
    repeat (20) @(posedge clk);
    void_slot(voided);
    repeat (2) @(posedge clk);
    send_chunk(`KAY_WORK_RESULT, g, 2, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, voided);
    wait_open_ports(port, step);
    expect_passed(voided, port, step);
    ready_pct[port] = 100;
    drain(step);
    if (drops_seen != drops_before + 1 || removals_seen != removals_before) begin
      fail($sformatf("%s: %0d items dropped and %0d jobs removed, expected 1 and 0", step,
                     drops_seen - drops_before, removals_seen - removals_before));
    end
  endtask

  function automatic bit [MM-1:0] random_ranks();
    bit [63:0] wide;
    wide = {$urandom, $urandom};
    return wide[MM-1:0];
  endfunction

  initial begin : main
    string path;
    int start_cycle;

    if (!$value$plusargs("chunks=%s", path)) begin
      $display("TEST FAILED: no +chunks=FILE");
      $finish;
    end
    load_chunks(path);
    $display("%0d chunks loaded, PORTS=%0d LANES=%0d SLOTS=%0d MAX_MEMBERS=%0d", ds_count.size(),
             PORTS, LANES, SLOTS, MAX_MEMBERS);
    make_groups();
    for (int p = 0; p < PORTS; p++) begin
      mon_first_header[p]  = -1;
      mon_first_payload[p] = -1;
    end
    set_ready(100);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_groups();
    repeat (4) @(posedge clk);

    // Latency of a lone chunk
    begin
      send_chunk(`KAY_WORK_RESULT, G_ALL, 0, ERR_NONE);
      drain("latency");
      start_cycle = rep_cycle;
      for (int p = 0; p < PORTS; p++) begin
        if (group_mask[G_ALL][p] == '0) continue;
        $display(
            "port %0d: first header %0d cycles, first payload beat %0d cycles after the request",
            p, mon_first_header[p] - start_cycle, mon_first_payload[p] - start_cycle);
        if (mon_first_header[p] - start_cycle > HEADER_LATENCY_LIMIT) begin
          fail($sformatf(
               "port %0d: first header after %0d cycles, limit %0d",
               p,
               mon_first_header[p] - start_cycle,
               HEADER_LATENCY_LIMIT
               ));
        end
      end
    end

    // Line rate: one member per port, full E4M3 chunks, stream always ready
    begin
      int line_cycles;
      for (int p = 0; p < PORTS; p++) begin
        line_start[p]   = packets_done[p];
        line_target[p]  = LINE_RATE_CHUNKS;
        line_bubbles[p] = 0;
      end
      start_cycle = cycle;
      line_run = 1'b1;
      for (int chunk = 0; chunk < LINE_RATE_CHUNKS; chunk++) begin
        send_chunk(`KAY_WORK_RESULT, G_LINE, chunk % 4, ERR_NONE);
      end
      drain("line rate");
      line_run = 1'b0;
      line_cycles = cycle - start_cycle;
      for (int p = 0; p < PORTS; p++) begin
        if (`KAY_ROWS_MAX % PORTS == 0 && line_bubbles[p] != 0) begin
          fail($sformatf(
               "port %0d: %0d idle cycles between back-to-back packets", p, line_bubbles[p]));
        end
      end
      $display("line rate: %0d packets of %0d beats per port in %0d cycles, idle cycles %0d",
               LINE_RATE_CHUNKS, `KAY_ROWS_MAX + 1, line_cycles, line_bubbles[0]);
    end

    // Random traffic with backpressure, NACKs, aborts and ECC errors
    begin
      nack_rate = 6;
      defer_pct = 20;
      for (int p = 0; p < PORTS; p++) ready_pct[p] = 40 + $urandom_range(60);
      for (int chunk = 0; chunk < RANDOM_CHUNKS; chunk++) begin
        bit passed_ecc;
        int g;
        int ds;
        int err_mode;
        int kind;
        g    = $urandom_range(GROUPS_USED - 1);
        ds   = $urandom_range(ds_count.size() - 1);
        kind = ($urandom_range(9) == 0) ? `KAY_WORK_ABORT : `KAY_WORK_RESULT;
        if (g == G_LEAF && $urandom_range(1)) kind = `KAY_WORK_PARTIAL;
        if (g == G_TREE && $urandom_range(2) == 0) kind = `KAY_WORK_REPLAY;
        case ($urandom_range(
            9
        ))
          0: err_mode = ERR_SINGLE;
          1: err_mode = ERR_DOUBLE;
          2: err_mode = ERR_BOTH;
          default: err_mode = ERR_NONE;
        endcase
        passed_ecc = (g == G_TREE || g == G_LEAF) && $urandom_range(7) == 0;
        send_chunk(kind, g, ds, err_mode, $urandom, passed_ecc);
        if ($urandom_range(3) == 0) repeat ($urandom_range(40)) @(posedge clk);
      end
      drain("random");
      nack_rate = 0;
      defer_pct = 0;
    end

    // Port 0 held: its NACKs wait, other ports keep going
    begin
      int held;
      bit others_done;
      set_ready(100);
      ready_pct[0] = 0;
      repeat (4) @(posedge clk);
      nack_hold = 1'b1;
      held = packets_done[0];
      for (int n = 0; n < 8; n++) begin
        decide(0, (n % 3 == 0) ? `KAY_RSN_DRAINING : `KAY_RSN_BUSY);
      end

      send_chunk(`KAY_WORK_RESULT, G_PORT0, 5, ERR_NONE);
      send_chunk(`KAY_WORK_ABORT, G_PORT0, 6, ERR_NONE);

      // With the credits out, refusals mark their groups, once each however
      // often they are refused. G_NOT0 has no member on port 0. Marks set
      // again after their serve fill the port's queues with group busy items,
      // which must leave room for the completions of the other ports.
      for (int n = 0; n < 3; n++) defer(0, G_PORT0, `KAY_RSN_BUSY);
      defer(0, G_ALL, `KAY_RSN_DRAINING);
      defer(0, G_NOT0, `KAY_RSN_BUSY);
      defer(0, G_RAND1, `KAY_RSN_BUSY);
      defer(0, G_PORT0, `KAY_RSN_DRAINING);
      for (int n = 0; n < 12; n++) begin
        repeat (8) @(posedge clk);
        defer(0, (n % 2 == 0) ? G_PORT0 : G_LINE, `KAY_RSN_BUSY);
      end
      repeat (20) @(posedge clk);
      for (int chunk = 0; chunk < 4; chunk++) begin
        send_chunk(`KAY_WORK_RESULT, G_NOT0, 7 + chunk, ERR_NONE);
      end
      // The other ports finish while port 0 stays held
      for (int waited = 0; waited < DRAIN_LIMIT; waited++) begin
        others_done = 1'b1;
        for (int p = 1; p < PORTS; p++) begin
          if (expect_q[p].size() != 0 || mon_inside[p]) others_done = 1'b0;
        end
        if (others_done) break;
        @(posedge clk);
      end
      repeat (50) @(posedge clk);
      if (packets_done[0] != held) fail("port 0 sent while held");
      // A mark may already be served into the work queue, but nothing leaves
      if (model_mark[group_id[G_PORT0]] != 1'b1 && busy_q[0].size() == 0) begin
        fail("port 0 owes no all-chunks NACK while it is held");
      end
      for (int p = 1; p < PORTS; p++) begin
        if (expect_q[p].size() != 0) begin
          fail($sformatf("port %0d: %0d packets stuck behind the held port 0", p, expect_q[p].size()
               ));
        end
      end
      ready_pct[0] = 100;
      drain("held port");
      nack_hold = 1'b0;
      $display("held port: %0d packets sent after release", packets_done[0] - held);
    end

    // Refusals without a credit in every cycle, against serves of the same
    // mark, with results going out on the same ports
    begin
      int port;
      int prior;
      port  = 1;
      prior = collisions;
      set_ready(100);
      for (int n = 0; n < 300; n++) begin
        defer(port, G_LINE, (n % 2 == 0) ? `KAY_RSN_BUSY : `KAY_RSN_DRAINING);
        if (n % 40 == 0) defer((port + 1) % PORTS, G_RAND2, `KAY_RSN_BUSY);
      end
      for (int chunk = 0; chunk < 6; chunk++) begin
        send_chunk(`KAY_WORK_RESULT, G_LINE, chunk % 4, ERR_NONE);
      end
      drain("collisions");
      if (collisions == prior) fail("no refusal met the serve of its own mark");
      $display("collisions: %0d refusals met a serve of their mark", collisions - prior);
    end

    // Every new kind once without and once with an uncorrectable error, on a
    // root with children (a port with a child alone, a port with a member
    // and a child) and on a leaf, and a result and a replay that already
    // carry the ecc_error flag; then status packets and acknowledgements
    begin
      bit [MM-1:0] some_children;
      set_ready(100);
      for (int err = 0; err < 2; err++) begin
        int mode;
        mode = err ? ERR_DOUBLE : ERR_NONE;
        send_chunk(`KAY_WORK_RESULT, G_TREE, 4 + err, mode);
        send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 6 + err, mode);
        send_chunk(`KAY_WORK_REPLAY, G_TREE, 8 + err, mode);
        send_chunk(`KAY_WORK_RESULT, G_LEAF, 10 + err, mode, '1, 1'b1);
        send_chunk(`KAY_WORK_REPLAY, G_TREE, 8 + err, mode, '1, 1'b1);
        send_chunk(`KAY_WORK_RESULT, G_TREE, 4 + err, mode, '1, 1'b1);
        send_chunk(`KAY_WORK_ABORT, G_TREE, 0, ERR_NONE);
        drain("new kinds");
      end

      // A replay to one child only, and to none on any port
      some_children = '0;
      some_children[3] = 1'b1;
      send_chunk(`KAY_WORK_REPLAY, G_TREE, 12, ERR_NONE, some_children);
      send_chunk(`KAY_WORK_REPLAY, G_TREE, 13, ERR_NONE, '0);
      drain("replay subsets");

      send_status(G_TREE, 8'h1B);
      send_status(G_ALL, 8'h08);
      drain("status");

      // Acknowledgements of accepted results and again, beside NACKs; an
      // accepted contribution and an uncredited result get no reply
      for (int n = 0; n < 4; n++) begin
        decide(n % PORTS, `KAY_RSN_ACCEPTED, 1'b1, `KAY_OP_RESULT);
        decide(n % PORTS, `KAY_RSN_REACK, 1'b1, `KAY_OP_RESULT);
        decide(n % PORTS, `KAY_RSN_BUSY);
        decide(n % PORTS, `KAY_RSN_ACCEPTED, 1'b1, `KAY_OP_CONTRIB);
        decide(n % PORTS, `KAY_RSN_ACCEPTED, 1'b0, `KAY_OP_RESULT);
        decide(n % PORTS, `KAY_RSN_REACK, 1'b0, `KAY_OP_RESULT);
      end
      drain("acknowledgements");
      $display("new kinds: %0d copied reports with an error", copied_ecc_seen);
      if (copied_ecc_seen == 0) fail("no copied report carried an error");
    end

    // The leaf and the root with children loaded with each operator in turn.
    // Partials, results to members and children and replays carry the
    // operator with the exact flag and the group's output format, and abort
    // NACKs and status packets carry the operator alone. LOAD keeps tree
    // groups at allreduce, but the collective field is taken whatever it
    // holds, so each collective is loaded here in turn to show it in every
    // header, with the owner rules of the collective.
    begin
      bit [2:0] kept_leaf;
      bit [2:0] kept_tree;
      kept_leaf = group_reduce[G_LEAF];
      kept_tree = group_reduce[G_TREE];
      foreach (OPERATORS[op]) begin
        group_reduce[G_LEAF] = OPERATORS[op];
        group_reduce[G_TREE] = OPERATORS[(op+1)%4];
        group_coll[G_LEAF]   = 2'((op + 1) % 3);
        group_coll[G_TREE]   = 2'(op % 3);
        load_group(G_LEAF);
        load_group(G_TREE);
        send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 7, ERR_NONE);
        send_chunk(`KAY_WORK_RESULT, G_LEAF, 10, ERR_NONE);
        send_chunk(`KAY_WORK_RESULT, G_TREE, 5, ERR_NONE);
        send_chunk(`KAY_WORK_REPLAY, G_TREE, 9, ERR_NONE);
        send_chunk(`KAY_WORK_ABORT, G_TREE, 0, ERR_NONE);
        send_status(G_LEAF, 8'h01);
        drain("operators");
      end
      group_reduce[G_LEAF] = kept_leaf;
      group_reduce[G_TREE] = kept_tree;
      group_coll[G_LEAF]   = `KAY_COLL_ALLREDUCE;
      group_coll[G_TREE]   = `KAY_COLL_ALLREDUCE;
      load_group(G_LEAF);
      load_group(G_TREE);
    end

    // Owner-only delivery. A reduce-scatter result and an all-gather abort
    // go to the owner alone, with every port in turn holding the owner. An
    // all-gather result, a reduce-scatter abort and allreduce results and
    // aborts go to every member, whatever the owner.
    begin
      set_ready(100);
      for (int p = 0; p < PORTS; p++) begin
        send_owned(`KAY_WORK_RESULT, G_SCATTER, rank_on(G_SCATTER, p), 1'b1);
        send_owned(`KAY_WORK_ABORT, G_GATHER, rank_on(G_GATHER, p), 1'b1);
        send_owned(`KAY_WORK_RESULT, G_GATHER, rank_on(G_GATHER, p), 1'b0);
        send_owned(`KAY_WORK_ABORT, G_SCATTER, rank_on(G_SCATTER, p), 1'b0);
        send_owned(`KAY_WORK_RESULT, G_ALL, $urandom_range(63), 1'b0);
        send_owned(`KAY_WORK_ABORT, G_ALL, $urandom_range(63), 1'b0);
      end
      $display("owner-only delivery: every port held the owner of a reduce-scatter result");
    end

    // Fault decisions. With a credit, an abort NACK to the sender from the
    // reply queue, counted as an abort and returning its credit. Without
    // one, a mark of the group on the port, answered by an all-chunks busy
    // NACK to each of its members there.
    begin
      int abort_before [PORTS];
      int nack_before  [PORTS];
      int credit_before[PORTS];
      int marked;
      set_ready(100);
      // Events of the last packets pulse after the drain
      repeat (4) @(posedge clk);
      marked = faults_marked;
      for (int p = 0; p < PORTS; p++) begin
        abort_before[p]  = ev_abort_count[p];
        nack_before[p]   = ev_nack_count[p];
        credit_before[p] = seen_credit[p];
      end
      for (int p = 0; p < PORTS; p++) begin
        decide(p, fault_reason(), 1'b1, `KAY_OP_CONTRIB, 1'b1);
        defer(p, G_GATHER, fault_reason(), 1'b1);
      end
      drain("faults");
      repeat (4) @(posedge clk);
      for (int p = 0; p < PORTS; p++) begin
        int members;
        members = $countones(group_mask[G_GATHER][p]);
        if (ev_abort_count[p] - abort_before[p] != 1 || seen_credit[p] - credit_before[p] != 1 ||
            ev_nack_count[p] - nack_before[p] != members) begin
          fail($sformatf(
               "faults: port %0d: %0d aborts, %0d credits, %0d NACKs, expected 1, 1 and %0d",
               p,
               ev_abort_count[p] - abort_before[p],
               seen_credit[p] - credit_before[p],
               ev_nack_count[p] - nack_before[p],
               members
               ));
        end
      end
      if (faults_marked - marked != PORTS) begin
        fail($sformatf("faults: %0d marks, expected %0d", faults_marked - marked, PORTS));
      end
    end

    // Port 0 held with results of its own waiting beyond the depth of the
    // egress queues. Results of a group without members on port 0 go on at
    // full rate on the other ports, refusals mark their groups, a LOAD clears
    // its group's marks, and status packets wait on port 0 only.
    begin
      int stuck;
      int open_first[PORTS];
      int open_last[PORTS];
      int open_beats[PORTS];
      int held;
      int open_chunks;
      int prior_clears;
      set_ready(100);
      ready_pct[0] = 0;
      repeat (4) @(posedge clk);
      held  = packets_done[0];
      stuck = (SLOTS / 2 < 12) ? SLOTS / 2 : 12;
      for (int n = 0; n < stuck; n++) send_chunk(`KAY_WORK_RESULT, G_PORT0, n % 4, ERR_NONE);

      // Other ports at line rate
      open_chunks = 24;
      for (int p = 0; p < PORTS; p++) begin
        open_first[p] = -1;
        open_beats[p] = 0;
      end
      fork
        begin
          for (int n = 0; n < open_chunks; n++)
          send_chunk(`KAY_WORK_RESULT, G_NOT0, n % 4, ERR_NONE);
        end
        begin
          bit busy;
          busy = 1'b1;
          while (busy) begin
            @(posedge clk);
            busy = 1'b0;
            for (int p = 1; p < PORTS; p++) begin
              if (m_axis_tvalid[p] && m_axis_tready[p]) begin
                if (open_first[p] < 0) open_first[p] = cycle;
                open_last[p] = cycle;
                open_beats[p]++;
              end
              if (expect_q[p].size() != 0 || mon_inside[p]) busy = 1'b1;
            end
            if (rep_q.size() != 0) busy = 1'b1;
          end
        end
      join
      for (int p = 1; p < PORTS; p++) begin
        real rate;
        if (open_first[p] < 0) continue;
        rate = real'(open_beats[p]) / real'(open_last[p] - open_first[p] + 1);
        $display("held port 0: port %0d sent %0d beats at %0.3f beats per cycle", p, open_beats[p],
                 rate);
        if (`KAY_ROWS_MAX % PORTS == 0 && rate < 0.95) begin
          fail($sformatf("port %0d: %0.3f beats per cycle while port 0 is held", p, rate));
        end
      end
      $display("held port 0: longest completion request wait %0d cycles", rep_wait_longest);
      if (rep_wait_longest > 2) begin
        fail($sformatf("completion request waited %0d cycles", rep_wait_longest));
      end

      // Marks on the held port, then a LOAD of one marked group
      prior_clears = load_clears;
      defer(0, G_ALL, `KAY_RSN_BUSY);
      defer(0, G_RAND1, `KAY_RSN_DRAINING);
      defer(0, G_TREE, `KAY_RSN_BUSY);
      defer(0, G_LEAF, `KAY_RSN_BUSY);
      repeat (20) @(posedge clk);
      load_group(G_TREE);
      load_group(G_LEAF);
      repeat (4) @(posedge clk);
      if (load_clears == prior_clears) fail("no mark was pending at the LOAD");
      $display("held port 0: %0d marks cleared by LOAD", load_clears - prior_clears);

      // Status packets leave on the open ports and wait on port 0
      send_status(G_ALL, 8'h09);
      send_status(G_RAND2, 8'h12);
      repeat (200) @(posedge clk);
      for (int p = 1; p < PORTS; p++) begin
        if (status_q[p].size() != 0) fail($sformatf("port %0d: status packets held back", p));
      end
      if (status_q[0].size() == 0) fail("port 0 owes no status packet while held");
      if (!status_pending[group_id[G_ALL]]) begin
        fail("status of a group still owed on the held port is not pending");
      end
      if (packets_done[0] != held) fail("port 0 sent while held");

      ready_pct[0] = 100;
      drain("held port at full rate");
      repeat (3) @(posedge clk);
      if (status_pending != '0) fail("status still pending after every status packet left");
    end

    // Second ports. A set port bit moves a child's results, aborts and
    // replays to its second port, and an item already queued stays where it
    // is. A partial leaves on the uplink named, with its link generation.
    // Abort NACKs carry the held flag to children only, after the members'
    // NACKs. A busy mark on a second port answers the child of its port.
    // Acknowledgement copies go out beside the replies, a moved
    // acknowledgement only as its copy, and a copy that finds the queue full
    // is dropped.
    begin
      int dropped_before;
      int queued_before;
      set_ready(100);
      for (int round = 0; round < 4; round++) begin
        settle();
        write_bits(G_ALT, PORTS'(round));
        send_chunk(`KAY_WORK_RESULT, G_ALT, round, ERR_NONE);
        send_chunk(`KAY_WORK_ABORT, G_ALT, 0, ERR_NONE, '1, 1'b0, -1, 1'b0, '0,
                   round[0] ? group_children[G_ALT] : random_ranks());
        send_chunk(`KAY_WORK_ABORT, G_ALT, 0, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '1);
        send_chunk(`KAY_WORK_REPLAY, G_ALT, round + 4, ERR_NONE);
        send_chunk(`KAY_WORK_ABORT, G_TREE, 0, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, random_ranks());
        drain("second ports");
      end

      // A port-bit write in the cycle of the request's read
      send_with_bits(`KAY_WORK_RESULT, G_ALT, PORTS'(1));
      send_with_bits(`KAY_WORK_ABORT, G_ALT, PORTS'(0));
      send_with_bits(`KAY_WORK_REPLAY, G_ALT, PORTS'(3));
      drain("port bits with the read");

      // An item waiting on port 0 stays there when its child moves
      write_bits(G_ALT, '0);
      ready_pct[0] = 0;
      queued_before = items_moved;
      send_chunk(`KAY_WORK_RESULT, G_ALT, 1, ERR_NONE);
      settle();
      write_bits(G_ALT, PORTS'(1));
      send_chunk(`KAY_WORK_RESULT, G_ALT, 2, ERR_NONE);
      repeat (100) @(posedge clk);
      if (items_moved != queued_before + 1 || expect_q[PORTS-1].size() + child_q[PORTS-1].size() != 0
          || child_q[0].size() == 0) begin
        fail("second ports: the moved result did not pass the one held on port 0");
      end
      ready_pct[0] = 100;
      drain("held item stays");

      // Partials on either uplink, with every link generation
      for (int n = 0; n < 8; n++) begin
        send_chunk(`KAY_WORK_PARTIAL, G_LEAF2, n % 4, ERR_NONE, '1, 1'b0, -1, n[0], 2'(n >> 1));
      end
      drain("partials on either uplink");

      // Busy marks on second ports and on the ports they stand for
      for (int p = 0; p < PORTS; p++) defer(p, G_ALT, `KAY_RSN_BUSY);
      drain("busy marks on second ports");

      // Acknowledgement copies, moved acknowledgements and uncredited copies
      for (int n = 0; n < 6; n++) begin
        decide(n % PORTS, `KAY_RSN_REACK, 1'b1, `KAY_OP_RESULT, 1'b0, 1'b1, (n + 1) % PORTS);
        decide(n % PORTS, `KAY_RSN_ACCEPTED, 1'b1, `KAY_OP_RESULT, 1'b0, 1'b1, (n + 1) % PORTS, 1'b1);
        decide(n % PORTS, `KAY_RSN_ACCEPTED, 1'b1, `KAY_OP_RESULT);
        decide(n % PORTS, `KAY_RSN_REACK, 1'b0, `KAY_OP_RESULT, 1'b0, 1'b1, n % PORTS);
        repeat (6) @(posedge clk);
      end
      drain("acknowledgement copies");

      // Copies to a held port fill its queue, and the rest are dropped
      ready_pct[0] = 0;
      repeat (4) @(posedge clk);
      dropped_before = mirror_dropped;
      for (int n = 0; n < 10; n++) begin
        decide(1 % PORTS, `KAY_RSN_ACCEPTED, 1'b1, `KAY_OP_RESULT, 1'b0, 1'b1, 0, 1'b1);
      end
      repeat (40) @(posedge clk);
      if (mirror_dropped == dropped_before || mirror_q[0].size() < 2) begin
        fail($sformatf("second ports: %0d copies dropped and %0d queued at a held port",
                       mirror_dropped - dropped_before, mirror_q[0].size()));
      end
      ready_pct[0] = 100;
      drain("acknowledgement copies at a held port");

      // Random port bits between requests, with backpressure and refusals
      nack_rate = 6;
      for (int p = 0; p < PORTS; p++) ready_pct[p] = 40 + $urandom_range(60);
      for (int n = 0; n < 40; n++) begin
        int kind;
        if (n % 4 == 0) begin
          settle();
          write_bits(G_ALT, PORTS'($urandom));
        end
        case ($urandom_range(2))
          0: kind = `KAY_WORK_RESULT;
          1: kind = `KAY_WORK_ABORT;
          default: kind = `KAY_WORK_REPLAY;
        endcase
        send_chunk(kind, G_ALT, $urandom_range(ds_count.size() - 1), ERR_NONE, random_ranks(),
                   1'b0, -1, 1'b0, '0, random_ranks());
        if ($urandom_range(3) == 0) defer($urandom_range(PORTS - 1), G_ALT, `KAY_RSN_BUSY);
      end
      nack_hold = 1'b1;
      drain("random port bits");
      nack_rate = 0;
      nack_hold = 1'b0;
      set_ready(100);
      // Events of the last packets pulse after the drain
      repeat (4) @(posedge clk);
      $display("second ports: %0d items moved, %0d held aborts, %0d copies queued, %0d dropped",
               items_moved, held_items, mirror_taken, mirror_dropped);
    end

    // Voided partials. A partial whose slot has partial_void set when its
    // item is taken is dropped and reported taken. One voided while its
    // copy waits, runs or is complete is removed at its start, also after
    // the slot was freed and allocated again. A lone partial's header waits
    // for its whole copy, and partials back to back leave at line rate. The
    // result after a voided partial passes it, leaves on the open ports
    // while the parent port is held, and is reported with its own sequence
    // bit once its own copies are taken. The partial's report is granted
    // only when it comes before the result's stage, and partial_owed holds
    // the slot until the partial's copy is taken.
    begin
      int parent;
      int voided;
      int issued;
      int drops_before;
      int removals_before;
      int voided_slots[$];
      int sent_slots[$];
      parent = group_parent[G_LEAF];
      set_ready(100);
      settle();

      send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE);
      drain("lone partial");
      $display("voided partials: lone partial header %0d cycles after its request",
               partial_latency[parent]);

      for (int p = 0; p < PORTS; p++) begin
        line_start[p]   = packets_done[p];
        line_target[p]  = (p == parent) ? LINE_RATE_CHUNKS : 0;
        line_bubbles[p] = 0;
      end
      line_run = 1'b1;
      for (int n = 0; n < LINE_RATE_CHUNKS; n++) send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE);
      drain("partials at line rate");
      line_run = 1'b0;
      if (`KAY_ROWS_MAX % PORTS == 0 && line_bubbles[parent] != 0) begin
        fail($sformatf("port %0d: %0d idle cycles between back-to-back partials", parent,
                       line_bubbles[parent]));
      end

      drop_behind_held(G_LEAF, 1'b0, "partial dropped at intake");
      drop_behind_held(G_LEAF2, 1'b1, "partial dropped on the second uplink");

      // Voided while its copy waits behind two full copies at a held port
      ready_pct[parent] = 0;
      repeat (4) @(posedge clk);
      drops_before    = drops_seen;
      removals_before = removals_seen;
      send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE);
      send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE);
      issued = cycle;
      send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, -1, 1'b1);
      voided = last_slot;
      repeat (60) @(posedge clk);
      if (copy_start_cycle[parent][voided] >= issued || u_replicator.pending_reg[voided*PORTS+parent]
          == 1'b0 || work_valid[parent]) begin
        fail("voided partials: the copy of the partial is not waiting in the egress");
      end
      void_slot(voided);
      send_chunk(`KAY_WORK_RESULT, G_LEAF, 3, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, voided);
      wait_open_ports(parent, "partial voided while its copy waits");
      expect_passed(voided, parent, "partial voided while its copy waits");
      ready_pct[parent] = 100;
      drain("partial voided while its copy waits");

      // Voided while its copy runs on an open port
      issued = cycle;
      send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, -1, 1'b1);
      voided = last_slot;
      while (copy_start_cycle[parent][voided] < issued) @(posedge clk);
      repeat (3) @(posedge clk);
      if (copy_done_cycle[parent][voided] >= issued) begin
        fail("voided partials: the copy was complete before the bit rose");
      end
      void_slot(voided);
      send_chunk(`KAY_WORK_RESULT, G_LEAF, 3, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, voided);
      drain("partial voided while its copy runs");

      // Voided with its copy complete behind a held packet, then freed and
      // allocated again, which clears the bit before the port opens
      ready_pct[parent] = 0;
      repeat (4) @(posedge clk);
      send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE);
      issued = cycle;
      send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, -1, 1'b1);
      voided = last_slot;
      while (copy_done_cycle[parent][voided] < issued) @(posedge clk);
      void_slot(voided);
      send_chunk(`KAY_WORK_RESULT, G_LEAF, 3, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, voided);
      while (slot_busy[voided]) @(posedge clk);
      @(posedge clk);
      partial_void[voided] <= 1'b0;
      repeat (20) @(posedge clk);
      ready_pct[parent] = 100;
      drain("partial voided after its copy");
      if (drops_seen != drops_before || removals_seen != removals_before + 3) begin
        fail($sformatf("voided partials: %0d items dropped and %0d jobs removed, expected 0 and 3",
                       drops_seen - drops_before, removals_seen - removals_before));
      end

      // The later request in each cycle around the partial's report
      for (int gap = 0; gap < 8; gap++) begin
        settle();
        hold_requests = 1'b1;
        send_chunk(`KAY_WORK_PARTIAL, G_LEAF, gap % 4, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, -1,
                   1'b1);
        voided = last_slot;
        partial_void[voided] <= 1'b1;
        next_gap = gap;
        send_chunk(`KAY_WORK_RESULT, G_LEAF, gap % 4, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, voided);
        @(negedge clk);
        hold_requests = 1'b0;
        drain("report sequence");
      end
      // A partial with an uncorrectable error behind a held packet at the
      // parent port, voided at each offset from its copy's start, some after
      // the copy is complete, and its result sent once the copy has read the
      // partial's rows. The error is counted, and it reaches the copy report
      // only when the copy completed before the bit rose, and never the
      // result's report.
      for (int offset = 0; offset < 12; offset++) begin
        settle();
        ready_pct[parent] = 0;
        repeat (4) @(posedge clk);
        send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_NONE);
        issued = cycle;
        send_chunk(`KAY_WORK_PARTIAL, G_LEAF, 0, ERR_DOUBLE, '1, 1'b0, -1, 1'b0, '0, '0, -1, 1'b1);
        voided = last_slot;
        while (copy_start_cycle[parent][voided] < issued) @(posedge clk);
        repeat (offset * 4) @(posedge clk);
        void_slot(voided);
        while (last_issue_cycle[parent] <= copy_start_cycle[parent][voided]) @(posedge clk);
        repeat (3) @(posedge clk);
        send_chunk(`KAY_WORK_RESULT, G_LEAF, 3, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, voided);
        wait_open_ports(parent, "errored partial passed");
        ready_pct[parent] = 100;
        drain("errored partial passed");
      end
      if (void_clean_copies == 0 || partial_error_reports == 0) begin
        fail($sformatf("voided partials: %0d copies with the error left out, %0d partial reports with it",
                       void_clean_copies, partial_error_reports));
      end

      $display("voided partials: %0d passed partials, %0d reports of the partial alone (%0d granted in the cycle before the result's stage, %0d in its stage)",
               passed_reports, earlier_reports, report_before_stage, report_at_stage);
      if (report_before_stage == 0 || report_at_stage == 0) begin
        fail("voided partials: a report timing around the result's stage was not reached");
      end

      // Every slot queued once on the held parent port, every other one
      // voided and passed by its result, the results out on the open ports
      // and reported while the voided partials still owe their copies, and a
      // replay of each such slot after its result, which names no child and
      // is reported at once. Every slot stays allocated until its result, as
      // a tree slot does. The first partial is a full one, whose packet
      // holds the sender, so that no voided partial has started its header.
      ready_pct[parent] = 0;
      repeat (4) @(posedge clk);
      for (int n = 0; slots_in_use < SLOTS; n++) begin
        send_chunk(`KAY_WORK_PARTIAL, G_LEAF, (n == 0) ? 0 : $urandom_range(ds_count.size() - 1),
                   ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, -1, n % 2 == 1);
        slot_kept[last_slot] = 1'b1;
        if (n % 2 == 1) voided_slots.push_back(last_slot);
        else sent_slots.push_back(last_slot);
      end
      repeat (50) @(posedge clk);
      foreach (voided_slots[i]) void_slot(voided_slots[i]);
      repeat (2) @(posedge clk);
      foreach (voided_slots[i]) begin
        send_chunk(`KAY_WORK_RESULT, G_LEAF, $urandom_range(ds_count.size() - 1), ERR_NONE, '1,
                   1'b0, -1, 1'b0, '0, '0, voided_slots[i]);
        slot_kept[voided_slots[i]] = 1'b1;
      end
      wait_open_ports(parent, "every slot on the held parent port");
      begin
        int owing;
        owing = 0;
        foreach (voided_slots[i]) begin
          int slot;
          slot = voided_slots[i];
          for (int waited = 0; waited < 20 && !reported(slot); waited++) @(posedge clk);
          if (!reported(slot)) begin
            fail($sformatf("voided partials: result of slot %0d held behind the parent port", slot));
          end
          if (partial_owed[slot]) begin
            owing++;
            send_chunk(`KAY_WORK_REPLAY, G_LEAF, 0, ERR_NONE, '1, 1'b0, -1, 1'b0, '0, '0, slot);
          end
        end
        settle();
        repeat (4) @(posedge clk);
        foreach (voided_slots[i]) begin
          if (!reported(voided_slots[i])) begin
            fail($sformatf("voided partials: replay of slot %0d held behind the parent port",
                           voided_slots[i]));
          end
        end
        $display("voided partials: %0d of %0d voided slots owe their partial's copy at the held port, partial_owed set for %0d slot cycles",
                 owing, voided_slots.size(), owed_cycles);
        if (owing == 0) fail("voided partials: no voided partial owes its copy at the held port");
      end
      ready_pct[parent] = 100;
      while (partial_q[parent].size() != 0 || mon_inside[parent]) @(posedge clk);
      foreach (voided_slots[i]) slot_kept[voided_slots[i]] = 1'b0;
      foreach (voided_slots[i]) release_slot(voided_slots[i]);
      foreach (sent_slots[i]) begin
        send_chunk(`KAY_WORK_RESULT, G_LEAF, $urandom_range(ds_count.size() - 1), ERR_NONE, '1,
                   1'b0, -1, 1'b0, '0, '0, sent_slots[i]);
      end
      drain("every slot on the held parent port");
      $display("voided partials: %0d dropped, %0d removed at start, parent work queue peak %0d of %0d",
               drops_seen, removals_seen, queue_peak[parent], SLOTS);
      if (queue_peak[parent] > SLOTS - 1) fail("voided partials: parent work queue over its bound");
      repeat (4) @(posedge clk);
    end

    // Reset in mid-traffic, quiet outputs while it lasts, then a LOAD, a
    // completion request, an acknowledgement and a refusal in the first
    // cycle after it
    begin
      check_totals("before reset");
      for (int p = 0; p < PORTS; p++) ready_pct[p] = 50 + $urandom_range(50);
      nack_rate = 10;
      defer_pct = 20;
      fork
        begin
          for (int n = 0; n < 40; n++) begin
            int g;
            int kind;
            g    = $urandom_range(GROUPS_USED - 1);
            kind = (g == G_LEAF) ? `KAY_WORK_PARTIAL : `KAY_WORK_RESULT;
            send_chunk(kind, g, $urandom_range(ds_count.size() - 1), ERR_NONE);
          end
        end
      join_none
      repeat (400) @(posedge clk);
      disable fork;
      nack_rate     = 0;
      defer_pct     = 0;
      hold_requests = 1'b1;
      rst_n <= 1'b0;
      @(posedge clk);
      begin
        int owed;
        owed = 0;
        for (int p = 0; p < PORTS; p++) begin
          owed += expect_q[p].size() + child_q[p].size() + partial_q[p].size() + nack_q[p].size();
        end
        $display("reset: %0d packets and %0d slots in flight", owed, slots_in_use);
        if (owed == 0) fail("no traffic in flight at the reset");
      end
      clear_model();
      for (int n = 0; n < 4; n++) begin
        @(posedge clk);
        if (rep_ready || copied_valid || copy_taken_valid != '0 || credit_egress != '0 ||
            m_axis_tvalid != '0 || status_pending != '0 || work_valid != '0) begin
          fail("replicator or egress active in reset");
        end
      end
      set_ready(100);
      @(negedge clk);
      send_chunk(`KAY_WORK_RESULT, G_LINE, 1, ERR_NONE);
      decide(1 % PORTS, `KAY_RSN_REACK, 1'b1, `KAY_OP_RESULT);
      defer(2 % PORTS, G_LINE, `KAY_RSN_BUSY);
      hold_requests = 1'b0;
      fork
        load_group(G_TREE);
      join_none
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      if (!rep_ready || !rep_valid || !dec_valid || !rep_wr_valid) begin
        fail("requests not offered or not taken in the first cycle after reset");
      end
      drain("after reset");
      send_chunk(`KAY_WORK_RESULT, G_TREE, 2, ERR_NONE);
      drain("after reset, reloaded group");
      repeat (4) @(posedge clk);
      check_totals("after reset");
    end

    // Totals
    repeat (10) @(posedge clk);
    check_totals("end");
    if (empty_serves == 0) fail("no group mark was served on a port without members");
    if (items_moved == 0 || held_items == 0 || alt_serves == 0 || mirror_dropped == 0 ||
        forward_hits < 3) begin
      fail($sformatf(
           "second ports: %0d moved items, %0d held aborts, %0d serves on second ports, %0d copies dropped, %0d writes with a read",
           items_moved,
           held_items,
           alt_serves,
           mirror_dropped,
           forward_hits
           ));
    end
    begin
      int held_total;
      int gen_total;
      held_total = 0;
      gen_total  = 0;
      for (int p = 0; p < PORTS; p++) begin
        held_total += held_seen[p];
        gen_total += link_gen_seen[p];
      end
      if (held_total == 0 || gen_total == 0) begin
        fail($sformatf("%0d abort NACKs with the held flag, %0d partials with a link generation",
                       held_total, gen_total));
      end
    end
    foreach (reduce_seen[code]) begin
      if (!(code inside {OPERATORS}) && reduce_seen[code] != 0) begin
        fail($sformatf("%0d packets with operator code %0d", reduce_seen[code], code));
      end
    end
    foreach (OPERATORS[op]) begin
      if (reduce_seen[OPERATORS[op]] == 0) begin
        fail($sformatf("no packet carried operator %0d", OPERATORS[op]));
      end
    end
    // Partials and results to children are fp32 but carry the group's format
    foreach (out_fmt_apart[result, exact]) begin
      if (out_fmt_apart[result][exact] == 0) begin
        fail($sformatf("no %s of %s group carried another output format",
                       result ? "result" : "partial", exact ? "an exact" : "an ordinary"));
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (reduce_switches[p] == 0) fail($sformatf("port %0d never changed operator", p));
    end
    for (int kind = 0; kind < HEADER_KINDS; kind++) begin
      if (coll_kinds[kind][3] != 0 || coll_kinds[kind][1] == 0 && coll_kinds[kind][2] == 0) begin
        fail($sformatf(
             "header kind %0d: collectives %p, none with 1 or 2, or some with 3",
             kind,
             coll_kinds[kind]
             ));
      end
    end
    $display("collectives per header kind %p", coll_kinds);
    $display("operators seen %p, changes per port %p", reduce_seen, reduce_switches);
    $display("copies with another output format field %p", out_fmt_apart);
    $display("%0d refusals without a credit, %0d marks served, %0d on a port without members",
             defers_sent, serves, empty_serves);

    $display("%0d chunks, %0d copied reports, results per port %p", reps_sent, frees_seen,
             seen_result);
    $display("replays %p, partials %p, status %p, acknowledgements %p", seen_replay, seen_partial,
             seen_status, seen_ack);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    #(64'd20_000_000 * 10);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
