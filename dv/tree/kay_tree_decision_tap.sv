// ============================================================================
// kay_tree_decision_tap.sv
// Cycles of the parent's accepted results
// ============================================================================

`include "kay_defs.vh"

module kay_tree_decision_tap (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dec_valid,
    input logic [`KAY_REASON_W-1:0] dec_outcome,
    input logic [              3:0] dec_opcode
);

  int engine = -1;

  initial begin
    for (int index = 0; index < kay_tree_pkg::MAX_ENGINES; index++)
      if (kay_tree_pkg::tree_has($sformatf("%m"), $sformatf("g_engine[%0d].", index))) engine = index;
  end

  always @(posedge clk) begin
    if (rst_n && engine >= 0 && dec_valid && dec_opcode == `KAY_OP_RESULT && dec_outcome == `KAY_RSN_ACCEPTED)
      kay_tree_pkg::result_accepted[engine].push_back(kay_tree_pkg::cycle);
  end

endmodule

bind kay_completion kay_tree_decision_tap u_tree_decision_tap (.*);
