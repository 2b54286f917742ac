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
    output wire                    cmd_busy,
    output wire                    cmd_done,
    output wire                    cmd_refused,

    // Staging registers
    input wire [              63:0] stage_members,
    input wire [              63:0] stage_children,
    input wire [      PORTS*64-1:0] stage_port_masks,
    input wire [               1:0] stage_role,
    input wire [               1:0] stage_in_fmt,
    input wire [               1:0] stage_out_fmt,
    input wire                      stage_sat_policy,
    input wire [  `KAY_SCALE_W-1:0] stage_in_scale,
    input wire [  `KAY_SCALE_W-1:0] stage_out_scale,
    input wire [  `KAY_QUOTA_W-1:0] stage_quota,
    input wire [              31:0] stage_cfg1,
    input wire [`KAY_TIMEOUT_W-1:0] stage_timeout,
    input wire [`KAY_TIMEOUT_W-1:0] stage_ptimeout,
    input wire [  `KAY_CHUNK_W-1:0] stage_base,

    // Read-back into the staging registers
    output wire                         rb_valid,
    output wire [      MAX_MEMBERS-1:0] rb_members,
    output wire [PORTS*MAX_MEMBERS-1:0] rb_port_masks,
    output wire [                  1:0] rb_in_fmt,
    output wire [                  1:0] rb_out_fmt,
    output wire                         rb_sat_policy,
    output wire [     `KAY_SCALE_W-1:0] rb_in_scale,
    output wire [     `KAY_SCALE_W-1:0] rb_out_scale,
    output wire [     `KAY_QUOTA_W-1:0] rb_quota,
    output wire [   `KAY_TIMEOUT_W-1:0] rb_timeout,
    output wire [     `KAY_CHUNK_W-1:0] rb_base,

    // Group state view
    input  wire [`KAY_GROUP_W-1:0] sel_group,
    output wire [             1:0] sel_status,
    output wire [  `KAY_GEN_W-1:0] sel_generation,
    output wire                    group_freed,

    // Lookup
    input  wire                      lk_valid,
    output wire                      lk_ready,
    input  wire [  `KAY_GROUP_W-1:0] lk_group,
    input  wire [   `KAY_PORT_W-1:0] lk_port,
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
    output wire [               1:0] lk_in_fmt,
    output wire [               1:0] lk_out_fmt,
    output wire [  `KAY_SCALE_W-1:0] lk_in_scale,
    output wire [  `KAY_SCALE_W-1:0] lk_out_scale,
    output wire                      lk_sat_policy,
    output wire [  `KAY_QUOTA_W-1:0] lk_quota,
    output wire [`KAY_MEMBERS_W-1:0] lk_member_count,
    output wire [`KAY_TIMEOUT_W-1:0] lk_timeout,

    // Replicator mask copy
    output wire                         rep_wr_valid,
    output wire [     `KAY_GROUP_W-1:0] rep_wr_group,
    output wire [PORTS*MAX_MEMBERS-1:0] rep_wr_port_members,
    output wire [      MAX_MEMBERS-1:0] rep_wr_children,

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
    input  wire [`KAY_GROUP_W-1:0] freed_group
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
  localparam CTX_OUT_FMT = CTX_IN_FMT + 2;
  localparam CTX_SAT = CTX_OUT_FMT + 2;
  localparam CTX_IN_SCALE = CTX_SAT + 1;
  localparam CTX_OUT_SCALE = CTX_IN_SCALE + `KAY_SCALE_W;
  localparam CTX_QUOTA = CTX_OUT_SCALE + `KAY_SCALE_W;
  localparam CTX_COUNT = CTX_QUOTA + `KAY_QUOTA_W;
  localparam CTX_TIMEOUT = CTX_COUNT + `KAY_MEMBERS_W;
  localparam CTX_BASE = CTX_TIMEOUT + `KAY_TIMEOUT_W;
  localparam CTX_W = CTX_BASE + `KAY_CHUNK_W;

  // Member bits a context may hold
  localparam [63:0] MEMBER_RANGE = (MM >= 64) ? {64{1'b1}} : ((64'd1 << MM) - 64'd1);
  localparam [31:0] SLOTS_WORD = SLOTS;
  localparam [`KAY_QUOTA_W-1:0] QUOTA_MAX = SLOTS_WORD[`KAY_QUOTA_W-1:0];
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

  // Group status and generation
  reg [1:0] status_reg[0:GROUPS-1];
  reg [`KAY_GEN_W-1:0] generation_reg[0:GROUPS-1];

  // Check results
  reg was_free_reg;
  reg was_active_reg;
  reg [`KAY_GEN_W-1:0] new_generation_reg;
  reg field_fault_reg;
  reg overlap_reg;
  reg [63:0] union_reg;
  reg [31:0] partial_count_reg;
  reg [`KAY_MEMBERS_W-1:0] member_count_reg;
  reg refuse_reg;

  wire op_load = (op_reg == `KAY_CMD_LOAD);
  wire op_read = (op_reg == `KAY_CMD_READ);
  wire op_teardown = (op_reg == `KAY_CMD_TEARDOWN);

  wire decide_go = (state_reg == ST_DECIDE) && !refuse_reg;
  wire load_write = decide_go && op_load;
  wire set_draining = decide_go && op_teardown;
  wire done_match = (state_reg == ST_WAIT) && ctl_done_valid && (ctl_done_group == group_reg);
  wire set_active = done_match && op_load;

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
    end else if (state_reg == ST_IDLE && cmd_valid) begin
      op_reg    <= cmd_op;
      group_reg <= cmd_group;
    end
  end

  assign cmd_busy    = (state_reg != ST_IDLE);
  assign cmd_done    = done_match || (state_reg == ST_READ_DATA);
  assign cmd_refused = (state_reg == ST_DECIDE) && refuse_reg;

  // ==========================================================================
  // Load checks
  // ==========================================================================
  // The staging registers hold still while a command is busy, so the checks
  // read them directly over several cycles.

  // Union and overlap of the port masks
  reg [63:0] mask_union;
  reg [63:0] mask_twice;
  integer port;
  always @(*) begin
    mask_union = 64'd0;
    mask_twice = 64'd0;
    for (port = 0; port < PORTS; port = port + 1) begin
      mask_twice = mask_twice | (mask_union & stage_port_masks[port*64+:64]);
      mask_union = mask_union | stage_port_masks[port*64+:64];
    end
  end

  // Member popcount, first stage by bytes
  reg [31:0] byte_counts;
  integer byte_index;
  integer bit_index;
  always @(*) begin
    byte_counts = 32'd0;
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        byte_counts[byte_index*4+:4] = byte_counts[byte_index*4+:4] +
            {3'd0, stage_members[byte_index*8+bit_index]};
      end
    end
  end

  // Popcount, second stage
  reg [`KAY_MEMBERS_W-1:0] count_sum;
  integer sum_index;
  always @(*) begin
    count_sum = {`KAY_MEMBERS_W{1'b0}};
    for (sum_index = 0; sum_index < 8; sum_index = sum_index + 1) begin
      count_sum = count_sum + {3'd0, partial_count_reg[sum_index*4+:4]};
    end
  end

  // Field checks
  wire fmt_fault = (stage_in_fmt != `KAY_FMT_E4M3) && (stage_in_fmt != `KAY_FMT_E5M2);
  wire quota_fault = (stage_quota == {`KAY_QUOTA_W{1'b0}}) || (stage_quota > QUOTA_MAX);
  wire tree_fault = (|stage_children) || (stage_role != `KAY_ROLE_ROOT) || (|stage_cfg1) ||
                    (|stage_ptimeout);
  wire member_fault = (|(stage_members & ~MEMBER_RANGE)) || (~|stage_members);

  wire [1:0] cmd_status = status_reg[group_reg];

  always @(posedge clk) begin
    if (state_reg == ST_CHECK) begin
      was_free_reg       <= (cmd_status == `KAY_GSTAT_FREE);
      was_active_reg     <= (cmd_status == `KAY_GSTAT_ACTIVE);
      new_generation_reg <= generation_reg[group_reg] + GEN_ONE;
      field_fault_reg    <= fmt_fault || quota_fault || tree_fault || member_fault;
      overlap_reg        <= |mask_twice;
      union_reg          <= mask_union;
      partial_count_reg  <= byte_counts;
    end
  end

  // Refusal
  wire load_refuse = !was_free_reg || field_fault_reg || overlap_reg ||
                     (union_reg != stage_members);

  always @(posedge clk) begin
    if (state_reg == ST_SUM) begin
      member_count_reg <= count_sum;
      case (op_reg)
        `KAY_CMD_LOAD:     refuse_reg <= load_refuse;
        `KAY_CMD_READ:     refuse_reg <= was_free_reg;
        `KAY_CMD_TEARDOWN: refuse_reg <= !was_active_reg;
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

  wire [CTX_W-1:0] ctx_wr_data = {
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
      .rd_addr(host_read ? group_reg : lk_group),
      .rd_data(ctx_rd_data)
  );

  // Context fields
  wire [       MASKS_W-1:0] ctx_masks = ctx_rd_data[CTX_MASKS+:MASKS_W];
  wire [            MM-1:0] ctx_members = ctx_rd_data[CTX_MEMBERS+:MM];
  wire [               1:0] ctx_in_fmt = ctx_rd_data[CTX_IN_FMT+:2];
  wire [               1:0] ctx_out_fmt = ctx_rd_data[CTX_OUT_FMT+:2];
  wire                      ctx_sat = ctx_rd_data[CTX_SAT];
  wire [  `KAY_SCALE_W-1:0] ctx_in_scale = ctx_rd_data[CTX_IN_SCALE+:`KAY_SCALE_W];
  wire [  `KAY_SCALE_W-1:0] ctx_out_scale = ctx_rd_data[CTX_OUT_SCALE+:`KAY_SCALE_W];
  wire [  `KAY_QUOTA_W-1:0] ctx_quota = ctx_rd_data[CTX_QUOTA+:`KAY_QUOTA_W];
  wire [`KAY_MEMBERS_W-1:0] ctx_count = ctx_rd_data[CTX_COUNT+:`KAY_MEMBERS_W];
  wire [`KAY_TIMEOUT_W-1:0] ctx_timeout = ctx_rd_data[CTX_TIMEOUT+:`KAY_TIMEOUT_W];
  wire [  `KAY_CHUNK_W-1:0] ctx_base = ctx_rd_data[CTX_BASE+:`KAY_CHUNK_W];

  // Read-back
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

  // ==========================================================================
  // Lookup pipeline
  // ==========================================================================

  reg                    lk_read_valid_reg;
  reg [ `KAY_PORT_W-1:0] lk_read_port_reg;
  reg [`KAY_GROUP_W-1:0] lk_read_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_read_valid_reg <= 1'b0;
    end else begin
      lk_read_valid_reg <= lk_fire;
    end
  end

  always @(posedge clk) begin
    lk_read_port_reg  <= lk_port;
    lk_read_group_reg <= lk_group;
  end

  // Requesting port's mask
  reg [MM-1:0] port_members_sel;
  integer sel_port;
  always @(*) begin
    port_members_sel = {MM{1'b0}};
    for (sel_port = 0; sel_port < PORTS; sel_port = sel_port + 1) begin
      if ({29'd0, lk_read_port_reg} == sel_port) begin
        port_members_sel = ctx_masks[sel_port*MM+:MM];
      end
    end
  end

  // Fields of a free group are zeroed, because a never loaded word is undefined
  wire [1:0] lk_status = status_reg[lk_read_group_reg];
  wire lk_hit = (lk_status == `KAY_GSTAT_ACTIVE) || (lk_status == `KAY_GSTAT_DRAINING);

  reg lk_resp_valid_reg;
  reg [`KAY_PORT_W-1:0] lk_resp_port_reg;
  reg lk_group_valid_reg;
  reg lk_draining_reg;
  reg [`KAY_GEN_W-1:0] lk_generation_reg;
  reg [MM-1:0] lk_members_reg;
  reg [MM-1:0] lk_port_members_reg;
  reg [1:0] lk_in_fmt_reg;
  reg [1:0] lk_out_fmt_reg;
  reg [`KAY_SCALE_W-1:0] lk_in_scale_reg;
  reg [`KAY_SCALE_W-1:0] lk_out_scale_reg;
  reg lk_sat_policy_reg;
  reg [`KAY_QUOTA_W-1:0] lk_quota_reg;
  reg [`KAY_MEMBERS_W-1:0] lk_member_count_reg;
  reg [`KAY_TIMEOUT_W-1:0] lk_timeout_reg;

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
    lk_draining_reg     <= (lk_status == `KAY_GSTAT_DRAINING);
    lk_generation_reg   <= generation_reg[lk_read_group_reg];
    lk_members_reg      <= lk_hit ? ctx_members : {MM{1'b0}};
    lk_port_members_reg <= lk_hit ? port_members_sel : {MM{1'b0}};
    lk_in_fmt_reg       <= lk_hit ? ctx_in_fmt : 2'd0;
    lk_out_fmt_reg      <= lk_hit ? ctx_out_fmt : 2'd0;
    lk_in_scale_reg     <= lk_hit ? ctx_in_scale : {`KAY_SCALE_W{1'b0}};
    lk_out_scale_reg    <= lk_hit ? ctx_out_scale : {`KAY_SCALE_W{1'b0}};
    lk_sat_policy_reg   <= lk_hit ? ctx_sat : 1'b0;
    lk_quota_reg        <= lk_hit ? ctx_quota : {`KAY_QUOTA_W{1'b0}};
    lk_member_count_reg <= lk_hit ? ctx_count : {`KAY_MEMBERS_W{1'b0}};
    lk_timeout_reg      <= lk_hit ? ctx_timeout : {`KAY_TIMEOUT_W{1'b0}};
  end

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

  // Tree mode is refused at load, so these fields are always zero
  assign lk_children         = {MM{1'b0}};
  assign lk_role             = `KAY_ROLE_ROOT;
  assign lk_parent_port      = {`KAY_PORT_W{1'b0}};

  // ==========================================================================
  // Replicator copy and tracker request
  // ==========================================================================

  assign rep_wr_valid        = load_write;
  assign rep_wr_group        = group_reg;
  assign rep_wr_port_members = stage_masks_narrow;
  assign rep_wr_children     = {MM{1'b0}};

  assign ctl_valid           = (state_reg == ST_ISSUE);
  assign ctl_op              = op_teardown ? `KAY_CTL_TEARDOWN : `KAY_CTL_LOAD;
  assign ctl_group           = group_reg;
  assign ctl_generation      = new_generation_reg;
  assign ctl_base            = stage_base;

endmodule

`default_nettype wire
