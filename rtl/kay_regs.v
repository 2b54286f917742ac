// ============================================================================
// kay_regs.v
// AXI4-Lite slave and register decode
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_regs #(
    parameter PORTS       = 8,
    parameter LANES       = 128,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    // verilator lint_off UNUSEDSIGNAL
    // Address bits 1:0 are ignored, every register is a whole word
    input  wire [`KAY_ADDR_W-1:0] s_axil_awaddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [           31:0] s_axil_wdata,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    output wire [            1:0] s_axil_bresp,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`KAY_ADDR_W-1:0] s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    output wire [           31:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire                   irq,

    // Host command
    output wire                    cmd_valid,
    output wire [             3:0] cmd_op,
    output wire [`KAY_GROUP_W-1:0] cmd_group,
    output wire                    cmd_value,
    input  wire                    cmd_busy,
    input  wire                    cmd_done,
    input  wire                    cmd_refused,

    // Staging registers
    output wire [              63:0] stage_members,
    output wire [              63:0] stage_children,
    output wire [      PORTS*64-1:0] stage_port_masks,
    output wire [               1:0] stage_role,
    output wire [    `KAY_FMT_W-1:0] stage_in_fmt,
    output wire [    `KAY_FMT_W-1:0] stage_out_fmt,
    output wire                      stage_sat_policy,
    output wire [  `KAY_SCALE_W-1:0] stage_in_scale,
    output wire [  `KAY_SCALE_W-1:0] stage_out_scale,
    output wire [  `KAY_QUOTA_W-1:0] stage_quota,
    output wire [              31:0] stage_cfg1,
    output wire [`KAY_TIMEOUT_W-1:0] stage_timeout,
    output wire [`KAY_TIMEOUT_W-1:0] stage_ptimeout,
    output wire [  `KAY_RETRY_W-1:0] stage_retries,
    output wire [  `KAY_DELAY_W-1:0] stage_delay,
    output wire [  `KAY_CHUNK_W-1:0] stage_base,
    output wire [ `KAY_REDUCE_W-1:0] stage_reduce,
    output wire [   `KAY_COLL_W-1:0] stage_coll,
    output wire [       4*PORTS-1:0] stage_alt_ports,

    // Read-back
    input wire                         rb_valid,
    input wire [      MAX_MEMBERS-1:0] rb_members,
    input wire [      MAX_MEMBERS-1:0] rb_children,
    input wire [                  1:0] rb_role,
    input wire [                 31:0] rb_cfg1,
    input wire [   `KAY_TIMEOUT_W-1:0] rb_ptimeout,
    input wire [     `KAY_RETRY_W-1:0] rb_retries,
    input wire [     `KAY_DELAY_W-1:0] rb_delay,
    input wire [PORTS*MAX_MEMBERS-1:0] rb_port_masks,
    input wire [       `KAY_FMT_W-1:0] rb_in_fmt,
    input wire [       `KAY_FMT_W-1:0] rb_out_fmt,
    input wire                         rb_sat_policy,
    input wire [     `KAY_SCALE_W-1:0] rb_in_scale,
    input wire [     `KAY_SCALE_W-1:0] rb_out_scale,
    input wire [     `KAY_QUOTA_W-1:0] rb_quota,
    input wire [   `KAY_TIMEOUT_W-1:0] rb_timeout,
    input wire [     `KAY_CHUNK_W-1:0] rb_base,
    input wire [    `KAY_REDUCE_W-1:0] rb_reduce,
    input wire [      `KAY_COLL_W-1:0] rb_coll,
    input wire [          4*PORTS-1:0] rb_alt_ports,

    // Group state view
    output wire [`KAY_GROUP_W-1:0] sel_group,
    input  wire [             1:0] sel_status,
    input  wire [  `KAY_GEN_W-1:0] sel_generation,
    input  wire                    group_freed,
    input  wire [            31:0] sel_link,

    // Counters
    output wire                     counter_clear,
    output wire                     cnt_rd_set,
    output wire [  `KAY_PORT_W-1:0] cnt_rd_port,
    output wire [`KAY_REASON_W-1:0] cnt_rd_index,
    input  wire [             31:0] cnt_rd_data,
    output wire                     group_rd_en,
    output wire [ `KAY_GROUP_W-1:0] group_rd_group,
    output wire [              2:0] group_rd_index,
    input  wire [             31:0] group_rd_data,
    input  wire [              4:0] sel_flags,
    input  wire [             31:0] sel_done,
    input  wire [             31:0] sel_aborted,
    input  wire [             31:0] sel_toggles,
    input  wire [             31:0] ecc_corr_count,
    input  wire [             31:0] ecc_uncorr_count,
    input  wire                     ecc_corr_seen,
    input  wire                     ecc_uncorr_seen,

    // First-error capture and tree errors
    output wire        err_clear,
    input  wire [31:0] err_info,
    input  wire [15:0] err_chunk,
    input  wire        first_error_seen,
    input  wire        tree_error_seen,
    input  wire        link_toggle_seen
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam MM = MAX_MEMBERS;
  localparam INT_W = 7;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [31:0] PORTS_WORD = PORTS;
  localparam [31:0] LANES_WORD = LANES;
  localparam [31:0] SLOTS_WORD = SLOTS;
  localparam [31:0] MEMBERS_WORD = MAX_MEMBERS;
  localparam [31:0] BUILD_VALUE = {
    MEMBERS_WORD[7:0], SLOTS_WORD[7:0], LANES_WORD[7:0], 4'd0, PORTS_WORD[3:0]
  };

  localparam [31:0] CFG1_FIELDS = 32'hFFFF_3FF7;

  // ALT_PORTS keeps the fields of the built ports only
  localparam [63:0] ALT_ONES = (64'd1 << (4 * PORTS)) - 64'd1;
  localparam [31:0] ALT_FIELDS = ALT_ONES[31:0];
  localparam [`KAY_PORT_W:0] PORT_LIMIT = PORTS_WORD[`KAY_PORT_W:0];

  // Address windows
  localparam [`KAY_ADDR_W-1:0] MASK_BASE = `KAY_REG_PORT_MASK;
  localparam [`KAY_ADDR_W-1:0] COUNTER_BASE = `KAY_REG_PORT_CNT;
  localparam [`KAY_ADDR_W-1:0] GROUP_CNT_BASE = `KAY_REG_GROUP_CNT;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  function automatic is_mask_addr;
    input [`KAY_ADDR_W-1:3] addr;
    begin
      is_mask_addr = (addr[15:6] == MASK_BASE[15:6]) && ({1'b0, addr[5:3]} < PORT_LIMIT);
    end
  endfunction

  // Both per-port sets, 0x1000 and 0x1200, so the set bit is not looked at
  function automatic is_counter_addr;
    // verilator lint_off UNUSEDSIGNAL
    input [`KAY_ADDR_W-1:6] addr;
    // verilator lint_on UNUSEDSIGNAL
    begin
      is_counter_addr = (addr[15:10] == COUNTER_BASE[15:10]) && ({1'b0, addr[8:6]} < PORT_LIMIT);
    end
  endfunction

  function automatic is_group_counter_addr;
    input [`KAY_ADDR_W-1:13] addr;
    begin
      is_group_counter_addr = (addr == GROUP_CNT_BASE[15:13]);
    end
  endfunction

  function automatic is_staging_addr;
    input [`KAY_ADDR_W-1:2] addr;
    reg [`KAY_ADDR_W-1:0] word;
    begin
      word = {addr, 2'b00};
      is_staging_addr = is_mask_addr(addr[15:3]) || (word == `KAY_REG_MEMBER_LO) ||
          (word == `KAY_REG_MEMBER_HI) || (word == `KAY_REG_CHILD_LO) ||
          (word == `KAY_REG_CHILD_HI) || (word == `KAY_REG_CFG0) || (word == `KAY_REG_CFG1) ||
          (word == `KAY_REG_TIMEOUT) || (word == `KAY_REG_PTIMEOUT) ||
          (word == `KAY_REG_BASE_CHUNK) || (word == `KAY_REG_RETRY) || (word == `KAY_REG_CFG2);
      is_staging_addr = is_staging_addr || (word == `KAY_REG_ALT_PORTS);
    end
  endfunction

  // Mapped includes read-only, write-only and reserved registers
  function automatic is_mapped;
    input [`KAY_ADDR_W-1:2] addr;
    reg [`KAY_ADDR_W-1:0] word;
    begin
      word = {addr, 2'b00};
      case (word)
        `KAY_REG_ID, `KAY_REG_BUILD, `KAY_REG_STATUS, `KAY_REG_VERSION, `KAY_REG_INT_STATUS,
        `KAY_REG_INT_ENABLE, `KAY_REG_CMD, `KAY_REG_CMD_STATUS, `KAY_REG_GROUP_SEL,
        `KAY_REG_GROUP_STATE, `KAY_REG_COUNTER_CLR, `KAY_REG_ECC_CORR, `KAY_REG_ECC_UNCORR,
        `KAY_REG_ERR_INFO, `KAY_REG_ERR_CHUNK, `KAY_REG_ERR_CLR, `KAY_REG_GROUP_REC,
        `KAY_REG_GROUP_DONE, `KAY_REG_GROUP_ABRT, `KAY_REG_GROUP_LINK, `KAY_REG_GROUP_TOGGLES:
        is_mapped = 1'b1;
        default:
        is_mapped = is_staging_addr(addr) || is_counter_addr(addr[15:6]) ||
            is_group_counter_addr(addr[15:13]);
      endcase
    end
  endfunction

  // ==========================================================================
  // Register state
  // ==========================================================================

  reg [63:0] member_reg;
  reg [63:0] child_reg;
  reg [PORTS*64-1:0] port_mask_reg;
  reg [1:0] role_reg;
  reg [`KAY_FMT_W-1:0] in_fmt_reg;
  reg [`KAY_FMT_W-1:0] out_fmt_reg;
  reg sat_policy_reg;
  reg [`KAY_SCALE_W-1:0] in_scale_reg;
  reg [`KAY_SCALE_W-1:0] out_scale_reg;
  reg [`KAY_QUOTA_W-1:0] quota_reg;
  reg [31:0] cfg1_reg;
  reg [`KAY_TIMEOUT_W-1:0] timeout_reg;
  reg [`KAY_TIMEOUT_W-1:0] ptimeout_reg;
  reg [`KAY_RETRY_W-1:0] retries_reg;
  reg [`KAY_DELAY_W-1:0] delay_reg;
  reg [`KAY_CHUNK_W-1:0] base_reg;
  reg [`KAY_REDUCE_W-1:0] reduce_reg;
  reg [`KAY_COLL_W-1:0] coll_reg;
  reg [31:0] alt_ports_reg;

  reg [INT_W-1:0] int_status_reg;
  reg [INT_W-1:0] int_enable_reg;
  reg [`KAY_GROUP_W-1:0] group_sel_reg;
  reg cmd_refused_reg;
  reg cmd_done_reg;

  // ==========================================================================
  // Write channel
  // ==========================================================================

  reg aw_held_reg;
  reg [`KAY_ADDR_W-1:2] aw_addr_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  // Staging writes wait while a command owns the staging registers
  wire write_stall = cmd_busy && is_staging_addr(aw_addr_reg[15:2]);
  wire write_fire = aw_held_reg && w_held_reg && !write_stall && (!bvalid_reg || s_axil_bready);
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;

  assign s_axil_awready = rst_n && !aw_held_reg;
  assign s_axil_wready  = rst_n && !w_held_reg;
  assign s_axil_bvalid  = rst_n && bvalid_reg;
  assign s_axil_bresp   = bresp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_held_reg <= 1'b1;
      end else if (write_fire) begin
        aw_held_reg <= 1'b0;
      end
      if (w_fire) begin
        w_held_reg <= 1'b1;
      end else if (write_fire) begin
        w_held_reg <= 1'b0;
      end
      if (write_fire) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= is_mapped(aw_addr_reg[15:2]) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr[`KAY_ADDR_W-1:2];
    end
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
    end
  end

  // Write decode
  wire [`KAY_ADDR_W-1:0] wr_word = {aw_addr_reg[15:2], 2'b00};
  wire wr_mask = write_fire && is_mask_addr(aw_addr_reg[15:3]);
  wire [2:0] wr_mask_port = aw_addr_reg[5:3];
  wire wr_mask_high = aw_addr_reg[2];

  wire wr_cmd = write_fire && (wr_word == `KAY_REG_CMD);
  wire cmd_start = wr_cmd && !cmd_busy;
  wire cmd_collide = wr_cmd && cmd_busy;
  wire wr_int_status = write_fire && (wr_word == `KAY_REG_INT_STATUS);

  assign cmd_valid     = cmd_start;
  assign cmd_op        = w_data_reg[31:28];
  assign cmd_group     = w_data_reg[`KAY_GROUP_W-1:0];
  assign cmd_value     = w_data_reg[`KAY_CMD_LINK_VALUE];
  assign counter_clear = write_fire && (wr_word == `KAY_REG_COUNTER_CLR) && w_data_reg[0];
  assign err_clear     = write_fire && (wr_word == `KAY_REG_ERR_CLR) && w_data_reg[0];

  // ==========================================================================
  // Staging registers
  // ==========================================================================

  integer port;

  reg [31:0] rb_alt_word;
  always @(*) begin
    rb_alt_word = 32'd0;
    rb_alt_word[4*PORTS-1:0] = rb_alt_ports;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg     <= 64'd0;
      child_reg      <= 64'd0;
      port_mask_reg  <= {(PORTS * 64) {1'b0}};
      role_reg       <= 2'd0;
      in_fmt_reg     <= {`KAY_FMT_W{1'b0}};
      out_fmt_reg    <= {`KAY_FMT_W{1'b0}};
      sat_policy_reg <= 1'b0;
      in_scale_reg   <= {`KAY_SCALE_W{1'b0}};
      out_scale_reg  <= {`KAY_SCALE_W{1'b0}};
      quota_reg      <= {`KAY_QUOTA_W{1'b0}};
      cfg1_reg       <= 32'd0;
      timeout_reg    <= {`KAY_TIMEOUT_W{1'b0}};
      ptimeout_reg   <= {`KAY_TIMEOUT_W{1'b0}};
      retries_reg    <= {`KAY_RETRY_W{1'b0}};
      delay_reg      <= {`KAY_DELAY_W{1'b0}};
      base_reg       <= {`KAY_CHUNK_W{1'b0}};
      reduce_reg     <= `KAY_REDUCE_SUM;
      coll_reg       <= `KAY_COLL_ALLREDUCE;
      alt_ports_reg  <= 32'd0;
    end else if (rb_valid) begin
      member_reg <= {{(64 - MM) {1'b0}}, rb_members};
      child_reg  <= {{(64 - MM) {1'b0}}, rb_children};
      for (port = 0; port < PORTS; port = port + 1) begin
        port_mask_reg[port*64+:64] <= {{(64 - MM) {1'b0}}, rb_port_masks[port*MM+:MM]};
      end
      role_reg       <= rb_role;
      in_fmt_reg     <= rb_in_fmt;
      out_fmt_reg    <= rb_out_fmt;
      sat_policy_reg <= rb_sat_policy;
      in_scale_reg   <= rb_in_scale;
      out_scale_reg  <= rb_out_scale;
      quota_reg      <= rb_quota;
      cfg1_reg       <= rb_cfg1;
      timeout_reg    <= rb_timeout;
      ptimeout_reg   <= rb_ptimeout;
      retries_reg    <= rb_retries;
      delay_reg      <= rb_delay;
      base_reg       <= rb_base;
      reduce_reg     <= rb_reduce;
      coll_reg       <= rb_coll;
      alt_ports_reg  <= rb_alt_word;
    end else if (write_fire) begin
      case (wr_word)
        `KAY_REG_MEMBER_LO:  member_reg[31:0] <= w_data_reg;
        `KAY_REG_MEMBER_HI:  member_reg[63:32] <= w_data_reg;
        `KAY_REG_CHILD_LO:   child_reg[31:0] <= w_data_reg;
        `KAY_REG_CHILD_HI:   child_reg[63:32] <= w_data_reg;
        `KAY_REG_CFG0: begin
          role_reg         <= w_data_reg[1:0];
          in_fmt_reg[1:0]  <= w_data_reg[3:2];
          out_fmt_reg[1:0] <= w_data_reg[5:4];
          sat_policy_reg   <= w_data_reg[6];
          in_scale_reg     <= w_data_reg[14:8];
          out_scale_reg    <= w_data_reg[22:16];
          quota_reg        <= w_data_reg[30:24];
        end
        `KAY_REG_CFG1:       cfg1_reg <= w_data_reg & CFG1_FIELDS;
        `KAY_REG_TIMEOUT:    timeout_reg <= w_data_reg[`KAY_TIMEOUT_W-1:0];
        `KAY_REG_PTIMEOUT: begin
          ptimeout_reg <= w_data_reg[`KAY_TIMEOUT_W-1:0];
          retries_reg  <= w_data_reg[27:24];
        end
        `KAY_REG_BASE_CHUNK: base_reg <= w_data_reg[`KAY_CHUNK_W-1:0];
        `KAY_REG_RETRY:      delay_reg <= w_data_reg[`KAY_DELAY_W-1:0];
        `KAY_REG_ALT_PORTS:  alt_ports_reg <= w_data_reg & ALT_FIELDS;
        `KAY_REG_CFG2: begin
          reduce_reg     <= {w_data_reg[6], w_data_reg[1:0]};
          in_fmt_reg[2]  <= w_data_reg[4];
          out_fmt_reg[2] <= w_data_reg[5];
          coll_reg       <= w_data_reg[9:8];
        end
        default: begin
        end
      endcase
      for (port = 0; port < PORTS; port = port + 1) begin
        if (wr_mask && ({29'd0, wr_mask_port} == port)) begin
          if (wr_mask_high) begin
            port_mask_reg[port*64+32+:32] <= w_data_reg;
          end else begin
            port_mask_reg[port*64+:32] <= w_data_reg;
          end
        end
      end
    end
  end

  assign stage_members    = member_reg;
  assign stage_children   = child_reg;
  assign stage_port_masks = port_mask_reg;
  assign stage_role       = role_reg;
  assign stage_in_fmt     = in_fmt_reg;
  assign stage_out_fmt    = out_fmt_reg;
  assign stage_sat_policy = sat_policy_reg;
  assign stage_in_scale   = in_scale_reg;
  assign stage_out_scale  = out_scale_reg;
  assign stage_quota      = quota_reg;
  assign stage_cfg1       = cfg1_reg;
  assign stage_timeout    = timeout_reg;
  assign stage_ptimeout   = ptimeout_reg;
  assign stage_retries    = retries_reg;
  assign stage_delay      = delay_reg;
  assign stage_base       = base_reg;
  assign stage_reduce     = reduce_reg;
  assign stage_coll       = coll_reg;
  assign stage_alt_ports  = alt_ports_reg[4*PORTS-1:0];

  // ==========================================================================
  // Control, status and interrupts
  // ==========================================================================

  wire [INT_W-1:0] int_set;
  assign int_set[`KAY_INT_GROUP_FREED] = group_freed;
  assign int_set[`KAY_INT_CMD_REFUSED] = cmd_refused || cmd_collide;
  assign int_set[`KAY_INT_ECC_CORR]    = ecc_corr_seen;
  assign int_set[`KAY_INT_ECC_UNCORR]  = ecc_uncorr_seen;
  assign int_set[`KAY_INT_FIRST_ERROR] = first_error_seen;
  assign int_set[`KAY_INT_TREE_ERROR]  = tree_error_seen;
  assign int_set[`KAY_INT_LINK_TOGGLE] = link_toggle_seen;

  // A cause raised in the cycle of its clear stays set
  wire [INT_W-1:0] int_clear = wr_int_status ? w_data_reg[INT_W-1:0] : {INT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg  <= {INT_W{1'b0}};
      int_enable_reg  <= {INT_W{1'b0}};
      group_sel_reg   <= {`KAY_GROUP_W{1'b0}};
      cmd_refused_reg <= 1'b0;
      cmd_done_reg    <= 1'b0;
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_set;
      if (write_fire && (wr_word == `KAY_REG_INT_ENABLE)) begin
        int_enable_reg <= w_data_reg[INT_W-1:0];
      end
      if (write_fire && (wr_word == `KAY_REG_GROUP_SEL)) begin
        group_sel_reg <= w_data_reg[`KAY_GROUP_W-1:0];
      end
      if (cmd_start) begin
        cmd_refused_reg <= 1'b0;
        cmd_done_reg    <= 1'b0;
      end else begin
        if (cmd_refused || cmd_collide) begin
          cmd_refused_reg <= 1'b1;
        end
        if (cmd_done) begin
          cmd_done_reg <= 1'b1;
        end
      end
    end
  end

  assign sel_group = group_sel_reg;
  assign irq       = rst_n && (|(int_status_reg & int_enable_reg));

  // ==========================================================================
  // Read channel
  // ==========================================================================
  // Decode, which also starts a per-group counter read, three cycles for the
  // counter pipelines, then the response.

  localparam [2:0] RD_IDLE = 3'd0;
  localparam [2:0] RD_DECODE = 3'd1;
  localparam [2:0] RD_COUNTER = 3'd2;
  localparam [2:0] RD_WAIT = 3'd3;
  localparam [2:0] RD_FINISH = 3'd4;
  localparam [2:0] RD_RESPOND = 3'd5;

  localparam [2:0] SRC_VALUE = 3'd0;
  localparam [2:0] SRC_PORT = 3'd1;
  localparam [2:0] SRC_GROUP = 3'd2;
  localparam [2:0] SRC_DONE = 3'd3;
  localparam [2:0] SRC_ABORTED = 3'd4;
  localparam [2:0] SRC_LINK = 3'd5;
  localparam [2:0] SRC_TOGGLES = 3'd6;

  reg  [            2:0] rd_state_reg;
  reg  [`KAY_ADDR_W-1:2] rd_addr_reg;
  reg  [           31:0] rd_value_reg;
  reg  [            2:0] rd_source_reg;
  reg                    rd_error_reg;
  reg  [           31:0] rdata_reg;
  reg  [            1:0] rresp_reg;

  wire                   ar_fire = s_axil_arvalid && s_axil_arready;
  wire                   r_fire = (rd_state_reg == RD_RESPOND) && s_axil_rready;

  assign s_axil_arready = rst_n && (rd_state_reg == RD_IDLE);
  assign s_axil_rvalid  = rst_n && (rd_state_reg == RD_RESPOND);
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_state_reg <= RD_IDLE;
    end else begin
      case (rd_state_reg)
        RD_IDLE: begin
          if (ar_fire) begin
            rd_state_reg <= RD_DECODE;
          end
        end
        RD_DECODE: rd_state_reg <= RD_COUNTER;
        RD_COUNTER: rd_state_reg <= RD_WAIT;
        RD_WAIT: rd_state_reg <= RD_FINISH;
        RD_FINISH: rd_state_reg <= RD_RESPOND;
        RD_RESPOND: begin
          if (r_fire) begin
            rd_state_reg <= RD_IDLE;
          end
        end
        // Left out of coverage, because codes 6 and 7 are never loaded after reset
        // verilator coverage_off
        default: rd_state_reg <= RD_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      rd_addr_reg <= s_axil_araddr[`KAY_ADDR_W-1:2];
    end
  end

  assign cnt_rd_set     = rd_addr_reg[9];
  assign cnt_rd_port    = rd_addr_reg[8:6];
  assign cnt_rd_index   = rd_addr_reg[5:2];
  assign group_rd_en    = (rd_state_reg == RD_DECODE);
  assign group_rd_group = rd_addr_reg[12:5];
  assign group_rd_index = rd_addr_reg[4:2];

  // Register read mux
  wire [`KAY_ADDR_W-1:0] rd_word = {rd_addr_reg[15:2], 2'b00};
  reg [63:0] rd_mask;
  integer mask_port;

  always @(*) begin
    rd_mask = 64'd0;
    for (mask_port = 0; mask_port < PORTS; mask_port = mask_port + 1) begin
      if ({29'd0, rd_addr_reg[5:3]} == mask_port) begin
        rd_mask = port_mask_reg[mask_port*64+:64];
      end
    end
  end
  reg [31:0] rd_value;

  always @(*) begin
    case (rd_word)
      `KAY_REG_ID:          rd_value = `KAY_ID_VALUE;
      `KAY_REG_BUILD:       rd_value = BUILD_VALUE;
      `KAY_REG_STATUS:      rd_value = 32'd1;
      `KAY_REG_VERSION:     rd_value = `KAY_VERSION_VALUE;
      `KAY_REG_INT_STATUS:  rd_value = {{(32 - INT_W) {1'b0}}, int_status_reg};
      `KAY_REG_INT_ENABLE:  rd_value = {{(32 - INT_W) {1'b0}}, int_enable_reg};
      `KAY_REG_ERR_INFO:    rd_value = err_info;
      `KAY_REG_ERR_CHUNK:   rd_value = {16'd0, err_chunk};
      `KAY_REG_GROUP_REC:   rd_value = {27'd0, sel_flags};
      `KAY_REG_CMD_STATUS:  rd_value = {29'd0, cmd_done_reg, cmd_refused_reg, cmd_busy};
      `KAY_REG_GROUP_SEL:   rd_value = {24'd0, group_sel_reg};
      `KAY_REG_GROUP_STATE: rd_value = {16'd0, sel_generation, 6'd0, sel_status};
      `KAY_REG_ECC_CORR:    rd_value = ecc_corr_count;
      `KAY_REG_ECC_UNCORR:  rd_value = ecc_uncorr_count;
      `KAY_REG_MEMBER_LO:   rd_value = member_reg[31:0];
      `KAY_REG_MEMBER_HI:   rd_value = member_reg[63:32];
      `KAY_REG_CHILD_LO:    rd_value = child_reg[31:0];
      `KAY_REG_CHILD_HI:    rd_value = child_reg[63:32];
      `KAY_REG_CFG0: begin
        rd_value = {
          1'b0,
          quota_reg,
          1'b0,
          out_scale_reg,
          1'b0,
          in_scale_reg,
          1'b0,
          sat_policy_reg,
          out_fmt_reg[1:0],
          in_fmt_reg[1:0],
          role_reg
        };
      end
      `KAY_REG_CFG1:        rd_value = cfg1_reg;
      `KAY_REG_TIMEOUT:     rd_value = {{(32 - `KAY_TIMEOUT_W) {1'b0}}, timeout_reg};
      `KAY_REG_PTIMEOUT:    rd_value = {4'd0, retries_reg, ptimeout_reg};
      `KAY_REG_RETRY:       rd_value = {{(32 - `KAY_DELAY_W) {1'b0}}, delay_reg};
      `KAY_REG_BASE_CHUNK:  rd_value = {{(32 - `KAY_CHUNK_W) {1'b0}}, base_reg};
      `KAY_REG_ALT_PORTS:   rd_value = alt_ports_reg;
      `KAY_REG_CFG2: begin
        rd_value = {
          22'd0,
          coll_reg,
          1'b0,
          reduce_reg[`KAY_REDUCE_EXACT_BIT],
          out_fmt_reg[2],
          in_fmt_reg[2],
          2'd0,
          reduce_reg[1:0]
        };
      end
      default: begin
        if (is_mask_addr(rd_addr_reg[15:3])) begin
          rd_value = rd_addr_reg[2] ? rd_mask[63:32] : rd_mask[31:0];
        end else begin
          rd_value = 32'd0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rd_state_reg == RD_DECODE) begin
      rd_value_reg <= rd_value;
      rd_error_reg <= !is_mapped(rd_addr_reg[15:2]);
      if (is_counter_addr(rd_addr_reg[15:6])) begin
        rd_source_reg <= SRC_PORT;
      end else if (is_group_counter_addr(rd_addr_reg[15:13])) begin
        rd_source_reg <= SRC_GROUP;
      end else if (rd_word == `KAY_REG_GROUP_DONE) begin
        rd_source_reg <= SRC_DONE;
      end else if (rd_word == `KAY_REG_GROUP_ABRT) begin
        rd_source_reg <= SRC_ABORTED;
      end else if (rd_word == `KAY_REG_GROUP_LINK) begin
        rd_source_reg <= SRC_LINK;
      end else if (rd_word == `KAY_REG_GROUP_TOGGLES) begin
        rd_source_reg <= SRC_TOGGLES;
      end else begin
        rd_source_reg <= SRC_VALUE;
      end
    end
    if (rd_state_reg == RD_FINISH) begin
      case (rd_source_reg)
        SRC_PORT:    rdata_reg <= cnt_rd_data;
        SRC_GROUP:   rdata_reg <= group_rd_data;
        SRC_DONE:    rdata_reg <= sel_done;
        SRC_ABORTED: rdata_reg <= sel_aborted;
        SRC_LINK:    rdata_reg <= sel_link;
        SRC_TOGGLES: rdata_reg <= sel_toggles;
        default:     rdata_reg <= rd_value_reg;
      endcase
      rresp_reg <= rd_error_reg ? RESP_SLVERR : RESP_OKAY;
    end
  end

endmodule

`default_nettype wire
