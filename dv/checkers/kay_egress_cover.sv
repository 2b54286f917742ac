// ============================================================================
// kay_egress_cover.sv
// Cover points of the replicator and the egress ports
// ============================================================================

`include "kay_defs.vh"

module kay_egress_cover #(
    parameter int JOB_DEPTH  = 4,
    parameter int COPY_DEPTH = 4,
    parameter int NACK_DEPTH = 8,
    parameter int PORT_INDEX = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              2:0] job_level,
    input logic [              2:0] copy_level,
    input logic [              3:0] nack_level,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic                     ecc_corr,
    input logic                     ecc_uncorr,
    input logic                     credit_egress,
    input logic                     ev_abort_sent,
    input logic                     queue_push,
    input logic                     kind_abort,
    input logic                     has_children,
    input logic                     push_held,
    input logic                     mirror_push,
    input logic                     mirror_in_ready,
    input logic                     mirror_ready,
    input logic                     nack_push,
    input logic                     dec_valid,
    input logic [  `KAY_PORT_W-1:0] dec_port,
    input logic                     dec_credited,
    input logic                     dec_ack_moved,
    input logic                     work_valid,
    input logic                     work_ready,
    input logic                     drop,
    input logic                     partial_removed,
    input logic                     report_done,
    input logic                     done_ecc,
    input logic                     done_void
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire held = m_axis_tvalid && !m_axis_tready;

  // ==========================================================================
  // Queues
  // ==========================================================================

  c_egress_job_full :
  cover property (job_level == JOB_DEPTH);

  // A copy enters with its job and is read before the job leaves, and the
  // head job's copy is never held back, so the copy queue stops one short of
  // its depth
  c_egress_copy_peak :
  cover property (copy_level == COPY_DEPTH - 1);

  a_copy_below_depth :
  assert property (copy_level < COPY_DEPTH);

  c_egress_nack_full :
  cover property (nack_level == NACK_DEPTH);

  c_nack_behind_held :
  cover property (held && nack_level != 0);

  // ==========================================================================
  // ECC on the result slice
  // ==========================================================================

  c_result_ecc_single :
  cover property (ecc_corr);

  c_result_ecc_double :
  cover property (ecc_uncorr);

  // ==========================================================================
  // Fault decisions
  // ==========================================================================

  // An abort NACK from the reply queue returns its credit
  c_fault_abort_sent :
  cover property (credit_egress && ev_abort_sent);

  // ==========================================================================
  // Second tree
  // ==========================================================================

  c_abort_held_child :
  cover property (queue_push && kind_abort && push_held);

  c_abort_clear_child :
  cover property (queue_push && kind_abort && has_children && !push_held);

  c_mirror_ack_sent :
  cover property (mirror_ready);

  c_mirror_ack_dropped :
  cover property (mirror_push && !mirror_in_ready);

  c_ack_moved :
  cover property (dec_valid && dec_credited && dec_ack_moved && dec_port == PORT_INDEX &&
                  !nack_push);

  // ==========================================================================
  // Voided partials
  // ==========================================================================

  c_partial_dropped :
  cover property (work_valid && work_ready && drop);

  c_partial_removed :
  cover property (partial_removed);

  // A voided partial's copy with an uncorrectable error reported clean
  c_partial_void_error :
  cover property (report_done && done_ecc && done_void);

endmodule

// ----------------------------------------------------------------------------
// Owner-only items and fault marks of the replicator
// ----------------------------------------------------------------------------

