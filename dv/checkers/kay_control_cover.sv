// ============================================================================
// kay_control_cover.sv
// Cover points of first-error capture, interrupts, LOAD and records
// ============================================================================

`include "kay_defs.vh"

module kay_first_error_cover #(
    parameter int PORTS = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               take,
    input logic               several,
    input logic [  PORTS-1:0] drop_valid,
    input logic               dec_error,
    input logic [2*PORTS-1:0] ecc_uncorr,
    input logic               tree_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sources in their order of priority
  wire drop_any = |drop_valid;
  wire bank_any = |ecc_uncorr[PORTS-1:0];
  wire egress_any = |ecc_uncorr[2*PORTS-1:PORTS];

  c_first_error_drop :
  cover property (take && drop_any);

  c_first_error_decision :
  cover property (take && dec_error && !drop_any);

  c_first_error_bank :
  cover property (take && bank_any && !dec_error && !drop_any);

  c_first_error_egress :
  cover property (take && egress_any && !bank_any && !dec_error && !drop_any);

  c_first_error_tree :
  cover property (take && tree_valid && !egress_any && !bank_any && !dec_error && !drop_any);

  c_first_error_several_drops :
  cover property (take && several && !$onehot0(drop_valid));

endmodule

module kay_regs_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] int_set
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_irq_group_freed :
  cover property (int_set[`KAY_INT_GROUP_FREED]);

  c_irq_cmd_refused :
  cover property (int_set[`KAY_INT_CMD_REFUSED]);

  c_irq_ecc_corr :
  cover property (int_set[`KAY_INT_ECC_CORR]);

  c_irq_ecc_uncorr :
  cover property (int_set[`KAY_INT_ECC_UNCORR]);

  c_irq_first_error :
  cover property (int_set[`KAY_INT_FIRST_ERROR]);

  c_irq_tree_error :
  cover property (int_set[`KAY_INT_TREE_ERROR]);

  c_irq_link_toggle :
  cover property (int_set[`KAY_INT_LINK_TOGGLE]);

endmodule

// ----------------------------------------------------------------------------
// Format, exact flag and collective refusals of LOAD
// ----------------------------------------------------------------------------

