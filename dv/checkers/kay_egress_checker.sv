// ============================================================================
// kay_egress_checker.sv
// Assertions for the egress port, its copy path and sender
// ============================================================================

`include "kay_defs.vh"

// ----------------------------------------------------------------------------
// Port: work intake, NACK queue and the output stream
// ----------------------------------------------------------------------------

module kay_egress_checker #(
    parameter int LANES       = 128,
    parameter int SLOTS       = 64,
    parameter int MAX_MEMBERS = 64,
    parameter int DATA_W      = LANES * 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     work_valid,
    input logic                     work_ready,
    input logic [  `KAY_SLOT_W-1:0] work_slot,
    input logic [  `KAY_WORK_W-1:0] work_kind,
    input logic [ `KAY_GROUP_W-1:0] work_group,
    input logic [ `KAY_CHUNK_W-1:0] work_chunk,
    input logic [ `KAY_COUNT_W-1:0] work_count,
    input logic [  MAX_MEMBERS-1:0] work_members,
    input logic [  MAX_MEMBERS-1:0] work_children,
    input logic [`KAY_REDUCE_W-1:0] work_reduce,
    input logic [  `KAY_COLL_W-1:0] work_coll,
    input logic                     work_partial,
    input logic [        SLOTS-1:0] partial_void,
    input logic                     copy_taken_valid,
    input logic [  `KAY_SLOT_W-1:0] copy_taken_slot,
    input logic                     copy_taken_ecc,
    input logic                     has_copy,
    input logic                     job_ready,
    input logic                     done_valid,
    input logic                     partial_header,
    input logic                     partial_removed,
    input logic                     dec_valid,
    input logic [  `KAY_PORT_W-1:0] dec_port,
    input logic [`KAY_REASON_W-1:0] dec_outcome,
    input logic [              3:0] dec_opcode,
    input logic                     dec_fault,
    input logic                     dec_ack_mirror,
    input logic                     dec_ack_moved,
    input logic                     queue_push,
    input logic                     kind_abort,
    input logic                     kind_partial,
    input logic                     push_held,
    input logic [  MAX_MEMBERS-1:0] push_ranks,
    input logic [`KAY_LINK_GEN_W-1:0] push_link_gen,
    input logic                     mirror_push,
    input logic                     mirror_in_ready,
    input logic [              1:0] mirror_level,
    input logic                     nack_push,
    input logic [              3:0] push_reply,
    input logic                     credit_egress,
    input logic                     nack_in_ready,
    input logic [              2:0] job_level,
    input logic [              2:0] copy_level,
    input logic [              3:0] nack_level,
    input logic [       DATA_W-1:0] m_axis_tdata,
    input logic [        LANES-1:0] m_axis_tkeep,
    input logic                     m_axis_tlast,
    input logic                     m_axis_tuser,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic                     ev_result_sent,
    input logic                     ev_abort_sent,
    input logic                     ev_nack_sent,
    input logic                     ev_ecc_flagged,
    input logic                     ev_partial_sent,
    input logic                     ev_ack_sent,
    input logic                     ev_status_sent,
    input logic                     ev_replay_sent
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire [3:0] opcode = m_axis_tdata[`KAY_HDR_OPCODE];
  wire [7:0] flags = m_axis_tdata[`KAY_HDR_FLAGS];
  wire [`KAY_COLL_W-1:0] coll = m_axis_tdata[`KAY_HDR_COLL];
  wire       beat = m_axis_tvalid && m_axis_tready;

  // ==========================================================================
  // Work items
  // ==========================================================================

  a_work_hold :
  assert property (rst_n && work_valid && !work_ready |=> work_valid && $stable(
      {work_slot, work_kind, work_group, work_chunk, work_count, work_members, work_coll}
  ))
  else $error("%m: work item changed before it was taken");

  a_work_members :
  assert property (work_valid && !work_partial && work_kind != `KAY_WORK_PARTIAL |->
      (work_members | work_children) != '0)
  else $error("%m: work item with no receiver on this port");

  a_work_kind :
  assert property (work_valid |-> work_kind inside {`KAY_WORK_RESULT, `KAY_WORK_ABORT,
      `KAY_WORK_GROUP_BUSY, `KAY_WORK_PARTIAL, `KAY_WORK_REPLAY, `KAY_WORK_STATUS})
  else $error("%m: work item of kind %0d", work_kind);

  a_work_count :
  assert property (work_valid && work_kind inside {`KAY_WORK_RESULT, `KAY_WORK_PARTIAL,
      `KAY_WORK_REPLAY} |-> work_count != 0 && work_count <= `KAY_ROWS_MAX * LANES)
  else $error("%m: copy work item with count %0d", work_count);

  // LOAD refuses collective 3, so no item carries it
  a_work_coll :
  assert property (work_valid |-> work_coll != 2'd3)
  else $error("%m: work item with collective 3");

  a_replay_children :
  assert property (work_valid && work_kind == `KAY_WORK_REPLAY |-> work_members == '0)
  else $error("%m: replay item names members that are not children");

  // ==========================================================================
  // Voided partials
  // ==========================================================================
  // partial_void of a slot is set after the parent's result was accepted,
  // and the table may then hold the fields of the slot's next request, so a
  // partial item is known by its partial bit. Until then its kind is its own.

  logic [SLOTS-1:0] void_last;

  always_ff @(posedge clk) begin
    void_last <= partial_void;
  end

  wire item_taken = work_valid && work_ready;
  wire item_voided = work_partial && void_last[work_slot];

  a_partial_kind :
  assert property (work_valid && work_partial && !partial_void[work_slot] |->
      work_kind == `KAY_WORK_PARTIAL)
  else $error("%m: partial item of slot %0d shows kind %0d", work_slot, work_kind);

  // A partial is taken only after a cycle in the work register
  a_partial_settled :
  assert property (rst_n && item_taken && work_partial |-> $past(work_valid && !work_ready))
  else $error("%m: partial item of slot %0d taken in its first cycle", work_slot);

  a_drop_no_queue :
  assert property (item_taken && item_voided |-> !queue_push)
  else $error("%m: voided partial of slot %0d entered the job or copy queue", work_slot);

  a_partial_queued :
  assert property (item_taken && work_partial && !item_voided |-> queue_push && has_copy)
  else $error("%m: partial of slot %0d taken without its job and copy", work_slot);

  // A dropped partial is reported as an abort is, after the copy reports
  // of the cycles it meets, and the intake waits for it meanwhile
  logic                   drop_owed;
  logic [`KAY_SLOT_W-1:0] drop_slot;
  int                     drop_age;

  wire drop_report = drop_owed && copy_taken_valid && copy_taken_slot == drop_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_owed <= 1'b0;
    end else if (item_taken && item_voided) begin
      drop_owed <= 1'b1;
      drop_slot <= work_slot;
      drop_age  <= 0;
    end else if (drop_report) begin
      drop_owed <= 1'b0;
    end else if (drop_owed) begin
      drop_age <= drop_age + 1;
    end
  end

  a_drop_reported :
  assert property (drop_owed |-> drop_age < 8)
  else $error("%m: dropped partial of slot %0d not reported taken", drop_slot);

  a_drop_one :
  assert property (item_taken && item_voided |-> !drop_owed || drop_report)
  else $error("%m: partial of slot %0d dropped while slot %0d owes its report", work_slot,
              drop_slot);

  // Jobs in the queue, each with its slot, whether it has a copy and
  // whether partial_void of its slot was set in a cycle after its push.
  // Copies complete in the order of their jobs, and a partial's job is
  // still queued when its copy completes.
  typedef struct {
    logic [`KAY_SLOT_W-1:0] slot;
    logic                   partial;
    logic                   copy;
    logic                   voided;
    int                     id;
  } job_t;

  job_t jobs[$];
  int   copy_ids[$];
  int   copies_done;
  int   next_id;
  logic void_report;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs.delete();
      copy_ids.delete();
      copies_done = 0;
      next_id     = 0;
      void_report = 1'b0;
    end else begin
      void_report = 1'b0;
      if (done_valid && copy_ids.size() != 0) begin
        foreach (jobs[i]) begin
          if (jobs[i].id == copy_ids[0] && jobs[i].partial && jobs[i].voided) void_report = 1'b1;
        end
        void'(copy_ids.pop_front());
      end
      foreach (jobs[i]) begin
        if (partial_void[jobs[i].slot]) jobs[i].voided = 1'b1;
      end
      if (done_valid) copies_done++;
      if (job_ready && jobs.size() != 0) begin
        if (jobs[0].copy) copies_done--;
        void'(jobs.pop_front());
      end
      if (queue_push) begin
        jobs.push_back('{slot: work_slot, partial: kind_partial, copy: has_copy, voided: 1'b0,
                         id: next_id});
        if (has_copy) copy_ids.push_back(next_id);
        next_id++;
      end
    end
  end

  // The error of a copy that is never sent stays out of the copy report
  a_void_copy_clean :
  assert property (void_report |-> copy_taken_valid && !copy_taken_ecc)
  else $error("%m: copy of a voided partial of slot %0d reported with an error", copy_taken_slot);

  a_drop_clean :
  assert property (drop_report |-> !copy_taken_ecc)
  else $error("%m: dropped partial of slot %0d reported with an error", drop_slot);

  a_partial_start :
  assert property (partial_header |-> jobs.size() != 0 && jobs[0].partial && !jobs[0].voided)
  else $error("%m: partial header of a job whose slot's partial_void was set");

  a_partial_whole :
  assert property (partial_header |-> copies_done > 0)
  else $error("%m: partial header before its copy was complete");

  a_partial_removed :
  assert property (partial_removed |-> jobs.size() != 0 && jobs[0].partial && jobs[0].voided &&
      copies_done > 0)
  else $error("%m: partial job removed without a voided slot or a complete copy");

  // ==========================================================================
  // Second tree fields
  // ==========================================================================

  // The held flag reaches children only, in abort NACKs
  a_held_children :
  assert property (queue_push && push_held |-> kind_abort && (push_ranks & ~work_children) == '0)
  else $error("%m: held flag on a job for ranks %h, children %h", push_ranks, work_children);

  a_link_gen_partial :
  assert property (queue_push && push_link_gen != '0 |-> kind_partial)
  else $error("%m: link generation %0d on a job of kind %0d", push_link_gen, work_kind);

  // A moved acknowledgement leaves only as its copy
  a_moved_mirror :
  assert property (dec_valid && dec_ack_moved |-> dec_ack_mirror &&
      dec_outcome == `KAY_RSN_ACCEPTED && dec_opcode == `KAY_OP_RESULT && !dec_fault)
  else $error("%m: moved acknowledgement of outcome %0d opcode %0d", dec_outcome, dec_opcode);

  a_moved_no_reply :
  assert property (dec_valid && dec_ack_moved |-> !nack_push)
  else $error("%m: moved acknowledgement queued on port %0d", dec_port);

  a_mirror_room :
  assert property (mirror_push && !mirror_in_ready |-> mirror_level == 2'd2)
  else $error("%m: acknowledgement copy dropped with %0d queued", mirror_level);

  // ==========================================================================
  // NACK queue
  // ==========================================================================
  // The ingress holds one credit per entry, so the queue never overflows.

  a_nack_room :
  assert property (nack_push |-> nack_in_ready)
  else $error("%m: reply dropped on a full queue");

  // A fault decision with a credit is answered with an abort NACK
  a_fault_reply :
  assert property (nack_push && dec_fault |-> push_reply == `KAY_OP_NACK_ABORT)
  else $error("%m: fault decision queued as reply opcode %0d", push_reply);

  a_nack_credits :
  assert property (nack_level <= 8)
  else $error("%m: %0d NACKs waiting, more than the ingress credits", nack_level);

  // A result enters both queues and leaves the job queue only after its copy
  a_copy_behind_jobs :
  assert property (copy_level <= job_level)
  else $error("%m: %0d copies waiting behind %0d jobs", copy_level, job_level);

  // ==========================================================================
  // Output stream
  // ==========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_axis_tvalid)
  else $error("%m: m_axis_tvalid high in reset");

  // The sampled rst_n keeps the cycle that leaves reset out of the holds
  a_stream_hold :
  assert property (rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ))
  else $error("%m: beat changed before it was taken");

  // Header tracking: the first beat after reset or tlast is a header
  logic header_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      header_next <= 1'b1;
    end else if (beat) begin
      header_next <= m_axis_tlast;
    end
  end

  a_header_keep :
  assert property (m_axis_tvalid && header_next |-> m_axis_tkeep == '1 && !m_axis_tuser)
  else $error("%m: header beat with tkeep %h tuser %0d", m_axis_tkeep, m_axis_tuser);

  a_header_zero :
  assert property (m_axis_tvalid && header_next |-> m_axis_tdata[DATA_W-1:83] == '0)
  else $error("%m: header beat with reserved bits set");

  a_header_held :
  assert property (m_axis_tvalid && header_next && m_axis_tdata[`KAY_HDR_HELD] |->
      opcode == `KAY_OP_NACK_ABORT)
  else $error("%m: held flag in a header of opcode %0d", opcode);

  a_header_link_gen :
  assert property (m_axis_tvalid && header_next && m_axis_tdata[`KAY_HDR_LINK_GEN] != '0 |->
      opcode == `KAY_OP_CONTRIB)
  else $error("%m: link generation in a header of opcode %0d", opcode);

  a_header_reduce :
  assert property (m_axis_tvalid && header_next |-> m_axis_tdata[`KAY_HDR_REDUCE] inside
      {`KAY_REDUCE_SUM, `KAY_REDUCE_MIN, `KAY_REDUCE_MAX, `KAY_REDUCE_EXACT})
  else $error("%m: header with operator %0d", m_axis_tdata[`KAY_HDR_REDUCE]);

  a_work_reduce :
  assert property (work_valid |-> work_reduce inside {`KAY_REDUCE_SUM, `KAY_REDUCE_MIN,
      `KAY_REDUCE_MAX, `KAY_REDUCE_EXACT})
  else $error("%m: work item with operator %0d", work_reduce);

  a_header_coll :
  assert property (m_axis_tvalid && header_next |-> coll != 2'd3)
  else $error("%m: header with collective 3");

  a_header_opcode :
  assert property (m_axis_tvalid && header_next |-> opcode inside {`KAY_OP_CONTRIB,
      `KAY_OP_RESULT, `KAY_OP_NACK_BUSY, `KAY_OP_NACK_ABORT, `KAY_OP_NACK_DRAIN, `KAY_OP_ACK,
      `KAY_OP_STATUS})
  else $error("%m: header with opcode %0d", opcode);

  // A partial goes out in fp32 with the range flag alone
  a_partial_header :
  assert property (m_axis_tvalid && header_next && opcode == `KAY_OP_CONTRIB |->
      m_axis_tdata[`KAY_HDR_FORMAT] == `KAY_FMT_FP32 && (flags & ~(8'd1 << `KAY_FLAG_RANGE)) == '0)
  else $error("%m: partial header %h", m_axis_tdata[71:0]);

  a_header_only_fields :
  assert property (m_axis_tvalid && header_next && !(opcode inside {`KAY_OP_CONTRIB,
      `KAY_OP_RESULT}) |-> m_axis_tdata[`KAY_HDR_FORMAT] == '0
      && m_axis_tdata[`KAY_HDR_COUNT] == '0 && m_axis_tdata[`KAY_HDR_OUT_FMT] == '0)
  else $error("%m: header-only packet with format, count or output format, header %h",
              m_axis_tdata[79:0]);

  // Results and partials carry the group's output format, which LOAD limits
  a_header_out_fmt :
  assert property (m_axis_tvalid && header_next && opcode inside {`KAY_OP_CONTRIB,
      `KAY_OP_RESULT} |-> m_axis_tdata[`KAY_HDR_OUT_FMT] <= `KAY_FMT_FP16)
  else $error("%m: output format %0d in header %h", m_axis_tdata[`KAY_HDR_OUT_FMT],
              m_axis_tdata[79:0]);

  a_all_chunks :
  assert property (m_axis_tvalid && header_next && flags[`KAY_FLAG_ALL_CHUNKS] |->
      opcode == `KAY_OP_NACK_BUSY && m_axis_tdata[`KAY_HDR_CHUNK] == '0 &&
      m_axis_tdata[`KAY_HDR_COUNT] == '0 && m_axis_tdata[`KAY_HDR_FORMAT] == '0 &&
      flags == 8'd1 << `KAY_FLAG_ALL_CHUNKS)
  else $error("%m: all-chunks flag in header %h", m_axis_tdata[63:0]);

  a_status_flags :
  assert property (m_axis_tvalid && header_next && opcode == `KAY_OP_STATUS |->
      (flags & ~8'h3B) == '0)
  else $error("%m: status packet with flags %02h", flags);

  a_nack_single :
  assert property (m_axis_tvalid && header_next && !(opcode inside {`KAY_OP_CONTRIB,
      `KAY_OP_RESULT}) |-> m_axis_tlast)
  else $error("%m: header-only packet longer than its header");

  a_result_payload :
  assert property (m_axis_tvalid && header_next && opcode inside {`KAY_OP_CONTRIB,
      `KAY_OP_RESULT} |-> !m_axis_tlast)
  else $error("%m: result or partial without payload");

  // Payload length and last-beat keep from the header's count and format
  function automatic int element_bytes(input logic [3:0] format);
    case (format)
      4'(`KAY_FMT_FP32): return 4;
      4'(`KAY_FMT_BF16), 4'(`KAY_FMT_FP16): return 2;
      default: return 1;
    endcase
  endfunction

  int payload_bytes;
  int payload_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      payload_bytes <= 0;
      payload_beats <= 0;
    end else if (beat && header_next) begin
      payload_bytes <= int'(m_axis_tdata[`KAY_HDR_COUNT]) *
          element_bytes(m_axis_tdata[`KAY_HDR_FORMAT]);
      payload_beats <= 0;
    end else if (beat) begin
      payload_beats <= payload_beats + 1;
    end
  end

  a_payload_length :
  assert property (m_axis_tvalid && !header_next && m_axis_tlast |->
      payload_beats * LANES < payload_bytes && (payload_beats + 1) * LANES >= payload_bytes &&
      $countones(m_axis_tkeep) == payload_bytes - payload_beats * LANES)
  else $error("%m: last beat %0d with %0d bytes kept, %0d payload bytes in the header",
              payload_beats, $countones(m_axis_tkeep), payload_bytes);

  a_payload_keep :
  assert property (m_axis_tvalid && !header_next && !m_axis_tlast
      |-> m_axis_tkeep == '1 && !m_axis_tuser)
  else
    $error("%m: payload beat before the last with tkeep %h tuser %0d", m_axis_tkeep, m_axis_tuser);

  a_last_keep :
  assert property (m_axis_tvalid && !header_next && m_axis_tlast
      |-> m_axis_tkeep[0] && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0))
  else $error("%m: last beat tkeep %h is not a run of low bytes", m_axis_tkeep);

  // ==========================================================================
  // Events
  // ==========================================================================

  a_event_one :
  assert property ($onehot0(
      {
        ev_result_sent,
        ev_abort_sent,
        ev_nack_sent,
        ev_partial_sent,
        ev_ack_sent,
        ev_status_sent,
        ev_replay_sent
      }
  ))
  else $error("%m: two packet events in one cycle");

  a_event_ecc :
  assert property (ev_ecc_flagged |-> ev_result_sent || ev_replay_sent)
  else $error("%m: ecc event without a result");

  // A credit comes back with the event of the reply that held it
  a_credit_event :
  assert property (credit_egress |-> ev_nack_sent || ev_ack_sent || ev_abort_sent)
  else $error("%m: NACK credit returned without a reply sent");

endmodule

// ----------------------------------------------------------------------------
// Copy path: queue space, reader and overflow agreement
// ----------------------------------------------------------------------------

module kay_egress_copy_checker #(
    parameter int QUAD_W  = 5,
    parameter int TOKEN_W = 27
) (
    input logic               clk,
    input logic               rst_n,
    input logic [   QUAD_W:0] alloc_ptr_reg,
    input logic [   QUAD_W:0] free_ptr,
    input logic               copy_valid,
    input logic               copy_ready,
    input logic               issue,
    input logic               rd_loaded_reg,
    input logic               write_valid,
    input logic               write_double,
    input logic               converted_overflow,
    input logic [TOKEN_W-1:0] write_token
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int QUADS = 1 << QUAD_W;

  // The saturated bit sits just above the queue word and ways
  wire saturated = write_token[QUAD_W+4];

  a_queue_space :
  assert property (((alloc_ptr_reg - free_ptr) & {(QUAD_W + 1) {1'b1}}) <= QUADS)
  else $error("%m: result queue holds more than %0d quads", QUADS);

  a_issue_loaded :
  assert property (issue |-> rd_loaded_reg)
  else $error("%m: row read without a copy");

  a_copy_ready :
  assert property (copy_ready |-> copy_valid)
  else $error("%m: copy taken with none offered");

  // The compare-only check in the banks and the downcast make the same call
  a_overflow_flag :
  assert property (write_valid && converted_overflow && !write_double |-> saturated)
  else $error("%m: row overflowed the output format, the saturated flag is clear");

endmodule

// ----------------------------------------------------------------------------
// Sender: output queue credits and job order
// ----------------------------------------------------------------------------

module kay_egress_sender_checker (
    input logic clk,
    input logic rst_n,
    input logic stage_valid_reg,
    input logic send_direct,
    input logic out_in_ready,
    input logic job_valid,
    input logic job_ready,
    input logic nack_valid,
    input logic nack_ready,
    input logic send_nack,
    input logic [82:0] header,
    input logic packet_active_reg,
    input logic send_payload,
    input logic beat_ready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_out_room :
  assert property (stage_valid_reg || send_direct |-> out_in_ready)
  else $error("%m: beat dropped on a full output queue");

  a_job_pop :
  assert property (job_ready |-> job_valid)
  else $error("%m: job finished with none at the head");

  a_nack_pop :
  assert property (nack_ready |-> nack_valid && !packet_active_reg)
  else $error("%m: NACK sent inside a packet");

  a_direct_alone :
  assert property (send_direct |-> !stage_valid_reg && !send_payload)
  else $error("%m: header pushed past a beat in the stage");

  a_payload_written :
  assert property (send_payload |-> beat_ready)
  else $error("%m: payload beat read before its row was written");

  a_reply_fields :
  assert property (send_nack |-> header[`KAY_HDR_LINK_GEN] == '0 && !header[`KAY_HDR_HELD])
  else $error("%m: reply with held flag or link generation");

endmodule

bind kay_egress kay_egress_checker #(
    .LANES      (LANES),
    .SLOTS      (SLOTS),
    .MAX_MEMBERS(MAX_MEMBERS),
    .DATA_W     (DATA_W)
) u_egress_checker (
    .partial_header (u_sender.send_header && u_sender.job_fixed_rank),
    .partial_removed(u_sender.skip_job && u_sender.partial_drop),
    .*
);

bind kay_egress_copy kay_egress_copy_checker #(
    .QUAD_W (QUAD_W),
    .TOKEN_W(TOKEN_W)
) u_copy_checker (.*);

bind kay_egress_sender kay_egress_sender_checker u_sender_checker (.*);
