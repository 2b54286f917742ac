// ============================================================================
// kay_group_table.v
// Group contexts, status, lookups and host commands
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_group_table #(
    parameter PORTS       = 8,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input wire clk,
    input wire rst_n,

    // Host command
    input  wire                    cmd_valid,
    input  wire [             3:0] cmd_op,
    input  wire [`KAY_GROUP_W-1:0] cmd_group,
    input  wire                    cmd_value,
    output wire                    cmd_busy,
    output wire                    cmd_done,
    output wire                    cmd_refused,

    // Staging registers
    input wire [              63:0] stage_members,
    input wire [              63:0] stage_children,
    input wire [      PORTS*64-1:0] stage_port_masks,
    input wire [               1:0] stage_role,
    input wire [    `KAY_FMT_W-1:0] stage_in_fmt,
    input wire [    `KAY_FMT_W-1:0] stage_out_fmt,
    input wire                      stage_sat_policy,
    input wire [  `KAY_SCALE_W-1:0] stage_in_scale,
    input wire [  `KAY_SCALE_W-1:0] stage_out_scale,
    input wire [  `KAY_QUOTA_W-1:0] stage_quota,
    // verilator lint_off UNUSEDSIGNAL
    // The reserved bits are masked to zero by the register file
    input wire [              31:0] stage_cfg1,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`KAY_TIMEOUT_W-1:0] stage_timeout,
    input wire [`KAY_TIMEOUT_W-1:0] stage_ptimeout,
    input wire [  `KAY_RETRY_W-1:0] stage_retries,
    input wire [  `KAY_DELAY_W-1:0] stage_delay,
    input wire [  `KAY_CHUNK_W-1:0] stage_base,
    input wire [ `KAY_REDUCE_W-1:0] stage_reduce,
    input wire [   `KAY_COLL_W-1:0] stage_coll,
    input wire [       4*PORTS-1:0] stage_alt_ports,

    // Read-back into the staging registers
    output wire                         rb_valid,
    output wire [      MAX_MEMBERS-1:0] rb_members,
    output wire [      MAX_MEMBERS-1:0] rb_children,
    output wire [                  1:0] rb_role,
    output wire [                 31:0] rb_cfg1,
    output wire [   `KAY_TIMEOUT_W-1:0] rb_ptimeout,
    output wire [     `KAY_RETRY_W-1:0] rb_retries,
    output wire [     `KAY_DELAY_W-1:0] rb_delay,
    output wire [PORTS*MAX_MEMBERS-1:0] rb_port_masks,
    output wire [       `KAY_FMT_W-1:0] rb_in_fmt,
    output wire [       `KAY_FMT_W-1:0] rb_out_fmt,
    output wire                         rb_sat_policy,
    output wire [     `KAY_SCALE_W-1:0] rb_in_scale,
    output wire [     `KAY_SCALE_W-1:0] rb_out_scale,
    output wire [     `KAY_QUOTA_W-1:0] rb_quota,
    output wire [   `KAY_TIMEOUT_W-1:0] rb_timeout,
    output wire [     `KAY_CHUNK_W-1:0] rb_base,
    output wire [    `KAY_REDUCE_W-1:0] rb_reduce,
    output wire [      `KAY_COLL_W-1:0] rb_coll,
    output wire [          4*PORTS-1:0] rb_alt_ports,

    // Group state view
    input  wire [`KAY_GROUP_W-1:0] sel_group,
    output wire [             1:0] sel_status,
    output wire [  `KAY_GEN_W-1:0] sel_generation,
    output wire                    group_freed,
    input  wire                    sel_rd_en,
    output wire [            31:0] sel_link,

    // Load events and the status packet check
    output wire                    load_valid,
    output wire [`KAY_GROUP_W-1:0] load_group,
    output wire [`KAY_GROUP_W-1:0] check_group,
    input  wire                    check_status_busy,

    // Lookup
    input  wire                      lk_valid,
    output wire                      lk_ready,
    input  wire [  `KAY_GROUP_W-1:0] lk_group,
    input  wire [   `KAY_PORT_W-1:0] lk_port,
    input  wire                      lk_down,
    output wire                      lk_resp_valid,
    output wire [   `KAY_PORT_W-1:0] lk_resp_port,
    output wire                      lk_group_valid,
    output wire                      lk_draining,
    output wire [    `KAY_GEN_W-1:0] lk_generation,
    output wire [   MAX_MEMBERS-1:0] lk_members,
    output wire [   MAX_MEMBERS-1:0] lk_port_members,
    output wire [   MAX_MEMBERS-1:0] lk_children,
    output wire [               1:0] lk_role,
    output wire [   `KAY_PORT_W-1:0] lk_parent_port,
    output wire [    `KAY_FMT_W-1:0] lk_in_fmt,
    output wire [    `KAY_FMT_W-1:0] lk_out_fmt,
    output wire [  `KAY_SCALE_W-1:0] lk_in_scale,
    output wire [  `KAY_SCALE_W-1:0] lk_out_scale,
    output wire                      lk_sat_policy,
    output wire [  `KAY_QUOTA_W-1:0] lk_quota,
    output wire [`KAY_MEMBERS_W-1:0] lk_member_count,
    output wire [`KAY_TIMEOUT_W-1:0] lk_timeout,
    output wire [  `KAY_GROUP_W-1:0] lk_local_group,
    output wire [  `KAY_EPOCH_W-1:0] lk_epoch,
    output wire [   `KAY_RANK_W-1:0] lk_uplink_rank,
    output wire [`KAY_TIMEOUT_W-1:0] lk_ptimeout,
    output wire [  `KAY_RETRY_W-1:0] lk_retry_limit,
    output wire [  `KAY_DELAY_W-1:0] lk_retry_delay,
    output wire [ `KAY_REDUCE_W-1:0] lk_reduce,
    output wire [   `KAY_COLL_W-1:0] lk_coll,
    output wire [   `KAY_PORT_W-1:0] lk_parent2_port,
    output wire                      lk_parent2_en,
    output wire                      lk_alt_valid,
    output wire [   `KAY_PORT_W-1:0] lk_alt_of,

    // Replicator mask copy
    output wire                         rep_wr_valid,
    output wire [     `KAY_GROUP_W-1:0] rep_wr_group,
    output wire [PORTS*MAX_MEMBERS-1:0] rep_wr_port_members,
    output wire [      MAX_MEMBERS-1:0] rep_wr_children,
    output wire [      `KAY_PORT_W-1:0] rep_wr_parent_port,
    output wire [                  1:0] rep_wr_role,
    output wire [     `KAY_GROUP_W-1:0] rep_wr_uplink_group,
    output wire [      `KAY_RANK_W-1:0] rep_wr_uplink_rank,
    output wire [     `KAY_EPOCH_W-1:0] rep_wr_epoch,
    output wire [    `KAY_REDUCE_W-1:0] rep_wr_reduce,
    output wire [      `KAY_COLL_W-1:0] rep_wr_coll,
    output wire [      `KAY_PORT_W-1:0] rep_wr_parent2_port,
    output wire                         rep_wr_parent2_en,
    output wire [          4*PORTS-1:0] rep_wr_alt,

    // Tracker control
    output wire                    ctl_valid,
    input  wire                    ctl_ready,
    output wire                    ctl_op,
    output wire [`KAY_GROUP_W-1:0] ctl_group,
    output wire [  `KAY_GEN_W-1:0] ctl_generation,
    output wire [`KAY_CHUNK_W-1:0] ctl_base,
    input  wire                    ctl_done_valid,
    input  wire [`KAY_GROUP_W-1:0] ctl_done_group,
    input  wire                    freed_valid,
    input  wire [`KAY_GROUP_W-1:0] freed_group,

    // Uplink of the groups with a second parent port
    output wire                     link_valid,
    output wire [ `KAY_GROUP_W-1:0] link_group,
    output wire                     link_load,
    output wire                     link_value,
    input  wire [  `KAY_GROUPS-1:0] link_current,
    input  wire [2*`KAY_GROUPS-1:0] link_gen,
    input  wire                     pbit_wr_valid,
    input  wire [ `KAY_GROUP_W-1:0] pbit_wr_group,
    input  wire [        PORTS-1:0] pbit_wr_bits
);

  // ==========================================================================
  // Context word
  // ==========================================================================

  localparam GROUPS = `KAY_GROUPS;
  localparam MM = MAX_MEMBERS;
  localparam MASKS_W = PORTS * MM;

  localparam CTX_MASKS = 0;
  localparam CTX_MEMBERS = CTX_MASKS + MASKS_W;
  localparam CTX_IN_FMT = CTX_MEMBERS + MM;
  localparam CTX_OUT_FMT = CTX_IN_FMT + `KAY_FMT_W;
  localparam CTX_SAT = CTX_OUT_FMT + `KAY_FMT_W;
  localparam CTX_IN_SCALE = CTX_SAT + 1;
  localparam CTX_OUT_SCALE = CTX_IN_SCALE + `KAY_SCALE_W;
  localparam CTX_QUOTA = CTX_OUT_SCALE + `KAY_SCALE_W;
  localparam CTX_COUNT = CTX_QUOTA + `KAY_QUOTA_W;
  localparam CTX_TIMEOUT = CTX_COUNT + `KAY_MEMBERS_W;
  localparam CTX_BASE = CTX_TIMEOUT + `KAY_TIMEOUT_W;
  localparam CTX_CHILDREN = CTX_BASE + `KAY_CHUNK_W;
  localparam CTX_ROLE = CTX_CHILDREN + MM;
  localparam CTX_PARENT = CTX_ROLE + 2;
  localparam CTX_UP_RANK = CTX_PARENT + `KAY_PORT_W;
  localparam CTX_UP_GROUP = CTX_UP_RANK + `KAY_RANK_W;
  localparam CTX_EPOCH = CTX_UP_GROUP + `KAY_GROUP_W;
  localparam CTX_PTIMEOUT = CTX_EPOCH + `KAY_EPOCH_W;
  localparam CTX_RETRIES = CTX_PTIMEOUT + `KAY_TIMEOUT_W;
  localparam CTX_DELAY = CTX_RETRIES + `KAY_RETRY_W;
  localparam CTX_REDUCE = CTX_DELAY + `KAY_DELAY_W;
  localparam CTX_COLL = CTX_REDUCE + `KAY_REDUCE_W;
  localparam CTX_PARENT2 = CTX_COLL + `KAY_COLL_W;
  localparam CTX_PARENT2_EN = CTX_PARENT2 + `KAY_PORT_W;
  localparam CTX_ALT = CTX_PARENT2_EN + 1;
  localparam CTX_ALT_MAP = CTX_ALT + 4 * PORTS;
  localparam CTX_W = CTX_ALT_MAP + 4 * PORTS;

  localparam [`KAY_GEN_W-1:0] GEN_ONE = 1;

  // ==========================================================================
  // Command sequencer
  // ==========================================================================

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_SUM = 3'd2;
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_ISSUE = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;
  localparam [2:0] ST_READ = 3'd6;
  localparam [2:0] ST_READ_DATA = 3'd7;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [3:0] op_reg;
  reg [`KAY_GROUP_W-1:0] group_reg;
  reg value_reg;

  // Group status and generation
  reg [1:0] status_reg[0:GROUPS-1];
  reg [`KAY_GEN_W-1:0] generation_reg[0:GROUPS-1];

  // Check results
  reg was_free_reg;
  reg was_active_reg;
  reg [`KAY_GEN_W-1:0] new_generation_reg;
  reg [`KAY_MEMBERS_W-1:0] member_count_reg;
  reg refuse_reg;

  // Groups loaded with a second parent port, and the uplink a LINK finds
  reg [GROUPS-1:0] link_enabled_reg;
  reg link_now_reg;

  wire op_load = (op_reg == `KAY_CMD_LOAD);
  wire op_read = (op_reg == `KAY_CMD_READ);
  wire op_teardown = (op_reg == `KAY_CMD_TEARDOWN);
  wire op_link = (op_reg == `KAY_CMD_LINK);

  wire decide_go = (state_reg == ST_DECIDE) && !refuse_reg;
  wire load_write = decide_go && op_load;
  wire set_draining = decide_go && op_teardown;
  wire done_match = (state_reg == ST_WAIT) && ctl_done_valid && (ctl_done_group == group_reg);
  wire set_active = done_match && op_load;
  wire link_go = decide_go && op_link;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (cmd_valid) begin
          state_next = ST_CHECK;
        end
      end
      ST_CHECK: state_next = ST_SUM;
      ST_SUM:   state_next = ST_DECIDE;
      ST_DECIDE: begin
        if (refuse_reg) begin
          state_next = ST_IDLE;
        end else if (op_read) begin
          state_next = ST_READ;
        end else if (op_link) begin
          state_next = ST_IDLE;
        end else begin
          state_next = ST_ISSUE;
        end
      end
      ST_ISSUE: begin
        if (ctl_ready) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (done_match) begin
          state_next = ST_IDLE;
        end
      end
      ST_READ:  state_next = ST_READ_DATA;
      default:  state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg    <= 4'd0;
      group_reg <= {`KAY_GROUP_W{1'b0}};
      value_reg <= 1'b0;
    end else if (state_reg == ST_IDLE && cmd_valid) begin
      op_reg    <= cmd_op;
      group_reg <= cmd_group;
      value_reg <= cmd_value;
    end
  end

  assign cmd_busy    = (state_reg != ST_IDLE);
  assign cmd_done    = done_match || (state_reg == ST_READ_DATA) || link_go;
  assign cmd_refused = (state_reg == ST_DECIDE) && refuse_reg;

  // ==========================================================================
  // Load checks
  // ==========================================================================
  // The staging registers hold still while a command is busy, so the checks
  // read them directly over several cycles.

  wire [`KAY_PORT_W-1:0] stage_parent_port = stage_cfg1[2:0];
  wire [`KAY_RANK_W-1:0] stage_uplink_rank = stage_cfg1[13:8];
  wire [`KAY_GROUP_W-1:0] stage_uplink_group = stage_cfg1[23:16];
  wire [`KAY_EPOCH_W-1:0] stage_epoch = stage_cfg1[31:24];
  wire [`KAY_PORT_W-1:0] stage_parent2_port = stage_cfg1[`KAY_CFG1_PARENT2];
  wire stage_parent2_en = stage_cfg1[`KAY_CFG1_PARENT2_EN];
  wire stage_uplinked = (stage_role == `KAY_ROLE_LEAF) || (stage_role == `KAY_ROLE_INTER);

  wire context_fault;
  wire [`KAY_MEMBERS_W-1:0] count_sum;
  wire uplink_taken;
  wire [4*PORTS-1:0] alt_map;

  kay_load_check #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_load_check (
      .clk               (clk),
      .check             (state_reg == ST_CHECK),
      .stage_members     (stage_members),
      .stage_children    (stage_children),
      .stage_port_masks  (stage_port_masks),
      .stage_role        (stage_role),
      .stage_in_fmt      (stage_in_fmt),
      .stage_out_fmt     (stage_out_fmt),
      .stage_reduce      (stage_reduce),
      .stage_coll        (stage_coll),
      .stage_quota       (stage_quota),
      .stage_parent_port (stage_parent_port),
      .stage_parent2_port(stage_parent2_port),
      .stage_parent2_en  (stage_parent2_en),
      .stage_alt_ports   (stage_alt_ports),
      .stage_timeout     (stage_timeout),
      .stage_ptimeout    (stage_ptimeout),
      .stage_retries     (stage_retries),
      .uplink_taken      (uplink_taken),
      .status_busy       (check_status_busy),
      .context_fault     (context_fault),
      .member_count      (count_sum),
      .alt_map           (alt_map)
  );

  assign check_group = group_reg;

  wire [1:0] cmd_status = status_reg[group_reg];

  always @(posedge clk) begin
    if (state_reg == ST_CHECK) begin
      was_free_reg       <= (cmd_status == `KAY_GSTAT_FREE);
      was_active_reg     <= (cmd_status == `KAY_GSTAT_ACTIVE);
      new_generation_reg <= generation_reg[group_reg] + GEN_ONE;
    end
  end

  // Refusal
  wire load_refuse = !was_free_reg || context_fault;

  always @(posedge clk) begin
    if (state_reg == ST_SUM) begin
      member_count_reg <= count_sum;
      link_now_reg     <= link_current[group_reg];
      case (op_reg)
        `KAY_CMD_LOAD:     refuse_reg <= load_refuse;
        `KAY_CMD_READ:     refuse_reg <= was_free_reg;
        `KAY_CMD_TEARDOWN: refuse_reg <= !was_active_reg;
        `KAY_CMD_LINK:     refuse_reg <= was_free_reg || !link_enabled_reg[group_reg];
        default:           refuse_reg <= 1'b1;
      endcase
    end
  end

  // ==========================================================================
  // Group status
  // ==========================================================================

  reg                    freed_valid_reg;
  reg [`KAY_GROUP_W-1:0] freed_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      freed_valid_reg <= 1'b0;
    end else begin
      freed_valid_reg <= freed_valid;
    end
  end

  always @(posedge clk) begin
    freed_group_reg <= freed_group;
  end

  wire freed_hit = freed_valid_reg && (status_reg[freed_group_reg] == `KAY_GSTAT_DRAINING);

  integer group;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        status_reg[group]     <= `KAY_GSTAT_FREE;
        generation_reg[group] <= {`KAY_GEN_W{1'b0}};
      end
    end else begin
      if (freed_hit) begin
        status_reg[freed_group_reg] <= `KAY_GSTAT_FREE;
      end
      if (set_draining) begin
        status_reg[group_reg] <= `KAY_GSTAT_DRAINING;
      end
      if (set_active) begin
        status_reg[group_reg]     <= `KAY_GSTAT_ACTIVE;
        generation_reg[group_reg] <= new_generation_reg;
      end
    end
  end

  assign group_freed = freed_hit;
  assign load_valid  = load_write;
  assign load_group  = group_reg;

  // ==========================================================================
  // Uplink commands
  // ==========================================================================
  // LINK needs an enabled second parent port, which a LOAD records here. A
  // LINK naming the current uplink completes without reaching completion. The
  // uplink is sampled a cycle before the decision, so a toggle in that cycle
  // can make a LINK name the uplink that is already current, and completion
  // must then leave it.

  always @(posedge clk) begin
    if (!rst_n) begin
      link_enabled_reg <= {GROUPS{1'b0}};
    end else if (load_write) begin
      link_enabled_reg[group_reg] <= stage_uplinked && stage_parent2_en;
    end
  end

  wire link_change = link_go && (link_now_reg != value_reg);

  assign link_valid = load_write || link_change;
  assign link_group = group_reg;
  assign link_load  = load_write;
  assign link_value = op_link && value_reg;

  // Port bits of the selected group, copied from the tracker's stream. A
  // group whose bits were never written reads them as zero.
  reg [GROUPS-1:0] pbit_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pbit_seen_reg <= {GROUPS{1'b0}};
    end else if (pbit_wr_valid) begin
      pbit_seen_reg[pbit_wr_group] <= 1'b1;
    end
  end

  wire [PORTS-1:0] pbit_rd_data;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(PORTS)
  ) u_port_bits (
      .clk    (clk),
      .wr_en  (pbit_wr_valid),
      .wr_addr(pbit_wr_group),
      .wr_data(pbit_wr_bits),
      .rd_en  (sel_rd_en),
      .rd_addr(sel_group),
      .rd_data(pbit_rd_data)
  );

  reg sel_seen_reg;
  reg sel_current_reg;
  reg [`KAY_LINK_GEN_W-1:0] sel_gen_reg;
  reg [7:0] sel_bits;
  reg [31:0] sel_link_reg;

  always @(posedge clk) begin
    if (sel_rd_en) begin
      sel_seen_reg <= pbit_seen_reg[sel_group];
    end
    sel_current_reg <= link_current[sel_group];
    sel_gen_reg     <= link_gen[2*sel_group+:`KAY_LINK_GEN_W];
  end

  always @(*) begin
    sel_bits = 8'd0;
    sel_bits[PORTS-1:0] = sel_seen_reg ? pbit_rd_data : {PORTS{1'b0}};
  end

  always @(posedge clk) begin
    sel_link_reg <= {16'd0, sel_bits, 4'd0, sel_gen_reg, 1'b0, sel_current_reg};
  end

  assign sel_link = sel_link_reg;

  // ==========================================================================
  // Uplink map
  // ==========================================================================
  // Leaf and intermediate groups by uplink group, written at LOAD and cleared
  // when the group becomes free.

  reg [GROUPS-1:0] map_valid_reg;
  reg [`KAY_GROUP_W-1:0] map_local_reg[0:GROUPS-1];
  integer uplink;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_valid_reg <= {GROUPS{1'b0}};
    end else begin
      for (uplink = 0; uplink < GROUPS; uplink = uplink + 1) begin
        if (freed_hit && (map_local_reg[uplink] == freed_group_reg)) begin
          map_valid_reg[uplink] <= 1'b0;
        end
        if (load_write && stage_uplinked && (stage_uplink_group == uplink[`KAY_GROUP_W-1:0])) begin
          map_valid_reg[uplink] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_write && stage_uplinked) begin
      map_local_reg[stage_uplink_group] <= group_reg;
    end
  end

  assign uplink_taken = map_valid_reg[stage_uplink_group];

  // Selected group view
  reg [           1:0] sel_status_reg;
  reg [`KAY_GEN_W-1:0] sel_generation_reg;

  always @(posedge clk) begin
    sel_status_reg     <= status_reg[sel_group];
    sel_generation_reg <= generation_reg[sel_group];
  end

  assign sel_status     = sel_status_reg;
  assign sel_generation = sel_generation_reg;

  // ==========================================================================
  // Context memory
  // ==========================================================================

  reg [MASKS_W-1:0] stage_masks_narrow;
  integer mask_port;
  always @(*) begin
    for (mask_port = 0; mask_port < PORTS; mask_port = mask_port + 1) begin
      stage_masks_narrow[mask_port*MM+:MM] = stage_port_masks[mask_port*64+:MM];
    end
  end

  // A root keeps no uplink, so its ignored fields are stored as zero
  wire [CTX_W-1:0] ctx_wr_data = {
    alt_map,
    stage_alt_ports,
    stage_uplinked && stage_parent2_en,
    stage_uplinked ? stage_parent2_port : {`KAY_PORT_W{1'b0}},
    stage_coll,
    stage_reduce,
    stage_delay,
    stage_retries,
    stage_uplinked ? stage_ptimeout : {`KAY_TIMEOUT_W{1'b0}},
    stage_epoch,
    stage_uplinked ? stage_uplink_group : {`KAY_GROUP_W{1'b0}},
    stage_uplinked ? stage_uplink_rank : {`KAY_RANK_W{1'b0}},
    stage_uplinked ? stage_parent_port : {`KAY_PORT_W{1'b0}},
    stage_role,
    stage_children[MM-1:0],
    stage_base,
    stage_timeout,
    member_count_reg,
    stage_quota,
    stage_out_scale,
    stage_in_scale,
    stage_sat_policy,
    stage_out_fmt,
    stage_in_fmt,
    stage_members[MM-1:0],
    stage_masks_narrow
  };

  // Host reads take the port for one cycle, which holds lookups off
  wire host_read = (state_reg == ST_READ);
  wire lk_fire = lk_valid && lk_ready;
  wire [CTX_W-1:0] ctx_rd_data;

  // A down lookup names the parent's group, which maps to a local one
  wire lk_found = !lk_down || map_valid_reg[lk_group];
  wire [`KAY_GROUP_W-1:0] lk_local = (lk_down && map_valid_reg[lk_group]) ? map_local_reg[lk_group] :
      lk_group;

  assign lk_ready = rst_n && !host_read;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(CTX_W)
  ) u_context (
      .clk    (clk),
      .wr_en  (load_write),
      .wr_addr(group_reg),
      .wr_data(ctx_wr_data),
      .rd_en  (lk_fire || host_read),
      .rd_addr(host_read ? group_reg : lk_local),
      .rd_data(ctx_rd_data)
  );

  // Context fields
  wire [       MASKS_W-1:0] ctx_masks = ctx_rd_data[CTX_MASKS+:MASKS_W];
  wire [            MM-1:0] ctx_members = ctx_rd_data[CTX_MEMBERS+:MM];
  wire [    `KAY_FMT_W-1:0] ctx_in_fmt = ctx_rd_data[CTX_IN_FMT+:`KAY_FMT_W];
  wire [    `KAY_FMT_W-1:0] ctx_out_fmt = ctx_rd_data[CTX_OUT_FMT+:`KAY_FMT_W];
  wire                      ctx_sat = ctx_rd_data[CTX_SAT];
  wire [  `KAY_SCALE_W-1:0] ctx_in_scale = ctx_rd_data[CTX_IN_SCALE+:`KAY_SCALE_W];
  wire [  `KAY_SCALE_W-1:0] ctx_out_scale = ctx_rd_data[CTX_OUT_SCALE+:`KAY_SCALE_W];
  wire [  `KAY_QUOTA_W-1:0] ctx_quota = ctx_rd_data[CTX_QUOTA+:`KAY_QUOTA_W];
  wire [`KAY_MEMBERS_W-1:0] ctx_count = ctx_rd_data[CTX_COUNT+:`KAY_MEMBERS_W];
  wire [`KAY_TIMEOUT_W-1:0] ctx_timeout = ctx_rd_data[CTX_TIMEOUT+:`KAY_TIMEOUT_W];
  wire [  `KAY_CHUNK_W-1:0] ctx_base = ctx_rd_data[CTX_BASE+:`KAY_CHUNK_W];
  wire [            MM-1:0] ctx_children = ctx_rd_data[CTX_CHILDREN+:MM];
  wire [               1:0] ctx_role = ctx_rd_data[CTX_ROLE+:2];
  wire [   `KAY_PORT_W-1:0] ctx_parent = ctx_rd_data[CTX_PARENT+:`KAY_PORT_W];
  wire [   `KAY_RANK_W-1:0] ctx_up_rank = ctx_rd_data[CTX_UP_RANK+:`KAY_RANK_W];
  wire [  `KAY_GROUP_W-1:0] ctx_up_group = ctx_rd_data[CTX_UP_GROUP+:`KAY_GROUP_W];
  wire [  `KAY_EPOCH_W-1:0] ctx_epoch = ctx_rd_data[CTX_EPOCH+:`KAY_EPOCH_W];
  wire [`KAY_TIMEOUT_W-1:0] ctx_ptimeout = ctx_rd_data[CTX_PTIMEOUT+:`KAY_TIMEOUT_W];
  wire [  `KAY_RETRY_W-1:0] ctx_retries = ctx_rd_data[CTX_RETRIES+:`KAY_RETRY_W];
  wire [  `KAY_DELAY_W-1:0] ctx_delay = ctx_rd_data[CTX_DELAY+:`KAY_DELAY_W];
  wire [ `KAY_REDUCE_W-1:0] ctx_reduce = ctx_rd_data[CTX_REDUCE+:`KAY_REDUCE_W];
  wire [   `KAY_COLL_W-1:0] ctx_coll = ctx_rd_data[CTX_COLL+:`KAY_COLL_W];

  wire [   `KAY_PORT_W-1:0] ctx_parent2 = ctx_rd_data[CTX_PARENT2+:`KAY_PORT_W];
  wire                      ctx_parent2_en = ctx_rd_data[CTX_PARENT2_EN];
  wire [       4*PORTS-1:0] ctx_alt = ctx_rd_data[CTX_ALT+:4*PORTS];
  wire [       4*PORTS-1:0] ctx_alt_map = ctx_rd_data[CTX_ALT_MAP+:4*PORTS];

  // Read-back
  wire [               7:0] ctx_cfg1_low = {ctx_parent2_en, ctx_parent2, 1'b0, ctx_parent};

  assign rb_valid      = (state_reg == ST_READ_DATA);
  assign rb_members    = ctx_members;
  assign rb_port_masks = ctx_masks;
  assign rb_in_fmt     = ctx_in_fmt;
  assign rb_out_fmt    = ctx_out_fmt;
  assign rb_sat_policy = ctx_sat;
  assign rb_in_scale   = ctx_in_scale;
  assign rb_out_scale  = ctx_out_scale;
  assign rb_quota      = ctx_quota;
  assign rb_timeout    = ctx_timeout;
  assign rb_base       = ctx_base;
  assign rb_children   = ctx_children;
  assign rb_role       = ctx_role;
  assign rb_cfg1       = {ctx_epoch, ctx_up_group, 2'b00, ctx_up_rank, ctx_cfg1_low};
  assign rb_ptimeout   = ctx_ptimeout;
  assign rb_retries    = ctx_retries;
  assign rb_delay      = ctx_delay;
  assign rb_reduce     = ctx_reduce;
  assign rb_coll       = ctx_coll;
  assign rb_alt_ports  = ctx_alt;

  // ==========================================================================
  // Lookup pipeline
  // ==========================================================================

  reg                    lk_read_valid_reg;
  reg [ `KAY_PORT_W-1:0] lk_read_port_reg;
  reg [`KAY_GROUP_W-1:0] lk_read_group_reg;
  reg                    lk_read_found_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_read_valid_reg <= 1'b0;
    end else begin
      lk_read_valid_reg <= lk_fire;
    end
  end

  always @(posedge clk) begin
    lk_read_port_reg  <= lk_port;
    lk_read_group_reg <= lk_local;
    lk_read_found_reg <= lk_found;
  end

  // An arrival port that is the enabled alt(p) answers with the mask of p,
  // because LOAD leaves alt(p) without members of its own
  reg [3:0] arrival_map;
  integer map_port;
  always @(*) begin
    arrival_map = 4'd0;
    for (map_port = 0; map_port < PORTS; map_port = map_port + 1) begin
      if ({29'd0, lk_read_port_reg} == map_port) begin
        arrival_map = ctx_alt_map[`KAY_ALT_W*map_port+:`KAY_ALT_W];
      end
    end
  end

  wire [`KAY_PORT_W-1:0] lk_mask_port = arrival_map[`KAY_PORT_W] ? arrival_map[`KAY_PORT_W-1:0] : lk_read_port_reg;

  // Requesting port's mask
  reg [MM-1:0] port_members_sel;
  integer sel_port;
  always @(*) begin
    port_members_sel = {MM{1'b0}};
    for (sel_port = 0; sel_port < PORTS; sel_port = sel_port + 1) begin
      if ({29'd0, lk_mask_port} == sel_port) begin
        port_members_sel = ctx_masks[sel_port*MM+:MM];
      end
    end
  end

  // Fields of a free group are zeroed, because a never loaded word is undefined
  wire [1:0] lk_status = status_reg[lk_read_group_reg];
  wire lk_hit = lk_read_found_reg &&
      ((lk_status == `KAY_GSTAT_ACTIVE) || (lk_status == `KAY_GSTAT_DRAINING));

  reg lk_resp_valid_reg;
  reg [`KAY_PORT_W-1:0] lk_resp_port_reg;
  reg lk_group_valid_reg;
  reg lk_draining_reg;
  reg [`KAY_GEN_W-1:0] lk_generation_reg;
  reg [MM-1:0] lk_members_reg;
  reg [MM-1:0] lk_port_members_reg;
  reg [`KAY_FMT_W-1:0] lk_in_fmt_reg;
  reg [`KAY_FMT_W-1:0] lk_out_fmt_reg;
  reg [`KAY_SCALE_W-1:0] lk_in_scale_reg;
  reg [`KAY_SCALE_W-1:0] lk_out_scale_reg;
  reg lk_sat_policy_reg;
  reg [`KAY_QUOTA_W-1:0] lk_quota_reg;
  reg [`KAY_MEMBERS_W-1:0] lk_member_count_reg;
  reg [`KAY_TIMEOUT_W-1:0] lk_timeout_reg;
  reg [`KAY_GROUP_W-1:0] lk_local_group_reg;
  reg [MM-1:0] lk_children_reg;
  reg [1:0] lk_role_reg;
  reg [`KAY_PORT_W-1:0] lk_parent_port_reg;
  reg [`KAY_EPOCH_W-1:0] lk_epoch_reg;
  reg [`KAY_RANK_W-1:0] lk_uplink_rank_reg;
  reg [`KAY_TIMEOUT_W-1:0] lk_ptimeout_reg;
  reg [`KAY_RETRY_W-1:0] lk_retry_limit_reg;
  reg [`KAY_DELAY_W-1:0] lk_retry_delay_reg;
  reg [`KAY_REDUCE_W-1:0] lk_reduce_reg;
  reg [`KAY_COLL_W-1:0] lk_coll_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_resp_valid_reg <= 1'b0;
    end else begin
      lk_resp_valid_reg <= lk_read_valid_reg;
    end
  end

  always @(posedge clk) begin
    lk_resp_port_reg    <= lk_read_port_reg;
    lk_group_valid_reg  <= lk_hit;
    lk_draining_reg     <= lk_read_found_reg && (lk_status == `KAY_GSTAT_DRAINING);
    lk_generation_reg   <= generation_reg[lk_read_group_reg];
    lk_members_reg      <= lk_hit ? ctx_members : {MM{1'b0}};
    lk_port_members_reg <= lk_hit ? port_members_sel : {MM{1'b0}};
    lk_in_fmt_reg       <= lk_hit ? ctx_in_fmt : {`KAY_FMT_W{1'b0}};
    lk_out_fmt_reg      <= lk_hit ? ctx_out_fmt : {`KAY_FMT_W{1'b0}};
    lk_in_scale_reg     <= lk_hit ? ctx_in_scale : {`KAY_SCALE_W{1'b0}};
    lk_out_scale_reg    <= lk_hit ? ctx_out_scale : {`KAY_SCALE_W{1'b0}};
    lk_sat_policy_reg   <= lk_hit ? ctx_sat : 1'b0;
    lk_quota_reg        <= lk_hit ? ctx_quota : {`KAY_QUOTA_W{1'b0}};
    lk_member_count_reg <= lk_hit ? ctx_count : {`KAY_MEMBERS_W{1'b0}};
    lk_timeout_reg      <= lk_hit ? ctx_timeout : {`KAY_TIMEOUT_W{1'b0}};
  end

  always @(posedge clk) begin
    lk_local_group_reg <= lk_read_group_reg;
    lk_children_reg    <= lk_hit ? ctx_children : {MM{1'b0}};
    lk_role_reg        <= lk_hit ? ctx_role : `KAY_ROLE_ROOT;
    lk_parent_port_reg <= lk_hit ? ctx_parent : {`KAY_PORT_W{1'b0}};
    lk_epoch_reg       <= lk_hit ? ctx_epoch : {`KAY_EPOCH_W{1'b0}};
    lk_uplink_rank_reg <= lk_hit ? ctx_up_rank : {`KAY_RANK_W{1'b0}};
    lk_ptimeout_reg    <= lk_hit ? ctx_ptimeout : {`KAY_TIMEOUT_W{1'b0}};
    lk_retry_limit_reg <= lk_hit ? ctx_retries : {`KAY_RETRY_W{1'b0}};
    lk_retry_delay_reg <= lk_hit ? ctx_delay : {`KAY_DELAY_W{1'b0}};
    lk_reduce_reg      <= lk_hit ? ctx_reduce : `KAY_REDUCE_SUM;
    lk_coll_reg        <= lk_hit ? ctx_coll : `KAY_COLL_ALLREDUCE;
  end

  // Second tree fields
  reg [`KAY_PORT_W-1:0] lk_parent2_port_reg;
  reg lk_parent2_en_reg;
  reg lk_alt_valid_reg;
  reg [`KAY_PORT_W-1:0] lk_alt_of_reg;

  always @(posedge clk) begin
    lk_parent2_port_reg <= lk_hit ? ctx_parent2 : {`KAY_PORT_W{1'b0}};
    lk_parent2_en_reg   <= lk_hit && ctx_parent2_en;
    lk_alt_valid_reg    <= lk_hit && arrival_map[`KAY_PORT_W];
    lk_alt_of_reg       <= lk_hit ? arrival_map[2:0] : {`KAY_PORT_W{1'b0}};
  end

  assign lk_parent2_port     = lk_parent2_port_reg;
  assign lk_parent2_en       = lk_parent2_en_reg;
  assign lk_alt_valid        = lk_alt_valid_reg;
  assign lk_alt_of           = lk_alt_of_reg;

  assign lk_resp_valid       = lk_resp_valid_reg;
  assign lk_resp_port        = lk_resp_port_reg;
  assign lk_group_valid      = lk_group_valid_reg;
  assign lk_draining         = lk_draining_reg;
  assign lk_generation       = lk_generation_reg;
  assign lk_members          = lk_members_reg;
  assign lk_port_members     = lk_port_members_reg;
  assign lk_in_fmt           = lk_in_fmt_reg;
  assign lk_out_fmt          = lk_out_fmt_reg;
  assign lk_in_scale         = lk_in_scale_reg;
  assign lk_out_scale        = lk_out_scale_reg;
  assign lk_sat_policy       = lk_sat_policy_reg;
  assign lk_quota            = lk_quota_reg;
  assign lk_member_count     = lk_member_count_reg;
  assign lk_timeout          = lk_timeout_reg;


  assign lk_local_group      = lk_local_group_reg;
  assign lk_children         = lk_children_reg;
  assign lk_role             = lk_role_reg;
  assign lk_parent_port      = lk_parent_port_reg;
  assign lk_epoch            = lk_epoch_reg;
  assign lk_uplink_rank      = lk_uplink_rank_reg;
  assign lk_ptimeout         = lk_ptimeout_reg;
  assign lk_retry_limit      = lk_retry_limit_reg;
  assign lk_retry_delay      = lk_retry_delay_reg;
  assign lk_reduce           = lk_reduce_reg;
  assign lk_coll             = lk_coll_reg;

  // ==========================================================================
  // Replicator copy and tracker request
  // ==========================================================================

  assign rep_wr_valid        = load_write;
  assign rep_wr_group        = group_reg;
  assign rep_wr_port_members = stage_masks_narrow;
  assign rep_wr_children     = stage_children[MM-1:0];
  assign rep_wr_parent_port  = stage_uplinked ? stage_parent_port : {`KAY_PORT_W{1'b0}};
  assign rep_wr_role         = stage_role;
  assign rep_wr_uplink_group = stage_uplinked ? stage_uplink_group : {`KAY_GROUP_W{1'b0}};
  assign rep_wr_uplink_rank  = stage_uplinked ? stage_uplink_rank : {`KAY_RANK_W{1'b0}};
  assign rep_wr_epoch        = stage_epoch;
  assign rep_wr_reduce       = stage_reduce;
  assign rep_wr_coll         = stage_coll;
  assign rep_wr_parent2_port = stage_uplinked ? stage_parent2_port : {`KAY_PORT_W{1'b0}};
  assign rep_wr_parent2_en   = stage_uplinked && stage_parent2_en;
  assign rep_wr_alt          = stage_alt_ports;

  assign ctl_valid           = (state_reg == ST_ISSUE);
  assign ctl_op              = op_teardown ? `KAY_CTL_TEARDOWN : `KAY_CTL_LOAD;
  assign ctl_group           = group_reg;
  assign ctl_generation      = new_generation_reg;
  assign ctl_base            = stage_base;

endmodule

`default_nettype wire
