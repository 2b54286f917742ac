// ============================================================================
// kay_completion_props.sv
// Completion coverage and abort drain properties
// ============================================================================

`include "kay_defs.vh"

module kay_completion_props #(
    parameter int PORTS = 8,
    parameter int LANES = 128,
    parameter int SLOTS = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          alloc_valid,
    input logic [       `KAY_SLOT_W-1:0] alloc_slot,
    input logic [      `KAY_ALLOC_W-1:0] alloc_alloc,
    input logic [      `KAY_COUNT_W-1:0] alloc_count,
    input logic                          full_valid,
    input logic [       `KAY_SLOT_W-1:0] full_slot,
    input logic [      `KAY_ALLOC_W-1:0] full_alloc,
    input logic                          abort_valid,
    input logic [       `KAY_SLOT_W-1:0] abort_slot,
    input logic [      `KAY_ALLOC_W-1:0] abort_alloc,
    input logic                          dec_valid,
    input logic [     `KAY_REASON_W-1:0] dec_outcome,
    input logic [                   3:0] dec_opcode,
    input logic [       `KAY_SLOT_W-1:0] dec_slot,
    input logic [      `KAY_ALLOC_W-1:0] dec_alloc,
    input logic [             PORTS-1:0] retire_valid,
    input logic [ PORTS*`KAY_SLOT_W-1:0] retire_slot,
    input logic [             PORTS-1:0] row_valid,
    input logic [ PORTS*`KAY_SLOT_W-1:0] row_slot,
    input logic [PORTS*`KAY_ALLOC_W-1:0] row_alloc,
    input logic [  PORTS*`KAY_ROW_W-1:0] row_index,
    input logic                          rep_valid,
    input logic                          rep_ready,
    input logic [       `KAY_SLOT_W-1:0] rep_slot,
    input logic [      `KAY_ALLOC_W-1:0] rep_alloc,
    input logic [       `KAY_WORK_W-1:0] rep_kind,
    input logic                          rep_seq,
    input logic                          copied_valid,
    input logic [       `KAY_SLOT_W-1:0] copied_slot,
    input logic                          copied_seq,
    input logic [             SLOTS-1:0] partial_void,
    input logic [             SLOTS-1:0] partial_owed,
    input logic [             SLOTS-1:0] picked,
    input logic [   SLOTS*`KAY_WORK_W-1:0] slot_kind,
    input logic                          phase_valid,
    input logic [       `KAY_SLOT_W-1:0] phase_slot,
    input logic [                   1:0] phase_state,
    input logic                          free_valid,
    input logic                          free_ready,
    input logic [       `KAY_SLOT_W-1:0] free_slot,
    input logic [      `KAY_ALLOC_W-1:0] free_alloc,
    input logic                          free_completed,
    input logic                          abreq_valid,
    input logic                          abreq_ready,
    input logic [       `KAY_SLOT_W-1:0] abreq_slot,
    input logic [      `KAY_ALLOC_W-1:0] abreq_alloc,
    input logic                          abreq_force,
    input logic                          abort_load,
    input logic [       `KAY_SLOT_W-1:0] abort_pick_slot,
    input logic [      `KAY_ALLOC_W-1:0] abort_pick_alloc,
    input logic                          abort_pick_force
);

  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int ALLOC_W = `KAY_ALLOC_W;
  localparam int ROW_W = `KAY_ROW_W;
  localparam int ROWS = `KAY_ROWS_MAX;
  localparam int LANE_W = `KAY_MEMBERS_W;
  localparam int QUIET_W = 5;
  localparam int BANK_DRAIN = 12 + `KAY_CONV_LAT;

  localparam logic [QUIET_W-1:0] QUIET_MAX = '1;
  localparam logic [QUIET_W-1:0] QUIET_DRAINED = QUIET_W'(BANK_DRAIN);

  // Acknowledgements carry no payload and take no lane
  wire accepted = dec_valid && (dec_outcome == `KAY_RSN_ACCEPTED) && (dec_opcode != `KAY_OP_ACK);

  // Rows of a new chunk
  logic [ROWS-1:0] alloc_rows;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      alloc_rows[row] = ({20'd0, alloc_count} > 32'(row * LANES));
    end
  end

  // ==========================================================================
  // Shadow of each allocation
  // ==========================================================================
  // Lane count, rows done and the cycles since the slot last had a packet in
  // a lane or was aborted, all taken from the unit's inputs.

  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] full;
  logic [SLOTS-1:0] aborted;
  logic [SLOTS-1:0] sent;
  logic [SLOTS-1:0] closed;
  logic [SLOTS-1:0] resulted;
  logic [SLOTS-1:0] outstanding;
  logic [SLOTS-1:0] passed;
  logic [SLOTS-1:0] last_partial;
  logic [SLOTS-1:0] last_seq;
  logic [SLOTS-1:0] freed;
  logic [SLOTS-1:0] covered;
  logic [SLOTS-1:0] drained;
  logic [SLOTS*ALLOC_W-1:0] number;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam logic [SLOT_W-1:0] INDEX = SLOT_W'(slot);

      logic live_reg;
      logic [ALLOC_W-1:0] number_reg;
      logic [ROWS-1:0] rows_reg;
      logic [ROWS-1:0] done_reg;
      logic full_reg;
      logic aborted_reg;
      logic sent_reg;
      logic closed_reg;
      logic resulted_reg;
      logic outstanding_reg;
      logic passed_reg;
      logic partial_reg;
      logic seq_reg;
      logic freed_reg;
      logic [LANE_W-1:0] lanes_reg;
      logic [QUIET_W-1:0] quiet_reg;

      wire alloc_here = alloc_valid && (alloc_slot == INDEX);
      wire [ALLOC_W-1:0] current = alloc_here ? alloc_alloc : number_reg;
      wire accept_here = accepted && (dec_slot == INDEX) && (dec_alloc == current);
      wire full_here = full_valid && (full_slot == INDEX) && (full_alloc == current);
      wire                abort_here = abort_valid && (abort_slot == INDEX) &&
                                       (abort_alloc == number_reg) && !alloc_here;
      wire sent_here = rep_valid && rep_ready && (rep_slot == INDEX);
      wire copied_here = copied_valid && (copied_slot == INDEX);
      wire freed_here = free_valid && free_ready && (free_slot == INDEX);

      // A report with the last request's seq covers it, one with the other
      // seq a voided partial passed by it
      wire last_copied = copied_here && (copied_seq == seq_reg);

      // The parent's result is written over the partial, row by row
      wire partial_here = phase_valid && (phase_slot == INDEX) &&
                          (phase_state == `KAY_PHASE_WAITING);

      logic [LANE_W-1:0] retired;
      logic [ROWS-1:0] rows_here;

      always_comb begin
        retired   = '0;
        rows_here = '0;
        for (int port = 0; port < PORTS; port++) begin
          if (retire_valid[port] && (retire_slot[port*SLOT_W+:SLOT_W] == INDEX)) begin
            retired = retired + 1'b1;
          end
          if (row_valid[port] && (row_slot[port*SLOT_W+:SLOT_W] == INDEX) &&
              (row_alloc[port*ALLOC_W+:ALLOC_W] == number_reg) && !alloc_here) begin
            rows_here[row_index[port*ROW_W+:ROW_W]] = 1'b1;
          end
        end
      end

      wire [LANE_W-1:0] lanes_next = (alloc_here ? '0 : lanes_reg) + LANE_W'(accept_here) - retired;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          live_reg    <= 1'b0;
          number_reg  <= '0;
          rows_reg    <= '0;
          done_reg    <= '0;
          full_reg    <= 1'b0;
          aborted_reg <= 1'b0;
          sent_reg    <= 1'b0;
          closed_reg  <= 1'b0;
          resulted_reg <= 1'b0;
          outstanding_reg <= 1'b0;
          passed_reg  <= 1'b0;
          partial_reg <= 1'b0;
          seq_reg     <= 1'b0;
          freed_reg   <= 1'b0;
          lanes_reg   <= '0;
          quiet_reg   <= '0;
        end else begin
          lanes_reg <= lanes_next;
          if (alloc_here || abort_here || (retired != '0) || (lanes_next != '0)) begin
            quiet_reg <= '0;
          end else if (quiet_reg != QUIET_MAX) begin
            quiet_reg <= quiet_reg + 1'b1;
          end
          if (sent_here) begin
            partial_reg <= (rep_kind == `KAY_WORK_PARTIAL);
            seq_reg     <= rep_seq;
          end
          if (alloc_here) begin
            live_reg    <= 1'b1;
            number_reg  <= alloc_alloc;
            rows_reg    <= alloc_rows;
            done_reg    <= '0;
            full_reg    <= full_here;
            aborted_reg <= 1'b0;
            sent_reg    <= 1'b0;
            closed_reg  <= 1'b0;
            resulted_reg <= 1'b0;
            outstanding_reg <= 1'b0;
            passed_reg  <= 1'b0;
            freed_reg   <= 1'b0;
          end else begin
            done_reg    <= partial_here ? '0 : (done_reg | rows_here);
            full_reg    <= full_reg || full_here;
            aborted_reg <= aborted_reg || abort_here;
            sent_reg    <= sent_reg || sent_here;
            closed_reg  <= closed_reg || (sent_here && (rep_kind == `KAY_WORK_ABORT));
            resulted_reg <= resulted_reg || (sent_here && (rep_kind == `KAY_WORK_RESULT));
            outstanding_reg <= sent_here || (outstanding_reg && !last_copied);
            passed_reg <= sent_here ? (outstanding_reg && !last_copied) :
                (passed_reg && !copied_here);
            freed_reg   <= freed_reg || freed_here;
          end
        end
      end

      assign live[slot]                    = live_reg;
      assign full[slot]                    = full_reg;
      assign aborted[slot]                 = aborted_reg;
      assign sent[slot]                    = sent_reg;
      assign closed[slot]                  = closed_reg;
      assign resulted[slot]                = resulted_reg;
      assign outstanding[slot]             = outstanding_reg;
      assign passed[slot]                  = passed_reg;
      assign last_partial[slot]            = partial_reg;
      assign last_seq[slot]                = seq_reg;
      assign freed[slot]                   = freed_reg;
      assign covered[slot]                 = ((done_reg & rows_reg) == rows_reg);
      assign drained[slot]                 = (lanes_reg == '0) && (quiet_reg >= QUIET_DRAINED);
      assign number[slot*ALLOC_W+:ALLOC_W] = number_reg;
    end
  endgenerate

  // Shadow of the slot named by the replication request
  logic               rep_live;
  logic               rep_full;
  logic               rep_aborted;
  logic               rep_sent;
  logic               rep_closed;
  logic               rep_resulted;
  logic               rep_outstanding;
  logic               rep_partial;
  logic               rep_void;
  logic               rep_last_seq;
  logic               rep_freed;
  logic               rep_covered;
  logic               rep_drained;
  logic [ALLOC_W-1:0] rep_number;

  always_comb begin
    rep_live    = 1'b0;
    rep_full    = 1'b0;
    rep_aborted = 1'b0;
    rep_sent    = 1'b0;
    rep_closed  = 1'b0;
    rep_resulted = 1'b0;
    rep_outstanding = 1'b0;
    rep_partial = 1'b0;
    rep_void    = 1'b0;
    rep_last_seq = 1'b0;
    rep_freed   = 1'b0;
    rep_covered = 1'b0;
    rep_drained = 1'b0;
    rep_number  = '0;
    for (int index = 0; index < SLOTS; index++) begin
      if (rep_slot == SLOT_W'(index)) begin
        rep_live    = live[index];
        rep_full    = full[index];
        rep_aborted = aborted[index];
        rep_sent    = sent[index];
        rep_closed  = closed[index];
        rep_resulted = resulted[index];
        rep_outstanding = outstanding[index];
        rep_partial = last_partial[index];
        rep_void    = partial_void[index];
        rep_last_seq = last_seq[index];
        rep_freed   = freed[index];
        rep_covered = covered[index];
        rep_drained = drained[index];
        rep_number  = number[index*ALLOC_W+:ALLOC_W];
      end
    end
  end

  // One request of a slot at a time, one result or abort, then only replays.
  // A result or abort may pass a voided partial still at the replicator.
  wire rep_passes = rep_partial && rep_void && (rep_kind != `KAY_WORK_PARTIAL);
  wire rep_current = rep_live && (rep_number == rep_alloc) && (!rep_outstanding || rep_passes) &&
                     !rep_freed && !rep_closed &&
                     (!rep_resulted || (rep_kind == `KAY_WORK_REPLAY));

  // Shadow of the slot named by the free request
  logic               free_live;
  logic               free_aborted;
  logic               free_done;
  logic               free_outstanding;
  logic               free_passed;
  logic               free_owed;
  logic               free_twice;
  logic [ALLOC_W-1:0] free_number;

  always_comb begin
    free_live        = 1'b0;
    free_aborted     = 1'b0;
    free_done        = 1'b0;
    free_outstanding = 1'b0;
    free_passed      = 1'b0;
    free_owed        = 1'b0;
    free_twice       = 1'b0;
    free_number      = '0;
    for (int index = 0; index < SLOTS; index++) begin
      if (free_slot == SLOT_W'(index)) begin
        free_live        = live[index];
        free_aborted     = aborted[index];
        free_done        = closed[index] || resulted[index];
        free_outstanding = outstanding[index];
        free_passed      = passed[index];
        free_owed        = partial_owed[index];
        free_twice       = freed[index];
        free_number      = number[index*ALLOC_W+:ALLOC_W];
      end
    end
  end

  // ==========================================================================
  // Abort request slice
  // ==========================================================================
  // Picks of the abort arbiter not yet taken by the tracker, oldest first

  localparam int ENTRY_W = SLOT_W + ALLOC_W + 1;

  wire               slice_pop = abreq_valid && abreq_ready;
  wire [ENTRY_W-1:0] slice_pick = {abort_pick_slot, abort_pick_alloc, abort_pick_force};

  logic [        1:0] slice_count_reg;
  logic [ENTRY_W-1:0] slice_head_reg;
  logic [ENTRY_W-1:0] slice_tail_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_count_reg <= 2'd0;
    end else begin
      slice_count_reg <= slice_count_reg + {1'b0, abort_load} - {1'b0, slice_pop};
    end
  end

  always_ff @(posedge clk) begin
    if (slice_pop) begin
      slice_head_reg <= (slice_count_reg == 2'd1) ? slice_pick : slice_tail_reg;
      slice_tail_reg <= slice_pick;
    end else if (abort_load && (slice_count_reg == 2'd0)) begin
      slice_head_reg <= slice_pick;
    end else if (abort_load) begin
      slice_tail_reg <= slice_pick;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // At most two picks wait, and the outputs show the oldest. A request is
  // therefore never lost, repeated or reordered, and it holds while stalled.
  a_abreq_room :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_load || (slice_count_reg != 2'd2))
  else $error("%m: abort request picked with both entries full");

  a_abreq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abreq_valid == (slice_count_reg != 2'd0)) &&
      (!abreq_valid || ({abreq_slot, abreq_alloc, abreq_force} == slice_head_reg)))
  else $error("%m: abort request for slot %0d lost, repeated or out of order", abreq_slot);


  a_rep_current :
  assert property (@(posedge clk) disable iff (!rst_n) !rep_valid || rep_current)
  else $error("%m: slot %0d allocation %0d replicated twice or not live", rep_slot, rep_alloc);

  a_free_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_valid || (free_live && (free_number == free_alloc) && free_done && !free_outstanding &&
                      !free_passed && !free_twice && (free_completed == !free_aborted)))
  else $error("%m: slot %0d allocation %0d freed before its copies, twice or not live", free_slot,
              free_alloc);

  // No free while a voided partial of the slot owes copies
  a_free_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || !free_owed)
  else $error("%m: slot %0d freed while its voided partial owes copies", free_slot);

  // The sequence bit of a slot alternates from request to request
  a_rep_seq :
  assert property (@(posedge clk) disable iff (!rst_n) !rep_valid || (rep_seq != rep_last_seq))
  else $error("%m: slot %0d request with the sequence bit of the one before", rep_slot);

  // No partial is picked once the parent's result has voided the slot's
  // partials
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_void
      a_void_partial :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(picked[slot] && (slot_kind[slot*`KAY_WORK_W+:`KAY_WORK_W] == `KAY_WORK_PARTIAL)) ||
          !partial_void[slot])
      else $error("%m: partial of slot %0d picked after the parent's result", slot);
    end
  endgenerate

  a_complete_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rep_valid && ((rep_kind == `KAY_WORK_RESULT) || (rep_kind == `KAY_WORK_PARTIAL) &&
                      !rep_sent)) || (rep_full && !rep_aborted && rep_covered))
  else $error("%m: slot %0d complete before its rows were done", rep_slot);

  a_abort_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rep_valid && (rep_kind == `KAY_WORK_ABORT)) || (rep_aborted && rep_drained))
  else $error("%m: slot %0d aborted before its lanes drained", rep_slot);

`ifndef FORMAL
  // No abort request leaves within the drain time of a lane retirement
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_drain
      wire retired_any = (g_slot[slot].retired != '0);
      wire abort_out = rep_valid && (rep_kind == `KAY_WORK_ABORT) && (rep_slot == SLOT_W'(slot));

      a_abort_drain_sequence :
      assert property (@(posedge clk) disable iff (!rst_n)
          retired_any |=> !abort_out [* BANK_DRAIN])
      else $error("%m: slot %0d abort request within %0d cycles of a retirement", slot, BANK_DRAIN);
    end
  endgenerate
`endif

endmodule

bind kay_completion kay_completion_props #(
    .PORTS(PORTS),
    .LANES(LANES),
    .SLOTS(SLOTS)
) u_completion_props (.*);
