// ============================================================================
// tb_control.sv
// Self-checking testbench for kay_control
// ============================================================================

`include "kay_defs.vh"

module tb_control;

  parameter int PORTS = 8;
  parameter int LANES = 128;
  parameter int SLOTS = 64;
  parameter int MAX_MEMBERS = 64;

  localparam int MM = MAX_MEMBERS;
  localparam int GROUPS = 256;
  localparam int COUNTERS = 16;
  localparam int MAX_REPORTS = 30;
  localparam int WATCHDOG_CYCLES = 400000;

  localparam logic [31:0] ALT_FIELDS = 32'((64'd1 << (4 * PORTS)) - 64'd1);
  localparam logic [31:0] CFG1_FIELDS = 32'hFFFF_3FF7;
  localparam logic [31:0] INT_ALL = 32'h7F;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite
  logic [15:0] awaddr = '0;
  logic awvalid = 1'b0;
  wire awready;
  logic [31:0] wdata = '0;
  logic wvalid = 1'b0;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  logic bready = 1'b0;
  logic [15:0] araddr = '0;
  logic arvalid = 1'b0;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  logic rready = 1'b0;
  wire irq;

  // Lookup
  logic lk_valid = 1'b0;
  wire lk_ready;
  logic [7:0] lk_group = '0;
  logic [2:0] lk_port = '0;
  wire lk_resp_valid;
  wire [2:0] lk_resp_port;
  wire lk_group_valid;
  wire lk_draining;
  wire [7:0] lk_generation;
  wire [MM-1:0] lk_members;
  wire [MM-1:0] lk_port_members;
  wire [MM-1:0] lk_children;
  wire [1:0] lk_role;
  wire [2:0] lk_parent_port;
  wire [`KAY_FMT_W-1:0] lk_in_fmt;
  wire [`KAY_FMT_W-1:0] lk_out_fmt;
  wire [6:0] lk_in_scale;
  wire [6:0] lk_out_scale;
  wire lk_sat_policy;
  wire [6:0] lk_quota;
  wire [6:0] lk_member_count;
  wire [23:0] lk_timeout;
  logic lk_down = 1'b0;
  wire [7:0] lk_local_group;
  wire [7:0] lk_epoch;
  wire [5:0] lk_uplink_rank;
  wire [23:0] lk_ptimeout;
  wire [3:0] lk_retry_limit;
  wire [15:0] lk_retry_delay;
  wire [`KAY_REDUCE_W-1:0] lk_reduce;
  wire [`KAY_COLL_W-1:0] lk_coll;
  wire [2:0] lk_parent2_port;
  wire lk_parent2_en;
  wire lk_alt_valid;
  wire [2:0] lk_alt_of;

  // Tracker side
  wire ctl_valid;
  logic ctl_ready = 1'b0;
  wire ctl_op;
  wire [7:0] ctl_group;
  wire [7:0] ctl_generation;
  wire [15:0] ctl_base;
  logic ctl_done_valid = 1'b0;
  logic [7:0] ctl_done_group = '0;
  logic freed_valid = 1'b0;
  logic [7:0] freed_group = '0;
  wire rep_wr_valid;
  wire [7:0] rep_wr_group;
  wire [PORTS*MM-1:0] rep_wr_port_members;
  wire [MM-1:0] rep_wr_children;
  wire [2:0] rep_wr_parent_port;
  wire [1:0] rep_wr_role;
  wire [7:0] rep_wr_uplink_group;
  wire [5:0] rep_wr_uplink_rank;
  wire [7:0] rep_wr_epoch;
  wire [`KAY_REDUCE_W-1:0] rep_wr_reduce;
  wire [`KAY_COLL_W-1:0] rep_wr_coll;
  wire [2:0] rep_wr_parent2_port;
  wire rep_wr_parent2_en;
  wire [4*PORTS-1:0] rep_wr_alt;
  wire status_valid;
  wire [7:0] status_group;
  wire [7:0] status_flags;
  logic [255:0] status_pending = '0;

  // Events
  logic [PORTS-1:0] drop_valid = '0;
  wire [PORTS-1:0] drop_ready;
  logic [PORTS*4-1:0] drop_reason = '0;
  logic [PORTS*8-1:0] drop_group = '0;
  logic [PORTS*16-1:0] drop_chunk = '0;
  logic [PORTS*8-1:0] drop_rank = '0;
  logic dec_valid = 1'b0;
  logic [2:0] dec_port = '0;
  logic [3:0] dec_outcome = '0;
  logic [3:0] dec_opcode = '0;
  logic [7:0] dec_group = '0;
  logic [7:0] dec_wire_group = '0;
  logic [15:0] dec_chunk = '0;
  logic [5:0] dec_rank = '0;
  logic dec_ecc_flag = 1'b0;
  logic gev_valid = 1'b0;
  logic [7:0] gev_group = '0;
  logic [15:0] gev_chunk = '0;
  logic gev_completed = 1'b0;
  logic gev_aborted = 1'b0;
  logic gev_saturated = 1'b0;
  logic gev_range = 1'b0;
  logic gev_ecc = 1'b0;
  logic gev_tree_error = 1'b0;
  logic [PORTS-1:0] ev_partial_sent = '0;
  logic [PORTS-1:0] ev_ack_sent = '0;
  logic [PORTS-1:0] ev_status_sent = '0;
  logic [PORTS-1:0] ev_replay_sent = '0;
  logic [PORTS-1:0] ev_result_sent = '0;
  logic [PORTS-1:0] ev_abort_sent = '0;
  logic [PORTS-1:0] ev_nack_sent = '0;
  logic [PORTS-1:0] ev_ecc_flagged = '0;
  logic [2*PORTS-1:0] ecc_corr = '0;
  logic [2*PORTS-1:0] ecc_uncorr = '0;

  // Uplinks, with completion's state kept by the testbench
  wire link_valid;
  wire [7:0] link_group;
  wire link_load;
  wire link_value;
  logic [GROUPS-1:0] link_current = '0;
  logic [2*GROUPS-1:0] link_gen = '0;
  logic tog_valid = 1'b0;
  logic [7:0] tog_group = '0;
  logic [2:0] tog_port = '0;
  logic pbit_wr_valid = 1'b0;
  logic [7:0] pbit_wr_group = '0;
  logic [PORTS-1:0] pbit_wr_bits = '0;

  kay_control #(
      .PORTS      (PORTS),
      .LANES      (LANES),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (awaddr),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (4'hF),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_bresp       (bresp),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_araddr      (araddr),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .irq                (irq),
      .lk_valid           (lk_valid),
      .lk_ready           (lk_ready),
      .lk_group           (lk_group),
      .lk_port            (lk_port),
      .lk_down            (lk_down),
      .lk_resp_valid      (lk_resp_valid),
      .lk_resp_port       (lk_resp_port),
      .lk_group_valid     (lk_group_valid),
      .lk_draining        (lk_draining),
      .lk_generation      (lk_generation),
      .lk_members         (lk_members),
      .lk_port_members    (lk_port_members),
      .lk_children        (lk_children),
      .lk_role            (lk_role),
      .lk_parent_port     (lk_parent_port),
      .lk_in_fmt          (lk_in_fmt),
      .lk_out_fmt         (lk_out_fmt),
      .lk_in_scale        (lk_in_scale),
      .lk_out_scale       (lk_out_scale),
      .lk_sat_policy      (lk_sat_policy),
      .lk_quota           (lk_quota),
      .lk_member_count    (lk_member_count),
      .lk_timeout         (lk_timeout),
      .lk_local_group     (lk_local_group),
      .lk_epoch           (lk_epoch),
      .lk_uplink_rank     (lk_uplink_rank),
      .lk_ptimeout        (lk_ptimeout),
      .lk_retry_limit     (lk_retry_limit),
      .lk_retry_delay     (lk_retry_delay),
      .lk_reduce          (lk_reduce),
      .lk_coll            (lk_coll),
      .lk_parent2_port    (lk_parent2_port),
      .lk_parent2_en      (lk_parent2_en),
      .lk_alt_valid       (lk_alt_valid),
      .lk_alt_of          (lk_alt_of),
      .ctl_valid          (ctl_valid),
      .ctl_ready          (ctl_ready),
      .ctl_op             (ctl_op),
      .ctl_group          (ctl_group),
      .ctl_generation     (ctl_generation),
      .ctl_base           (ctl_base),
      .ctl_done_valid     (ctl_done_valid),
      .ctl_done_group     (ctl_done_group),
      .freed_valid        (freed_valid),
      .freed_group        (freed_group),
      .rep_wr_valid       (rep_wr_valid),
      .rep_wr_group       (rep_wr_group),
      .rep_wr_port_members(rep_wr_port_members),
      .rep_wr_children    (rep_wr_children),
      .rep_wr_parent_port (rep_wr_parent_port),
      .rep_wr_role        (rep_wr_role),
      .rep_wr_uplink_group(rep_wr_uplink_group),
      .rep_wr_uplink_rank (rep_wr_uplink_rank),
      .rep_wr_epoch       (rep_wr_epoch),
      .rep_wr_reduce      (rep_wr_reduce),
      .rep_wr_coll        (rep_wr_coll),
      .rep_wr_parent2_port(rep_wr_parent2_port),
      .rep_wr_parent2_en  (rep_wr_parent2_en),
      .rep_wr_alt         (rep_wr_alt),
      .link_valid         (link_valid),
      .link_group         (link_group),
      .link_load          (link_load),
      .link_value         (link_value),
      .link_current       (link_current),
      .link_gen           (link_gen),
      .tog_valid          (tog_valid),
      .tog_group          (tog_group),
      .tog_port           (tog_port),
      .pbit_wr_valid      (pbit_wr_valid),
      .pbit_wr_group      (pbit_wr_group),
      .pbit_wr_bits       (pbit_wr_bits),
      .status_valid       (status_valid),
      .status_group       (status_group),
      .status_flags       (status_flags),
      .status_pending     (status_pending),
      .drop_valid         (drop_valid),
      .drop_ready         (drop_ready),
      .drop_reason        (drop_reason),
      .drop_group         (drop_group),
      .drop_chunk         (drop_chunk),
      .drop_rank          (drop_rank),
      .dec_valid          (dec_valid),
      .dec_port           (dec_port),
      .dec_outcome        (dec_outcome),
      .dec_group          (dec_group),
      .dec_chunk          (dec_chunk),
      .dec_rank           (dec_rank),
      .dec_opcode         (dec_opcode),
      .dec_wire_group     (dec_wire_group),
      .dec_ecc_flag       (dec_ecc_flag),
      .gev_valid          (gev_valid),
      .gev_group          (gev_group),
      .gev_chunk          (gev_chunk),
      .gev_completed      (gev_completed),
      .gev_aborted        (gev_aborted),
      .gev_saturated      (gev_saturated),
      .gev_range          (gev_range),
      .gev_ecc            (gev_ecc),
      .gev_tree_error     (gev_tree_error),
      .ev_partial_sent    (ev_partial_sent),
      .ev_ack_sent        (ev_ack_sent),
      .ev_status_sent     (ev_status_sent),
      .ev_replay_sent     (ev_replay_sent),
      .ev_result_sent     (ev_result_sent),
      .ev_abort_sent      (ev_abort_sent),
      .ev_nack_sent       (ev_nack_sent),
      .ev_ecc_flagged     (ev_ecc_flagged),
      .ecc_corr           (ecc_corr),
      .ecc_uncorr         (ecc_uncorr)
  );

  // ==========================================================================
  // Error reporting
  // ==========================================================================

  int errors = 0;
  int lookups_checked = 0;
  int reads_done = 0;
  int writes_done = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("cycle %0d: %s", cycle, text);
  endfunction

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
  endtask

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================
  // Address, data and response channels run on their own with random gaps,
  // so transfers overlap and reach the slave in any channel order.

  int aw_gap_max = 3;
  int w_gap_max = 3;
  int ar_gap_max = 3;
  int b_stall_pct = 30;
  int r_stall_pct = 30;

  logic [15:0] aw_queue[$];
  logic [31:0] w_queue[$];
  logic [15:0] ar_queue[$];
  logic [1:0] b_results[$];
  logic [33:0] r_results[$];
  int writes_posted = 0;
  int writes_answered = 0;
  int reads_posted = 0;
  int reads_answered = 0;

  function automatic void bfm_flush();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_results.delete();
    r_results.delete();
    writes_posted = 0;
    writes_answered = 0;
    reads_posted = 0;
    reads_answered = 0;
  endfunction

  // Address write channel
  int aw_wait = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      aw_wait = 0;
    end else if (awvalid && !awready) begin
      // hold
    end else begin
      if (awvalid) void'(aw_queue.pop_front());
      awvalid <= 1'b0;
      if (aw_wait > 0) begin
        aw_wait--;
      end else if (aw_queue.size() > 0) begin
        awaddr  <= aw_queue[0];
        awvalid <= 1'b1;
        aw_wait = $urandom_range(0, aw_gap_max);
      end
    end
  end

  // Write data channel
  int w_wait = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      w_wait = 0;
    end else if (wvalid && !wready) begin
      // hold
    end else begin
      if (wvalid) void'(w_queue.pop_front());
      wvalid <= 1'b0;
      if (w_wait > 0) begin
        w_wait--;
      end else if (w_queue.size() > 0) begin
        wdata  <= w_queue[0];
        wvalid <= 1'b1;
        w_wait = $urandom_range(0, w_gap_max);
      end
    end
  end

  // Read address channel
  int ar_wait = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      ar_wait = 0;
    end else if (arvalid && !arready) begin
      // hold
    end else begin
      if (arvalid) void'(ar_queue.pop_front());
      arvalid <= 1'b0;
      if (ar_wait > 0) begin
        ar_wait--;
      end else if (ar_queue.size() > 0) begin
        araddr  <= ar_queue[0];
        arvalid <= 1'b1;
        ar_wait = $urandom_range(0, ar_gap_max);
      end
    end
  end

  // Responses
  always @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
      rready <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        b_results.push_back(bresp);
        writes_answered++;
      end
      if (rvalid && rready) begin
        r_results.push_back({rresp, rdata});
        reads_answered++;
      end
      bready <= ($urandom_range(0, 99) >= b_stall_pct);
      rready <= ($urandom_range(0, 99) >= r_stall_pct);
    end
  end

  function automatic void post_write(input logic [15:0] addr, input logic [31:0] data);
    aw_queue.push_back(addr);
    w_queue.push_back(data);
    writes_posted++;
  endfunction

  function automatic void post_read(input logic [15:0] addr);
    ar_queue.push_back(addr);
    reads_posted++;
  endfunction

  task automatic wait_writes(input int limit = 2000);
    int waited = 0;
    while (writes_answered < writes_posted && waited < limit) begin
      step();
      waited++;
    end
    if (writes_answered < writes_posted) fail("write response timed out");
  endtask

  task automatic wait_reads(input int limit = 2000);
    int waited = 0;
    while (reads_answered < reads_posted && waited < limit) begin
      step();
      waited++;
    end
    if (reads_answered < reads_posted) fail("read response timed out");
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] want = OKAY);
    logic [1:0] resp;
    post_write(addr, data);
    wait_writes();
    if (b_results.size() == 0) return;
    resp = b_results.pop_front();
    writes_done++;
    if (resp !== want) fail($sformatf("write %04h: bresp %b, expected %b", addr, resp, want));
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] want = OKAY);
    logic [33:0] result;
    post_read(addr);
    wait_reads();
    data = 'x;
    if (r_results.size() == 0) return;
    result = r_results.pop_front();
    reads_done++;
    data = result[31:0];
    if (result[33:32] !== want)
      fail($sformatf("read %04h: rresp %b, expected %b", addr, result[33:32], want));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want,
                             input string what = "");
    logic [31:0] data;
    axi_read(addr, data);
    if (data !== want) fail($sformatf("read %04h %s: %08h, expected %08h", addr, what, data, want));
  endtask

  // ==========================================================================
  // Group model
  // ==========================================================================

  typedef struct {
    logic [63:0] members;
    logic [63:0] masks[8];
    logic [`KAY_FMT_W-1:0] in_fmt;
    logic [`KAY_FMT_W-1:0] out_fmt;
    logic        sat;
    logic [6:0]  in_scale;
    logic [6:0]  out_scale;
    logic [6:0]  quota;
    logic [23:0] timeout;
    logic [15:0] base;
    logic [1:0]  role;
    logic [63:0] children;
    logic [31:0] cfg1;
    logic [23:0] ptimeout;
    logic [3:0]  retries;
    logic [15:0] delay;
    logic [2:0]  reduce;
    logic [1:0]  coll;
    logic [31:0] alt;
  } context_t;

  typedef struct {
    logic [1:0] status;
    logic [7:0] generation;
    context_t   ctx;
  } group_view_t;

  group_view_t view_now[GROUPS];
  group_view_t view_old[GROUPS];
  longint window_lo[GROUPS];
  longint window_hi[GROUPS];

  // Context staged for the next load of each group
  context_t staged;

  function automatic void model_reset();
    context_t empty;
    empty.members = '0;
    for (int p = 0; p < 8; p++) empty.masks[p] = '0;
    empty.in_fmt = '0;
    empty.out_fmt = '0;
    empty.sat = '0;
    empty.in_scale = '0;
    empty.out_scale = '0;
    empty.quota = '0;
    empty.timeout = '0;
    empty.base = '0;
    empty.role = '0;
    empty.children = '0;
    empty.cfg1 = '0;
    empty.ptimeout = '0;
    empty.retries = '0;
    empty.delay = '0;
    empty.reduce = '0;
    empty.coll = '0;
    empty.alt = '0;
    for (int g = 0; g < GROUPS; g++) begin
      view_now[g].status = `KAY_GSTAT_FREE;
      view_now[g].generation = '0;
      view_now[g].ctx = empty;
      view_old[g] = view_now[g];
      window_lo[g] = -10;
      window_hi[g] = -10;
    end
  endfunction

  function automatic void model_change(input int group, input group_view_t next, input int early,
                                       input int late);
    view_old[group]  = view_now[group];
    view_now[group]  = next;
    window_lo[group] = cycle - early;
    window_hi[group] = cycle + late;
  endfunction

  function automatic logic [MM-1:0] narrow(input logic [63:0] value);
    return value[MM-1:0];
  endfunction

  function automatic int popcount(input logic [63:0] value);
    int count = 0;
    for (int i = 0; i < 64; i++) count += value[i];
    return count;
  endfunction

  // Every input format but FP32
  function automatic logic [`KAY_FMT_W-1:0] random_in_fmt();
    logic [`KAY_FMT_W-1:0] fmt = $urandom_range(`KAY_FMT_E4M3, `KAY_FMT_MX_E5M2 - 1);
    return (fmt >= `KAY_FMT_FP32) ? fmt + 1'b1 : fmt;
  endfunction

  // The fields that an exact group needs
  function automatic context_t exact_context(input context_t ctx, input int quota);
    ctx.reduce = `KAY_REDUCE_EXACT;
    ctx.in_fmt = `KAY_FMT_E5M2;
    ctx.quota  = quota;
    return ctx;
  endfunction

  // Random valid context
  function automatic context_t random_context();
    context_t ctx;
    int port;
    logic [63:0] range;
    range = (MM == 64) ? '1 : ((64'd1 << MM) - 1);
    ctx.members = {$urandom(), $urandom()} & range;
    if ($urandom_range(0, 3) == 0) ctx.members = range;
    if (ctx.members == 0) ctx.members = 64'd1 << $urandom_range(0, MM - 1);
    for (int p = 0; p < 8; p++) ctx.masks[p] = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (ctx.members[bit_index]) begin
        port = $urandom_range(0, PORTS - 1);
        ctx.masks[port][bit_index] = 1'b1;
      end
    end
    ctx.in_fmt = random_in_fmt();
    ctx.out_fmt = $urandom_range(`KAY_FMT_E4M3, `KAY_FMT_FP16);
    ctx.sat = $urandom_range(0, 1);
    ctx.in_scale = $urandom();
    ctx.out_scale = $urandom();
    ctx.quota = $urandom_range(1, SLOTS);
    ctx.timeout = $urandom();
    ctx.base = $urandom();
    ctx.role = `KAY_ROLE_ROOT;
    ctx.children = '0;
    // Second port fields without their enables
    ctx.cfg1 = $urandom() & ~(32'h1 << `KAY_CFG1_PARENT2_EN);
    ctx.alt = $urandom() & 32'h7777_7777;
    ctx.ptimeout = $urandom();
    ctx.retries = $urandom();
    ctx.delay = $urandom();
    ctx.reduce = $urandom_range(`KAY_REDUCE_SUM, `KAY_REDUCE_MAX);
    if ($urandom_range(0, 3) == 0) ctx = exact_context(ctx, $urandom_range(2, SLOTS));
    ctx.coll = `KAY_COLL_ALLREDUCE;
    return ctx;
  endfunction

  // Context as a group keeps it: a root has no uplink and no parent timeout
  function automatic context_t stored(input context_t ctx);
    context_t kept = ctx;
    kept.cfg1 &= CFG1_FIELDS;
    kept.alt &= ALT_FIELDS;
    if (ctx.role == `KAY_ROLE_ROOT) begin
      kept.cfg1 &= 32'hFF00_0000;
      kept.ptimeout = '0;
    end
    return kept;
  endfunction

  function automatic logic [31:0] cfg0_word(input context_t ctx);
    return {
      1'b0,
      ctx.quota,
      1'b0,
      ctx.out_scale,
      1'b0,
      ctx.in_scale,
      1'b0,
      ctx.sat,
      ctx.out_fmt[1:0],
      ctx.in_fmt[1:0],
      ctx.role
    };
  endfunction

  // Operator, the high bit of each format code, the exact flag and the collective
  function automatic logic [31:0] cfg2_word(input context_t ctx);
    return {
      22'd0,
      ctx.coll,
      1'b0,
      ctx.reduce[`KAY_REDUCE_EXACT_BIT],
      ctx.out_fmt[2],
      ctx.in_fmt[2],
      2'd0,
      ctx.reduce[1:0]
    };
  endfunction

  // Writes every staging register, back to back
  task automatic stage_context(input context_t ctx);
    post_write(`KAY_REG_MEMBER_LO, ctx.members[31:0]);
    post_write(`KAY_REG_MEMBER_HI, ctx.members[63:32]);
    post_write(`KAY_REG_CHILD_LO, ctx.children[31:0]);
    post_write(`KAY_REG_CHILD_HI, ctx.children[63:32]);
    post_write(`KAY_REG_CFG0, cfg0_word(ctx));
    post_write(`KAY_REG_CFG1, ctx.cfg1);
    post_write(`KAY_REG_TIMEOUT, {8'd0, ctx.timeout});
    post_write(`KAY_REG_PTIMEOUT, {4'd0, ctx.retries, ctx.ptimeout});
    post_write(`KAY_REG_BASE_CHUNK, {16'd0, ctx.base});
    post_write(`KAY_REG_RETRY, {16'd0, ctx.delay});
    post_write(`KAY_REG_CFG2, cfg2_word(ctx));
    post_write(`KAY_REG_ALT_PORTS, ctx.alt);
    for (int p = 0; p < PORTS; p++) begin
      post_write(16'(`KAY_REG_PORT_MASK + 8 * p), ctx.masks[p][31:0]);
      post_write(16'(`KAY_REG_PORT_MASK + 8 * p + 4), ctx.masks[p][63:32]);
    end
    wait_writes();
    while (b_results.size() > 0) begin
      if (b_results.pop_front() !== OKAY) fail("staging write answered SLVERR");
      writes_done++;
    end
    staged = ctx;
  endtask

  // Reads every staging register and compares
  task automatic check_staging(input context_t ctx, input string what);
    expect_read(`KAY_REG_MEMBER_LO, ctx.members[31:0], {what, " MEMBER_LO"});
    expect_read(`KAY_REG_MEMBER_HI, ctx.members[63:32], {what, " MEMBER_HI"});
    expect_read(`KAY_REG_CHILD_LO, ctx.children[31:0], {what, " CHILD_LO"});
    expect_read(`KAY_REG_CHILD_HI, ctx.children[63:32], {what, " CHILD_HI"});
    expect_read(`KAY_REG_CFG0, cfg0_word(ctx), {what, " CFG0"});
    expect_read(`KAY_REG_CFG1, ctx.cfg1 & CFG1_FIELDS, {what, " CFG1"});
    expect_read(`KAY_REG_ALT_PORTS, ctx.alt & ALT_FIELDS, {what, " ALT_PORTS"});
    expect_read(`KAY_REG_TIMEOUT, {8'd0, ctx.timeout}, {what, " TIMEOUT"});
    expect_read(`KAY_REG_PTIMEOUT, {4'd0, ctx.retries, ctx.ptimeout}, {what, " PTIMEOUT"});
    expect_read(`KAY_REG_BASE_CHUNK, {16'd0, ctx.base}, {what, " BASE_CHUNK"});
    expect_read(`KAY_REG_RETRY, {16'd0, ctx.delay}, {what, " RETRY"});
    expect_read(`KAY_REG_CFG2, cfg2_word(ctx), {what, " CFG2"});
    for (int p = 0; p < PORTS; p++) begin
      expect_read(16'(`KAY_REG_PORT_MASK + 8 * p), ctx.masks[p][31:0], {what, " PORT_MASK_LO"});
      expect_read(16'(`KAY_REG_PORT_MASK + 8 * p + 4), ctx.masks[p][63:32], {what, " PORT_MASK_HI"
                  });
    end
  endtask

  // ==========================================================================
  // Tracker responder
  // ==========================================================================

  int tracker_ready_max = 4;
  int tracker_done_min = 1;
  int tracker_done_max = 12;
  int slots_held[GROUPS];
  int ctl_loads = 0;
  int ctl_teardowns = 0;
  int rep_writes = 0;
  int rep_strided_writes = 0;
  logic expect_rep = 1'b0;

  // Pending answer
  logic pending = 1'b0;
  logic pending_op;
  logic [7:0] pending_group;
  int pending_wait;
  int ready_wait = 0;

  // Bit 8 tells that the group is expected to become free
  logic [8:0] freed_requests[$];

  always @(posedge clk) begin
    group_view_t next;
    logic [8:0] request;
    ctl_done_valid <= 1'b0;
    freed_valid <= 1'b0;
    if (!rst_n) begin
      ctl_ready <= 1'b0;
      pending = 1'b0;
      ready_wait = 0;
      freed_requests.delete();
    end else begin
      // Request handshake
      if (ctl_valid && ctl_ready) begin
        if (pending) fail("second control request before the first was answered");
        pending = 1'b1;
        pending_op = ctl_op;
        pending_group = ctl_group;
        pending_wait = $urandom_range(tracker_done_min, tracker_done_max);
        if (ctl_op == `KAY_CTL_LOAD) begin
          ctl_loads++;
          if (ctl_generation !== view_now[ctl_group].generation + 8'd1)
            fail($sformatf(
                 "load of group %0d with generation %0d, expected %0d",
                 ctl_group,
                 ctl_generation,
                 view_now[ctl_group].generation + 8'd1
                 ));
          if (ctl_base !== staged.base)
            fail($sformatf(
                 "load of group %0d with base %04h, expected %04h", ctl_group, ctl_base, staged.base
                 ));
        end else begin
          ctl_teardowns++;
        end
      end
      ctl_ready <= 1'b0;
      if (ctl_valid && !(ctl_ready)) begin
        if (ready_wait == 0) begin
          ready_wait = $urandom_range(1, tracker_ready_max + 1);
          // The teardown is visible from its request on
          if (ctl_op == `KAY_CTL_TEARDOWN) begin
            next = view_now[ctl_group];
            next.status = `KAY_GSTAT_DRAINING;
            model_change(ctl_group, next, 6, 2);
          end
        end
        ready_wait--;
        if (ready_wait == 0) ctl_ready <= 1'b1;
      end

      // Answer
      if (pending && !(ctl_valid && ctl_ready)) begin
        if (pending_wait > 0) begin
          pending_wait--;
        end else begin
          pending = 1'b0;
          ctl_done_valid <= 1'b1;
          ctl_done_group <= pending_group;
          if (pending_op == `KAY_CTL_LOAD) begin
            next.status = `KAY_GSTAT_ACTIVE;
            next.generation = view_now[pending_group].generation + 8'd1;
            next.ctx = stored(staged);
            model_change(pending_group, next, 2, 2);
          end else if (slots_held[pending_group] == 0) begin
            freed_requests.push_front({1'b1, pending_group});
          end
        end
      end

      // Frees, one per cycle
      if (freed_requests.size() > 0) begin
        request = freed_requests.pop_front();
        freed_valid <= 1'b1;
        freed_group <= request[7:0];
        if (request[8]) begin
          next = view_now[request[7:0]];
          next.status = `KAY_GSTAT_FREE;
          model_change(request[7:0], next, 2, 4);
        end
      end

      // Mask copy
      if (rep_wr_valid) begin
        rep_writes++;
        if (!expect_rep) fail("replicator write without an accepted load");
        for (int p = 0; p < PORTS; p++) begin
          if (rep_wr_port_members[p*MM+:MM] !== narrow(staged.masks[p]))
            fail($sformatf(
                 "replicator mask of port %0d for group %0d: %h, expected %h",
                 p,
                 rep_wr_group,
                 rep_wr_port_members[p*MM+:MM],
                 narrow(
                     staged.masks[p]
                 )
                 ));
        end
        begin
          automatic context_t kept = stored(staged);
          if (rep_wr_children !== narrow(kept.children) || rep_wr_role !== kept.role ||
              rep_wr_parent_port !== kept.cfg1[2:0] || rep_wr_uplink_rank !== kept.cfg1[13:8] ||
              rep_wr_uplink_group !== kept.cfg1[23:16] || rep_wr_epoch !== kept.cfg1[31:24])
            fail($sformatf("replicator tree fields of group %0d differ", rep_wr_group));
          if (rep_wr_reduce !== kept.reduce)
            fail($sformatf("replicator operator of group %0d is %0d, expected %0d", rep_wr_group,
                           rep_wr_reduce, kept.reduce));
          if (rep_wr_parent2_port !== kept.cfg1[`KAY_CFG1_PARENT2] ||
              rep_wr_parent2_en !== kept.cfg1[`KAY_CFG1_PARENT2_EN] ||
              rep_wr_alt !== kept.alt[4*PORTS-1:0])
            fail($sformatf("replicator second tree fields of group %0d differ", rep_wr_group));
          if (!link_valid || !link_load || link_group !== rep_wr_group)
            fail($sformatf("load of group %0d without its uplink reset", rep_wr_group));
          if (rep_wr_coll !== kept.coll)
            fail($sformatf("replicator collective of group %0d is %0d, expected %0d", rep_wr_group,
                           rep_wr_coll, kept.coll));
          if (kept.coll != `KAY_COLL_ALLREDUCE) rep_strided_writes++;
        end
      end
    end
  end

  // Frees a draining group whose slots have gone
  task automatic release_group(input int group);
    slots_held[group] = 0;
    freed_requests.push_back({1'b1, 8'(group)});
    step(2);
  endtask

  // ==========================================================================
  // Lookup driver and checker
  // ==========================================================================

  logic lookups_on = 1'b0;
  int lookup_groups[$];
  longint lookup_time[$];
  logic [11:0] lookup_request[$];
  int lk_ready_low = 0;
  int lookups_sent = 0;
  int down_pct = 0;
  int down_checked = 0;
  int reduce_lookups[8] = '{default: 0};
  int coll_lookups[4] = '{default: 0};

  localparam logic [`KAY_REDUCE_W-1:0] OPERATORS[4] = '{
      `KAY_REDUCE_SUM,
      `KAY_REDUCE_MIN,
      `KAY_REDUCE_MAX,
      `KAY_REDUCE_EXACT
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_valid <= 1'b0;
      lookup_time.delete();
      lookup_request.delete();
    end else begin
      if (!lk_ready) lk_ready_low++;
      if (lk_valid && lk_ready) begin
        lookup_time.push_back(cycle);
        lookup_request.push_back({lk_down, lk_port, lk_group});
        lookups_sent++;
      end
      if (!(lk_valid && !lk_ready)) begin
        lk_valid <= lookups_on;
        lk_down  <= ($urandom_range(0, 99) < down_pct);
        lk_port  <= $urandom_range(0, PORTS - 1);
        if (lookup_groups.size() > 0 && $urandom_range(0, 3) != 0)
          lk_group <= lookup_groups[$urandom_range(0, lookup_groups.size()-1)];
        else lk_group <= $urandom();
      end
    end
  end

  // Port p whose enabled second port is the given port, or -1
  function automatic int alt_owner(input context_t ctx, input int port);
    for (int p = 0; p < PORTS; p++) begin
      if (ctx.alt[4*p+3] && ctx.alt[4*p+:3] == 3'(port)) return p;
    end
    return -1;
  endfunction

  function automatic string compare_view(input group_view_t view, input int port);
    logic valid;
    valid = (view.status != `KAY_GSTAT_FREE);
    if (lk_group_valid !== valid) return "group_valid";
    if (lk_draining !== (view.status == `KAY_GSTAT_DRAINING)) return "draining";
    if (lk_generation !== view.generation) return "generation";
    if (!valid) begin
      if (lk_members !== '0 || lk_port_members !== '0) return "masks of a free group";
      if (lk_children !== '0 || lk_role !== `KAY_ROLE_ROOT || lk_parent_port !== '0 ||
          lk_epoch !== '0 || lk_uplink_rank !== '0 || lk_ptimeout !== '0 ||
          lk_retry_limit !== '0 || lk_retry_delay !== '0 || lk_reduce !== `KAY_REDUCE_SUM ||
          lk_coll !== `KAY_COLL_ALLREDUCE || lk_parent2_port !== '0 || lk_parent2_en !== 1'b0 ||
          lk_alt_valid !== 1'b0 || lk_alt_of !== '0)
        return "tree fields of a free group";
      return "";
    end
    if (lk_children !== narrow(view.ctx.children)) return "children";
    if (lk_role !== view.ctx.role) return "role";
    if (lk_parent_port !== view.ctx.cfg1[2:0]) return "parent port";
    if (lk_uplink_rank !== view.ctx.cfg1[13:8]) return "uplink rank";
    if (lk_epoch !== view.ctx.cfg1[31:24]) return "epoch";
    if (lk_ptimeout !== view.ctx.ptimeout) return "parent timeout";
    if (lk_retry_limit !== view.ctx.retries) return "retry limit";
    if (lk_retry_delay !== view.ctx.delay) return "retry delay";
    if (lk_reduce !== view.ctx.reduce) return "operator";
    if (lk_coll !== view.ctx.coll) return "collective";
    if (lk_members !== narrow(view.ctx.members)) return "members";
    if (lk_parent2_port !== view.ctx.cfg1[`KAY_CFG1_PARENT2]) return "second parent port";
    if (lk_parent2_en !== view.ctx.cfg1[`KAY_CFG1_PARENT2_EN]) return "second parent enable";
    begin
      int alt_of = alt_owner(view.ctx, port);
      logic [63:0] want = view.ctx.masks[port];
      if (alt_of >= 0) want |= view.ctx.masks[alt_of];
      if (lk_alt_valid !== (alt_of >= 0)) return "alt valid";
      if (lk_alt_of !== ((alt_of >= 0) ? 3'(alt_of) : 3'd0)) return "alt of";
      if (lk_port_members !== narrow(want)) return "port members";
    end
    if (lk_in_fmt !== view.ctx.in_fmt) return "in_fmt";
    if (lk_out_fmt !== view.ctx.out_fmt) return "out_fmt";
    if (lk_in_scale !== view.ctx.in_scale) return "in_scale";
    if (lk_out_scale !== view.ctx.out_scale) return "out_scale";
    if (lk_sat_policy !== view.ctx.sat) return "sat_policy";
    if (lk_quota !== view.ctx.quota) return "quota";
    if (lk_member_count !== 7'(popcount(view.ctx.members))) return "member_count";
    if (lk_timeout !== view.ctx.timeout) return "timeout";
    return "";
  endfunction

  // Local group of an uplink group, or -1. Down lookups run only while no
  // load or teardown is under way, so the current view decides.
  function automatic int uplink_owner(input int uplink);
    for (int g = 0; g < GROUPS; g++) begin
      if (view_now[g].status != `KAY_GSTAT_FREE &&
          (view_now[g].ctx.role == `KAY_ROLE_LEAF || view_now[g].ctx.role == `KAY_ROLE_INTER) &&
          view_now[g].ctx.cfg1[23:16] == 8'(uplink))
        return g;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    longint sent;
    logic [11:0] request;
    int group;
    int port;
    int owner;
    string now_diff;
    string old_diff;
    if (rst_n && lk_resp_valid) begin
      if (lookup_time.size() == 0) begin
        fail("lookup response without a request");
      end else begin
        sent = lookup_time.pop_front();
        request = lookup_request.pop_front();
        group = request[7:0];
        port = request[10:8];
        lookups_checked++;
        if (lk_group_valid) begin
          reduce_lookups[lk_reduce]++;
          coll_lookups[lk_coll]++;
        end
        if (cycle - sent != `KAY_LOOKUP_LAT)
          fail($sformatf("lookup answered after %0d cycles", cycle - sent));
        if (lk_resp_port !== 3'(port)) fail("lookup answered for the wrong port");
        if (request[11]) begin
          down_checked++;
          owner = uplink_owner(group);
          if (owner < 0) begin
            if (lk_group_valid !== 1'b0 || lk_local_group !== 8'(group))
              fail($sformatf("down lookup of unmapped group %0d answered valid %b, local %0d",
                             group, lk_group_valid, lk_local_group));
          end else begin
            if (lk_local_group !== 8'(owner))
              fail($sformatf("down lookup of %0d answered local %0d, expected %0d", group,
                             lk_local_group, owner));
            now_diff = compare_view(view_now[owner], port);
            if (now_diff != "")
              fail($sformatf("down lookup of %0d (group %0d): %s differs", group, owner, now_diff));
          end
        end else begin
          if (lk_local_group !== 8'(group)) fail("lookup answered with another local group");
        now_diff = compare_view(view_now[group], port);
        old_diff = compare_view(view_old[group], port);
        if (sent > window_hi[group]) begin
          if (now_diff != "")
            fail($sformatf("lookup of group %0d port %0d: %s differs", group, port, now_diff));
        end else if (sent < window_lo[group]) begin
          if (old_diff != "")
            fail($sformatf(
                 "lookup of group %0d port %0d: %s differs from the old context",
                 group,
                 port,
                 old_diff
                 ));
        end else if (now_diff != "" && old_diff != "") begin
          fail($sformatf(
               "lookup of group %0d port %0d: neither the old nor the new context (%s)",
               group,
               port,
               now_diff
               ));
        end
        end
      end
    end
  end

  // ==========================================================================
  // Event model
  // ==========================================================================
  // Every input event is counted here in the cycle the block takes it, so
  // directed steps and the random driver share one model.

  localparam int COUNTERS2 = 6;
  localparam int GROUP_COUNTERS = 8;

  longint expect_count[8][COUNTERS];
  longint expect_count2[8][COUNTERS2];
  longint group_count[GROUPS][GROUP_COUNTERS];

  // Drops of each group, which the statistics count apart from decisions
  longint group_drops[GROUPS];
  logic [4:0] rec_flags[GROUPS];
  longint rec_done[GROUPS];
  longint rec_aborted[GROUPS];
  longint rec_toggles[GROUPS];
  int toggles_seen = 0;
  longint expect_corr = 0;
  longint expect_uncorr = 0;
  logic [31:0] err_info_model = '0;
  logic [15:0] err_chunk_model = '0;
  int err_captures = 0;
  int tree_errors = 0;
  int drops_taken = 0;
  int drop_stall_cycles = 0;

  function automatic void expect_reset();
    for (int p = 0; p < 8; p++) begin
      for (int c = 0; c < COUNTERS; c++) expect_count[p][c] = 0;
      for (int c = 0; c < COUNTERS2; c++) expect_count2[p][c] = 0;
    end
    for (int g = 0; g < GROUPS; g++) for (int c = 0; c < GROUP_COUNTERS; c++) group_count[g][c] = 0;
    for (int g = 0; g < GROUPS; g++) group_drops[g] = 0;
    expect_corr   = 0;
    expect_uncorr = 0;
  endfunction

  function automatic void record_reset();
    for (int g = 0; g < GROUPS; g++) begin
      rec_flags[g] = '0;
      rec_done[g] = 0;
      rec_aborted[g] = 0;
      rec_toggles[g] = 0;
    end
    err_info_model = '0;
    err_chunk_model = '0;
  endfunction

  function automatic int ones(input logic [2*PORTS-1:0] value);
    int count = 0;
    for (int i = 0; i < 2 * PORTS; i++) count += value[i];
    return count;
  endfunction

  // Per-group counter of a decision, or -1
  function automatic int group_counter_of(input logic [3:0] outcome);
    case (outcome)
      `KAY_RSN_ACCEPTED: return `KAY_GCNT_ACCEPTED;
      `KAY_RSN_ERRORED, `KAY_RSN_LENGTH, `KAY_RSN_KEEP, `KAY_RSN_PROTOCOL, `KAY_RSN_UNKNOWN:
      return `KAY_GCNT_FAULT;
      `KAY_RSN_DUPLICATE, `KAY_RSN_LATE, `KAY_RSN_REPLAY, `KAY_RSN_REACK:
      return `KAY_GCNT_REDUNDANT;
      `KAY_RSN_BUSY, `KAY_RSN_DRAINING: return `KAY_GCNT_NACKED;
      default: return -1;
    endcase
  endfunction

  function automatic logic dec_is_error(input logic [3:0] outcome);
    return !(outcome inside {`KAY_RSN_ACCEPTED, `KAY_RSN_BUSY, `KAY_RSN_DRAINING,
                             `KAY_RSN_PARENT_NACK});
  endfunction

  always @(posedge clk) begin
    int found;
    logic [31:0] pick_info;
    logic [15:0] pick_chunk;
    if (rst_n) begin
      // Clears take effect before the events of their own cycle
      if (dut.counter_clear) expect_reset();
      if (dut.err_clear) err_info_model[7:6] = 2'b00;
      if (dut.load_valid) begin
        rec_flags[dut.load_group] = '0;
        rec_done[dut.load_group] = 0;
        rec_aborted[dut.load_group] = 0;
        rec_toggles[dut.load_group] = 0;
      end

      // Errors in priority order
      found = 0;
      pick_info = '0;
      pick_chunk = '0;

      for (int p = 0; p < PORTS; p++) begin
        if (drop_valid[p] && !drop_ready[p]) drop_stall_cycles++;
        if (drop_valid[p] && drop_ready[p]) begin
          drops_taken++;
          expect_count[p][drop_reason[p*4+:4]]++;
          group_count[drop_group[p*8+:8]][`KAY_GCNT_FAULT]++;
          group_drops[drop_group[p*8+:8]]++;
          if (found == 0) begin
            pick_info = {drop_rank[p*8+:8], drop_group[p*8+:8], 5'd0, 3'(p), 4'd0,
                         drop_reason[p*4+:4]};
            pick_chunk = drop_chunk[p*16+:16];
          end
          found++;
        end
      end

      if (dec_valid) begin
        int counter;
        if (dec_outcome == `KAY_RSN_ACCEPTED) begin
          if (dec_opcode == `KAY_OP_CONTRIB) expect_count[dec_port][0]++;
        end else if (dec_outcome == `KAY_RSN_REPLAY || dec_outcome == `KAY_RSN_REACK) begin
          expect_count[dec_port][`KAY_RSN_LATE]++;
        end else if (dec_outcome == `KAY_RSN_PARENT_NACK) begin
          expect_count2[dec_port][`KAY_CNT2_PARENT_NACK]++;
        end else if (dec_outcome < `KAY_RSN_PARENT_NACK) begin
          expect_count[dec_port][dec_outcome]++;
        end
        counter = group_counter_of(dec_outcome);
        if (counter >= 0) group_count[dec_group][counter]++;
        if (dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode == `KAY_OP_RESULT && dec_ecc_flag)
          rec_flags[dec_group][1] = 1'b1;
        if (dec_is_error(dec_outcome)) begin
          if (found == 0) begin
            pick_info = {2'b00, dec_rank, dec_wire_group, 5'd0, dec_port, 4'd0, dec_outcome};
            pick_chunk = dec_chunk;
          end
          found++;
        end
      end

      for (int i = 0; i < 2 * PORTS; i++) begin
        if (ecc_uncorr[i]) begin
          if (found == 0) begin
            pick_info = {16'd0, 5'd0, 3'(i % PORTS), 2'b00, 2'd1, 4'd0};
            pick_chunk = '0;
          end
          found++;
        end
      end

      if (gev_valid) begin
        if (gev_completed) begin
          group_count[gev_group][`KAY_GCNT_COMPLETED]++;
          rec_done[gev_group]++;
          if (gev_saturated) begin
            group_count[gev_group][`KAY_GCNT_SATURATED]++;
            rec_flags[gev_group][0] = 1'b1;
          end
          if (gev_range) rec_flags[gev_group][4] = 1'b1;
        end
        if (gev_aborted) begin
          group_count[gev_group][`KAY_GCNT_ABORTED]++;
          rec_aborted[gev_group]++;
          rec_flags[gev_group][2] = 1'b1;
        end
        if (gev_ecc) rec_flags[gev_group][1] = 1'b1;
        if (gev_tree_error) begin
          group_count[gev_group][`KAY_GCNT_TREE_ERROR]++;
          rec_flags[gev_group][3] = 1'b1;
          tree_errors++;
          if (found == 0) begin
            pick_info = {8'd0, gev_group, 8'd0, 2'b00, 2'd2, 4'd0};
            pick_chunk = gev_chunk;
          end
          found++;
        end
      end

      if (found > 0) begin
        if (!err_info_model[7]) begin
          err_info_model = pick_info;
          err_info_model[6] = (found > 1);
          err_info_model[7] = 1'b1;
          err_chunk_model = pick_chunk;
          err_captures++;
        end else begin
          err_info_model[6] = 1'b1;
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (ev_result_sent[p]) expect_count[p][`KAY_CNT_RESULT_SENT]++;
        if (ev_abort_sent[p]) expect_count[p][`KAY_CNT_ABORT_SENT]++;
        if (ev_nack_sent[p]) expect_count[p][`KAY_CNT_NACK_SENT]++;
        if (ev_ecc_flagged[p]) expect_count[p][`KAY_CNT_ECC_FLAGGED]++;
        if (ev_partial_sent[p]) expect_count2[p][`KAY_CNT2_PARTIAL_SENT]++;
        if (ev_ack_sent[p]) expect_count2[p][`KAY_CNT2_ACK_SENT]++;
        if (ev_status_sent[p]) expect_count2[p][`KAY_CNT2_STATUS_SENT]++;
        if (ev_replay_sent[p]) expect_count2[p][`KAY_CNT2_REPLAY_SENT]++;
      end
      if (tog_valid) begin
        if (tog_port < PORTS) expect_count2[tog_port][`KAY_CNT2_UPLINK_LEFT]++;
        rec_toggles[tog_group]++;
        toggles_seen++;
      end
      expect_corr += ones(ecc_corr);
      expect_uncorr += ones(ecc_uncorr);
    end
  end

  // ==========================================================================
  // Random event driver
  // ==========================================================================

  logic events_on = 1'b0;
  int collide_pct = 50;
  int drop_pct = 50;
  int uncorr_pct = 2;
  int event_groups[$];

  // Drives zeros once when stopped, so that a test can then drive events itself
  logic events_driving = 1'b0;

  function automatic logic [7:0] event_group();
    if (event_groups.size() > 0 && $urandom_range(0, 4) != 0)
      return 8'(event_groups[$urandom_range(0, event_groups.size() - 1)]);
    return $urandom();
  endfunction

  always @(posedge clk) begin
    int port;
    if (!rst_n) begin
      drop_valid      <= '0;
      dec_valid       <= 1'b0;
      gev_valid       <= 1'b0;
      ev_result_sent  <= '0;
      ev_abort_sent   <= '0;
      ev_nack_sent    <= '0;
      ev_ecc_flagged  <= '0;
      ev_partial_sent <= '0;
      ev_ack_sent     <= '0;
      ev_status_sent  <= '0;
      ev_replay_sent  <= '0;
      ecc_corr        <= '0;
      ecc_uncorr      <= '0;
      tog_valid       <= 1'b0;
      events_driving = 1'b0;
    end else if (!events_on) begin
      if (events_driving) begin
        // A drop not yet taken is held until it is
        logic [PORTS-1:0] held;
        held = drop_valid & ~drop_ready;
        drop_valid <= held;
        events_driving = |held;
        dec_valid       <= 1'b0;
        gev_valid       <= 1'b0;
        ev_result_sent  <= '0;
        ev_abort_sent   <= '0;
        ev_nack_sent    <= '0;
        ev_ecc_flagged  <= '0;
        ev_partial_sent <= '0;
        ev_ack_sent     <= '0;
        ev_status_sent  <= '0;
        ev_replay_sent  <= '0;
        ecc_corr        <= '0;
        ecc_uncorr      <= '0;
        tog_valid       <= 1'b0;
      end
    end else begin
      logic [PORTS-1:0] drops;
      logic [PORTS*4-1:0] reasons;
      logic [PORTS*8-1:0] groups;
      logic [3:0] outcome;
      events_driving = 1'b1;
      drops   = drop_valid;
      reasons = drop_reason;
      groups  = drop_group;
      for (int p = 0; p < PORTS; p++) begin
        if (!drop_valid[p] || drop_ready[p]) begin
          drops[p] = ($urandom_range(0, 99) < drop_pct);
          reasons[p*4+:4] = $urandom_range(1, 7);
          groups[p*8+:8] = event_group();
          if (drops[p]) begin
            drop_chunk[p*16+:16] <= $urandom();
            drop_rank[p*8+:8] <= $urandom();
          end
        end
      end
      drop_valid  <= drops;
      drop_reason <= reasons;
      drop_group  <= groups;

      port = $urandom_range(0, PORTS - 1);
      outcome = $urandom_range(0, 14);
      dec_valid      <= ($urandom_range(0, 3) != 0);
      dec_port       <= port;
      dec_outcome    <= outcome;
      dec_opcode     <= ($urandom_range(0, 1) == 0) ? `KAY_OP_CONTRIB : 4'($urandom_range(1, 5));
      dec_chunk      <= $urandom();
      dec_rank       <= $urandom();
      dec_ecc_flag   <= $urandom();
      dec_wire_group <= $urandom();
      // Often hit the group and counter of an ingress drop on the same port
      if ($urandom_range(0, 99) < collide_pct) begin
        dec_group   <= groups[port*8+:8];
        dec_outcome <= (outcome == 0) ? 4'd0 : reasons[port*4+:4];
      end else begin
        dec_group <= event_group();
      end

      gev_valid      <= ($urandom_range(0, 2) == 0);
      gev_group      <= event_group();
      gev_chunk      <= $urandom();
      gev_completed  <= $urandom();
      gev_aborted    <= $urandom();
      gev_saturated  <= $urandom();
      gev_range      <= $urandom();
      gev_ecc        <= $urandom();
      gev_tree_error <= ($urandom_range(0, 3) == 0);

      ev_result_sent  <= $urandom();
      ev_abort_sent   <= $urandom();
      ev_nack_sent    <= $urandom();
      ev_ecc_flagged  <= $urandom();
      ev_partial_sent <= $urandom();
      ev_ack_sent     <= $urandom();
      ev_status_sent  <= $urandom();
      ev_replay_sent  <= $urandom();
      ecc_corr        <= {$urandom(), $urandom()};
      for (int i = 0; i < 2 * PORTS; i++) ecc_uncorr[i] <= ($urandom_range(0, 99) < uncorr_pct);

      tog_valid <= ($urandom_range(0, 3) == 0);
      tog_group <= event_group();
      tog_port  <= $urandom();
    end
  end

  task automatic stop_events();
    events_on = 1'b0;
    while (events_driving) step();
    step(4);
  endtask

  function automatic logic [31:0] saturate(input longint value);
    return (value > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : value[31:0];
  endfunction

  function automatic logic [15:0] group_counter_addr(input int group, input int counter);
    return 16'(`KAY_REG_GROUP_CNT + 'h20 * group + 4 * counter);
  endfunction

  task automatic check_counters(input string what);
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < COUNTERS; c++) begin
        expect_read(16'(`KAY_REG_PORT_CNT + 'h40 * p + 4 * c), saturate(expect_count[p][c]),
                    $sformatf("%s counter %0d of port %0d", what, c, p));
        expect_read(16'(`KAY_REG_PORT_CNT2 + 'h40 * p + 4 * c),
                    (c < COUNTERS2) ? saturate(expect_count2[p][c]) : 32'd0, $sformatf(
                    "%s second-set counter %0d of port %0d", what, c, p));
      end
    end
    expect_read(`KAY_REG_ECC_CORR, saturate(expect_corr), {what, " ECC_CORR"});
    expect_read(`KAY_REG_ECC_UNCORR, saturate(expect_uncorr), {what, " ECC_UNCORR"});
  endtask

  task automatic check_group_counters(input int group, input string what);
    for (int c = 0; c < GROUP_COUNTERS; c++)
      expect_read(group_counter_addr(group, c), saturate(group_count[group][c]), $sformatf(
                  "%s group %0d counter %0d", what, group, c));
  endtask

  task automatic check_record(input int group, input string what);
    axi_write(`KAY_REG_GROUP_SEL, group);
    expect_read(`KAY_REG_GROUP_REC, {27'd0, rec_flags[group]}, $sformatf(
                "%s GROUP_REC of %0d", what, group));
    expect_read(`KAY_REG_GROUP_DONE, saturate(rec_done[group]), $sformatf(
                "%s GROUP_DONE of %0d", what, group));
    expect_read(`KAY_REG_GROUP_ABRT, saturate(rec_aborted[group]), $sformatf(
                "%s GROUP_ABRT of %0d", what, group));
    expect_read(`KAY_REG_GROUP_TOGGLES, saturate(rec_toggles[group]), $sformatf(
                "%s GROUP_TOGGLES of %0d", what, group));
  endtask

  task automatic check_first_error(input string what);
    expect_read(`KAY_REG_ERR_INFO, err_info_model, {what, " ERR_INFO"});
    expect_read(`KAY_REG_ERR_CHUNK, {16'd0, err_chunk_model}, {what, " ERR_CHUNK"});
  endtask

  // A read while events land lies between the counts before and after it.
  // Ingress drops still held in the per-port queues are not yet counted.
  task automatic read_group_counter_live(input int group, input int counter);
    logic [31:0] data;
    longint low;
    longint high;
    low = group_count[group][counter];
    if (counter == `KAY_GCNT_FAULT) low -= 4 * PORTS;
    axi_read(group_counter_addr(group, counter), data);
    high = group_count[group][counter];
    if (data < saturate(low) || data > saturate(high))
      fail($sformatf("live read of group %0d counter %0d: %0d outside %0d to %0d", group, counter,
                     data, low, high));
  endtask


  // ==========================================================================
  // Commands
  // ==========================================================================

  // Writes CMD and waits for busy to fall, returns CMD_STATUS
  task automatic command(input logic [3:0] op, input int group, output logic [31:0] status);
    int polls = 0;
    axi_write(`KAY_REG_CMD, {op, 20'd0, 8'(group)});
    do begin
      axi_read(`KAY_REG_CMD_STATUS, status);
      polls++;
    end while (status[0] && polls < 500);
    if (status[0]) fail($sformatf("command %0d on group %0d still busy", op, group));
  endtask

  task automatic expect_state(input int group, input logic [1:0] status,
                              input logic [7:0] generation, input string what);
    axi_write(`KAY_REG_GROUP_SEL, group);
    expect_read(`KAY_REG_GROUP_STATE, {16'd0, generation, 6'd0, status}, $sformatf(
                "%s GROUP_STATE of %0d", what, group));
  endtask

  task automatic clear_interrupts();
    axi_write(`KAY_REG_INT_STATUS, INT_ALL);
  endtask

  // Loads a context and checks that it took
  task automatic load_group(input int group, input context_t ctx);
    logic [31:0] status;
    int loads_before;
    stage_context(ctx);
    loads_before = ctl_loads;
    expect_rep   = 1'b1;
    command(`KAY_CMD_LOAD, group, status);
    expect_rep = 1'b0;
    if (status !== 32'h4)
      fail($sformatf("load of group %0d: CMD_STATUS %08h, expected done", group, status));
    if (ctl_loads != loads_before + 1) fail($sformatf("load of group %0d not sent", group));
    expect_state(group, `KAY_GSTAT_ACTIVE, view_now[group].generation, "after load");
  endtask

  // Expects a refusal that changes nothing
  task automatic expect_refused(input logic [3:0] op, input int group, input string what);
    logic [31:0] status;
    int loads_before;
    int teardowns_before;
    int reps_before;
    logic [1:0] state_before;
    logic [7:0] generation_before;
    loads_before = ctl_loads;
    teardowns_before = ctl_teardowns;
    reps_before = rep_writes;
    state_before = view_now[group].status;
    generation_before = view_now[group].generation;
    clear_interrupts();
    command(op, group, status);
    if (status !== 32'h2) fail($sformatf("%s: CMD_STATUS %08h, expected refused", what, status));
    if (ctl_loads != loads_before || ctl_teardowns != teardowns_before || rep_writes != reps_before)
      fail($sformatf("%s: a refused command reached the tracker", what));
    expect_read(`KAY_REG_INT_STATUS, 32'h1 << `KAY_INT_CMD_REFUSED, {what, " INT_STATUS"});
    expect_state(group, state_before, generation_before, what);
  endtask

  // ==========================================================================
  // Test steps
  // ==========================================================================

  // Reset, then an access on every channel in the first cycle after it
  task automatic reset_and_first_access(input int cycles);
    logic [31:0] data;
    @(negedge clk);
    rst_n = 1'b0;
    bfm_flush();
    model_reset();
    expect_reset();
    record_reset();
    status_pending = '0;
    for (int g = 0; g < GROUPS; g++) slots_held[g] = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (awready || wready || arready || bvalid || rvalid || irq)
        fail("AXI4-Lite handshake or irq active in reset");
      if (drop_ready !== '0) fail("drop_ready high in reset");
      if (status_valid) fail("status request in reset");
    end
    bfm_flush();
    // Present the first transfers with the reset release, away from the
    // rising edge so that the channel drivers see them in order
    @(negedge clk);
    awaddr  = `KAY_REG_INT_ENABLE;
    awvalid = 1'b1;
    wdata   = 32'h0;
    wvalid  = 1'b1;
    araddr  = `KAY_REG_STATUS;
    arvalid = 1'b1;
    rst_n   = 1'b1;
    aw_queue.push_back(`KAY_REG_INT_ENABLE);
    w_queue.push_back(32'h0);
    ar_queue.push_back(`KAY_REG_STATUS);
    writes_posted = 1;
    reads_posted  = 1;
    #1;
    if (!(awready && wready && arready)) fail("first cycle after reset: a channel is not ready");
    if (drop_ready !== '1) fail("first cycle after reset: a drop queue is not ready");
    wait_writes();
    wait_reads();
    if (b_results.size() != 1 || b_results[0] !== OKAY) fail("first write after reset failed");
    if (r_results.size() != 1 || r_results[0] !== {OKAY, 32'h1})
      fail("first read after reset did not return STATUS.ready");
    b_results.delete();
    r_results.delete();
    expect_read(`KAY_REG_ID, `KAY_ID_VALUE, "ID");
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] build;
    context_t ctx;
    $display("registers");
    build = {8'(MAX_MEMBERS), 8'(SLOTS), 8'(LANES), 4'd0, 4'(PORTS)};
    expect_read(`KAY_REG_BUILD, build, "BUILD");
    expect_read(`KAY_REG_STATUS, 32'h1, "STATUS");
    expect_read(`KAY_REG_INT_STATUS, 32'h0, "INT_STATUS after reset");
    expect_read(`KAY_REG_INT_ENABLE, 32'h0, "INT_ENABLE after reset");
    expect_read(`KAY_REG_CMD_STATUS, 32'h0, "CMD_STATUS after reset");

    // Write-only and reserved registers read zero
    expect_read(`KAY_REG_CMD, 32'h0, "CMD");
    expect_read(`KAY_REG_COUNTER_CLR, 32'h0, "COUNTER_CLR");
    axi_write(`KAY_REG_ERR_INFO, 32'hFFFF_FFFF);
    expect_read(`KAY_REG_ERR_INFO, 32'h0, "ERR_INFO");
    expect_read(`KAY_REG_ERR_CHUNK, 32'h0, "ERR_CHUNK");
    axi_write(`KAY_REG_ERR_CLR, 32'h1);
    expect_read(`KAY_REG_ERR_CLR, 32'h0, "ERR_CLR");
    expect_read(`KAY_REG_GROUP_REC, 32'h0, "GROUP_REC");
    expect_read(`KAY_REG_GROUP_DONE, 32'h0, "GROUP_DONE");
    expect_read(`KAY_REG_GROUP_ABRT, 32'h0, "GROUP_ABRT");
    expect_read(`KAY_REG_GROUP_LINK, 32'h0, "GROUP_LINK");
    axi_write(`KAY_REG_GROUP_LINK, 32'hFFFF_FFFF);
    expect_read(`KAY_REG_GROUP_LINK, 32'h0, "GROUP_LINK after write");
    expect_read(`KAY_REG_GROUP_TOGGLES, 32'h0, "GROUP_TOGGLES");
    axi_write(`KAY_REG_GROUP_CNT, 32'h1234_5678);
    expect_read(`KAY_REG_GROUP_CNT, 32'h0, "GROUP_CNT");
    expect_read(16'h2FFC, 32'h0, "GROUP_CNT middle");
    expect_read(16'h3FFC, 32'h0, "GROUP_CNT end");
    axi_write(`KAY_REG_PORT_CNT2, 32'h1);
    for (int c = 0; c < 16; c++)
      expect_read(16'(`KAY_REG_PORT_CNT2 + 'h40 * (PORTS - 1) + 4 * c), 32'h0, "second set");

    // Read-only registers ignore writes
    axi_write(`KAY_REG_ID, 32'h0);
    expect_read(`KAY_REG_ID, `KAY_ID_VALUE, "ID after write");
    axi_write(`KAY_REG_BUILD, 32'h0);
    expect_read(`KAY_REG_BUILD, build, "BUILD after write");
    expect_read(`KAY_REG_VERSION, 32'h0000_0104, "VERSION");
    axi_write(`KAY_REG_VERSION, 32'h0);
    expect_read(`KAY_REG_VERSION, 32'h0000_0104, "VERSION after write");

    // Unmapped addresses
    axi_read(16'h0038, data, SLVERR);
    axi_read(16'h002C, data, SLVERR);
    axi_read(16'h004C, data, SLVERR);
    axi_read(16'h0064, data, SLVERR);
    axi_read(16'h0130, data, SLVERR);
    axi_read(16'h0180, data, SLVERR);
    axi_read(16'h1400, data, SLVERR);
    axi_read(16'h4000, data, SLVERR);
    axi_read(16'hFFFC, data, SLVERR);
    axi_write(16'h0038, 32'h1, SLVERR);
    axi_write(16'h4000, 32'h1, SLVERR);
    if (PORTS < 8) begin
      axi_read(16'(`KAY_REG_PORT_MASK + 8 * PORTS), data, SLVERR);
      axi_write(16'(`KAY_REG_PORT_MASK + 8 * PORTS + 4), 32'h1, SLVERR);
      axi_read(16'(`KAY_REG_PORT_CNT + 'h40 * PORTS), data, SLVERR);
      axi_read(16'(`KAY_REG_PORT_CNT + 'h40 * 8 - 4), data, SLVERR);
      axi_read(16'(`KAY_REG_PORT_CNT2 + 'h40 * PORTS), data, SLVERR);
    end

    // Staging registers hold every field, written and read back to back
    for (int round = 0; round < 3; round++) begin
      ctx = random_context();
      ctx.role = $urandom();
      ctx.children = {$urandom(), $urandom()};
      ctx.cfg1 = $urandom();
      ctx.ptimeout = $urandom();
      ctx.reduce = $urandom();
      ctx.coll = $urandom();
      ctx.alt = $urandom();
      ctx.members = {$urandom(), $urandom()};
      for (int p = 0; p < 8; p++) ctx.masks[p] = {$urandom(), $urandom()};
      stage_context(ctx);
      for (int p = PORTS; p < 8; p++) ctx.masks[p] = '0;
      ctx.alt &= ALT_FIELDS;
      check_staging(ctx, "staging");
    end

    // Other read-write registers
    axi_write(`KAY_REG_GROUP_SEL, 32'hFFFF_FF5A);
    expect_read(`KAY_REG_GROUP_SEL, 32'h5A, "GROUP_SEL");
    axi_write(`KAY_REG_INT_ENABLE, 32'hFFFF_FFFF);
    expect_read(`KAY_REG_INT_ENABLE, INT_ALL, "INT_ENABLE");
    axi_write(`KAY_REG_INT_ENABLE, 32'h0);
  endtask

  // Many writes and reads in flight with random channel order
  task automatic test_back_to_back();
    logic [31:0] values [$];
    logic [33:0] result;
    $display("back-to-back accesses");
    for (int pass = 0; pass < 4; pass++) begin
      aw_gap_max  = (pass == 0) ? 0 : 3;
      w_gap_max   = (pass == 0) ? 0 : ((pass == 2) ? 8 : 3);
      ar_gap_max  = (pass == 0) ? 0 : 3;
      b_stall_pct = (pass == 0) ? 0 : 40;
      r_stall_pct = (pass == 0) ? 0 : 40;
      values.delete();
      for (int i = 0; i < 16; i++) begin
        values.push_back($urandom());
        post_write(`KAY_REG_TIMEOUT, values[i]);
        post_write(`KAY_REG_BASE_CHUNK, values[i] >> 8);
      end
      wait_writes();
      while (b_results.size() > 0) begin
        if (b_results.pop_front() !== OKAY) fail("back-to-back write answered SLVERR");
        writes_done++;
      end
      for (int i = 0; i < 12; i++) begin
        post_read(`KAY_REG_TIMEOUT);
        post_read(`KAY_REG_ID);
        post_read(16'h0038);
      end
      wait_reads();
      for (int i = 0; i < 12; i++) begin
        result = r_results.pop_front();
        if (result !== {OKAY, 8'd0, values[15][23:0]}) fail("back-to-back read of TIMEOUT");
        result = r_results.pop_front();
        if (result !== {OKAY, `KAY_ID_VALUE}) fail("back-to-back read of ID");
        result = r_results.pop_front();
        if (result !== {SLVERR, 32'd0}) fail("back-to-back read of an unmapped address");
        reads_done += 3;
      end
      expect_read(`KAY_REG_BASE_CHUNK, {16'd0, 16'(values[15] >> 8)}, "back-to-back BASE_CHUNK");

      // Writes and reads mixed
      for (int i = 0; i < 8; i++) begin
        post_write(`KAY_REG_GROUP_SEL, i);
        post_read(`KAY_REG_ID);
      end
      wait_writes();
      wait_reads();
      while (b_results.size() > 0) void'(b_results.pop_front());
      while (r_results.size() > 0) begin
        if (r_results.pop_front() !== {OKAY, `KAY_ID_VALUE}) fail("mixed read of ID");
      end
      expect_read(`KAY_REG_GROUP_SEL, 32'd7, "mixed GROUP_SEL");
    end
    aw_gap_max  = 3;
    w_gap_max   = 3;
    ar_gap_max  = 3;
    b_stall_pct = 30;
    r_stall_pct = 30;
  endtask

  // Loads, refusals, read-back and teardown while lookups run at full rate
  task automatic test_groups();
    context_t ctx;
    context_t bad;
    logic [31:0] status;
    int group_a;
    int group_b;
    int group_c;
    int low_before;
    int reads;
    $display("group loads and refusals");
    group_a = $urandom_range(0, 255);
    group_b = (group_a + 1 + $urandom_range(0, 253)) % 256;
    group_c = (group_b + 1) % 256;
    if (group_c == group_a) group_c = (group_c + 1) % 256;
    lookup_groups = '{group_a, group_b, group_c};
    lookups_on = 1'b1;

    // A free group looks invalid
    step(20);

    // Load, check state and read back
    ctx = random_context();
    load_group(group_a, ctx);
    stage_context(random_context());
    low_before = lk_ready_low;
    command(`KAY_CMD_READ, group_a, status);
    if (status !== 32'h4) fail($sformatf("READ: CMD_STATUS %08h, expected done", status));
    if (lk_ready_low != low_before + 1)
      fail($sformatf("READ held lookups for %0d cycles", lk_ready_low - low_before));
    check_staging(stored(ctx), "read-back");

    // Refusals on the loaded group
    stage_context(random_context());
    expect_refused(`KAY_CMD_LOAD, group_a, "load of an active group");
    expect_refused(`KAY_CMD_READ, group_b, "read of a free group");
    expect_refused(`KAY_CMD_TEARDOWN, group_b, "teardown of a free group");
    expect_refused(4'd0, group_b, "command code 0");
    expect_refused(`KAY_CMD_LINK, group_b, "LINK of a free group");
    expect_refused(4'd5, group_b, "command code 5");
    expect_refused(4'd15, group_b, "command code 15");

    // Refused contexts
    ctx = random_context();
    bad = ctx;
    bad.in_fmt = `KAY_FMT_FP32;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "in_fmt fp32");
    bad = ctx;
    bad.in_fmt = 3'd7;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "in_fmt 7");
    for (int fmt = `KAY_FMT_MX_E4M3; fmt <= 7; fmt++) begin
      bad = ctx;
      bad.out_fmt = 3'(fmt);
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group_b, $sformatf("out_fmt %0d", fmt));
    end
    bad = ctx;
    bad.quota = 0;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "quota 0");
    bad = ctx;
    bad.quota = SLOTS + 1;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "quota above SLOTS");
    bad = ctx;
    bad.role = `KAY_ROLE_LEAF;
    bad.ptimeout = 0;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "leaf without parent timeout");
    bad = ctx;
    bad.children[$urandom_range(0, 63)] = 1'b1;
    bad.retries = 0;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "child bit");
    bad = ctx;
    bad.role = 2'd3;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "role 3");
    bad = ctx;
    bad.members = '0;
    for (int p = 0; p < 8; p++) bad.masks[p] = '0;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group_b, "empty member bitmap");
    if (MM < 64) begin
      bad = ctx;
      bad.members[MM] = 1'b1;
      bad.masks[0][MM] = 1'b1;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group_b, "rank at MAX_MEMBERS");
      bad = ctx;
      bad.members[63] = 1'b1;
      bad.masks[PORTS-1][63] = 1'b1;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group_b, "rank 63");
    end
    begin
      int rank;
      int port;
      // A member on no port
      bad = ctx;
      rank = $urandom_range(0, MM - 1);
      bad.members[rank] = 1'b1;
      for (int p = 0; p < 8; p++) bad.masks[p][rank] = 1'b0;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group_b, "member on no port");
      // A port bit outside the bitmap
      bad = ctx;
      rank = $urandom_range(0, MM - 1);
      bad.members[rank] = 1'b0;
      for (int p = 0; p < 8; p++) bad.masks[p][rank] = 1'b0;
      bad.masks[$urandom_range(0, PORTS-1)][rank] = 1'b1;
      if (bad.members == 0) begin
        bad.members[(rank+1)%MM]  = 1'b1;
        bad.masks[0][(rank+1)%MM] = 1'b1;
      end
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group_b, "port bit outside the bitmap");
      // Two ports claim one member
      bad = ctx;
      rank = $urandom_range(0, MM - 1);
      bad.members[rank] = 1'b1;
      for (int p = 0; p < 8; p++) bad.masks[p][rank] = 1'b0;
      port = $urandom_range(0, PORTS - 2);
      bad.masks[port][rank] = 1'b1;
      bad.masks[$urandom_range(port+1, PORTS-1)][rank] = 1'b1;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group_b, "overlapping port masks");
      load_group(group_b, ctx);
    end

    // Boundary contexts
    bad = random_context();
    bad.quota = SLOTS;
    bad.in_fmt = `KAY_FMT_BF16;
    bad.reduce[`KAY_REDUCE_EXACT_BIT] = 1'b0;
    bad.out_fmt = `KAY_FMT_FP16;
    load_group(group_c, bad);

    // Many reads against full-rate lookups
    $display("read-back against lookups");
    low_before = lk_ready_low;
    reads = 0;
    for (int i = 0; i < 6; i++) begin
      command(`KAY_CMD_READ, (i % 2) ? group_a : group_b, status);
      reads++;
      if (status !== 32'h4) fail("repeated READ not done");
    end
    if (lk_ready_low != low_before + reads)
      fail($sformatf("%0d READs held lookups for %0d cycles", reads, lk_ready_low - low_before));
    check_staging(view_now[group_a].ctx, "second read-back");

    // A command written while busy is refused, and the first one completes
    $display("command while busy");
    tracker_done_min = 60;
    tracker_done_max = 80;
    ctx = random_context();
    stage_context(ctx);
    clear_interrupts();
    axi_write(`KAY_REG_CMD, {`KAY_CMD_TEARDOWN, 20'd0, 8'(group_c)});
    expect_read(`KAY_REG_CMD_STATUS, 32'h1, "CMD_STATUS while busy");
    axi_write(`KAY_REG_CMD, {`KAY_CMD_READ, 20'd0, 8'(group_a)});
    expect_read(`KAY_REG_CMD_STATUS, 32'h3, "CMD_STATUS after a colliding command");
    // Staging writes wait for the command
    axi_write(`KAY_REG_TIMEOUT, 32'h00AB_CDEF);
    expect_read(`KAY_REG_CMD_STATUS, 32'h6, "CMD_STATUS after the wait");
    expect_read(`KAY_REG_TIMEOUT, 32'h00AB_CDEF, "TIMEOUT written after the command");
    expect_read(`KAY_REG_INT_STATUS, 32'h3, "INT_STATUS after collision and teardown");
    tracker_done_min = 1;
    tracker_done_max = 12;
    expect_state(group_c, `KAY_GSTAT_FREE, view_now[group_c].generation, "after quick teardown");

    // Reload after teardown bumps the generation
    ctx = random_context();
    load_group(group_c, ctx);
    if (view_now[group_c].generation != 8'd2) fail("generation after reload is not 2");
    step(10);
  endtask

  // Teardown with and without slots, interrupts
  task automatic test_teardown();
    logic [31:0] status;
    int group_a;
    int group_b;
    context_t ctx;
    $display("teardown");
    group_a = lookup_groups[0];
    group_b = lookup_groups[1];

    // Without slots
    clear_interrupts();
    axi_write(`KAY_REG_INT_ENABLE, 32'h1);
    command(`KAY_CMD_TEARDOWN, group_a, status);
    if (status !== 32'h4) fail($sformatf("teardown: CMD_STATUS %08h", status));
    step(4);
    expect_state(group_a, `KAY_GSTAT_FREE, view_now[group_a].generation, "teardown without slots");
    expect_read(`KAY_REG_INT_STATUS, 32'h1, "GROUP_FREED");
    if (!irq) fail("irq low with GROUP_FREED enabled");
    axi_write(`KAY_REG_INT_STATUS, 32'h2);
    if (!irq) fail("irq fell on a clear of another cause");
    axi_write(`KAY_REG_INT_STATUS, 32'h1);
    step(1);
    if (irq) fail("irq high after W1C");
    expect_read(`KAY_REG_INT_STATUS, 32'h0, "INT_STATUS after W1C");

    // With slots held
    slots_held[group_b] = 3;
    command(`KAY_CMD_TEARDOWN, group_b, status);
    if (status !== 32'h4) fail($sformatf("teardown with slots: CMD_STATUS %08h", status));
    step(20);
    expect_state(group_b, `KAY_GSTAT_DRAINING, view_now[group_b].generation, "draining");
    expect_read(`KAY_REG_INT_STATUS, 32'h0, "no GROUP_FREED while draining");
    stage_context(random_context());
    expect_refused(`KAY_CMD_LOAD, group_b, "load of a draining group");
    expect_refused(`KAY_CMD_TEARDOWN, group_b, "teardown of a draining group");
    command(`KAY_CMD_READ, group_b, status);
    if (status !== 32'h4) fail("READ of a draining group refused");
    check_staging(view_now[group_b].ctx, "read-back while draining");
    clear_interrupts();
    step(30);
    release_group(group_b);
    step(4);
    expect_state(group_b, `KAY_GSTAT_FREE, view_now[group_b].generation, "freed");
    expect_read(`KAY_REG_INT_STATUS, 32'h1, "GROUP_FREED after drain");
    if (!irq) fail("irq low after drain");
    axi_write(`KAY_REG_INT_ENABLE, 32'h0);
    step(1);
    if (irq) fail("irq high with every cause disabled");

    // A freed pulse for a group that is not draining changes nothing
    clear_interrupts();
    ctx = random_context();
    load_group(group_a, ctx);
    freed_requests.push_back({1'b0, 8'(group_a)});
    step(6);
    expect_state(group_a, `KAY_GSTAT_ACTIVE, view_now[group_a].generation, "stray freed");
    expect_read(`KAY_REG_INT_STATUS, 32'h0, "no GROUP_FREED for an active group");
    step(10);
  endtask

  // Reduction operator and exact flag in CFG2, the LOAD check, read-back and
  // lookups
  task automatic test_reduce();
    int taken[$];
    int groups_before[$];
    int lookups_before[8];
    int group;
    context_t ctx;
    logic [31:0] status;
    $display("reduction operator");

    // Only bits 9:8, 6:4 and 1:0 are kept
    axi_write(`KAY_REG_CFG2, 32'hFFFF_FFFD);
    expect_read(`KAY_REG_CFG2, 32'h0000_0371, "CFG2 with reserved bits written");
    axi_write(`KAY_REG_CFG2, 32'h0000_0003);
    expect_read(`KAY_REG_CFG2, 32'h0000_0003, "CFG2 code 3");

    // Code 3 is refused
    group = free_group(taken);
    ctx = random_context();
    ctx.reduce = 2'd3;
    stage_context(ctx);
    expect_refused(`KAY_CMD_LOAD, group, "operator code 3");

    // Each operator loads, reads back and is looked up
    groups_before = lookup_groups;
    lookups_before = reduce_lookups;
    foreach (OPERATORS[index]) begin
      group = free_group(taken);
      taken.push_back(group);
      ctx = random_context();
      ctx.reduce = OPERATORS[index];
      if (ctx.reduce == `KAY_REDUCE_EXACT) ctx = exact_context(ctx, $urandom_range(2, SLOTS));
      load_group(group, ctx);
      ctx = random_context();
      ctx.reduce = OPERATORS[(index+1)%4];
      stage_context(ctx);
      command(`KAY_CMD_READ, group, status);
      if (status !== 32'h4) fail($sformatf("READ of group %0d: CMD_STATUS %08h", group, status));
      expect_read(`KAY_REG_CFG2, cfg2_word(view_now[group].ctx), $sformatf(
                  "CFG2 read back from group %0d", group));
      check_staging(view_now[group].ctx, "read-back of the operator");
    end
    lookup_groups = taken;
    lookups_on = 1'b1;
    step(300);
    foreach (OPERATORS[index]) begin
      if (reduce_lookups[OPERATORS[index]] == lookups_before[OPERATORS[index]])
        fail($sformatf("no lookup returned operator %0d", OPERATORS[index]));
    end

    // A CFG2 write waits for the running command
    tracker_done_min = 60;
    tracker_done_max = 80;
    axi_write(`KAY_REG_CFG2, `KAY_REDUCE_MIN);
    axi_write(`KAY_REG_CMD, {`KAY_CMD_TEARDOWN, 20'd0, 8'(taken[0])});
    expect_read(`KAY_REG_CMD_STATUS, 32'h1, "CMD_STATUS before the CFG2 write");
    axi_write(`KAY_REG_CFG2, `KAY_REDUCE_MAX);
    expect_read(`KAY_REG_CMD_STATUS, 32'h4, "CMD_STATUS after the CFG2 write");
    expect_read(`KAY_REG_CFG2, `KAY_REDUCE_MAX, "CFG2 written after the command");
    tracker_done_min = 1;
    tracker_done_max = 12;
    step(10);
    clear_interrupts();
    lookup_groups = groups_before;
  endtask

  // LOAD of the exact flag: E5M2 input, the sum operator and a quota of at
  // least 2, each refusal alone with its interrupt
  task automatic test_exact();
    int taken[$];
    int group;
    context_t good;
    context_t bad;
    logic [31:0] status;
    $display("exact flag");
    lookups_on = 1'b0;
    step(6);
    group = free_group(taken);
    good = exact_context(random_context(), 2);

    // Every other input format, code 7 included
    for (int fmt = 0; fmt < 8; fmt++) begin
      if (fmt == `KAY_FMT_E5M2) continue;
      bad = good;
      bad.in_fmt = 3'(fmt);
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group, $sformatf("exact with in_fmt %0d", fmt));
    end

    // Every other operator code beside the flag
    for (int code = 1; code < 4; code++) begin
      bad = good;
      bad.reduce[1:0] = 2'(code);
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group, $sformatf("exact with operator %0d", code));
    end

    // Quota below two, and the exact flag of a leaf at quota 1
    bad = good;
    bad.quota = 1;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group, "exact with quota 1");
    bad.quota = 0;
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group, "exact with quota 0");
    if (PORTS > 1) begin
      bad = exact_context(tree_context(`KAY_ROLE_LEAF, $urandom_range(0, 255)), 1);
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, group, "exact leaf with quota 1");
    end

    // The same fields without the flag load
    bad = good;
    bad.reduce = `KAY_REDUCE_SUM;
    bad.in_fmt = `KAY_FMT_E4M3;
    bad.quota = 1;
    load_group(group, bad);
    taken.push_back(group);

    // Quota 2 and quota SLOTS load, read back with bit 6 and are looked up
    group = free_group(taken);
    taken.push_back(group);
    load_group(group, good);
    stage_context(random_context());
    command(`KAY_CMD_READ, group, status);
    if (status !== 32'h4) fail($sformatf("READ of exact group %0d: CMD_STATUS %08h", group, status));
    expect_read(`KAY_REG_CFG2, cfg2_word(good), "CFG2 of an exact group");
    check_staging(stored(good), "read-back of an exact group");
    good = exact_context(random_context(), SLOTS);
    group = free_group(taken);
    taken.push_back(group);
    load_group(group, good);
    if (PORTS > 1) begin
      good = exact_context(tree_context(`KAY_ROLE_LEAF, $urandom_range(0, 255)), 2);
      group = free_group(taken);
      taken.push_back(group);
      load_group(group, good);
      command(`KAY_CMD_READ, group, status);
      check_staging(stored(good), "read-back of an exact leaf");
    end
    lookup_groups = taken;
    lookups_on = 1'b1;
    step(200);

    // Free the groups again for the later steps
    lookups_on = 1'b0;
    step(6);
    foreach (taken[index]) begin
      command(`KAY_CMD_TEARDOWN, taken[index], status);
      if (status !== 32'h4) fail($sformatf("teardown of group %0d: CMD_STATUS %08h", taken[index],
                                           status));
    end
    step(10);
    clear_interrupts();
  endtask

  // Counters under simultaneous events
  task automatic test_counters();
    logic [31:0] data;
    $display("counters");
    axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
    step(4);
    expect_reset();
    check_counters("cleared");

    event_groups = '{$urandom_range(0, 255), $urandom_range(0, 255), $urandom_range(0, 255)};
    events_on = 1'b1;
    step(400);
    // Reads while events land
    for (int i = 0; i < 20; i++) begin
      axi_read(16'(`KAY_REG_PORT_CNT + 'h40 * $urandom_range(0, PORTS - 1) + 4 * $urandom_range(
               0, 15)), data);
      read_group_counter_live(event_groups[i%3], $urandom_range(0, 7));
    end
    collide_pct = 100;
    step(300);
    stop_events();
    collide_pct = 50;
    check_counters("after events");
    for (int i = 0; i < 3; i++) begin
      check_group_counters(event_groups[i], "after events");
      check_record(event_groups[i], "after events");
    end
    check_first_error("after events");

    // Clears against events
    $display("counter clear against events");
    events_on = 1'b1;
    for (int i = 0; i < 6; i++) begin
      step($urandom_range(5, 60));
      axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
      if (i % 2 == 0) axi_write(`KAY_REG_ERR_CLR, 32'h1);
    end
    step($urandom_range(0, 3));
    stop_events();
    check_counters("after clears");
    for (int i = 0; i < 3; i++) check_group_counters(event_groups[i], "after clears");
    check_first_error("after clears");

    // Interrupts from ECC events, set against W1C
    expect_read(`KAY_REG_INT_STATUS, 32'h7C, "ECC, first-error, tree-error and toggle causes");
    axi_write(`KAY_REG_INT_STATUS, 32'h70);
    axi_write(`KAY_REG_INT_ENABLE, 32'h8);
    step(1);
    if (!irq) fail("irq low with ECC_UNCORR enabled");
    axi_write(`KAY_REG_INT_STATUS, 32'h4);
    expect_read(`KAY_REG_INT_STATUS, 32'h8, "W1C of ECC_CORR");
    @(posedge clk);
    ecc_uncorr <= 1;
    repeat (40) begin
      @(posedge clk);
      ecc_uncorr <= 1;
    end
    fork
      axi_write(`KAY_REG_INT_STATUS, 32'h8);
    join_none
    repeat (40) begin
      @(posedge clk);
      ecc_uncorr <= 1;
    end
    @(posedge clk);
    ecc_uncorr <= 0;
    wait fork;
    step(4);
    expect_read(`KAY_REG_INT_STATUS, 32'h8, "ECC_UNCORR raised against its clear");
    axi_write(`KAY_REG_INT_STATUS, 32'h8);
    step(1);
    if (irq) fail("irq high after the last clear");
    axi_write(`KAY_REG_INT_ENABLE, 32'h0);
    expect_read(`KAY_REG_ECC_UNCORR, saturate(expect_uncorr), "ECC_UNCORR after pulses");

    // Saturation
    $display("saturation");
    @(negedge clk);
    dut.u_stats.g_port[0].u_port.g_counter[5].count_reg = 32'hFFFF_FFFE;
    dut.u_stats.corr_count_reg = 32'hFFFF_FFFD;
    expect_count[0][5] = 64'hFFFF_FFFE;
    expect_corr = 64'hFFFF_FFFD;
    @(posedge clk);
    drop_valid[0] <= 1'b1;
    drop_reason[3:0] <= 4'd5;
    dec_valid <= 1'b1;
    dec_port <= 3'd0;
    dec_outcome <= 4'd5;
    ecc_corr <= '1;
    @(posedge clk);
    drop_valid[0] <= 1'b1;
    dec_valid <= 1'b0;
    ecc_corr <= '0;
    @(posedge clk);
    drop_valid[0] <= 1'b0;
    step(4);
    expect_read(16'(`KAY_REG_PORT_CNT + 4 * 5), 32'hFFFF_FFFF, "saturated counter");
    expect_read(`KAY_REG_ECC_CORR, 32'hFFFF_FFFF, "saturated ECC_CORR");
    expect_count[0][5] = 64'h1_0000_0000;
    expect_corr = 64'h1_0000_0000;
    check_counters("saturated");

    axi_write(`KAY_REG_COUNTER_CLR, 32'h2);
    expect_read(`KAY_REG_ECC_CORR, 32'hFFFF_FFFF, "COUNTER_CLR bit 1 only");
    axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
    step(4);
    expect_reset();
    check_counters("cleared again");
    clear_interrupts();
  endtask

  // Reset with everything in flight, then a clean start
  task automatic test_reset_in_traffic();
    logic [31:0] status;
    context_t ctx;
    $display("reset in traffic");
    ctx = random_context();
    stage_context(ctx);
    events_on = 1'b1;
    tracker_done_min = 200;
    tracker_done_max = 220;
    axi_write(`KAY_REG_INT_ENABLE, INT_ALL);
    expect_rep = 1'b1;
    axi_write(`KAY_REG_CMD, {`KAY_CMD_LOAD, 20'd0, 8'(lookup_groups[2] ^ 8'h80)});
    for (int i = 0; i < 6; i++) begin
      post_write(`KAY_REG_GROUP_SEL, i);
      post_read(`KAY_REG_CMD_STATUS);
    end
    step($urandom_range(3, 12));
    events_on = 1'b0;
    tracker_done_min = 1;
    tracker_done_max = 12;
    reset_and_first_access($urandom_range(1, 4));
    expect_rep = 1'b0;
    if (irq) fail("irq high after reset");
    expect_read(`KAY_REG_INT_STATUS, 32'h0, "INT_STATUS after reset");
    expect_read(`KAY_REG_CMD_STATUS, 32'h0, "CMD_STATUS after reset");
    expect_read(`KAY_REG_GROUP_SEL, 32'h0, "GROUP_SEL after reset");
    for (int i = 0; i < 3; i++)
      expect_state(lookup_groups[i], `KAY_GSTAT_FREE, 8'd0, "after reset");
    check_counters("after reset");
    for (int i = 0; i < 3; i++) begin
      check_group_counters(event_groups[i], "after reset");
      check_record(event_groups[i], "after reset");
    end
    check_first_error("after reset");
    ctx = random_context();
    stage_context(ctx);
    check_staging(ctx, "after reset");
    load_group(lookup_groups[0], ctx);
    step(20);
  endtask

  // ==========================================================================
  // Status request monitor
  // ==========================================================================

  logic [15:0] status_seen[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      status_seen.delete();
    end else if (status_valid) begin
      status_seen.push_back({status_group, status_flags});
    end
  end

  // Replicator marks: a status request shows in status_pending after
  // status_mark_delay cycles and stays for status_mark_cycles
  int status_mark_delay = 0;
  int status_mark_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && status_valid && status_mark_cycles > 0) begin
      automatic int group = status_group;
      fork
        begin
          repeat (status_mark_delay) @(posedge clk);
          status_pending[group] <= 1'b1;
          repeat (status_mark_cycles) @(posedge clk);
          status_pending[group] <= 1'b0;
        end
      join_none
    end
  end

  function automatic logic [7:0] status_flags_of(input int group);
    return {2'd0, rec_flags[group][4], rec_flags[group][3], rec_flags[group][2], 1'b0,
            rec_flags[group][1], rec_flags[group][0]};
  endfunction

  // ==========================================================================
  // Directed statistics steps
  // ==========================================================================

  // A free group that no earlier step holds and that is not in taken
  function automatic int free_group(input int taken[$]);
    int group;
    do begin
      group = $urandom_range(0, 255);
    end while (view_now[group].status != `KAY_GSTAT_FREE || (group inside {taken}) ||
               status_pending[group]);
    return group;
  endfunction

  // Drives one cycle of events and returns after it
  task automatic pulse_events(input logic [PORTS-1:0] drops, input int group,
                              input logic decide, input logic [3:0] outcome, input int port);
    @(posedge clk);
    drop_valid <= drops;
    for (int p = 0; p < PORTS; p++) begin
      drop_reason[p*4+:4] <= 4'($urandom_range(1, 7));
      drop_group[p*8+:8] <= 8'(group);
      drop_chunk[p*16+:16] <= 16'($urandom());
      drop_rank[p*8+:8] <= 8'($urandom());
    end
    dec_valid <= decide;
    dec_outcome <= outcome;
    dec_opcode <= `KAY_OP_CONTRIB;
    dec_port <= 3'(port);
    dec_group <= 8'(group);
    dec_wire_group <= 8'(group);
    dec_chunk <= 16'($urandom());
    dec_rank <= 6'($urandom());
    dec_ecc_flag <= 1'b0;
    @(posedge clk);
    while (|(drop_valid & ~drop_ready)) begin
      drop_valid <= drop_valid & ~drop_ready;
      dec_valid <= 1'b0;
      @(posedge clk);
    end
    drop_valid <= '0;
    dec_valid <= 1'b0;
  endtask

  // Every port drops for one group in the same cycle as a decision for it
  task automatic test_drop_collisions();
    int group;
    int stalls_before;
    $display("drops of every port for one group");
    group = $urandom_range(0, 255);
    axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
    axi_write(`KAY_REG_ERR_CLR, 32'h1);
    step(4);
    for (int round = 0; round < 4; round++) begin
      pulse_events('1, group, 1'b1, (round % 2) ? `KAY_RSN_LENGTH : `KAY_RSN_ACCEPTED, round % PORTS);
    end
    step(4 * PORTS + 8);
    check_group_counters(group, "one cycle of drops");

    // Drops on every port in every cycle fill the queues
    $display("drop_ready stall");
    stalls_before = drop_stall_cycles;
    for (int i = 0; i < 60; i++) begin
      @(posedge clk);
      for (int p = 0; p < PORTS; p++) begin
        if (!drop_valid[p] || drop_ready[p]) begin
          drop_valid[p] <= 1'b1;
          drop_reason[p*4+:4] <= 4'($urandom_range(1, 7));
          drop_group[p*8+:8] <= (i % 3 == 0) ? 8'(group) : 8'(group + 1);
        end
      end
      dec_valid <= 1'b1;
      dec_outcome <= `KAY_RSN_PROTOCOL;
      dec_group <= 8'(group);
      dec_port <= 3'($urandom_range(0, PORTS - 1));
    end
    @(posedge clk);
    dec_valid <= 1'b0;
    while (|(drop_valid & ~drop_ready)) begin
      drop_valid <= drop_valid & ~drop_ready;
      @(posedge clk);
    end
    drop_valid <= '0;
    step(4 * PORTS + 8);
    if (PORTS > 1 && drop_stall_cycles == stalls_before) fail("drop queues never filled");
    check_group_counters(group, "after stall");
    check_group_counters((group + 1) % 256, "after stall");
    check_counters("after stall");
    check_first_error("after stall");
  endtask

  // Capture, priority among sources, clear and re-arm
  task automatic test_first_error();
    logic [31:0] info;
    int group;
    $display("first-error capture");
    group = $urandom_range(0, 255);
    axi_write(`KAY_REG_ERR_CLR, 32'h1);
    clear_interrupts();
    axi_write(`KAY_REG_INT_ENABLE, 32'h1 << `KAY_INT_FIRST_ERROR);
    step(2);
    check_first_error("cleared");
    if (irq) fail("irq high before any error");

    // Outcomes that are not errors
    pulse_events('0, group, 1'b1, `KAY_RSN_ACCEPTED, 0);
    pulse_events('0, group, 1'b1, `KAY_RSN_BUSY, 0);
    pulse_events('0, group, 1'b1, `KAY_RSN_DRAINING, 0);
    pulse_events('0, group, 1'b1, `KAY_RSN_PARENT_NACK, 0);
    step(4);
    check_first_error("no capture for accepted, NACK and parent NACK");
    axi_read(`KAY_REG_ERR_INFO, info);
    if (info[7]) fail("capture for accepted, NACK or parent NACK");

    // One tracker drop
    pulse_events('0, group, 1'b1, `KAY_RSN_DUPLICATE, PORTS - 1);
    step(4);
    check_first_error("duplicate");
    axi_read(`KAY_REG_ERR_INFO, info);
    if (info[7:0] !== 8'h88 || info[10:8] !== 3'(PORTS - 1) || info[23:16] !== 8'(group))
      fail($sformatf("ERR_INFO %08h for a duplicate on port %0d", info, PORTS - 1));
    expect_read(`KAY_REG_INT_STATUS, 32'h1 << `KAY_INT_FIRST_ERROR, "first_error cause");
    if (!irq) fail("irq low after a capture");

    // A later error sets more only
    pulse_events('0, group, 1'b1, `KAY_RSN_LATE, 0);
    step(4);
    check_first_error("second error");
    axi_read(`KAY_REG_ERR_INFO, info);
    if (info[7:6] !== 2'b11 || info[3:0] !== 4'd8) fail("second error replaced the first");
    clear_interrupts();
    step(2);

    // Clear and re-arm
    axi_write(`KAY_REG_ERR_CLR, 32'h1);
    step(2);
    check_first_error("after ERR_CLR");
    axi_read(`KAY_REG_ERR_INFO, info);
    if (info[7:6] !== 2'b00) fail("ERR_CLR left valid or more set");
    expect_read(`KAY_REG_INT_STATUS, 32'h0, "no cause from the clear");

    // Every source in one cycle: the lowest port's drop wins
    @(posedge clk);
    drop_valid <= '0;
    drop_valid[PORTS-1] <= 1'b1;
    if (PORTS > 2) drop_valid[1] <= 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      drop_reason[p*4+:4] <= 4'(1 + p % 7);
      drop_group[p*8+:8] <= 8'(group + p);
      drop_chunk[p*16+:16] <= 16'(1000 + p);
      drop_rank[p*8+:8] <= 8'(200 + p);
    end
    dec_valid <= 1'b1;
    dec_outcome <= `KAY_RSN_UNKNOWN;
    dec_port <= 3'd0;
    dec_wire_group <= 8'(group ^ 8'h55);
    ecc_uncorr <= '1;
    gev_valid <= 1'b1;
    gev_group <= 8'(group);
    gev_completed <= 1'b0;
    gev_aborted <= 1'b1;
    gev_saturated <= 1'b0;
    gev_ecc <= 1'b0;
    gev_tree_error <= 1'b1;
    gev_chunk <= 16'h1234;
    @(posedge clk);
    drop_valid <= '0;
    dec_valid <= 1'b0;
    ecc_uncorr <= '0;
    gev_valid <= 1'b0;
    step(4);
    check_first_error("every source");
    axi_read(`KAY_REG_ERR_INFO, info);
    if (info[10:8] !== ((PORTS > 2) ? 3'd1 : 3'(PORTS - 1)) || info[6] !== 1'b1)
      fail($sformatf("ERR_INFO %08h: not the lowest port's drop with more", info));

    // Without drops the decision wins, then the uncorrectable error, then the tree error
    for (int stage = 0; stage < 3; stage++) begin
      axi_write(`KAY_REG_ERR_CLR, 32'h1);
      step(2);
      @(posedge clk);
      dec_valid <= (stage == 0);
      dec_outcome <= `KAY_RSN_REACK;
      dec_port <= 3'(PORTS - 1);
      dec_rank <= 6'd37;
      dec_chunk <= 16'hBEEF;
      ecc_uncorr <= '0;
      if (stage <= 1) ecc_uncorr[PORTS+1] <= 1'b1;
      if (stage <= 1 && PORTS > 1) ecc_uncorr[PORTS-1] <= 1'b1;
      gev_valid <= 1'b1;
      gev_tree_error <= 1'b1;
      gev_aborted <= 1'b0;
      gev_group <= 8'(group + stage);
      gev_chunk <= 16'(stage);
      @(posedge clk);
      dec_valid <= 1'b0;
      ecc_uncorr <= '0;
      gev_valid <= 1'b0;
      step(4);
      check_first_error($sformatf("priority stage %0d", stage));
      axi_read(`KAY_REG_ERR_INFO, info);
      if (info[5:4] !== ((stage == 0) ? 2'd0 : (stage == 1) ? 2'd1 : 2'd2))
        fail($sformatf("priority stage %0d: kind %0d", stage, info[5:4]));
      if (stage == 2 && info[6]) fail("a lone tree error set more");
    end

    // An error in the cycle of the clear is captured
    axi_write(`KAY_REG_ERR_CLR, 32'h1);
    fork
      begin
        repeat (30) begin
          @(posedge clk);
          dec_valid <= 1'b1;
          dec_outcome <= 4'($urandom_range(1, 9));
          dec_chunk <= 16'($urandom());
        end
        @(posedge clk);
        dec_valid <= 1'b0;
      end
      begin
        step(3);
        axi_write(`KAY_REG_ERR_CLR, 32'h1);
      end
    join
    step(4);
    check_first_error("clear against errors");
    if (tree_errors == 0) fail("no tree error driven");
    expect_read(`KAY_REG_INT_STATUS, 32'h38, "first_error, tree_error and ecc_uncorr");
    axi_write(`KAY_REG_INT_ENABLE, 32'h0);
    clear_interrupts();
  endtask

  // Completion records, status requests and LOAD against waiting status packets
  task automatic test_records();
    int none[$];
    context_t ctx;
    logic [31:0] status;
    int group;
    int plain;
    logic [15:0] seen;
    $display("completion records and status requests");
    group = free_group(none);
    plain = free_group('{group});
    ctx = random_context();
    load_group(group, ctx);
    load_group(plain, random_context());
    check_record(group, "after load");

    // Completed, saturated, with range, aborted with ECC and tree errors. The
    // range of an aborted chunk is not recorded.
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      gev_valid <= 1'b1;
      gev_group <= 8'((i == 5) ? plain : group);
      gev_chunk <= 16'(i);
      gev_completed <= (i != 3);
      gev_saturated <= (i == 1);
      gev_range <= (i == 2) || (i == 3 && $urandom_range(1));
      gev_aborted <= (i == 3);
      gev_ecc <= (i == 3);
      gev_tree_error <= (i == 4);
    end
    @(posedge clk);
    gev_valid <= 1'b0;
    step(4);
    check_record(group, "after events");
    check_record(plain, "plain group");
    check_group_counters(group, "record events");

    // Drain, free and status requests
    slots_held[group] = 1;
    command(`KAY_CMD_TEARDOWN, group, status);
    command(`KAY_CMD_TEARDOWN, plain, status);
    step(10);
    status_seen.delete();
    release_group(group);
    step(12);
    if (status_seen.size() != 1) fail($sformatf("%0d status requests", status_seen.size()));
    else begin
      seen = status_seen.pop_front();
      if (seen !== {8'(group), status_flags_of(group)})
        fail($sformatf("status request %04h, expected %02h%02h", seen, 8'(group),
                       status_flags_of(group)));
    end

    // The plain group was freed at its teardown
    axi_write(`KAY_REG_GROUP_SEL, plain);
    expect_read(`KAY_REG_GROUP_REC, 32'h0, "plain group record after drain");

    // LOAD waits while a status packet of the group waits
    status_pending[group] = 1'b1;
    stage_context(ctx);
    expect_refused(`KAY_CMD_LOAD, group, "load while a status packet waits");
    status_pending[group] = 1'b0;
    step(2);
    load_group(group, ctx);
    check_record(group, "after reload");

    // A LOAD that meets the free and the replicator's marking is refused
    $display("load against a group's free");
    status_mark_delay  = 3;
    status_mark_cycles = 40;
    for (int wait_cycles = 0; wait_cycles < 14; wait_cycles += 2) begin
      slots_held[group] = 1;
      command(`KAY_CMD_TEARDOWN, group, status);
      step(4);
      stage_context(ctx);
      fork
        release_group(group);
        begin
          logic [31:0] load_status;
          int loads_before;
          step(wait_cycles);
          loads_before = ctl_loads;
          command(`KAY_CMD_LOAD, group, load_status);
          if (load_status !== 32'h2 || ctl_loads != loads_before)
            fail($sformatf("load %0d cycles after the free: CMD_STATUS %08h", wait_cycles,
                           load_status));
        end
      join
      step(60);
      load_group(group, ctx);
    end
    status_mark_cycles = 0;

    // Group events in every cycle around a LOAD count from the LOAD on
    slots_held[group] = 1;
    command(`KAY_CMD_TEARDOWN, group, status);
    release_group(group);
    step(20);
    fork
      load_group(group, ctx);
      begin
        repeat (80) begin
          @(posedge clk);
          gev_valid <= 1'b1;
          gev_group <= 8'(group);
          gev_completed <= 1'b1;
          gev_aborted <= $urandom();
          gev_saturated <= $urandom();
          gev_range <= $urandom();
          gev_ecc <= 1'b0;
          gev_tree_error <= 1'b0;
        end
        @(posedge clk);
        gev_valid <= 1'b0;
      end
    join
    step(4);
    check_record(group, "events against a LOAD");

    // Saturation of a per-group counter and of GROUP_DONE
    $display("per-group saturation");
    @(negedge clk);
    dut.u_stats.u_group.u_dec_counts.u_event_copy.g_flops.mem[group] = {96'd0, 32'hFFFF_FFFE};
    dut.u_stats.u_group.u_dec_counts.u_host_copy.g_flops.mem[group] = {96'd0, 32'hFFFF_FFFE};
    dut.u_stats.u_group.u_dec_counts.present_reg[group] = 1'b1;
    // The forced word holds the decision counts only, so the drops of an
    // earlier step stay in the fault counter
    for (int c = 1; c < 4; c++) group_count[group][c] = 0;
    group_count[group][`KAY_GCNT_FAULT] = group_drops[group];
    group_count[group][`KAY_GCNT_ACCEPTED] = 64'hFFFF_FFFE;
    dut.u_stats.u_record.u_counts.u_event_copy.g_flops.mem[group] = {32'd0, 32'hFFFF_FFFF};
    dut.u_stats.u_record.u_counts.u_host_copy.g_flops.mem[group] = {32'd0, 32'hFFFF_FFFF};
    dut.u_stats.u_record.u_counts.present_reg[group] = 1'b1;
    rec_done[group] = 64'hFFFF_FFFF;
    rec_aborted[group] = 0;
    for (int i = 0; i < 3; i++) pulse_events('0, group, 1'b1, `KAY_RSN_ACCEPTED, 0);
    @(posedge clk);
    gev_valid <= 1'b1;
    gev_group <= 8'(group);
    gev_completed <= 1'b1;
    gev_aborted <= 1'b0;
    gev_saturated <= 1'b0;
    gev_range <= 1'b0;
    gev_ecc <= 1'b0;
    gev_tree_error <= 1'b0;
    @(posedge clk);
    gev_valid <= 1'b0;
    step(4);
    expect_read(group_counter_addr(group, `KAY_GCNT_ACCEPTED), 32'hFFFF_FFFF,
                "saturated group counter");
    check_group_counters(group, "saturated");
    check_record(group, "saturated GROUP_DONE");
  endtask

  // Tree contexts, their checks and down lookups
  function automatic context_t tree_context(input logic [1:0] role, input int uplink);
    context_t ctx;
    int parent;
    ctx = random_context();
    parent = PORTS - 1;
    // Members only on ports other than the parent port
    for (int p = 0; p < 8; p++) ctx.masks[p] = '0;
    for (int r = 0; r < MM; r++) begin
      if (ctx.members[r]) ctx.masks[(PORTS > 1) ? r % (PORTS - 1) : 0][r] = 1'b1;
    end
    ctx.role = role;
    ctx.children = '0;
    if (role != `KAY_ROLE_LEAF) begin
      for (int r = 0; r < MM; r++) if (ctx.members[r] && $urandom_range(0, 1)) ctx.children[r] = 1'b1;
      if (ctx.children == 0) ctx.children = ctx.members & (~ctx.members + 64'd1);
    end
    ctx.cfg1 = {8'($urandom()), 8'(uplink), 2'b00, 6'($urandom()), 5'd0, 3'(parent)};
    ctx.ptimeout = 24'($urandom_range(1, 24'hFFFFFF));
    ctx.retries = 4'($urandom_range(1, 15));
    ctx.timeout = 24'($urandom_range(1, 24'hFFFFFF));
    return ctx;
  endfunction

  task automatic test_tree();
    int none[$];
    context_t good;
    context_t bad;
    logic [31:0] status;
    int leaf;
    int inter;
    int root;
    int spare;
    int uplink_a;
    int uplink_b;
    $display("tree contexts");
    lookups_on = 1'b0;
    step(6);
    leaf = free_group(none);
    inter = free_group('{leaf});
    root = free_group('{leaf, inter});
    spare = free_group('{leaf, inter, root});
    uplink_a = $urandom_range(0, 255);
    uplink_b = (uplink_a + 101) % 256;

    if (PORTS > 1) begin
      // Refusals
      good = tree_context(`KAY_ROLE_LEAF, uplink_a);
      bad = good;
      bad.children = good.members & (~good.members + 64'd1);
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "leaf with children");
      bad = tree_context(`KAY_ROLE_INTER, uplink_a);
      bad.children = '0;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "intermediate without children");
      bad = tree_context(`KAY_ROLE_INTER, uplink_a);
      // One member leaves the bitmap and stays a child
      begin
        int rank;
        do rank = $urandom_range(0, MM - 1); while (!bad.members[rank]);
        if (bad.members == (64'd1 << rank)) bad.members[(rank + 1) % MM] = 1'b1;
        bad.members[rank] = 1'b0;
        for (int p = 0; p < 8; p++) bad.masks[p][rank] = 1'b0;
        for (int r = 0; r < MM; r++)
          if (bad.members[r] && !(|(bad.masks[0][r] | bad.masks[(PORTS > 1) ? (r % (PORTS - 1)) : 0][r])))
            bad.masks[(PORTS > 1) ? r % (PORTS - 1) : 0][r] = 1'b1;
        bad.children[rank] = 1'b1;
      end
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "children outside the members");
      bad = good;
      bad.masks[PORTS-1] = good.members & (~good.members + 64'd1);
      for (int p = 0; p < PORTS - 1; p++) bad.masks[p] &= ~bad.masks[PORTS-1];
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "members on the parent port");
      bad = good;
      bad.ptimeout = 0;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "parent timeout 0");
      bad = good;
      bad.retries = 0;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "retries 0");
      if (PORTS < 8) begin
        bad = good;
        bad.cfg1[2:0] = 3'(PORTS);
        stage_context(bad);
        expect_refused(`KAY_CMD_LOAD, spare, "parent port at PORTS");
      end
      bad = tree_context(`KAY_ROLE_ROOT, 0);
      bad.retries = 0;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "root with children and no retries");
      bad = tree_context(`KAY_ROLE_ROOT, 0);
      bad.timeout = 0;
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "root with children and no timeout");

      // Accepted contexts, read back as stored
      load_group(leaf, good);
      command(`KAY_CMD_READ, leaf, status);
      check_staging(stored(good), "leaf read-back");
      good = tree_context(`KAY_ROLE_INTER, uplink_b);
      load_group(inter, good);
      command(`KAY_CMD_READ, inter, status);
      check_staging(stored(good), "intermediate read-back");
      good = tree_context(`KAY_ROLE_ROOT, uplink_b);
      load_group(root, good);
      command(`KAY_CMD_READ, root, status);
      check_staging(stored(good), "root read-back");

      // A second group on a taken uplink group
      bad = tree_context(`KAY_ROLE_LEAF, uplink_a);
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "uplink group of an active leaf");

      // Lookups, down and not
      lookup_groups = '{leaf, inter, root, uplink_a, uplink_b, spare};
      down_pct = 50;
      lookups_on = 1'b1;
      step(300);
      lookups_on = 1'b0;
      step(6);

      // Draining keeps the uplink group taken, the free releases it
      slots_held[leaf] = 1;
      command(`KAY_CMD_TEARDOWN, leaf, status);
      step(10);
      bad = tree_context(`KAY_ROLE_LEAF, uplink_a);
      stage_context(bad);
      expect_refused(`KAY_CMD_LOAD, spare, "uplink group of a draining leaf");
      lookups_on = 1'b1;
      step(100);
      lookups_on = 1'b0;
      step(6);
      release_group(leaf);
      step(20);
      lookups_on = 1'b1;
      step(100);
      lookups_on = 1'b0;
      step(6);
      load_group(spare, bad);
      lookups_on = 1'b1;
      step(100);
      lookups_on = 1'b0;
      down_pct = 0;
      step(6);
      if (down_checked < 100) fail($sformatf("only %0d down lookups checked", down_checked));
    end
  endtask


  // ==========================================================================
  // Collectives
  // ==========================================================================

  function automatic logic [63:0] low_ranks(input int count);
    return (count >= 64) ? '1 : ((64'd1 << count) - 64'd1);
  endfunction

  // A root of ranks 0 to count - 1, spread over the ports at random
  function automatic context_t strided_context(input logic [1:0] coll, input int count);
    context_t ctx;
    int port;
    ctx = random_context();
    ctx.coll = coll;
    ctx.members = low_ranks(count);
    for (int p = 0; p < 8; p++) ctx.masks[p] = '0;
    for (int r = 0; r < count; r++) begin
      port = $urandom_range(0, PORTS - 1);
      ctx.masks[port][r] = 1'b1;
    end
    if (coll == `KAY_COLL_GATHER) ctx.reduce = `KAY_REDUCE_SUM;
    return ctx;
  endfunction

  // A tree group of ranks 0 to count - 1 on an uplink group no active group
  // holds. Needs PORTS > 1, because the parent port carries no member.
  function automatic context_t strided_tree_context(input logic [1:0] coll, input logic [1:0] role,
                                                    input int count);
    context_t ctx;
    int uplink;
    do uplink = $urandom_range(0, 255); while (uplink_owner(uplink) >= 0);
    ctx = tree_context(role, uplink);
    ctx.coll = coll;
    ctx.members = low_ranks(count);
    for (int p = 0; p < 8; p++) ctx.masks[p] = '0;
    for (int r = 0; r < count; r++) ctx.masks[r%(PORTS-1)][r] = 1'b1;
    ctx.children = (role == `KAY_ROLE_LEAF) ? 64'd0 : 64'd1;
    if (coll == `KAY_COLL_GATHER) ctx.reduce = `KAY_REDUCE_SUM;
    return ctx;
  endfunction

  // Tears a group down and waits until it is free again
  task automatic teardown_and_free(input int group);
    logic [31:0] status;
    command(`KAY_CMD_TEARDOWN, group, status);
    if (status !== 32'h4) fail($sformatf("teardown of group %0d: CMD_STATUS %08h", group, status));
    step(10);
    expect_state(group, `KAY_GSTAT_FREE, view_now[group].generation, "after teardown");
  endtask

  // A context refused for its collective alone: it is refused as staged, and
  // loads as an allreduce group, which is torn down again
  task automatic expect_collective_refused(input int group, input context_t bad,
                                           input string what);
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group, what);
    bad.coll = `KAY_COLL_ALLREDUCE;
    load_group(group, bad);
    teardown_and_free(group);
  endtask

  // Loads a context that must be taken, and reads it back into staging
  // registers that held another context
  task automatic load_and_read_back(input int group, input context_t ctx, input string what);
    logic [31:0] status;
    context_t other;
    load_group(group, ctx);
    other = random_context();
    other.coll = 2'(~ctx.coll);
    stage_context(other);
    command(`KAY_CMD_READ, group, status);
    if (status !== 32'h4) fail($sformatf("%s: READ gave CMD_STATUS %08h", what, status));
    expect_read(`KAY_REG_CFG2, cfg2_word(ctx), {what, " CFG2"});
    check_staging(stored(ctx), what);
  endtask

  task automatic test_collectives();
    int taken[$];
    int groups_before[$];
    int lookups_before[4];
    int reps_before;
    int group;
    int spare;
    int count;
    int rank;
    context_t ctx;
    context_t bad;
    string name;
    $display("collectives");
    lookups_on = 1'b0;
    step(6);
    groups_before = lookup_groups;
    lookups_before = coll_lookups;
    reps_before = rep_strided_writes;

    // The field in the staging register
    axi_write(`KAY_REG_CFG2, 32'h0000_0300);
    expect_read(`KAY_REG_CFG2, 32'h0000_0300, "CFG2 collective 3");
    axi_write(`KAY_REG_CFG2, 32'h0000_0100);
    expect_read(`KAY_REG_CFG2, 32'h0000_0100, "CFG2 reduce-scatter");
    axi_write(`KAY_REG_CFG2, 32'h0000_0251);
    expect_read(`KAY_REG_CFG2, 32'h0000_0251, "CFG2 all-gather with other fields");

    // Refusals, each next to a context that loads
    spare = free_group(taken);
    taken.push_back(spare);
    bad = random_context();
    bad.coll = 2'd3;
    expect_collective_refused(spare, bad, "collective 3");
    bad = strided_context(`KAY_COLL_SCATTER, $urandom_range(1, MM));
    bad.coll = 2'd3;
    expect_collective_refused(spare, bad, "collective 3 on ranks 0 to N - 1");

    for (int coll = `KAY_COLL_SCATTER; coll <= `KAY_COLL_GATHER; coll++) begin
      name = (coll == `KAY_COLL_SCATTER) ? "reduce-scatter" : "all-gather";

      // Tree groups
      if (PORTS > 1) begin
        bad = strided_tree_context(2'(coll), `KAY_ROLE_LEAF, $urandom_range(1, MM));
        expect_collective_refused(spare, bad, {name, " leaf"});
        bad = strided_tree_context(2'(coll), `KAY_ROLE_INTER, $urandom_range(1, MM));
        expect_collective_refused(spare, bad, {name, " intermediate"});
        bad = strided_tree_context(2'(coll), `KAY_ROLE_ROOT, $urandom_range(1, MM));
        expect_collective_refused(spare, bad, {name, " root with children"});
      end

      // Member bitmaps other than ranks 0 to N - 1
      count = $urandom_range(2, MM);
      bad = strided_context(2'(coll), count);
      rank = $urandom_range(0, count - 2);
      bad.members[rank] = 1'b0;
      for (int p = 0; p < 8; p++) bad.masks[p][rank] = 1'b0;
      expect_collective_refused(spare, bad, $sformatf("%s without rank %0d of %0d", name, rank,
                                                      count));
      count = $urandom_range(1, MM - 1);
      bad = strided_context(2'(coll), count);
      bad.members = bad.members << 1;
      for (int p = 0; p < 8; p++) bad.masks[p] = bad.masks[p] << 1;
      expect_collective_refused(spare, bad, $sformatf("%s of ranks 1 to %0d", name, count));
      bad = strided_context(2'(coll), 1);
      bad.members = 64'd1 << (MM - 1);
      for (int p = 0; p < 8; p++) bad.masks[p] = '0;
      bad.masks[PORTS-1][MM-1] = 1'b1;
      expect_collective_refused(spare, bad, {name, " of the top rank alone"});
    end

    // All-gather operators
    bad = strided_context(`KAY_COLL_GATHER, $urandom_range(1, MM));
    bad.reduce = `KAY_REDUCE_MIN;
    expect_collective_refused(spare, bad, "all-gather minimum");
    bad.reduce = `KAY_REDUCE_MAX;
    expect_collective_refused(spare, bad, "all-gather maximum");
    bad = exact_context(strided_context(`KAY_COLL_GATHER, $urandom_range(1, MM)), $urandom_range(
                        2, SLOTS));
    expect_collective_refused(spare, bad, "all-gather exact");

    // Accepted contexts, read back
    for (int coll = `KAY_COLL_SCATTER; coll <= `KAY_COLL_GATHER; coll++) begin
      name = (coll == `KAY_COLL_SCATTER) ? "reduce-scatter" : "all-gather";
      group = free_group(taken);
      taken.push_back(group);
      load_and_read_back(group, strided_context(2'(coll), 1), {name, " of one member"});
      group = free_group(taken);
      taken.push_back(group);
      load_and_read_back(group, strided_context(2'(coll), MM), $sformatf("%s of %0d members",
                                                                         name, MM));
    end
    group = free_group(taken);
    taken.push_back(group);
    ctx = strided_context(`KAY_COLL_GATHER, $urandom_range(1, MM));
    load_and_read_back(group, ctx, "all-gather sum");
    foreach (OPERATORS[index]) begin
      group = free_group(taken);
      taken.push_back(group);
      ctx = strided_context(`KAY_COLL_SCATTER, $urandom_range(1, MM));
      ctx.reduce = OPERATORS[index];
      if (ctx.reduce == `KAY_REDUCE_EXACT) ctx = exact_context(ctx, $urandom_range(2, SLOTS));
      load_and_read_back(group, ctx, $sformatf("reduce-scatter operator %0d", ctx.reduce));
    end
    group = free_group(taken);
    taken.push_back(group);
    load_and_read_back(group, random_context(), "allreduce beside the collectives");
    if (rep_strided_writes < reps_before + 8)
      fail($sformatf("%0d replicator writes of a collective group", rep_strided_writes -
                     reps_before));

    // Lookups of every collective, the spare group free
    lookup_groups = taken;
    lookups_on = 1'b1;
    step(400);
    lookups_on = 1'b0;
    step(6);
    for (int coll = `KAY_COLL_ALLREDUCE; coll <= `KAY_COLL_GATHER; coll++) begin
      if (coll_lookups[coll] == lookups_before[coll])
        fail($sformatf("no lookup returned collective %0d", coll));
    end
    if (coll_lookups[3] != 0) fail("a lookup returned collective 3");

    // Free the groups for the later steps
    foreach (taken[index]) begin
      if (view_now[taken[index]].status == `KAY_GSTAT_ACTIVE) teardown_and_free(taken[index]);
    end
    lookup_groups = groups_before;
    clear_interrupts();
  endtask

  // ==========================================================================
  // Second tree
  // ==========================================================================

  // Completion's uplink state: LOAD resets it, LINK and toggles move it
  int link_resets = 0;
  int link_moves = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_current <= '0;
      link_gen <= '0;
    end else if (tog_valid && !(link_valid && link_group == tog_group)) begin
      link_current[tog_group] <= ~link_current[tog_group];
      link_gen[2*tog_group+:2] <= link_gen[2*tog_group+:2] + 2'd1;
    end
    if (rst_n && link_valid) begin
      if (link_load) begin
        link_resets++;
        link_current[link_group] <= 1'b0;
        link_gen[2*link_group+:2] <= 2'd0;
      end else if (link_value !== link_current[link_group]) begin
        // Completion leaves a group that is already on the named uplink
        link_moves++;
        link_current[link_group] <= link_value;
        link_gen[2*link_group+:2] <= link_gen[2*link_group+:2] + 2'd1;
      end
    end
  end

  // A toggle as completion reports it, with the uplink it moves
  task automatic pulse_toggle(input int group, input int port);
    @(posedge clk);
    tog_valid <= 1'b1;
    tog_group <= 8'(group);
    tog_port  <= 3'(port);
    @(posedge clk);
    tog_valid <= 1'b0;
  endtask

  task automatic pulse_port_bits(input int group, input logic [PORTS-1:0] bits);
    @(posedge clk);
    pbit_wr_valid <= 1'b1;
    pbit_wr_group <= 8'(group);
    pbit_wr_bits  <= bits;
    @(posedge clk);
    pbit_wr_valid <= 1'b0;
  endtask

  function automatic logic [31:0] link_word(input int group, input logic [PORTS-1:0] bits);
    logic [31:0] word = '0;
    word[0] = link_current[group];
    word[3:2] = link_gen[2*group+:2];
    word[8+:PORTS] = bits;
    return word;
  endfunction

  task automatic expect_link(input int group, input logic [PORTS-1:0] bits, input string what);
    axi_write(`KAY_REG_GROUP_SEL, group);
    expect_read(`KAY_REG_GROUP_LINK, link_word(group, bits), $sformatf(
                "%s GROUP_LINK of %0d", what, group));
  endtask

  function automatic logic [31:0] cfg1_link(input context_t ctx, input int parent, input int parent2,
                                            input logic enable);
    logic [31:0] cfg1 = ctx.cfg1;
    cfg1[2:0] = 3'(parent);
    cfg1[`KAY_CFG1_PARENT2] = 3'(parent2);
    cfg1[`KAY_CFG1_PARENT2_EN] = enable;
    return cfg1;
  endfunction

  // ALT_PORTS with alt(port) set and enabled
  function automatic logic [31:0] with_alt(input logic [31:0] word, input int port, input int alt);
    word &= ~(32'hF << (4 * port));
    return word | ({28'd0, 1'b1, 3'(alt)} << (4 * port));
  endfunction

  // An uplink group that no active or draining group holds
  function automatic int free_uplink();
    int uplink;
    do uplink = $urandom_range(0, 255); while (uplink_owner(uplink) >= 0);
    return uplink;
  endfunction

  // Contexts of four ports or more. A leaf has its members on ports 0 to
  // PORTS - 3, the parent on PORTS - 1 and the second parent on PORTS - 2. An
  // intermediate or root has child rank c alone on port 0 with alt(0) = 1, and
  // a root also child c2 alone on port 2 and, from five ports, no members on
  // port PORTS - 1.
  function automatic context_t second_context(input logic [1:0] role);
    context_t ctx;
    int first;
    int second;
    ctx = tree_context(role, free_uplink());
    if (popcount(ctx.members) < 3) ctx.members |= 64'h7;
    first = -1;
    second = -1;
    for (int r = 0; r < MM; r++) begin
      if (ctx.members[r] && first < 0) first = r;
      else if (ctx.members[r] && second < 0) second = r;
    end
    for (int p = 0; p < 8; p++) ctx.masks[p] = '0;
    ctx.alt = $urandom() & 32'h7777_7777 & ALT_FIELDS;
    ctx.retries = 4'($urandom_range(2, 15));
    case (role)
      `KAY_ROLE_LEAF: begin
        ctx.children = '0;
        for (int r = 0; r < MM; r++) if (ctx.members[r]) ctx.masks[r%(PORTS-2)][r] = 1'b1;
        ctx.cfg1 = cfg1_link(ctx, PORTS - 1, PORTS - 2, 1'b1);
      end
      `KAY_ROLE_INTER: begin
        if (PORTS == 4) ctx.members = 64'd1 << first;
        ctx.masks[0][first] = 1'b1;
        for (int r = first + 1; r < MM; r++)
          if (ctx.members[r]) ctx.masks[r%((PORTS > 4) ? PORTS - 4 : 1)+2][r] = 1'b1;
        ctx.children = (ctx.children & ctx.members) | (64'd1 << first);
        ctx.alt = with_alt(ctx.alt, 0, 1);
        ctx.cfg1 = cfg1_link(ctx, PORTS - 1, PORTS - 2, 1'b1);
      end
      default: begin
        ctx.masks[0][first] = 1'b1;
        ctx.masks[2][second] = 1'b1;
        for (int r = second + 1; r < MM; r++)
          if (ctx.members[r]) ctx.masks[r%((PORTS > 4) ? PORTS - 4 : 1)+3][r] = 1'b1;
        ctx.children = (ctx.children & ctx.members) | (64'd1 << first) | (64'd1 << second);
        ctx.alt = with_alt(ctx.alt, 0, 1);
        ctx.cfg1 = cfg1_link(ctx, 0, 0, 1'b0);
      end
    endcase
    return ctx;
  endfunction

  task automatic expect_link_refused(input context_t bad, input int group, input string what);
    stage_context(bad);
    expect_refused(`KAY_CMD_LOAD, group, what);
  endtask

  // Refusals that every build reaches
  task automatic test_second_checks(input int spare);
    context_t good;
    context_t bad;
    good = tree_context(`KAY_ROLE_ROOT, 0);
    bad = good;
    bad.cfg1 = cfg1_link(good, 0, PORTS - 1, 1'b1);
    expect_link_refused(bad, spare, "second parent port in a root");
    good = tree_context(`KAY_ROLE_LEAF, free_uplink());
    bad = good;
    bad.cfg1 = cfg1_link(good, PORTS - 1, PORTS - 1, 1'b1);
    expect_link_refused(bad, spare, "second parent port equal to the parent port");
    for (int r = 0; r < MM; r++) begin
      if (good.members[r]) begin
        bad.cfg1 = cfg1_link(good, PORTS - 1, (PORTS > 1) ? r % (PORTS - 1) : 0, 1'b1);
        break;
      end
    end
    expect_link_refused(bad, spare, "second parent port with members");
    if (PORTS < 8) begin
      bad.cfg1 = cfg1_link(good, PORTS - 1, PORTS, 1'b1);
      expect_link_refused(bad, spare, "second parent port at PORTS");
    end
    good = alt_root_context();
    bad = good;
    bad.alt = with_alt(good.alt, 0, 0);
    expect_link_refused(bad, spare, "alt(p) equal to p");
    if (PORTS < 8) begin
      bad.alt = with_alt(good.alt, 0, PORTS);
      expect_link_refused(bad, spare, "alt(p) at PORTS");
    end
  endtask

  // A root with child rank c alone on port 0 and alt(0) = 1, which every
  // build can load
  function automatic context_t alt_root_context();
    context_t ctx;
    int first;
    ctx = tree_context(`KAY_ROLE_ROOT, 0);
    first = -1;
    for (int r = 0; r < MM; r++) if (ctx.members[r] && first < 0) first = r;
    if (PORTS < 3) ctx.members = 64'd1 << first;
    for (int p = 0; p < 8; p++) ctx.masks[p] = '0;
    ctx.masks[0][first] = 1'b1;
    for (int r = first + 1; r < MM; r++)
      if (ctx.members[r]) ctx.masks[r%((PORTS > 2) ? PORTS - 2 : 1)+2][r] = 1'b1;
    ctx.children = (ctx.children & ctx.members) | (64'd1 << first);
    ctx.alt = with_alt(ctx.alt & ALT_FIELDS, 0, 1);
    return ctx;
  endfunction

  // Toggles and port bits, which need no second parent port, and the LINK
  // refusals that every build reaches
  task automatic test_toggles(input int root, input int spare);
    context_t ctx;
    int port;
    ctx = alt_root_context();
    load_and_read_back(root, ctx, "root with alt(0)");
    lookup_groups = '{root, spare};
    lookups_on = 1'b1;
    step(200);
    lookups_on = 1'b0;
    step(6);
    expect_refused(`KAY_CMD_LINK, root, "LINK of a root with alt(0)");
    clear_interrupts();

    // Interrupt, counters of the port left and of the group
    axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
    step(4);
    expect_reset();
    pulse_toggle(root, 0);
    pulse_toggle(root, PORTS - 1);
    pulse_toggle(spare, 7);
    @(posedge clk);
    tog_valid <= 1'b1;
    tog_group <= 8'(root);
    tog_port  <= 3'(PORTS - 1);
    @(posedge clk);
    tog_group <= 8'(spare);
    tog_port  <= 3'd0;
    @(posedge clk);
    tog_valid <= 1'b0;
    step(4);
    expect_read(`KAY_REG_INT_STATUS, 32'h1 << `KAY_INT_LINK_TOGGLE, "link_toggle cause");
    clear_interrupts();
    check_counters("toggles");
    check_record(root, "toggles");
    check_record(spare, "toggles");
    if (rec_toggles[root] != 3) fail("root toggle count in the model");
    expect_link(root, '0, "after toggles");

    // Toggles in every cycle across a counter clear and a LOAD of their group
    port = $urandom_range(0, PORTS - 1);
    fork
      begin
        @(posedge clk);
        tog_valid <= 1'b1;
        tog_group <= 8'(spare);
        tog_port  <= 3'(port);
        repeat (60) @(posedge clk);
        tog_valid <= 1'b0;
      end
      begin
        step(10);
        axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
      end
    join
    step(4);
    check_counters("toggles against a clear");
    fork
      begin
        @(posedge clk);
        tog_valid <= 1'b1;
        tog_group <= 8'(spare);
        tog_port  <= 3'(port);
        while (!(dut.load_valid && dut.load_group == 8'(spare))) @(posedge clk);
        repeat (3) @(posedge clk);
        tog_valid <= 1'b0;
      end
      load_group(spare, random_context());
    join
    step(4);
    check_record(spare, "toggles against a LOAD");
    check_counters("toggles against a LOAD");

    // Port bits as the tracker streams them, and a LOAD's zero word
    pulse_port_bits(root, PORTS'(1));
    expect_link(root, PORTS'(1), "port bit of port 0");
    pulse_port_bits(spare, '1);
    pulse_port_bits(root, '0);
    expect_link(spare, '1, "every port bit");
    expect_link(root, '0, "port bit cleared");
    teardown_and_free(root);
    teardown_and_free(spare);
    clear_interrupts();
  endtask

  task automatic test_second_tree();
    int none[$];
    context_t leaf_ctx;
    context_t inter_ctx;
    context_t root_ctx;
    context_t bad;
    logic [31:0] status;
    logic [31:0] data;
    int leaf;
    int inter;
    int root;
    int spare;
    int plain;
    int moves;
    int resets;
    $display("second tree");
    lookups_on = 1'b0;
    step(6);
    leaf = free_group(none);
    inter = free_group('{leaf});
    root = free_group('{leaf, inter});
    spare = free_group('{leaf, inter, root});
    plain = free_group('{leaf, inter, root, spare});
    test_second_checks(spare);
    test_toggles(root, spare);
    if (PORTS < 4) return;

    // Each rule broken alone
    leaf_ctx = second_context(`KAY_ROLE_LEAF);
    bad = leaf_ctx;
    bad.retries = 1;
    expect_link_refused(bad, spare, "second parent port with one retry");
    do inter_ctx = second_context(`KAY_ROLE_INTER);
    while (inter_ctx.cfg1[23:16] == leaf_ctx.cfg1[23:16]);
    root_ctx = second_context(`KAY_ROLE_ROOT);
    bad = root_ctx;
    bad.children[$clog2(root_ctx.masks[0])] = 1'b0;
    expect_link_refused(bad, spare, "alt(p) of a port whose rank is not a child");
    bad = root_ctx;
    bad.alt = with_alt(root_ctx.alt, 1, 3);
    expect_link_refused(bad, spare, "alt(p) of a port without members");
    bad = root_ctx;
    for (int port = 3; port < PORTS && bad.masks[0] == root_ctx.masks[0]; port++) begin
      for (int r = 0; r < MM; r++) begin
        if (root_ctx.masks[port][r]) begin
          bad.masks[port][r] = 1'b0;
          bad.masks[0][r] = 1'b1;
          bad.children[r] = 1'b1;
          break;
        end
      end
    end
    if (bad.masks[0] == root_ctx.masks[0]) fail("no rank to move to port 0");
    expect_link_refused(bad, spare, "alt(p) of a port with two child ranks");
    bad = root_ctx;
    bad.alt = with_alt(root_ctx.alt, 0, 2);
    expect_link_refused(bad, spare, "alt(p) carrying members");
    bad = inter_ctx;
    bad.alt = with_alt(inter_ctx.alt, 0, PORTS - 1);
    expect_link_refused(bad, spare, "alt(p) on the parent port");
    bad.alt = with_alt(inter_ctx.alt, 0, PORTS - 2);
    expect_link_refused(bad, spare, "alt(p) on the second parent port");
    bad = root_ctx;
    bad.alt = with_alt(root_ctx.alt, 2, 1);
    expect_link_refused(bad, spare, "alt(p) shared with alt(q)");

    // A root's second parent port is dropped and read back as zero
    bad = inter_ctx;
    bad.role = `KAY_ROLE_ROOT;
    bad.cfg1[`KAY_CFG1_PARENT2_EN] = 1'b0;
    load_and_read_back(spare, bad, "root with a second parent port field");

    // Accepted contexts, their read-back and lookups on every port
    resets = link_resets;
    load_and_read_back(leaf, leaf_ctx, "leaf with a second parent port");
    load_and_read_back(inter, inter_ctx, "intermediate with both");
    if (PORTS > 4) root_ctx.alt = with_alt(root_ctx.alt, 2, PORTS - 1);
    load_and_read_back(root, root_ctx, "root with two second ports");
    if (link_resets != resets + 3) fail("uplink reset not sent for every LOAD");
    lookup_groups = '{leaf, inter, root, plain};
    down_pct = 30;
    lookups_on = 1'b1;
    step(400);
    lookups_on = 1'b0;
    down_pct = 0;
    step(6);

    // LINK: refused without a second parent port, unchanged, then moved
    expect_link(leaf, '0, "after load");
    expect_refused(`KAY_CMD_LINK, root, "LINK of a root");
    expect_refused(`KAY_CMD_LINK, spare, "LINK of a root loaded with a second parent field");
    expect_refused(`KAY_CMD_LINK, plain, "LINK of a free group");
    clear_interrupts();
    moves = link_moves;
    command(`KAY_CMD_LINK, leaf, status);
    if (status !== 32'h4) fail($sformatf("LINK to the current uplink: CMD_STATUS %08h", status));
    if (link_moves != moves) fail("LINK to the current uplink moved it");
    axi_write(`KAY_REG_CMD, {`KAY_CMD_LINK, 19'd0, 1'b1, 8'(leaf)});
    do axi_read(`KAY_REG_CMD_STATUS, status); while (status[0]);
    if (status !== 32'h4) fail($sformatf("LINK to the second uplink: CMD_STATUS %08h", status));
    if (link_moves != moves + 1) fail("LINK to the second uplink did not reach completion");
    expect_link(leaf, '0, "after LINK");
    if (link_word(leaf, '0) !== 32'h5) fail("model uplink after LINK");
    for (int i = 0; i < 4; i++) begin
      axi_write(`KAY_REG_CMD, {`KAY_CMD_LINK, 19'd0, 1'(i + 1), 8'(inter)});
      do axi_read(`KAY_REG_CMD_STATUS, status); while (status[0]);
    end
    if (link_moves != moves + 5) fail($sformatf("%0d uplink moves", link_moves - moves));
    expect_link(inter, '0, "after four LINKs");
    expect_read(`KAY_REG_INT_STATUS, 32'h0, "no interrupt from LINK");

    // Toggles of a group with a second parent port
    pulse_toggle(leaf, PORTS - 1);
    pulse_toggle(leaf, PORTS - 2);
    pulse_toggle(leaf, PORTS - 1);
    step(4);
    check_record(leaf, "toggles");
    clear_interrupts();
    pulse_port_bits(inter, PORTS'(1));
    expect_link(inter, PORTS'(1), "port bit of port 0");

    // A draining group takes LINK, and a reload clears the uplink and counts
    slots_held[leaf] = 1;
    command(`KAY_CMD_TEARDOWN, leaf, status);
    moves = link_moves;
    axi_write(`KAY_REG_CMD, {`KAY_CMD_LINK, 19'd0, ~link_current[leaf], 8'(leaf)});
    do axi_read(`KAY_REG_CMD_STATUS, status); while (status[0]);
    if (status !== 32'h4 || link_moves != moves + 1) fail("LINK of a draining group");
    release_group(leaf);
    step(20);
    leaf_ctx.cfg1[`KAY_CFG1_PARENT2_EN] = 1'b0;
    load_group(leaf, leaf_ctx);
    check_record(leaf, "after reload");
    expect_link(leaf, '0, "after reload");
    expect_refused(`KAY_CMD_LINK, leaf, "LINK after a reload without the second parent port");

    teardown_and_free(leaf);
    teardown_and_free(inter);
    teardown_and_free(root);
    teardown_and_free(spare);
    clear_interrupts();
  endtask

  // ==========================================================================
  // Fault decisions
  // ==========================================================================

  localparam logic [3:0] FAULTS[3] = '{`KAY_RSN_ERRORED, `KAY_RSN_LENGTH, `KAY_RSN_KEEP};

  // An all-gather contribution dropped after a clean header comes back from
  // the tracker as a decision with outcome errored, length or keep
  task automatic test_fault_decisions();
    logic [31:0] info;
    int group;
    int port;
    $display("fault decisions");
    group = $urandom_range(0, 255);
    axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
    axi_write(`KAY_REG_ERR_CLR, 32'h1);
    clear_interrupts();
    step(4);

    // Each outcome alone is captured as a drop and counted as a fault
    foreach (FAULTS[index]) begin
      port = $urandom_range(0, PORTS - 1);
      pulse_events('0, group, 1'b1, FAULTS[index], port);
      step(4);
      axi_read(`KAY_REG_ERR_INFO, info);
      if (info[7:0] !== {2'b10, 2'd0, FAULTS[index]} || info[10:8] !== 3'(port) ||
          info[23:16] !== 8'(group))
        fail($sformatf("ERR_INFO %08h for outcome %0d on port %0d", info, FAULTS[index], port));
      expect_read(16'(`KAY_REG_PORT_CNT + 'h40 * port + 4 * FAULTS[index]), 32'd1, $sformatf(
                  "port %0d counter of outcome %0d", port, FAULTS[index]));
      expect_read(group_counter_addr(group, `KAY_GCNT_FAULT), 32'd1, $sformatf(
                  "fault counter after outcome %0d", FAULTS[index]));
      expect_read(`KAY_REG_INT_STATUS, 32'h1 << `KAY_INT_FIRST_ERROR, "first_error cause");
      axi_write(`KAY_REG_COUNTER_CLR, 32'h1);
      axi_write(`KAY_REG_ERR_CLR, 32'h1);
      clear_interrupts();
      step(4);
      expect_read(group_counter_addr(group, `KAY_GCNT_FAULT), 32'd0, "fault counter cleared");
    end

    // Back to back on one group, beside an ingress drop of another
    for (int i = 0; i < 12; i++) begin
      @(posedge clk);
      dec_valid <= 1'b1;
      dec_outcome <= FAULTS[i%3];
      dec_opcode <= `KAY_OP_CONTRIB;
      dec_port <= 3'($urandom_range(0, PORTS - 1));
      dec_group <= 8'(group);
      dec_wire_group <= 8'(group);
      dec_chunk <= 16'(i);
      drop_valid[0] <= (i % 4 == 0);
      drop_reason[3:0] <= `KAY_RSN_RANK;
      drop_group[7:0] <= 8'(group + 1);
    end
    @(posedge clk);
    dec_valid <= 1'b0;
    drop_valid <= '0;
    step(4 * PORTS + 8);
    expect_read(group_counter_addr(group, `KAY_GCNT_FAULT), 32'd12, "fault counter after a burst");
    expect_read(group_counter_addr(group, `KAY_GCNT_ACCEPTED), 32'd0, "accepted after a burst");
    check_group_counters(group, "fault decisions");
    check_group_counters((group + 1) % 256, "drops beside fault decisions");
    check_counters("fault decisions");
    check_first_error("fault decisions");
    clear_interrupts();
  endtask


  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model_reset();
    expect_reset();
    step(3);
    reset_and_first_access(5);
    test_registers();
    test_back_to_back();
    test_groups();
    test_teardown();
    test_reduce();
    test_exact();
    test_counters();
    test_drop_collisions();
    test_first_error();
    test_records();
    test_tree();
    test_second_tree();
    test_collectives();
    test_fault_decisions();
    test_reset_in_traffic();
    lookups_on = 1'b0;
    step(10);

    if (lookups_checked < 1000) fail($sformatf("only %0d lookups checked", lookups_checked));
    $display("%0d writes, %0d reads, %0d lookups, %0d loads, %0d teardowns checked", writes_done,
             reads_done, lookups_checked, ctl_loads, ctl_teardowns);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
