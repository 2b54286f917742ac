// ============================================================================
// kay_replicator_checker.sv
// Assertions for the replicator handshakes and slot tracking
// ============================================================================

`include "kay_defs.vh"

module kay_replicator_checker #(
    parameter int PORTS       = 8,
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rep_valid,
    input logic                          rep_ready,
    input logic [       `KAY_SLOT_W-1:0] rep_slot,
    input logic [      `KAY_ALLOC_W-1:0] rep_alloc,
    input logic [       `KAY_WORK_W-1:0] rep_kind,
    input logic [      `KAY_GROUP_W-1:0] rep_group,
    input logic [      `KAY_CHUNK_W-1:0] rep_chunk,
    input logic [      `KAY_COUNT_W-1:0] rep_count,
    input logic                          dec_valid,
    input logic [       `KAY_PORT_W-1:0] dec_port,
    input logic [      `KAY_GROUP_W-1:0] dec_group,
    input logic                          defer,
    input logic                          take,
    input logic                          busy_go,
    input logic [             PORTS-1:0] busy_grant,
    input logic [ PORTS*`KAY_GROUPS-1:0] mark_reg,
    input logic [             PORTS-1:0] cand_valid_reg,
    input logic [PORTS*`KAY_GROUP_W-1:0] cand_group_reg,
    input logic [             PORTS-1:0] served_reg,
    input logic                          stage_valid_reg,
    input logic [       `KAY_SLOT_W-1:0] stage_slot_reg,
    input logic                          busy_stage_valid_reg,
    input logic [             PORTS-1:0] push_valid,
    input logic [             PORTS-1:0] push_ready,
    input logic [             PORTS-1:0] work_valid,
    input logic [ PORTS*`KAY_WORK_W-1:0] work_kind,
    input logic [ PORTS*`KAY_SLOT_W-1:0] work_slot,
    input logic [PORTS*`KAY_CHUNK_W-1:0] work_chunk,
    input logic [PORTS*`KAY_COUNT_W-1:0] work_count,
    input logic [           PORTS*8-1:0] work_flags,
    input logic [ PORTS*MAX_MEMBERS-1:0] work_children,
    input logic [             SLOTS-1:0] busy_reg,
    input logic [       SLOTS*PORTS-1:0] pending_reg,
    input logic [             PORTS-1:0] copy_taken_valid,
    input logic [ PORTS*`KAY_SLOT_W-1:0] copy_taken_slot,
    input logic                          copied_valid,
    input logic [       `KAY_SLOT_W-1:0] copied_slot
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Completion requests
  // ==========================================================================

  // The sampled rst_n keeps the cycle that leaves reset out of the holds
  a_rep_hold :
  assert property (rst_n && rep_valid && !rep_ready |=> rep_valid && $stable(
      {rep_slot, rep_alloc, rep_kind, rep_group, rep_chunk, rep_count}
  ))
  else $error("%m: completion request changed before it was taken");

  a_rep_slot_range :
  assert property (rep_valid |-> rep_slot < SLOTS)
  else $error("%m: completion request for slot %0d", rep_slot);

  // A slot comes back only after it was freed
  a_rep_slot_idle :
  assert property (rep_valid && rep_ready |-> !busy_reg[rep_slot]
      && !(stage_valid_reg && stage_slot_reg == rep_slot))
  else $error("%m: slot %0d replicated again before its free", rep_slot);

  a_rep_count :
  assert property (rep_valid && rep_kind == `KAY_WORK_RESULT |-> rep_count != 0)
  else $error("%m: result with count 0");

  // ==========================================================================
  // Group busy marks and the shared mask read
  // ==========================================================================

  localparam int GROUPS = `KAY_GROUPS;

  a_defer_port :
  assert property (defer |-> dec_valid && dec_port < PORTS)
  else $error("%m: refusal without a credit on port %0d", dec_port);

  // A mark set in the cycle it is served stays set
  a_mark_set :
  assert property (defer |=> mark_reg[$past(dec_port)*GROUPS+$past(dec_group)])
  else $error("%m: group %0d not marked on port %0d", $past(dec_group), $past(dec_port));

  a_read_once :
  assert property (!(take && busy_go))
  else $error("%m: completion request and group busy item read the masks together");

  a_busy_grant :
  assert property (busy_go |-> $onehot(busy_grant))
  else $error("%m: group busy grant %b", busy_grant);

  a_stage_once :
  assert property (!(stage_valid_reg && busy_stage_valid_reg))
  else $error("%m: two work items staged together");

  // A waiting completion request gets the next turn
  a_turns :
  assert property (rep_valid && busy_go |=> !(rep_valid && busy_go))
  else $error("%m: two group busy items passed a waiting completion request");

  // ==========================================================================
  // Work queues
  // ==========================================================================

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    wire [`KAY_WORK_W-1:0] kind = work_kind[p*`KAY_WORK_W+:`KAY_WORK_W];

    // The candidate names a marked group, but for the cycle after it is served
    a_cand_marked :
    assert property (cand_valid_reg[p] && !served_reg[p] |->
        mark_reg[p*GROUPS+cand_group_reg[p*`KAY_GROUP_W+:`KAY_GROUP_W]])
    else $error("%m: port %0d candidate names an unmarked group", p);

    a_push_room :
    assert property (push_valid[p] |-> push_ready[p])
    else $error("%m: work item for port %0d dropped on a full queue", p);

    a_busy_fields :
    assert property (work_valid[p] && kind == `KAY_WORK_GROUP_BUSY |->
        work_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W] == '0 &&
        work_chunk[p*`KAY_CHUNK_W+:`KAY_CHUNK_W] == '0 &&
        work_count[p*`KAY_COUNT_W+:`KAY_COUNT_W] == '0 && work_flags[p*8+:8] == '0 &&
        work_children[p*MAX_MEMBERS+:MAX_MEMBERS] == '0)
    else $error("%m: group busy item for port %0d with slot, chunk, count or flags", p);

    a_taken_owed :
    assert property (copy_taken_valid[p] |->
        pending_reg[copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]*PORTS+p])
    else
      $error(
          "%m: port %0d reported slot %0d, which owed it no copy",
          p,
          copy_taken_slot[p*`KAY_SLOT_W+:`KAY_SLOT_W]
      );
  end

  // ==========================================================================
  // Copied reports
  // ==========================================================================

  a_copied_done :
  assert property (copied_valid |-> pending_reg[copied_slot*PORTS+:PORTS] == '0
      && !busy_reg[copied_slot])
  else $error("%m: slot %0d reported copied while a copy is owed", copied_slot);

endmodule

bind kay_replicator kay_replicator_checker #(
    .PORTS      (PORTS),
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS)
) u_replicator_checker (.*);
