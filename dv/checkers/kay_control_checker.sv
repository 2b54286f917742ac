// ============================================================================
// kay_control_checker.sv
// Assertions for kay_control, bound to every instance
// ============================================================================

`include "kay_defs.vh"

module kay_control_checker #(
    parameter int PORTS       = 8,
    parameter int MAX_MEMBERS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        irq,
    input logic        lk_valid,
    input logic        lk_ready,
    input logic [ 7:0] lk_group,
    input logic [ 2:0] lk_port,
    input logic        lk_resp_valid,
    input logic [ 2:0] lk_resp_port,
    input logic        lk_group_valid,
    input logic        lk_draining,
    input logic [`KAY_REDUCE_W-1:0] lk_reduce,
    input logic [   `KAY_FMT_W-1:0] lk_in_fmt,
    input logic [ `KAY_QUOTA_W-1:0] lk_quota,
    input logic [  `KAY_COLL_W-1:0] lk_coll,
    input logic [  MAX_MEMBERS-1:0] lk_members,
    input logic [  MAX_MEMBERS-1:0] lk_children,
    input logic [`KAY_MEMBERS_W-1:0] lk_member_count,
    input logic [              1:0] lk_role,
    input logic [  MAX_MEMBERS-1:0] lk_port_members,
    input logic [              2:0] lk_parent_port,
    input logic [              2:0] lk_parent2_port,
    input logic                     lk_parent2_en,
    input logic                     lk_alt_valid,
    input logic [              2:0] lk_alt_of,
    input logic        ctl_valid,
    input logic        ctl_ready,
    input logic        ctl_op,
    input logic [ 7:0] ctl_group,
    input logic [ 7:0] ctl_generation,
    input logic [15:0] ctl_base,
    input logic        ctl_done_valid,
    input logic [ 7:0] ctl_done_group,
    input logic        rep_wr_valid,
    input logic [ 7:0] rep_wr_group,
    input logic [  `KAY_COLL_W-1:0] rep_wr_coll,
    input logic [`KAY_REDUCE_W-1:0] rep_wr_reduce,
    input logic [              1:0] rep_wr_role,
    input logic [  MAX_MEMBERS-1:0] rep_wr_children,
    input logic [PORTS*MAX_MEMBERS-1:0] rep_wr_port_members,
    input logic [              2:0] rep_wr_parent_port,
    input logic [              2:0] rep_wr_parent2_port,
    input logic                     rep_wr_parent2_en,
    input logic [        4*PORTS-1:0] rep_wr_alt,
    input logic                     link_valid,
    input logic [              7:0] link_group,
    input logic                     link_load,
    input logic                     link_value,
    input logic [              255:0] link_current,
    input logic [              255:0] link_enabled,
    input logic                     tog_valid,
    input logic [PORTS-1:0] drop_valid,
    input logic [PORTS-1:0] drop_ready,
    input logic [PORTS*8-1:0] drop_group,
    input logic [PORTS*4-1:0] drop_reason,
    input logic        lk_down,
    input logic [ 7:0] lk_local_group,
    input logic        status_valid,
    input logic [ 7:0] status_group,
    input logic [ 7:0] status_flags,
    input logic        freed_valid,
    input logic [ 7:0] freed_group,
    input logic [PORTS-1:0] hold_pop,
    input logic [31:0] err_info,
    input logic        err_clear,
    input logic [ 6:0] int_status,
    input logic [ 6:0] int_enable,
    input logic [ 6:0] int_set
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("%m: AXI4-Lite handshake or irq active in reset");

  // ==========================================================================
  // AXI4-Lite master rules
  // ==========================================================================

  a_aw_hold :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else $error("%m: write address dropped or changed before awready");

  a_w_hold :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata))
  else $error("%m: write data dropped or changed before wready");

  a_ar_hold :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else $error("%m: read address dropped or changed before arready");

  // ==========================================================================
  // AXI4-Lite slave rules
  // ==========================================================================

  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("%m: write response dropped or changed before bready");

  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("%m: read response dropped or changed before rready");

  a_bresp_code :
  assert property (s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10)
  else $error("%m: bresp %b is neither OKAY nor SLVERR", s_axil_bresp);

  a_rresp_code :
  assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10)
  else $error("%m: rresp %b is neither OKAY nor SLVERR", s_axil_rresp);

  // Transfers accepted but not yet answered
  int aw_open;
  int w_open;
  int ar_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open  <= 0;
      ar_open <= 0;
    end else begin
      aw_open <= aw_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      w_open <= w_open + int'(s_axil_wvalid && s_axil_wready) -
          int'(s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_b_after_write :
  assert property (s_axil_bvalid |-> aw_open > 0 && w_open > 0)
  else $error("%m: write response without an accepted address and data");

  a_r_after_read :
  assert property (s_axil_rvalid |-> ar_open > 0)
  else $error("%m: read response without an accepted address");

  a_one_write_open :
  assert property (aw_open <= 2 && w_open <= 2)
  else $error("%m: %0d addresses and %0d data words open", aw_open, w_open);

  a_one_read_open :
  assert property (ar_open <= 1)
  else $error("%m: %0d reads open", ar_open);

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  // A cause raised in the cycle of its clear stays set
  a_int_set_kept :
  assert property (|int_set |=> (int_status & $past(int_set)) == $past(int_set))
  else $error("%m: interrupt cause %b lost", $past(int_set));

  a_irq_level :
  assert property (irq == |(int_status & int_enable))
  else $error("%m: irq %0b with status %b and enable %b", irq, int_status, int_enable);

  // ==========================================================================
  // Lookup
  // ==========================================================================

  wire lk_fire = lk_valid && lk_ready;

  a_lk_hold :
  assert property (rst_n && lk_valid && !lk_ready |=> lk_valid && $stable(lk_group) && $stable(lk_port))
  else $error("%m: lookup request dropped or changed before lk_ready");

  a_lk_port_range :
  assert property (lk_valid |-> lk_port < PORTS)
  else $error("%m: lookup from port %0d", lk_port);

  a_lk_response :
  assert property (lk_fire |-> ##2 lk_resp_valid && lk_resp_port == $past(lk_port, 2))
  else $error("%m: lookup response missing or for the wrong port");

  a_lk_no_stray :
  assert property (lk_resp_valid |-> $past(lk_fire, 2))
  else $error("%m: lookup response without a request");

  a_lk_draining_valid :
  assert property (lk_resp_valid && lk_draining |-> lk_group_valid)
  else $error("%m: draining group answered as not valid");

  // LOAD keeps the exact flag to E5M2 sum groups of two slots or more
  a_lk_exact :
  assert property (lk_resp_valid && lk_group_valid && lk_reduce[`KAY_REDUCE_EXACT_BIT] |->
                   lk_reduce == `KAY_REDUCE_EXACT && lk_in_fmt == `KAY_FMT_E5M2 && lk_quota >= 2)
  else $error("%m: exact group with operator %0d, input format %0d, quota %0d", lk_reduce,
              lk_in_fmt, lk_quota);

  // ==========================================================================
  // Collectives
  // ==========================================================================

  wire lk_answer = lk_resp_valid && lk_group_valid;
  wire lk_strided = (lk_coll == `KAY_COLL_SCATTER) || (lk_coll == `KAY_COLL_GATHER);
  wire rep_strided = (rep_wr_coll == `KAY_COLL_SCATTER) || (rep_wr_coll == `KAY_COLL_GATHER);

  // Ranks 0 to lk_member_count - 1
  wire [64:0] lk_count_ranks = (65'd1 << lk_member_count) - 65'd1;

  a_lk_coll_code :
  assert property (lk_answer |-> lk_coll != 2'd3)
  else $error("%m: group with collective 3");

  a_lk_coll_free :
  assert property (lk_resp_valid && !lk_group_valid |-> lk_coll == `KAY_COLL_ALLREDUCE)
  else $error("%m: free group answered with collective %0d", lk_coll);

  // The owner of a chunk is its number modulo the member count, so every
  // owner must be a member
  a_lk_strided_ranks :
  assert property (lk_answer && lk_strided |-> lk_member_count != '0 &&
                   lk_members == lk_count_ranks[MAX_MEMBERS-1:0])
  else $error("%m: collective %0d with members %h and member count %0d", lk_coll, lk_members,
              lk_member_count);

  a_lk_strided_root :
  assert property (lk_answer && lk_strided |-> lk_role == `KAY_ROLE_ROOT && lk_children == '0)
  else $error("%m: collective %0d in a tree group, role %0d", lk_coll, lk_role);

  a_lk_gather_sum :
  assert property (lk_answer && lk_coll == `KAY_COLL_GATHER |-> lk_reduce == `KAY_REDUCE_SUM)
  else $error("%m: all-gather group with operator %0d", lk_reduce);

  a_rep_coll :
  assert property (rep_wr_valid |-> rep_wr_coll != 2'd3 &&
                   (!rep_strided || (rep_wr_role == `KAY_ROLE_ROOT && rep_wr_children == '0)) &&
                   (rep_wr_coll != `KAY_COLL_GATHER || rep_wr_reduce == `KAY_REDUCE_SUM))
  else $error("%m: replicator copy of group %0d with collective %0d, role %0d, operator %0d",
              rep_wr_group, rep_wr_coll, rep_wr_role, rep_wr_reduce);

  // ==========================================================================
  // Second tree
  // ==========================================================================

  // A free group answers without second ports
  a_lk_link_free :
  assert property (lk_resp_valid && !lk_group_valid |-> !lk_parent2_en && lk_parent2_port == '0 &&
                   !lk_alt_valid && lk_alt_of == '0)
  else $error("%m: free group answered with second port fields");

  a_lk_parent2 :
  assert property (lk_answer && lk_parent2_en |-> lk_role != `KAY_ROLE_ROOT &&
                   lk_parent2_port < PORTS && lk_parent2_port != lk_parent_port)
  else $error("%m: second parent port %0d with parent port %0d and role %0d", lk_parent2_port,
              lk_parent_port, lk_role);

  // An alt(p) arrival carries no members of its own, so it answers with the
  // single child engine of p
  a_lk_alt :
  assert property (lk_answer && lk_alt_valid |-> lk_alt_of < PORTS &&
                   lk_alt_of != lk_resp_port && $onehot(lk_port_members) &&
                   (lk_port_members & ~lk_children) == '0)
  else $error("%m: port %0d answered as alt(%0d) with port members %h", lk_resp_port, lk_alt_of,
              lk_port_members);

  a_lk_alt_not_uplink :
  assert property (lk_answer && lk_alt_valid |-> (lk_role == `KAY_ROLE_ROOT ||
                   lk_resp_port != lk_parent_port) &&
                   !(lk_parent2_en && lk_resp_port == lk_parent2_port))
  else $error("%m: parent port %0d answered as alt(%0d)", lk_resp_port, lk_alt_of);

  // Every accepted LOAD meets the second tree rules
  function automatic logic rep_link_legal();
    logic [2:0] alt;
    logic [MAX_MEMBERS-1:0] mask;
    logic uplinked;
    uplinked = (rep_wr_role == `KAY_ROLE_LEAF) || (rep_wr_role == `KAY_ROLE_INTER);
    if (rep_wr_parent2_en) begin
      if (!uplinked || rep_wr_parent2_port >= PORTS || rep_wr_parent2_port == rep_wr_parent_port)
        return 1'b0;
      if (rep_wr_port_members[rep_wr_parent2_port*MAX_MEMBERS+:MAX_MEMBERS] != '0) return 1'b0;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (rep_wr_alt[4*port+3]) begin
        alt  = rep_wr_alt[4*port+:3];
        mask = rep_wr_port_members[port*MAX_MEMBERS+:MAX_MEMBERS];
        if (!$onehot(mask) || (mask & ~rep_wr_children) != '0) return 1'b0;
        if (alt >= PORTS || alt == 3'(port)) return 1'b0;
        if (rep_wr_port_members[alt*MAX_MEMBERS+:MAX_MEMBERS] != '0) return 1'b0;
        if ((uplinked && alt == rep_wr_parent_port) ||
            (rep_wr_parent2_en && alt == rep_wr_parent2_port))
          return 1'b0;
        for (int other = 0; other < PORTS; other++) begin
          if (other != port && rep_wr_alt[4*other+3] && rep_wr_alt[4*other+:3] == alt)
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_rep_link :
  assert property (rep_wr_valid |-> rep_link_legal())
  else $error("%m: group %0d loaded with second parent port %0d (enable %0b) and ALT_PORTS %h",
              rep_wr_group, rep_wr_parent2_port, rep_wr_parent2_en, rep_wr_alt);

  // Completion's uplink state is reset by every LOAD, and moved by LINK only
  // where the group has a second parent port and the uplink changes
  a_link_load :
  assert property (rep_wr_valid |-> link_valid && link_load && link_group == rep_wr_group &&
                   !link_value)
  else $error("%m: LOAD of group %0d without its uplink reset", rep_wr_group);

  a_link_load_only :
  assert property (link_valid && link_load |-> rep_wr_valid)
  else $error("%m: uplink reset of group %0d without a LOAD", link_group);

  // The uplink is compared a cycle before the request
  logic [255:0] link_current_past;

  always @(posedge clk) link_current_past <= link_current;

  a_link_command :
  assert property (link_valid && !link_load |-> link_enabled[link_group] &&
                   link_value != link_current_past[link_group])
  else $error("%m: LINK of group %0d to uplink %0d", link_group, link_value);

  a_link_spacing :
  assert property (link_valid |=> !link_valid)
  else $error("%m: uplink requests in consecutive cycles");

  a_toggle_cause :
  assert property (tog_valid |=> int_set[`KAY_INT_LINK_TOGGLE])
  else $error("%m: toggle without the link_toggle cause");

  a_toggle_cause_only :
  assert property (int_set[`KAY_INT_LINK_TOGGLE] |-> $past(tog_valid))
  else $error("%m: link_toggle cause without a toggle");

  // A host read takes the context port for one cycle only
  a_lk_not_starved :
  assert property (!lk_ready |=> lk_ready)
  else $error("%m: lk_ready low for two cycles");

  // ==========================================================================
  // Tracker control
  // ==========================================================================

  a_ctl_hold :
  assert property (rst_n && ctl_valid && !ctl_ready |=> ctl_valid && $stable(
      ctl_op
  ) && $stable(
      ctl_group
  ) && $stable(
      ctl_generation
  ) && $stable(
      ctl_base
  ))
  else $error("%m: control request dropped or changed before ctl_ready");

  // One control request at a time
  logic       ctl_open;
  logic [7:0] ctl_open_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_open <= 1'b0;
    end else if (ctl_valid && ctl_ready) begin
      ctl_open       <= 1'b1;
      ctl_open_group <= ctl_group;
    end else if (ctl_done_valid && ctl_done_group == ctl_open_group) begin
      ctl_open <= 1'b0;
    end
  end

  a_ctl_single :
  assert property (ctl_open |-> !ctl_valid)
  else $error("%m: control request while group %0d is open", ctl_open_group);

  a_ctl_done_expected :
  assert property (ctl_done_valid |-> ctl_open && ctl_done_group == ctl_open_group)
  else $error("%m: ctl_done for group %0d with no request open", ctl_done_group);

  // The mask copy is written just before the load request
  a_rep_then_load :
  assert property (rep_wr_valid |=> ctl_valid && ctl_op == 1'b0 && ctl_group == $past(rep_wr_group))
  else $error("%m: replicator write not followed by its load request");

  a_rep_idle :
  assert property (rep_wr_valid |-> !ctl_open && !ctl_valid)
  else $error("%m: replicator write while a control request is open");

  // A LOAD writes the table in DECIDE, and the next one can only do so after
  // ISSUE, WAIT, a command write in IDLE, CHECK and SUM
  localparam int LOAD_GAP = 6;

  a_load_spacing :
  assert property (rep_wr_valid |=> !rep_wr_valid [* LOAD_GAP - 1])
  else $error("%m: LOAD of group %0d less than %0d cycles after the last", rep_wr_group, LOAD_GAP);

  // ==========================================================================
  // Drop queues
  // ==========================================================================

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_drop
      logic [3:0] held;

      always @(posedge clk) begin
        if (!rst_n) begin
          held <= 4'd0;
        end else begin
          held <= held + 4'(drop_valid[port] && drop_ready[port]) - 4'(hold_pop[port]);
        end
      end

      // The ingress holds a drop until it is taken
      a_drop_hold :
      assert property (disable iff (!rst_n) rst_n && drop_valid[port] && !drop_ready[port] |=>
                       drop_valid[port] &&
                       $stable(drop_group[port*8+:8]) && $stable(drop_reason[port*4+:4]))
      else $error("%m: drop of port %0d dropped or changed before drop_ready", port);

      // Only a full queue refuses
      a_drop_ready_full :
      assert property (disable iff (!rst_n) rst_n && !drop_ready[port] |-> held == 4'd4)
      else $error("%m: drop_ready low on port %0d with %0d queued", port, held);

      a_drop_queue_bound :
      assert property (disable iff (!rst_n) held <= 4'd4)
      else $error("%m: drop queue of port %0d holds %0d", port, held);
    end
  endgenerate

  // ==========================================================================
  // Status requests and first-error capture
  // ==========================================================================

  // Every freed group gets one status request, a fixed time later
  a_status_after_free :
  assert property (freed_valid |-> ##4 status_valid && status_group == $past(freed_group, 4))
  else $error("%m: freed group %0d got no status request", $past(freed_group, 4));

  a_status_from_free :
  assert property (status_valid |-> $past(freed_valid, 4))
  else $error("%m: status request for group %0d without a free", status_group);

  a_status_flags :
  assert property (status_valid |-> status_flags[7:6] == 2'd0 && !status_flags[2])
  else $error("%m: status flags %b outside the status flag positions", status_flags);

  // The capture changes only from invalid, except for more
  a_capture_held :
  assert property (err_info[7] && !err_clear |=> err_info[7] && $stable(err_info[5:0]) &&
                   $stable(err_info[31:8]))
  else $error("%m: captured error replaced without a clear");

  a_capture_more :
  assert property (!err_info[7] |-> !err_info[6])
  else $error("%m: more set without a captured error");

  // A lookup that is not down answers for its own group
  a_lk_local :
  assert property (lk_fire && !lk_down |-> ##2 lk_local_group == $past(lk_group, 2))
  else $error("%m: local group %0d for a lookup of %0d", lk_local_group, $past(lk_group, 2));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_drop_stall :
  cover property (!drop_ready[0]);

  c_status :
  cover property (status_valid);

  c_capture_more :
  cover property (err_info[7:6] == 2'b11);

  c_down_lookup :
  cover property (lk_fire && lk_down);

  c_lk_back_to_back :
  cover property (lk_fire ##1 lk_fire ##1 lk_fire);

  c_lk_held :
  cover property (lk_valid && !lk_ready);

  c_ctl_wait :
  cover property (ctl_valid && !ctl_ready);

  c_write_and_read :
  cover property (s_axil_bvalid && s_axil_rvalid);

  c_lk_scatter :
  cover property (lk_answer && lk_coll == `KAY_COLL_SCATTER);

  c_lk_gather :
  cover property (lk_answer && lk_coll == `KAY_COLL_GATHER);

endmodule

bind kay_control kay_control_checker #(
    .PORTS      (PORTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_control_checker (
    .*,
    .hold_pop  (u_stats.u_group.hold_pop),
    .err_info  (u_stats.err_info),
    .err_clear (u_stats.err_clear_reg),
    .int_status(u_regs.int_status_reg),
    .int_enable(u_regs.int_enable_reg),
    .int_set   (u_regs.int_set),
    .link_enabled(u_group_table.link_enabled_reg)
);