module kay_group_table_cover (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              2:0] state_reg,
    input logic                     op_load,
    input logic                     refuse_reg,
    input logic [   `KAY_FMT_W-1:0] stage_in_fmt,
    input logic [   `KAY_FMT_W-1:0] stage_out_fmt,
    input logic [`KAY_REDUCE_W-1:0] stage_reduce,
    input logic [ `KAY_QUOTA_W-1:0] stage_quota,
    input logic [  `KAY_COLL_W-1:0] stage_coll,
    input logic [              1:0] stage_role,
    input logic [             63:0] stage_children,
    input logic [             63:0] stage_members,
    input logic                     op_link,
    input logic                     link_go,
    input logic                     link_change,
    input logic [             10:0] link_fault,
    input logic                     other_fault
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The staging registers hold still from the check to the decision
  localparam logic [2:0] ST_DECIDE = 3'd3;

  wire load_refused = (state_reg == ST_DECIDE) && op_load && refuse_reg;

  c_load_in_fmt_fp32 :
  cover property (load_refused && stage_in_fmt == `KAY_FMT_FP32);

  c_load_in_fmt_7 :
  cover property (load_refused && stage_in_fmt == 3'd7);

  c_load_out_fmt_mx :
  cover property (load_refused && (stage_out_fmt == `KAY_FMT_MX_E4M3 ||
                                   stage_out_fmt == `KAY_FMT_MX_E5M2));

  c_load_out_fmt_7 :
  cover property (load_refused && stage_out_fmt == 3'd7);

  // Exact flag, each rule broken alone
  wire exact = stage_reduce[`KAY_REDUCE_EXACT_BIT];
  wire exact_in_fmt = (stage_in_fmt == `KAY_FMT_E5M2);
  wire exact_sum = (stage_reduce[1:0] == `KAY_REDUCE_SUM);
  wire exact_quota = (stage_quota >= 2);

  c_load_exact_in_fmt :
  cover property (load_refused && exact && !exact_in_fmt && exact_sum && exact_quota);

  c_load_exact_operator :
  cover property (load_refused && exact && exact_in_fmt && !exact_sum && exact_quota);

  c_load_exact_quota_1 :
  cover property (load_refused && exact && exact_in_fmt && exact_sum && stage_quota == 1);

  c_load_exact :
  cover property ((state_reg == ST_DECIDE) && op_load && !refuse_reg && exact);

  // Collectives, each rule broken alone
  wire load_taken = (state_reg == ST_DECIDE) && op_load && !refuse_reg;
  wire gather = (stage_coll == `KAY_COLL_GATHER);
  wire strided = (stage_coll == `KAY_COLL_SCATTER) || gather;
  wire strided_root = (stage_role == `KAY_ROLE_ROOT) && (stage_children == '0);
  wire low_ranks = (stage_members != '0) && ((stage_members & (stage_members + 64'd1)) == '0);

  c_load_coll_3 :
  cover property (load_refused && stage_coll == 2'd3);

  c_load_strided_leaf :
  cover property (load_refused && strided && stage_role == `KAY_ROLE_LEAF && low_ranks);

  c_load_strided_children :
  cover property (load_refused && strided && stage_role == `KAY_ROLE_ROOT &&
                  stage_children != '0 && low_ranks);

  c_load_strided_ranks :
  cover property (load_refused && strided && strided_root && !low_ranks);

  c_load_gather_operator :
  cover property (load_refused && gather && strided_root && low_ranks &&
                  stage_reduce[1:0] != `KAY_REDUCE_SUM);

  c_load_gather_exact :
  cover property (load_refused && gather && strided_root && low_ranks &&
                  stage_reduce == `KAY_REDUCE_EXACT);

  c_load_scatter_exact :
  cover property (load_taken && stage_coll == `KAY_COLL_SCATTER &&
                  stage_reduce == `KAY_REDUCE_EXACT);

  c_load_gather :
  cover property (load_taken && gather);

  c_load_strided_one :
  cover property (load_taken && strided && stage_members == 64'd1);

  // Second tree rules, each broken alone, in the order of the checks
  wire link_refused_alone = load_refused && !other_fault && $onehot(link_fault);

  c_load_parent2_root :
  cover property (link_refused_alone && link_fault[0]);

  c_load_parent2_range :
  cover property (link_refused_alone && link_fault[1]);

  c_load_parent2_parent :
  cover property (link_refused_alone && link_fault[2]);

  c_load_parent2_members :
  cover property (link_refused_alone && link_fault[3]);

  c_load_parent2_retries :
  cover property (link_refused_alone && link_fault[4]);

  c_load_alt_child :
  cover property (link_refused_alone && link_fault[5]);

  // alt(p) == p also carries p's member, so it is never alone
  c_load_alt_self :
  cover property (load_refused && !other_fault && link_fault[6]);

  c_load_alt_range :
  cover property (link_refused_alone && link_fault[7]);

  c_load_alt_members :
  cover property (link_refused_alone && link_fault[8]);

  c_load_alt_uplink :
  cover property (link_refused_alone && link_fault[9]);

  c_load_alt_shared :
  cover property (link_refused_alone && link_fault[10]);

  // LINK command
  c_link_refused :
  cover property ((state_reg == ST_DECIDE) && op_link && refuse_reg);

  c_link_unchanged :
  cover property (link_go && !link_change);

  c_link_moved :
  cover property (link_change);

endmodule

// ----------------------------------------------------------------------------
// Uplink toggle counters
// ----------------------------------------------------------------------------

module kay_stats_port2_cover (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic uplink_left
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_uplink_left :
  cover property (uplink_left);

  c_uplink_left_clear :
  cover property (uplink_left && clear);

endmodule

// ----------------------------------------------------------------------------
// Range flag in the completion records
// ----------------------------------------------------------------------------

module kay_stats_record_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       gev_valid,
    input logic       gev_completed,
    input logic       gev_range,
    input logic       status_valid,
    input logic [7:0] status_flags,
    input logic       tog_valid,
    input logic [7:0] tog_group,
    input logic       load_valid_reg,
    input logic [7:0] load_group_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_record_range :
  cover property (gev_valid && gev_completed && gev_range);

  c_status_range :
  cover property (status_valid && status_flags[`KAY_FLAG_RANGE]);

  c_group_toggle :
  cover property (tog_valid);

  c_group_toggle_against_load :
  cover property (tog_valid && load_valid_reg && tog_group == load_group_reg);

endmodule

bind kay_first_error kay_first_error_cover #(.PORTS(PORTS)) u_first_error_cover (.*);

bind kay_regs kay_regs_cover u_regs_cover (.*);

bind kay_group_table kay_group_table_cover u_group_table_cover (
    .*,
    .link_fault (u_load_check.link_fault_reg),
    .other_fault(u_load_check.field_fault_reg || u_load_check.collective_fault_reg ||
                 u_load_check.overlap_reg || (u_load_check.union_reg != stage_members))
);

bind kay_stats_port2 kay_stats_port2_cover u_port2_cover (.*);

bind kay_stats_record kay_stats_record_cover u_record_cover (.*);
