// ============================================================================
// kay_control.v
// Registers, group table and statistics
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_control #(
    parameter PORTS       = 8,
    parameter LANES       = 128,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [`KAY_ADDR_W-1:0] s_axil_awaddr,
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [           31:0] s_axil_wdata,
    // verilator lint_off UNUSEDSIGNAL
    // Every write is a full word, so the strobes are not looked at
    input  wire [            3:0] s_axil_wstrb,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    output wire [            1:0] s_axil_bresp,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    input  wire [`KAY_ADDR_W-1:0] s_axil_araddr,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    output wire [           31:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire                   irq,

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

    // Uplinks, to and from completion, and the tracker's port bits
    output wire                     link_valid,
    output wire [ `KAY_GROUP_W-1:0] link_group,
    output wire                     link_load,
    output wire                     link_value,
    input  wire [  `KAY_GROUPS-1:0] link_current,
    input  wire [2*`KAY_GROUPS-1:0] link_gen,
    input  wire                     tog_valid,
    input  wire [ `KAY_GROUP_W-1:0] tog_group,
    input  wire [  `KAY_PORT_W-1:0] tog_port,
    input  wire                     pbit_wr_valid,
    input  wire [ `KAY_GROUP_W-1:0] pbit_wr_group,
    input  wire [        PORTS-1:0] pbit_wr_bits,

    // Status requests to the replicator
    output wire                    status_valid,
    output wire [`KAY_GROUP_W-1:0] status_group,
    output wire [             7:0] status_flags,
    input  wire [ `KAY_GROUPS-1:0] status_pending,

    // Counter events
    input  wire [              PORTS-1:0] drop_valid,
    output wire [              PORTS-1:0] drop_ready,
    input  wire [PORTS*`KAY_REASON_W-1:0] drop_reason,
    input  wire [ PORTS*`KAY_GROUP_W-1:0] drop_group,
    input  wire [ PORTS*`KAY_CHUNK_W-1:0] drop_chunk,
    input  wire [            PORTS*8-1:0] drop_rank,
    input  wire                           dec_valid,
    input  wire [        `KAY_PORT_W-1:0] dec_port,
    input  wire [      `KAY_REASON_W-1:0] dec_outcome,
    input  wire [       `KAY_GROUP_W-1:0] dec_group,
    input  wire [       `KAY_CHUNK_W-1:0] dec_chunk,
    input  wire [        `KAY_RANK_W-1:0] dec_rank,
    input  wire [                    3:0] dec_opcode,
    input  wire [       `KAY_GROUP_W-1:0] dec_wire_group,
    input  wire                           dec_ecc_flag,

    // Group events from completion
    input wire                    gev_valid,
    input wire [`KAY_GROUP_W-1:0] gev_group,
    input wire [`KAY_CHUNK_W-1:0] gev_chunk,
    input wire                    gev_completed,
    input wire                    gev_aborted,
    input wire                    gev_saturated,
    input wire                    gev_range,
    input wire                    gev_ecc,
    input wire                    gev_tree_error,
    input wire [       PORTS-1:0] ev_partial_sent,
    input wire [       PORTS-1:0] ev_ack_sent,
    input wire [       PORTS-1:0] ev_status_sent,
    input wire [       PORTS-1:0] ev_replay_sent,
    input wire [       PORTS-1:0] ev_result_sent,
    input wire [       PORTS-1:0] ev_abort_sent,
    input wire [       PORTS-1:0] ev_nack_sent,
    input wire [       PORTS-1:0] ev_ecc_flagged,

    // ECC pulses, banks in the low half and egress ports in the high half
    input wire [2*PORTS-1:0] ecc_corr,
    input wire [2*PORTS-1:0] ecc_uncorr
);

  localparam MM = MAX_MEMBERS;

  // Command
  wire                      cmd_valid;
  wire [               3:0] cmd_op;
  wire [  `KAY_GROUP_W-1:0] cmd_group;
  wire                      cmd_value;
  wire                      cmd_busy;
  wire                      cmd_done;
  wire                      cmd_refused;

  // Staging
  wire [              63:0] stage_members;
  wire [              63:0] stage_children;
  wire [      PORTS*64-1:0] stage_port_masks;
  wire [               1:0] stage_role;
  wire [    `KAY_FMT_W-1:0] stage_in_fmt;
  wire [    `KAY_FMT_W-1:0] stage_out_fmt;
  wire                      stage_sat_policy;
  wire [  `KAY_SCALE_W-1:0] stage_in_scale;
  wire [  `KAY_SCALE_W-1:0] stage_out_scale;
  wire [  `KAY_QUOTA_W-1:0] stage_quota;
  wire [              31:0] stage_cfg1;
  wire [`KAY_TIMEOUT_W-1:0] stage_timeout;
  wire [`KAY_TIMEOUT_W-1:0] stage_ptimeout;
  wire [  `KAY_RETRY_W-1:0] stage_retries;
  wire [  `KAY_DELAY_W-1:0] stage_delay;
  wire [  `KAY_CHUNK_W-1:0] stage_base;
  wire [ `KAY_REDUCE_W-1:0] stage_reduce;
  wire [   `KAY_COLL_W-1:0] stage_coll;
  wire [       4*PORTS-1:0] stage_alt_ports;

  // Read-back
  wire                      rb_valid;
  wire [            MM-1:0] rb_members;
  wire [            MM-1:0] rb_children;
  wire [               1:0] rb_role;
  wire [              31:0] rb_cfg1;
  wire [`KAY_TIMEOUT_W-1:0] rb_ptimeout;
  wire [  `KAY_RETRY_W-1:0] rb_retries;
  wire [  `KAY_DELAY_W-1:0] rb_delay;
  wire [      PORTS*MM-1:0] rb_port_masks;
  wire [    `KAY_FMT_W-1:0] rb_in_fmt;
  wire [    `KAY_FMT_W-1:0] rb_out_fmt;
  wire                      rb_sat_policy;
  wire [  `KAY_SCALE_W-1:0] rb_in_scale;
  wire [  `KAY_SCALE_W-1:0] rb_out_scale;
  wire [  `KAY_QUOTA_W-1:0] rb_quota;
  wire [`KAY_TIMEOUT_W-1:0] rb_timeout;
  wire [  `KAY_CHUNK_W-1:0] rb_base;
  wire [ `KAY_REDUCE_W-1:0] rb_reduce;
  wire [   `KAY_COLL_W-1:0] rb_coll;
  wire [       4*PORTS-1:0] rb_alt_ports;

  // Group view
  wire [  `KAY_GROUP_W-1:0] sel_group;
  wire [               1:0] sel_status;
  wire [    `KAY_GEN_W-1:0] sel_generation;
  wire                      group_freed;
  wire                      load_valid;
  wire [  `KAY_GROUP_W-1:0] load_group;
  wire [  `KAY_GROUP_W-1:0] check_group;
  wire                      check_status_busy;
  wire [              31:0] sel_link;

  // Counters
  wire                      counter_clear;
  wire                      cnt_rd_set;
  wire [   `KAY_PORT_W-1:0] cnt_rd_port;
  wire [ `KAY_REASON_W-1:0] cnt_rd_index;
  wire [              31:0] cnt_rd_data;
  wire                      group_rd_en;
  wire [  `KAY_GROUP_W-1:0] group_rd_group;
  wire [               2:0] group_rd_index;
  wire [              31:0] group_rd_data;
  wire [               4:0] sel_flags;
  wire [              31:0] sel_done;
  wire [              31:0] sel_aborted;
  wire [              31:0] sel_toggles;
  wire                      toggle_seen;
  wire                      err_clear;
  wire [              31:0] err_info;
  wire [              15:0] err_chunk;
  wire                      first_error_seen;
  wire                      tree_error_seen;
  wire [              31:0] ecc_corr_count;
  wire [              31:0] ecc_uncorr_count;
  wire                      ecc_corr_seen;
  wire                      ecc_uncorr_seen;

  // ==========================================================================
  // Register file
  // ==========================================================================

  kay_regs #(
      .PORTS      (PORTS),
      .LANES      (LANES),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .cmd_valid       (cmd_valid),
      .cmd_op          (cmd_op),
      .cmd_group       (cmd_group),
      .cmd_value       (cmd_value),
      .cmd_busy        (cmd_busy),
      .cmd_done        (cmd_done),
      .cmd_refused     (cmd_refused),
      .stage_members   (stage_members),
      .stage_children  (stage_children),
      .stage_port_masks(stage_port_masks),
      .stage_role      (stage_role),
      .stage_in_fmt    (stage_in_fmt),
      .stage_out_fmt   (stage_out_fmt),
      .stage_sat_policy(stage_sat_policy),
      .stage_in_scale  (stage_in_scale),
      .stage_out_scale (stage_out_scale),
      .stage_quota     (stage_quota),
      .stage_cfg1      (stage_cfg1),
      .stage_timeout   (stage_timeout),
      .stage_ptimeout  (stage_ptimeout),
      .stage_retries   (stage_retries),
      .stage_delay     (stage_delay),
      .stage_base      (stage_base),
      .stage_reduce    (stage_reduce),
      .stage_coll      (stage_coll),
      .stage_alt_ports (stage_alt_ports),
      .rb_valid        (rb_valid),
      .rb_members      (rb_members),
      .rb_children     (rb_children),
      .rb_role         (rb_role),
      .rb_cfg1         (rb_cfg1),
      .rb_ptimeout     (rb_ptimeout),
      .rb_retries      (rb_retries),
      .rb_delay        (rb_delay),
      .rb_port_masks   (rb_port_masks),
      .rb_in_fmt       (rb_in_fmt),
      .rb_out_fmt      (rb_out_fmt),
      .rb_sat_policy   (rb_sat_policy),
      .rb_in_scale     (rb_in_scale),
      .rb_out_scale    (rb_out_scale),
      .rb_quota        (rb_quota),
      .rb_timeout      (rb_timeout),
      .rb_base         (rb_base),
      .rb_reduce       (rb_reduce),
      .rb_coll         (rb_coll),
      .rb_alt_ports    (rb_alt_ports),
      .sel_group       (sel_group),
      .sel_status      (sel_status),
      .sel_generation  (sel_generation),
      .group_freed     (group_freed),
      .sel_link        (sel_link),
      .counter_clear   (counter_clear),
      .cnt_rd_set      (cnt_rd_set),
      .cnt_rd_port     (cnt_rd_port),
      .cnt_rd_index    (cnt_rd_index),
      .cnt_rd_data     (cnt_rd_data),
      .group_rd_en     (group_rd_en),
      .group_rd_group  (group_rd_group),
      .group_rd_index  (group_rd_index),
      .group_rd_data   (group_rd_data),
      .sel_flags       (sel_flags),
      .sel_done        (sel_done),
      .sel_aborted     (sel_aborted),
      .sel_toggles     (sel_toggles),
      .ecc_corr_count  (ecc_corr_count),
      .ecc_uncorr_count(ecc_uncorr_count),
      .ecc_corr_seen   (ecc_corr_seen),
      .ecc_uncorr_seen (ecc_uncorr_seen),
      .err_clear       (err_clear),
      .err_info        (err_info),
      .err_chunk       (err_chunk),
      .first_error_seen(first_error_seen),
      .tree_error_seen (tree_error_seen),
      .link_toggle_seen(toggle_seen)
  );

  // ==========================================================================
  // Group table
  // ==========================================================================

  kay_group_table #(
      .PORTS      (PORTS),
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS)
  ) u_group_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_valid          (cmd_valid),
      .cmd_op             (cmd_op),
      .cmd_group          (cmd_group),
      .cmd_value          (cmd_value),
      .cmd_busy           (cmd_busy),
      .cmd_done           (cmd_done),
      .cmd_refused        (cmd_refused),
      .stage_members      (stage_members),
      .stage_children     (stage_children),
      .stage_port_masks   (stage_port_masks),
      .stage_role         (stage_role),
      .stage_in_fmt       (stage_in_fmt),
      .stage_out_fmt      (stage_out_fmt),
      .stage_sat_policy   (stage_sat_policy),
      .stage_in_scale     (stage_in_scale),
      .stage_out_scale    (stage_out_scale),
      .stage_quota        (stage_quota),
      .stage_cfg1         (stage_cfg1),
      .stage_timeout      (stage_timeout),
      .stage_ptimeout     (stage_ptimeout),
      .stage_retries      (stage_retries),
      .stage_delay        (stage_delay),
      .stage_base         (stage_base),
      .stage_reduce       (stage_reduce),
      .stage_coll         (stage_coll),
      .stage_alt_ports    (stage_alt_ports),
      .rb_valid           (rb_valid),
      .rb_members         (rb_members),
      .rb_children        (rb_children),
      .rb_role            (rb_role),
      .rb_cfg1            (rb_cfg1),
      .rb_ptimeout        (rb_ptimeout),
      .rb_retries         (rb_retries),
      .rb_delay           (rb_delay),
      .rb_port_masks      (rb_port_masks),
      .rb_in_fmt          (rb_in_fmt),
      .rb_out_fmt         (rb_out_fmt),
      .rb_sat_policy      (rb_sat_policy),
      .rb_in_scale        (rb_in_scale),
      .rb_out_scale       (rb_out_scale),
      .rb_quota           (rb_quota),
      .rb_timeout         (rb_timeout),
      .rb_base            (rb_base),
      .rb_reduce          (rb_reduce),
      .rb_coll            (rb_coll),
      .rb_alt_ports       (rb_alt_ports),
      .sel_group          (sel_group),
      .sel_status         (sel_status),
      .sel_generation     (sel_generation),
      .group_freed        (group_freed),
      .sel_rd_en          (group_rd_en),
      .sel_link           (sel_link),
      .load_valid         (load_valid),
      .load_group         (load_group),
      .check_group        (check_group),
      .check_status_busy  (check_status_busy),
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
      .link_valid         (link_valid),
      .link_group         (link_group),
      .link_load          (link_load),
      .link_value         (link_value),
      .link_current       (link_current),
      .link_gen           (link_gen),
      .pbit_wr_valid      (pbit_wr_valid),
      .pbit_wr_group      (pbit_wr_group),
      .pbit_wr_bits       (pbit_wr_bits)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================

  kay_stats #(
      .PORTS      (PORTS),
      .ECC_SOURCES(2 * PORTS)
  ) u_stats (
      .clk              (clk),
      .rst_n            (rst_n),
      .drop_valid       (drop_valid),
      .drop_ready       (drop_ready),
      .drop_reason      (drop_reason),
      .drop_group       (drop_group),
      .drop_chunk       (drop_chunk),
      .drop_rank        (drop_rank),
      .dec_valid        (dec_valid),
      .dec_port         (dec_port),
      .dec_outcome      (dec_outcome),
      .dec_opcode       (dec_opcode),
      .dec_group        (dec_group),
      .dec_wire_group   (dec_wire_group),
      .dec_chunk        (dec_chunk),
      .dec_rank         (dec_rank),
      .dec_ecc_flag     (dec_ecc_flag),
      .gev_valid        (gev_valid),
      .gev_group        (gev_group),
      .gev_chunk        (gev_chunk),
      .gev_completed    (gev_completed),
      .gev_aborted      (gev_aborted),
      .gev_saturated    (gev_saturated),
      .gev_range        (gev_range),
      .gev_ecc          (gev_ecc),
      .gev_tree_error   (gev_tree_error),
      .tog_valid        (tog_valid),
      .tog_group        (tog_group),
      .tog_port         (tog_port),
      .ev_abort_sent    (ev_abort_sent),
      .ev_result_sent   (ev_result_sent),
      .ev_nack_sent     (ev_nack_sent),
      .ev_ecc_flagged   (ev_ecc_flagged),
      .ev_partial_sent  (ev_partial_sent),
      .ev_ack_sent      (ev_ack_sent),
      .ev_status_sent   (ev_status_sent),
      .ev_replay_sent   (ev_replay_sent),
      .ecc_corr         (ecc_corr),
      .ecc_uncorr       (ecc_uncorr),
      .load_valid       (load_valid),
      .load_group       (load_group),
      .freed_valid      (freed_valid),
      .freed_group      (freed_group),
      .status_valid     (status_valid),
      .status_group     (status_group),
      .status_flags     (status_flags),
      .status_pending   (status_pending),
      .check_group      (check_group),
      .check_status_busy(check_status_busy),
      .clear            (counter_clear),
      .err_clear        (err_clear),
      .rd_set           (cnt_rd_set),
      .rd_port          (cnt_rd_port),
      .rd_index         (cnt_rd_index),
      .rd_data          (cnt_rd_data),
      .group_rd_en      (group_rd_en),
      .group_rd_group   (group_rd_group),
      .group_rd_index   (group_rd_index),
      .group_rd_data    (group_rd_data),
      .sel_group        (sel_group),
      .sel_flags        (sel_flags),
      .sel_done         (sel_done),
      .sel_aborted      (sel_aborted),
      .sel_toggles      (sel_toggles),
      .err_info         (err_info),
      .err_chunk        (err_chunk),
      .ecc_corr_count   (ecc_corr_count),
      .ecc_uncorr_count (ecc_uncorr_count),
      .ecc_corr_seen    (ecc_corr_seen),
      .ecc_uncorr_seen  (ecc_uncorr_seen),
      .first_error_seen (first_error_seen),
      .tree_error_seen  (tree_error_seen),
      .toggle_seen      (toggle_seen)
  );

endmodule

`default_nettype wire
