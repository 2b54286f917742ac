// ============================================================================
// kay_control_cover.sv
// Cover points of first-error capture and interrupts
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

bind kay_first_error kay_first_error_cover #(.PORTS(PORTS)) u_first_error_cover (.*);

bind kay_regs kay_regs_cover u_regs_cover (.*);
