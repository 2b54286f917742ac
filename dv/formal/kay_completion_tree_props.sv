// ============================================================================
// kay_completion_tree_props.sv
// Tree phase, child acknowledgement and resend properties
// ============================================================================

`include "kay_defs.vh"

module kay_completion_tree_props #(
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         alloc_valid,
    input logic [      `KAY_SLOT_W-1:0] alloc_slot,
    input logic                         dec_valid,
    input logic [    `KAY_REASON_W-1:0] dec_outcome,
    input logic [                  3:0] dec_opcode,
    input logic [      `KAY_RANK_W-1:0] dec_rank,
    input logic [            SLOTS-1:0] result_picked,
    input logic [            SLOTS-1:0] picked,
    input logic [            SLOTS-1:0] dec_hit,
    input logic [            SLOTS-1:0] abort_hit,
    input logic [            SLOTS-1:0] expire_hit,
    input logic                         expire_link,
    input logic [      `KAY_SLOT_W-1:0] expire_slot,
    input logic [            SLOTS-1:0] link_watch,
    input logic [            SLOTS-1:0] link_ask,
    input logic [            SLOTS-1:0] covered,
    input logic [          2*SLOTS-1:0] phase,
    input logic [SLOTS*MAX_MEMBERS-1:0] pending,
    input logic [            SLOTS-1:0] retain_free,
    input logic [            SLOTS-1:0] retain_error,
    input logic [            SLOTS-1:0] tree_error
);

  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int MM = MAX_MEMBERS;

  localparam logic [1:0] PH_NONE = 2'd0;
  localparam logic [1:0] PH_WAITING = 2'd1;
  localparam logic [1:0] PH_HOLDING = 2'd2;
  localparam logic [1:0] PH_RETAINED = 2'd3;

  // Decisions of the exchange
  wire dec_accepted = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED);
  wire dec_result = dec_accepted && (dec_opcode == `KAY_OP_RESULT);
  wire dec_ack = dec_accepted && (dec_opcode == `KAY_OP_ACK);
  wire dec_again = dec_valid &&
      ((dec_outcome == `KAY_RSN_PARENT_NACK) || (dec_outcome == `KAY_RSN_REPLAY));

  logic [MM-1:0] ack_rank_hot;

  always_comb begin
    for (int rank = 0; rank < MM; rank++) begin
      ack_rank_hot[rank] = (dec_rank == `KAY_RANK_W'(rank));
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [   1:0] state = phase[slot*2+:2];
      wire [MM-1:0] children = pending[slot*MM+:MM];
      wire          alloc_here = alloc_valid && (alloc_slot == SLOT_W'(slot));

      // Previous cycle
      logic [   1:0] state_reg;
      logic [MM-1:0] children_reg;
      logic [MM-1:0] acked_reg;
      logic          alloc_reg;
      logic          result_reg;
      logic          abort_reg;
      logic          covered_reg;
      logic          result_picked_reg;
      logic          free_reg;
      logic          error_reg;
      logic          cause_reg;
      logic          valid_reg;
      logic          used_reg;

      always_ff @(posedge clk) begin
        state_reg         <= state;
        children_reg      <= children;
        acked_reg         <= (dec_ack && dec_hit[slot]) ? ack_rank_hot : '0;
        alloc_reg         <= alloc_here;
        result_reg        <= dec_result && dec_hit[slot];
        abort_reg         <= abort_hit[slot];
        covered_reg       <= covered[slot];
        result_picked_reg <= result_picked[slot];
        free_reg          <= retain_free[slot];
        error_reg         <= retain_error[slot];
      end

      // A parent NACK, a replay request, a timer expiry or a scanner visit
      // that found the last partial on the other uplink, since the last
      // pick. An event that asks for a link decision in the cycle of a pick
      // is the cause of the resend after the decision. The pending bits are
      // not reset, so they count from the first allocation.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          cause_reg <= 1'b0;
          valid_reg <= 1'b0;
          used_reg  <= 1'b0;
        end else begin
          valid_reg <= 1'b1;
          used_reg  <= used_reg || alloc_here;
          if (alloc_here || (picked[slot] && !link_ask[slot])) begin
            cause_reg <= 1'b0;
          end else if ((dec_again && dec_hit[slot]) || expire_hit[slot] ||
                       (expire_link && (expire_slot == SLOT_W'(slot)) && link_watch[slot])) begin
            cause_reg <= 1'b1;
          end
        end
      end

      wire changed = valid_reg && (state != state_reg);

      a_waiting_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(changed && (state_reg == PH_WAITING)) ||
          ((state == PH_HOLDING) && result_reg) || ((state == PH_NONE) && abort_reg))
      else $error("%m: waiting slot %0d went to phase %0d", slot, state);

      a_holding_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(changed && (state_reg == PH_HOLDING)) || ((state == PH_NONE) && covered_reg))
      else $error("%m: holding slot %0d went to phase %0d", slot, state);

      // The result wins over a local abort already asked for, and clears its
      // tree error
      a_result_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(valid_reg && (state_reg == PH_WAITING) && result_reg && !abort_reg) ||
          ((state == PH_HOLDING) && !tree_error[slot]))
      else $error("%m: waiting slot %0d went to phase %0d on the parent's result, tree error %0d",
          slot, state, tree_error[slot]);

      a_retained_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(changed && (state_reg == PH_RETAINED)) ||
          ((state == PH_NONE) && free_reg && ((children == '0) || error_reg)))
      else $error("%m: retained slot %0d went to phase %0d with children %b", slot, state,
          children);

      a_tree_entered :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(changed && ((state == PH_WAITING) || (state == PH_RETAINED))) ||
          ((state_reg == PH_NONE) && result_picked_reg))
      else $error("%m: slot %0d entered phase %0d from %0d", slot, state, state_reg);

      a_holding_entered :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(changed && (state == PH_HOLDING)) || ((state_reg == PH_WAITING) && result_reg))
      else $error("%m: slot %0d entered holding from phase %0d", slot, state_reg);

      a_pending_ack :
      assert property (@(posedge clk) disable iff (!rst_n)
          !used_reg || alloc_reg || ((children_reg & ~children & ~acked_reg) == '0))
      else $error("%m: slot %0d cleared children %b without their acknowledgement", slot,
          children_reg & ~children & ~acked_reg);

      a_resend_cause :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(picked[slot] && ((state == PH_WAITING) || (state == PH_RETAINED))) || cause_reg)
      else $error("%m: slot %0d sent again in phase %0d without a NACK, replay or expiry",
          slot, state);
    end
  endgenerate

endmodule

bind kay_completion_tree kay_completion_tree_props #(
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_completion_tree_props (.*);