module kay_replicator_cover #(
    parameter int PORTS = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             stage_valid_reg,
    input logic             owner_only,
    input logic [PORTS-1:0] push_valid,
    input logic             defer,
    input logic             dec_fault,
    input logic [PORTS-1:0] moved,
    input logic [     `KAY_WORK_W-1:0] stage_kind_reg,
    input logic             stage_link_reg,
    input logic             mask_parent2_en,
    input logic             stage_busy,
    input logic             stage_owed,
    input logic             stage_void,
    input logic             void_taken
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_owner_only_push :
  cover property (stage_valid_reg && owner_only && push_valid != '0);

  c_fault_mark :
  cover property (defer && dec_fault);

  c_child_moved :
  cover property (stage_valid_reg && (moved & push_valid) != '0);

  c_partial_second_parent :
  cover property (stage_valid_reg && stage_kind_reg == `KAY_WORK_PARTIAL && stage_link_reg &&
                  mask_parent2_en && push_valid != '0);

  // A request staged for a slot whose voided partial is not yet reported,
  // with a copy still owed and with every copy taken, a request staged
  // while copies of a voided partial are owed aside, and such a copy taken
  c_slot_move_owed :
  cover property (stage_busy && stage_owed);

  c_slot_pass_taken :
  cover property (stage_busy && !stage_owed);

  c_slot_stage_void :
  cover property (stage_void);

  c_void_taken :
  cover property (void_taken);

endmodule

module kay_work_port_cover #(
    parameter int SLOTS   = 64,
    parameter int LEVEL_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LEVEL_W-1:0] queue_level
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The fetch register takes the head before a slot can come back, so the
  // queue holds at most SLOTS - 1
  c_work_queue_full :
  cover property (queue_level == SLOTS - 1);

endmodule

// ----------------------------------------------------------------------------
// Longest 16-bit result packet and the headers of exact groups
// ----------------------------------------------------------------------------

module kay_egress_sender_cover #(
    parameter int BEAT_W = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     payload_last,
    input logic [       BEAT_W-1:0] beats_m1_reg,
    input logic                     send_header,
    input logic                     job_child,
    input logic [              3:0] job_opcode,
    input logic [   `KAY_FMT_W-1:0] job_fmt,
    input logic [   `KAY_FMT_W-1:0] job_out_fmt,
    input logic [`KAY_REDUCE_W-1:0] job_reduce,
    input logic [  `KAY_COLL_W-1:0] job_coll
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A header and 32 payload beats
  c_fp16_result_33_beats :
  cover property (payload_last && beats_m1_reg == BEAT_W'(31) && job_opcode == `KAY_OP_RESULT &&
                  job_fmt == `KAY_FMT_FP16);

  wire exact_header = send_header && job_reduce == `KAY_REDUCE_EXACT;

  c_exact_partial_header :
  cover property (exact_header && job_opcode == `KAY_OP_CONTRIB && job_out_fmt != `KAY_FMT_FP32);

  c_exact_result_member_header :
  cover property (exact_header && job_opcode == `KAY_OP_RESULT && !job_child);

  c_exact_result_child_header :
  cover property (exact_header && job_opcode == `KAY_OP_RESULT && job_child &&
                  job_out_fmt != `KAY_FMT_FP32);

  // Headers of reduce-scatter results and all-gather abort NACKs
  c_scatter_result_header :
  cover property (send_header && job_opcode == `KAY_OP_RESULT && job_coll == `KAY_COLL_SCATTER);

  c_gather_abort_header :
  cover property (send_header && job_opcode == `KAY_OP_NACK_ABORT &&
                  job_coll == `KAY_COLL_GATHER);

endmodule

bind kay_egress kay_egress_cover #(
    .JOB_DEPTH (JOB_DEPTH),
    .COPY_DEPTH(COPY_DEPTH),
    .NACK_DEPTH(NACK_DEPTH),
    .PORT_INDEX(PORT_INDEX)
) u_egress_cover (
    .partial_removed(u_sender.skip_job && u_sender.partial_drop),
    .*
);

bind kay_replicator kay_replicator_cover #(
    .PORTS(PORTS)
) u_replicator_cover (
    .stage_busy(stage_valid_reg && busy_reg[stage_index]),
    .stage_owed(pending_reg[stage_index*PORTS+:PORTS] != '0),
    .stage_void(stage_valid_reg && void_owed_reg[stage_index*PORTS+:PORTS] != '0),
    .void_taken(taken_void != '0),
    .*
);

bind kay_work_port kay_work_port_cover #(
    .SLOTS  (SLOTS),
    .LEVEL_W(LEVEL_W)
) u_work_port_cover (.*);

bind kay_egress_sender kay_egress_sender_cover #(.BEAT_W(BEAT_W)) u_sender_cover (.*);
