// ============================================================================
// kay_completion_tree_props.sv
// Tree phase, child acknowledgement and resend properties
// ============================================================================

`include "kay_defs.vh"

module kay_completion_tree_props #(
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64
) (
    input logic clk,
    input logic rst_n
);

  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int MM = MAX_MEMBERS;
  localparam int STATE_W = 3;

  localparam logic [STATE_W-1:0] ST_ABORTED = 3'd2;
  localparam logic [STATE_W-1:0] ST_READY = 3'd3;
  localparam logic [STATE_W-1:0] ST_SENT = 3'd4;
  localparam logic [STATE_W-1:0] ST_WAITING = 3'd5;
  localparam logic [STATE_W-1:0] ST_HOLDING = 3'd6;
  localparam logic [STATE_W-1:0] ST_RETAINED = 3'd7;

  // Decisions of the cycle, as the unit decodes them
  wire dec_result = kay_completion.dec_result;
  wire dec_ack = kay_completion.dec_ack;
  wire dec_replay = kay_completion.dec_replay;
  wire dec_nack = kay_completion.dec_nack;
  wire [MM-1:0] ack_rank_hot = kay_completion.ack_rank_hot;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam logic [SLOT_W-1:0] INDEX = SLOT_W'(slot);

      wire [STATE_W-1:0] state = kay_completion.state_reg[slot];
      wire [MM-1:0] pending = kay_completion.pending_reg[slot];
      wire tree_error = kay_completion.tree_error_reg[slot];
      wire limit_reached = kay_completion.retries_reg[slot] == kay_completion.limit_reg[slot];
      wire covered = (kay_completion.row_done_reg[slot] & kay_completion.row_mask_reg[slot]) ==
          kay_completion.row_mask_reg[slot];

      // Events that name this slot
      wire alloc_here = kay_completion.in_alloc_valid_reg &&
          (kay_completion.in_alloc_slot_reg == INDEX);
      wire dec_here = (kay_completion.in_accept_slot_reg == INDEX) &&
          (kay_completion.in_accept_alloc_reg == kay_completion.alloc_reg[slot]) && !alloc_here;
      wire abort_here = kay_completion.in_abort_valid_reg &&
          (kay_completion.in_abort_slot_reg == INDEX) &&
          (kay_completion.in_abort_alloc_reg == kay_completion.alloc_reg[slot]);
      wire expire_here = kay_completion.expire_valid && (kay_completion.expire_slot == INDEX);
      wire picked = kay_completion.rep_pick && kay_completion.rep_grant[slot];

      // Previous cycle
      logic [STATE_W-1:0] state_reg;
      logic [     MM-1:0] pending_reg;
      logic [     MM-1:0] acked_reg;
      logic               alloc_reg;
      logic               result_reg;
      logic               abort_reg;
      logic               covered_reg;
      logic               picked_reg;
      logic               cause_reg;
      logic               valid_reg;
      logic               used_reg;

      always_ff @(posedge clk) begin
        state_reg   <= state;
        pending_reg <= pending;
        acked_reg   <= (dec_ack && dec_here) ? ack_rank_hot : '0;
        alloc_reg   <= alloc_here;
        result_reg  <= dec_result && dec_here;
        abort_reg   <= abort_here;
        covered_reg <= covered;
        picked_reg  <= picked;
      end

      // A parent NACK, a replay request or a timer expiry since the last pick.
      // The pending bits are not reset, so they count from the first
      // allocation.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          cause_reg <= 1'b0;
          valid_reg <= 1'b0;
          used_reg  <= 1'b0;
        end else begin
          valid_reg <= 1'b1;
          used_reg  <= used_reg || alloc_here;
          if (alloc_here || picked) begin
            cause_reg <= 1'b0;
          end else if ((dec_here && (dec_nack || dec_replay)) || expire_here) begin
            cause_reg <= 1'b1;
          end
        end
      end

      wire left = valid_reg && (state != state_reg);

      a_waiting_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(left && (state_reg == ST_WAITING)) ||
          ((state == ST_HOLDING) && result_reg) || ((state == ST_ABORTED) && abort_reg))
      else $error("%m: waiting slot %0d went to state %0d", slot, state);

      a_holding_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(left && (state_reg == ST_HOLDING)) ||
          ((state == ST_READY) && covered_reg) || ((state == ST_ABORTED) && abort_reg))
      else $error("%m: holding slot %0d went to state %0d", slot, state);

      a_retained_leaves :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(left && (state_reg == ST_RETAINED)) ||
          ((state == ST_SENT) && ((pending == '0) || (tree_error && limit_reached))))
      else $error("%m: retained slot %0d went to state %0d with children %b", slot, state,
          pending);

      a_tree_entered :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(left && ((state == ST_WAITING) || (state == ST_RETAINED))) ||
          ((state_reg == ST_READY) && picked_reg))
      else $error("%m: slot %0d entered state %0d from %0d", slot, state, state_reg);

      a_holding_entered :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(left && (state == ST_HOLDING)) || ((state_reg == ST_WAITING) && result_reg))
      else $error("%m: slot %0d entered holding from %0d", slot, state_reg);

      a_pending_ack :
      assert property (@(posedge clk) disable iff (!rst_n)
          !used_reg || alloc_reg || ((pending_reg & ~pending & ~acked_reg) == '0))
      else $error("%m: slot %0d cleared children %b without their acknowledgement", slot,
          pending_reg & ~pending & ~acked_reg);

      a_resend_cause :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(picked && ((state == ST_WAITING) || (state == ST_RETAINED))) || cause_reg)
      else $error("%m: slot %0d sent again in state %0d without a NACK, replay or expiry",
          slot, state);
    end
  endgenerate

endmodule

bind kay_completion kay_completion_tree_props #(
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_completion_tree_props (.*);
