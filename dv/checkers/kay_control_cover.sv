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
    input logic [5:0] int_set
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
    input logic [             63:0] stage_members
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
    input logic [7:0] status_flags
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_record_range :
  cover property (gev_valid && gev_completed && gev_range);

  c_status_range :
  cover property (status_valid && status_flags[`KAY_FLAG_RANGE]);

endmodule

bind kay_first_error kay_first_error_cover #(.PORTS(PORTS)) u_first_error_cover (.*);

bind kay_regs kay_regs_cover u_regs_cover (.*);

bind kay_group_table kay_group_table_cover u_group_table_cover (.*);

bind kay_stats_record kay_stats_record_cover u_record_cover (.*);
