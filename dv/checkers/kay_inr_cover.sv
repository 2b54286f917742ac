// ============================================================================
// kay_inr_cover.sv
// Cover points across the tracker and completion
// ============================================================================

`include "kay_defs.vh"

module kay_inr_cover #(
    parameter int SLOTS = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   desc_taken,
    input logic                   desc_hit,
    input logic [            2:0] desc_state,
    input logic [            3:0] desc_opcode,
    input logic [`KAY_SLOT_W-1:0] desc_slot,
    input logic [      SLOTS-1:0] request_out
);

  localparam logic [2:0] SLOT_FULL = 3'd1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A contribution hits a full slot whose result is being copied out
  c_contribution_during_readout :
  cover property (desc_taken && desc_hit && desc_state == SLOT_FULL &&
                  desc_opcode == `KAY_OP_CONTRIB && request_out[desc_slot]);

endmodule

bind kay_inr kay_inr_cover #(
    .SLOTS(SLOTS)
) u_inr_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .desc_taken (u_tracker.u_decide.is_desc),
    .desc_hit   (u_tracker.u_decide.hit),
    .desc_state (u_tracker.u_decide.cur_state),
    .desc_opcode(u_tracker.u_decide.ev_opcode),
    .desc_slot  (u_tracker.u_decide.hit_slot),
    .request_out(u_completion.outstanding)
);
