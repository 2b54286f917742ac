// ============================================================================
// kay_egress.v
// Egress port: work intake, result queue, reply queue
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_egress #(
    parameter PORTS       = 8,
    parameter LANES       = 128,
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64,
    parameter PORT_INDEX  = 0,
    parameter RPB         = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter ADDR_W      = (SLOTS * RPB > 1) ? $clog2(SLOTS * RPB) : 1,
    parameter DATA_W      = LANES * 8,
    parameter CODE_W      = LANES * `KAY_ECC_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [    `KAY_PORT_W-1:0] phase,
    // Work items
    input  wire                       work_valid,
    output wire                       work_ready,
    input  wire [    `KAY_SLOT_W-1:0] work_slot,
    input  wire [    `KAY_WORK_W-1:0] work_kind,
    input  wire [   `KAY_GROUP_W-1:0] work_group,
    input  wire [   `KAY_CHUNK_W-1:0] work_chunk,
    input  wire [   `KAY_COUNT_W-1:0] work_count,
    input  wire [     `KAY_FMT_W-1:0] work_out_fmt,
    input  wire [   `KAY_SCALE_W-1:0] work_out_scale,
    input  wire                       work_sat_policy,
    input  wire [                7:0] work_flags,
    input  wire [    MAX_MEMBERS-1:0] work_members,
    input  wire [    MAX_MEMBERS-1:0] work_children,
    input  wire [   `KAY_EPOCH_W-1:0] work_epoch,
    input  wire [  `KAY_REDUCE_W-1:0] work_reduce,
    input  wire [    `KAY_COLL_W-1:0] work_coll,
    input  wire [   `KAY_GROUP_W-1:0] work_uplink_group,
    input  wire [    `KAY_RANK_W-1:0] work_uplink_rank,
    input  wire [`KAY_LINK_GEN_W-1:0] work_link_gen,
    input  wire                       work_held,
    input  wire                       work_partial,
    input  wire [          SLOTS-1:0] partial_void,
    output wire                       copy_taken_valid,
    output wire [    `KAY_SLOT_W-1:0] copy_taken_slot,
    output wire                       copy_taken_ecc,
    // Result crossbar
    output wire                       rq_en,
    output wire [         ADDR_W-1:0] rq_addr,
    input  wire [         CODE_W-1:0] rs_data,
    // Tracker decisions
    input  wire                       dec_valid,
    input  wire [    `KAY_PORT_W-1:0] dec_port,
    input  wire [  `KAY_REASON_W-1:0] dec_outcome,
    input  wire [                3:0] dec_opcode,
    input  wire [   `KAY_EPOCH_W-1:0] dec_epoch,
    input  wire [  `KAY_REDUCE_W-1:0] dec_reduce,
    input  wire [    `KAY_COLL_W-1:0] dec_coll,
    input  wire                       dec_fault,
    input  wire [   `KAY_GROUP_W-1:0] dec_wire_group,
    input  wire [   `KAY_CHUNK_W-1:0] dec_chunk,
    input  wire [    `KAY_RANK_W-1:0] dec_rank,
    input  wire                       dec_credited,
    input  wire                       dec_ack_mirror,
    input  wire [    `KAY_PORT_W-1:0] dec_ack_port,
    input  wire                       dec_ack_moved,
    output wire                       credit_egress,
    // Stream
    output wire [         DATA_W-1:0] m_axis_tdata,
    output wire [          LANES-1:0] m_axis_tkeep,
    output wire                       m_axis_tlast,
    output wire                       m_axis_tuser,
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    // Events
    output wire                       ev_result_sent,
    output wire                       ev_abort_sent,
    output wire                       ev_nack_sent,
    output wire                       ev_ecc_flagged,
    output wire                       ev_partial_sent,
    output wire                       ev_ack_sent,
    output wire                       ev_status_sent,
    output wire                       ev_replay_sent,
    output wire                       status_done,
    output wire                       ecc_corr,
    output wire                       ecc_uncorr
);

  localparam MM = MAX_MEMBERS;
  localparam SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam QUAD_W = 5;
  localparam QUADS = 1 << QUAD_W;
  localparam SEQ_W = 3;
  localparam JOB_DEPTH = 4;
  localparam JOB_PTR_W = 2;
  localparam COPY_DEPTH = 4;
  localparam NACK_DEPTH = 8;
  localparam MIRROR_DEPTH = 2;
  localparam EVENT_W = 3;
  localparam [31:0] PORT_VALUE = PORT_INDEX;
  localparam [`KAY_PORT_W-1:0] THIS_PORT = PORT_VALUE[`KAY_PORT_W-1:0];
  localparam KIND_W = `KAY_WORK_W;
  localparam REDUCE_W = `KAY_REDUCE_W;
  localparam COLL_W = `KAY_COLL_W;
  localparam [KIND_W-1:0] KIND_RESULT = `KAY_WORK_RESULT;
  localparam [KIND_W-1:0] KIND_ABORT = `KAY_WORK_ABORT;
  localparam [KIND_W-1:0] KIND_GROUP_BUSY = `KAY_WORK_GROUP_BUSY;
  localparam [KIND_W-1:0] KIND_PARTIAL = `KAY_WORK_PARTIAL;
  localparam [KIND_W-1:0] KIND_REPLAY = `KAY_WORK_REPLAY;
  localparam [KIND_W-1:0] KIND_STATUS = `KAY_WORK_STATUS;

  // Packet events, carried with the last beat of a packet
  localparam [EVENT_W-1:0] EVENT_RESULT = 3'd1;
  localparam [EVENT_W-1:0] EVENT_ABORT = 3'd2;
  localparam [EVENT_W-1:0] EVENT_NACK = 3'd3;
  localparam [EVENT_W-1:0] EVENT_PARTIAL = 3'd4;
  localparam [EVENT_W-1:0] EVENT_STATUS = 3'd6;
  localparam [EVENT_W-1:0] EVENT_REPLAY = 3'd7;

  // Queue levels for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   $clog2(JOB_DEPTH+1)-1:0] job_level;
  wire    [  $clog2(COPY_DEPTH+1)-1:0] copy_level;
  wire    [  $clog2(NACK_DEPTH+1)-1:0] nack_level;
  wire    [$clog2(MIRROR_DEPTH+1)-1:0] mirror_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Work intake
  // ==========================================================================
  // Rows and elements in the last row come from compares against multiples
  // of LANES, so no divider is needed.

  wire    [         `KAY_ROWS_MAX-1:0] row_hit;
  wire    [       `KAY_ROWS_MAX*8-1:0] row_left;
  reg     [            `KAY_ROW_W-1:0] work_rows_m1;
  reg     [                       7:0] work_last_elems;
  integer                              row;

  genvar r;
  generate
    for (r = 0; r < `KAY_ROWS_MAX; r = r + 1) begin : g_row
      localparam [31:0] START_VALUE = r * LANES;
      localparam [31:0] END_VALUE = (r + 1) * LANES;
      localparam [12:0] ROW_START = START_VALUE[12:0];
      localparam [12:0] ROW_END = END_VALUE[12:0];
      wire [12:0] count_wide = {1'b0, work_count};

      assign row_hit[r] = ((r == 0) || (count_wide > ROW_START))
          && ((r == `KAY_ROWS_MAX - 1) || (count_wide <= ROW_END));

      // At most LANES elements are left in the last row, so eight bits do
      assign row_left[r*8+:8] = work_count[7:0] - ROW_START[7:0];
    end
  endgenerate

  always @(*) begin
    work_rows_m1    = {`KAY_ROW_W{1'b0}};
    work_last_elems = 8'd0;
    for (row = 0; row < `KAY_ROWS_MAX; row = row + 1) begin
      if (row_hit[row]) begin
        work_rows_m1    = work_rows_m1 | row[`KAY_ROW_W-1:0];
        work_last_elems = work_last_elems | row_left[row*8+:8];
      end
    end
  end


  // ==========================================================================
  // Jobs and copies
  // ==========================================================================
  // A result for a port with both members and children takes two intake
  // cycles: the members' job and copy in the output format first, then the
  // children's in fp32 without scale. The item is taken with the second. An
  // abort with the held flag is split the same way, without copies, so that
  // only the children's NACKs carry the flag.

  wire job_in_ready;
  wire copy_in_ready;
  reg abort_wait_reg;
  reg split_reg;

  // partial_void of the item's slot is looked up into a register, so a
  // partial is taken only from its second cycle on, when the bit is its own.
  // A partial whose slot is voided is dropped without a job or a copy and
  // is reported as an abort is.
  reg item_seen_reg;
  reg item_void_reg;
  reg item_void_next;
  integer slot;

  always @(*) begin
    item_void_next = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (work_slot[SLOT_IDX_W-1:0] == slot[SLOT_IDX_W-1:0]) begin
        item_void_next = partial_void[slot];
      end
    end
  end

  always @(posedge clk) begin
    item_void_reg <= item_void_next;
  end

  wire item_hold = work_partial && !item_seen_reg;
  wire drop = work_partial && item_void_reg;

  wire has_members = |work_members;
  wire has_children = |work_children;
  wire kind_result = (work_kind == KIND_RESULT);
  wire kind_abort = (work_kind == KIND_ABORT);
  wire kind_busy = (work_kind == KIND_GROUP_BUSY);
  wire kind_partial = (work_kind == KIND_PARTIAL);
  wire kind_replay = (work_kind == KIND_REPLAY);
  wire kind_status = (work_kind == KIND_STATUS);
  wire split_abort = kind_abort && work_held && has_members && has_children;
  wire both = (kind_result && has_members && has_children) || split_abort;
  wire to_children = (kind_result && (split_reg || !has_members)) || kind_replay;
  wire unscaled = to_children || kind_partial;
  wire has_copy = kind_result || kind_partial || kind_replay;
  // The queues take their input without rst_n, which arrives late and would
  // otherwise reach the write enable of every stored bit. Their control
  // state is reset, so an entry written in reset is never read.
  wire intake_open = job_in_ready && copy_in_ready && !abort_wait_reg && !item_hold;
  wire intake_room = rst_n && intake_open;
  wire push = work_valid && intake_room;
  wire queue_push = work_valid && intake_open && !drop;
  wire take = push && (!both || split_reg);

  assign work_ready = intake_room && (!both || split_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      split_reg     <= 1'b0;
      item_seen_reg <= 1'b0;
    end else begin
      if (push) begin
        split_reg <= both && !split_reg;
      end
      item_seen_reg <= work_valid && !work_ready;
    end
  end

  // Header fields of the job
  reg [        3:0] push_opcode;
  reg [EVENT_W-1:0] push_event;
  reg [        7:0] push_flags;
  reg [     MM-1:0] push_ranks;
  reg               push_held;

  always @(*) begin
    push_opcode = `KAY_OP_RESULT;
    push_event  = EVENT_RESULT;
    push_flags  = 8'd0;
    push_ranks  = work_members;
    push_held   = 1'b0;
    if (kind_result || kind_replay) begin
      push_event = kind_replay ? EVENT_REPLAY : EVENT_RESULT;
      push_flags[`KAY_FLAG_ECC_ERROR] = work_flags[`KAY_FLAG_ECC_ERROR];
      push_flags[`KAY_FLAG_SATURATED] = !to_children && work_flags[`KAY_FLAG_SATURATED];
      push_flags[`KAY_FLAG_RANGE] = work_flags[`KAY_FLAG_RANGE];
      push_ranks = to_children ? work_children : work_members;
    end
    if (kind_abort) begin
      push_opcode = `KAY_OP_NACK_ABORT;
      push_event  = EVENT_ABORT;
      push_ranks  = work_members | work_children;
      if (split_abort) begin
        push_ranks = split_reg ? work_children : work_members;
      end
      push_held = work_held && (split_reg || !has_members);
    end
    if (kind_busy) begin
      push_opcode                      = `KAY_OP_NACK_BUSY;
      push_event                       = EVENT_NACK;
      push_flags[`KAY_FLAG_ALL_CHUNKS] = 1'b1;
    end
    if (kind_partial) begin
      push_opcode                 = `KAY_OP_CONTRIB;
      push_event                  = EVENT_PARTIAL;
      push_flags[`KAY_FLAG_RANGE] = work_flags[`KAY_FLAG_RANGE];
      push_ranks                  = {{(MM - 1) {1'b0}}, 1'b1};
    end
    if (kind_status) begin
      push_opcode = `KAY_OP_STATUS;
      push_event  = EVENT_STATUS;
      push_flags  = work_flags;
    end
  end

  wire [`KAY_FMT_W-1:0] push_fmt = unscaled ? `KAY_FMT_FP32 : work_out_fmt;
  wire [`KAY_GROUP_W-1:0] push_group = kind_partial ? work_uplink_group : work_group;
  wire [`KAY_CHUNK_W-1:0] push_chunk = (kind_busy || kind_status) ? {`KAY_CHUNK_W{1'b0}} :
      work_chunk;
  wire [`KAY_LINK_GEN_W-1:0] push_link_gen = kind_partial ? work_link_gen : {`KAY_LINK_GEN_W{1'b0}};

  // Job queue for the sender
  localparam JOB_W = 1 + 1 + 4 + 2 * `KAY_FMT_W + `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_COUNT_W + 8
      + EVENT_W + 1 + `KAY_RANK_W + `KAY_EPOCH_W + `KAY_REDUCE_W + COLL_W + 1 + `KAY_LINK_GEN_W + MM
      + `KAY_ROW_W + 8;

  wire                       job_valid;
  wire                       job_ready;
  wire                       job_copy;
  wire                       job_child;
  wire [                3:0] job_opcode;
  wire [     `KAY_FMT_W-1:0] job_fmt;
  wire [     `KAY_FMT_W-1:0] job_out_fmt;
  wire [   `KAY_GROUP_W-1:0] job_group;
  wire [   `KAY_CHUNK_W-1:0] job_chunk;
  wire [   `KAY_COUNT_W-1:0] job_count;
  wire [                7:0] job_flags;
  wire [        EVENT_W-1:0] job_event;
  wire                       job_fixed_rank;
  wire [    `KAY_RANK_W-1:0] job_rank;
  wire [   `KAY_EPOCH_W-1:0] job_epoch;
  wire [  `KAY_REDUCE_W-1:0] job_reduce;
  wire [    `KAY_COLL_W-1:0] job_coll;
  wire                       job_held;
  wire [`KAY_LINK_GEN_W-1:0] job_link_gen;
  wire [             MM-1:0] job_members;
  wire [     `KAY_ROW_W-1:0] job_rows_m1;
  wire [                7:0] job_last_elems;

  kay_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_push),
      .in_ready(job_in_ready),
      .in_data({
        has_copy,
        to_children,
        push_opcode,
        push_fmt,
        work_out_fmt,
        push_group,
        push_chunk,
        work_count,
        push_flags,
        push_event,
        kind_partial,
        work_uplink_rank,
        work_epoch,
        work_reduce,
        work_coll,
        push_held,
        push_link_gen,
        push_ranks,
        work_rows_m1,
        work_last_elems
      }),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data({
        job_copy,
        job_child,
        job_opcode,
        job_fmt,
        job_out_fmt,
        job_group,
        job_chunk,
        job_count,
        job_flags,
        job_event,
        job_fixed_rank,
        job_rank,
        job_epoch,
        job_reduce,
        job_coll,
        job_held,
        job_link_gen,
        job_members,
        job_rows_m1,
        job_last_elems
      }),
      .count(job_level)
  );

  // ==========================================================================
  // Voided partial jobs
  // ==========================================================================
  // Each job queue entry keeps its slot and a sticky partial_void bit, set
  // from a register lookup in every cycle after the job's push, and the
  // sender removes a partial whose bit is set. The bit is kept because a
  // slot whose copies are all taken can be freed and allocated again, which
  // clears partial_void, while a voided partial with its copy complete still
  // waits at a held port. The bit lags the push by one cycle, which is
  // harmless because a partial waits for its whole copy.

  reg     [`KAY_SLOT_W-1:0] job_slot_reg  [0:JOB_DEPTH-1];
  reg     [  JOB_DEPTH-1:0] job_void_reg;
  reg     [  JOB_PTR_W-1:0] job_write_reg;
  reg     [  JOB_PTR_W-1:0] job_read_reg;
  reg     [  JOB_DEPTH-1:0] job_void_next;
  integer                   entry;

  always @(*) begin
    for (entry = 0; entry < JOB_DEPTH; entry = entry + 1) begin
      job_void_next[entry] = job_void_reg[entry];
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (job_slot_reg[entry][SLOT_IDX_W-1:0] == slot[SLOT_IDX_W-1:0]) begin
          job_void_next[entry] = job_void_next[entry] | partial_void[slot];
        end
      end
      if (queue_push && (job_write_reg == entry[JOB_PTR_W-1:0])) begin
        job_void_next[entry] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_write_reg <= {JOB_PTR_W{1'b0}};
      job_read_reg  <= {JOB_PTR_W{1'b0}};
    end else begin
      if (queue_push) begin
        job_write_reg <= job_write_reg + 1'b1;
      end
      if (job_ready) begin
        job_read_reg <= job_read_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    job_void_reg <= job_void_next;
    for (entry = 0; entry < JOB_DEPTH; entry = entry + 1) begin
      if (queue_push && (job_write_reg == entry[JOB_PTR_W-1:0])) begin
        job_slot_reg[entry] <= work_slot;
      end
    end
  end

  wire job_void = job_void_reg[job_read_reg];

  // Copy queue for the row reader. Only the last copy of an item reports.
  // A partial's copy carries its job entry, so that the report can read the
  // job's void bit when the copy completes.
  localparam COPY_TAG_W = 1 + JOB_PTR_W;
  localparam COPY_W = 1 + `KAY_SLOT_W + COPY_TAG_W + `KAY_ROW_W + `KAY_FMT_W + `KAY_SCALE_W + 1 + 1;

  wire                    copy_valid;
  wire                    copy_ready;
  wire                    copy_report;
  wire [ `KAY_SLOT_W-1:0] copy_slot;
  wire [  `KAY_ROW_W-1:0] copy_rows_m1;
  wire [  `KAY_FMT_W-1:0] copy_out_fmt;
  wire [`KAY_SCALE_W-1:0] copy_out_scale;
  wire                    copy_sat_policy;
  wire                    copy_saturated;
  wire [  COPY_TAG_W-1:0] copy_tag;

  kay_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(COPY_DEPTH)
  ) u_copies (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_push && has_copy),
      .in_ready(copy_in_ready),
      .in_data({
        !(both && !split_reg),
        work_slot,
        kind_partial,
        job_write_reg,
        work_rows_m1,
        push_fmt,
        unscaled ? {`KAY_SCALE_W{1'b0}} : work_out_scale,
        !unscaled && work_sat_policy,
        !unscaled && work_flags[`KAY_FLAG_SATURATED]
      }),
      .out_valid(copy_valid),
      .out_ready(copy_ready),
      .out_data({
        copy_report,
        copy_slot,
        copy_tag,
        copy_rows_m1,
        copy_out_fmt,
        copy_out_scale,
        copy_sat_policy,
        copy_saturated
      }),
      .count(copy_level)
  );

  // ==========================================================================
  // Copy path
  // ==========================================================================

  wire [            3:0] qw_en;
  wire [     QUAD_W-1:0] qw_word;
  wire [   4*DATA_W-1:0] qw_data;
  wire [      SEQ_W-1:0] write_seq;
  wire [   `KAY_ROW_W:0] rows_written;
  wire                   ecc_running;
  wire [ (1<<SEQ_W)-1:0] ecc_done;
  wire [       QUAD_W:0] free_ptr;
  wire                   done_valid;
  wire                   done_report;
  wire                   done_ecc;
  wire [`KAY_SLOT_W-1:0] done_slot;
  wire [ COPY_TAG_W-1:0] done_tag;

  kay_egress_copy #(
      .PORTS     (PORTS),
      .LANES     (LANES),
      .SLOTS     (SLOTS),
      .PORT_INDEX(PORT_INDEX),
      .RPB       (RPB),
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W),
      .CODE_W    (CODE_W),
      .QUAD_W    (QUAD_W),
      .SEQ_W     (SEQ_W),
      .TAG_W     (COPY_TAG_W)
  ) u_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy_report    (copy_report),
      .copy_slot      (copy_slot),
      .copy_rows_m1   (copy_rows_m1),
      .copy_out_fmt   (copy_out_fmt),
      .copy_out_scale (copy_out_scale),
      .copy_sat_policy(copy_sat_policy),
      .copy_saturated (copy_saturated),
      .copy_tag       (copy_tag),
      .free_ptr       (free_ptr),
      .rq_en          (rq_en),
      .rq_addr        (rq_addr),
      .rs_data        (rs_data),
      .qw_en          (qw_en),
      .qw_word        (qw_word),
      .qw_data        (qw_data),
      .write_seq      (write_seq),
      .rows_written   (rows_written),
      .ecc_running    (ecc_running),
      .ecc_done       (ecc_done),
      .done_valid     (done_valid),
      .done_report    (done_report),
      .done_ecc       (done_ecc),
      .done_slot      (done_slot),
      .done_tag       (done_tag),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr)
  );

  // ==========================================================================
  // Copy reports
  // ==========================================================================
  // An abort or a dropped partial is reported as it is taken, without an
  // error. When a copy completes in the same cycle, that report waits one
  // cycle and the intake stops meanwhile. Group items belong to no slot and
  // are not reported. The error of the first copy of a split result is kept
  // for the report of the second.
  //
  // A partial whose job has its void bit set when the copy completes is
  // reported without the error, so that the error of a copy that is never
  // sent stays out of the slot's report. The statistics still count it.

  reg                    taken_valid_reg;
  reg  [`KAY_SLOT_W-1:0] taken_slot_reg;
  reg                    taken_ecc_reg;
  reg  [`KAY_SLOT_W-1:0] abort_slot_reg;
  reg                    split_ecc_reg;

  wire                   abort_take = take && (kind_abort || drop);
  wire                   report_done = done_valid && done_report;
  wire                   done_void = done_tag[JOB_PTR_W] && job_void_reg[done_tag[JOB_PTR_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_valid_reg <= 1'b0;
      abort_wait_reg  <= 1'b0;
      split_ecc_reg   <= 1'b0;
    end else begin
      taken_valid_reg <= report_done || abort_wait_reg || abort_take;
      abort_wait_reg  <= report_done && (abort_take || abort_wait_reg);
      if (done_valid) begin
        split_ecc_reg <= !done_report && done_ecc;
      end
    end
  end

  always @(posedge clk) begin
    taken_ecc_reg <= report_done && (done_ecc || split_ecc_reg) && !done_void;
    if (report_done) begin
      taken_slot_reg <= done_slot;
    end else if (abort_wait_reg) begin
      taken_slot_reg <= abort_slot_reg;
    end else begin
      taken_slot_reg <= work_slot;
    end
    if (abort_take) begin
      abort_slot_reg <= work_slot;
    end
  end

  assign copy_taken_valid = taken_valid_reg;
  assign copy_taken_slot  = taken_slot_reg;
  assign copy_taken_ecc   = taken_ecc_reg;

  // ==========================================================================
  // Result queue
  // ==========================================================================
  // Beat k of a copy is in way k mod 4 at word base + k div 4, so an fp32 row
  // is written in one cycle.

  wire [         3:0] qr_en;
  wire [  QUAD_W-1:0] qr_word;
  wire [4*DATA_W-1:0] qr_data;

  genvar way;
  generate
    for (way = 0; way < 4; way = way + 1) begin : g_way
      kay_ram_1r1w #(
          .DEPTH(QUADS),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (qw_en[way]),
          .wr_addr(qw_word),
          .wr_data(qw_data[way*DATA_W+:DATA_W]),
          .rd_en  (qr_en[way]),
          .rd_addr(qr_word),
          .rd_data(qr_data[way*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Reply queue
  // ==========================================================================
  // Credited busy and draining refusals, fault decisions and acknowledgements
  // wait here. The other refusals and faults come back as group busy work
  // items.

  localparam NACK_W = 4 + `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_RANK_W + `KAY_EPOCH_W + REDUCE_W
      + COLL_W;

  wire nack_push = dec_valid && dec_credited && (dec_port == THIS_PORT) &&
  `KAY_DEC_REPLIES(dec_outcome, dec_opcode, dec_fault)
  && !dec_ack_moved;
  wire [3:0] push_reply = dec_fault ? `KAY_OP_NACK_ABORT :
      (dec_outcome == `KAY_RSN_BUSY) ? `KAY_OP_NACK_BUSY :
      (dec_outcome == `KAY_RSN_DRAINING) ? `KAY_OP_NACK_DRAIN : `KAY_OP_ACK;
  wire nack_valid;
  wire nack_ready;
  wire [3:0] nack_opcode;
  wire [`KAY_GROUP_W-1:0] nack_group;
  wire [`KAY_CHUNK_W-1:0] nack_chunk;
  wire [`KAY_RANK_W-1:0] nack_rank;
  wire [`KAY_EPOCH_W-1:0] nack_epoch;
  wire [`KAY_REDUCE_W-1:0] nack_reduce;
  wire [COLL_W-1:0] nack_coll;

  wire [NACK_W-1:0] nack_in = {
    push_reply, dec_wire_group, dec_chunk, dec_rank, dec_epoch, dec_reduce, dec_coll
  };
  wire [NACK_W-1:0] nack_out;

  assign {nack_opcode, nack_group, nack_chunk, nack_rank, nack_epoch, nack_reduce, nack_coll} =
      nack_out;

  // Never full, because the ingress holds one credit per entry
  /* verilator lint_off UNUSEDSIGNAL */
  wire nack_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  kay_fifo #(
      .WIDTH(NACK_W),
      .DEPTH(NACK_DEPTH)
  ) u_nacks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nack_push),
      .in_ready (nack_in_ready),
      .in_data  (nack_in),
      .out_valid(nack_valid),
      .out_ready(nack_ready),
      .out_data (nack_out),
      .count    (nack_level)
  );

  // ==========================================================================
  // Acknowledgement copies
  // ==========================================================================
  // A child with a second parent port acknowledges a result that came on the
  // other uplink, and acknowledges again on both, through a copy queued on
  // the port that the decision names. A copy holds no credit, and one that
  // finds the queue full is dropped, since the parent's acknowledgement
  // timer sends the result again.

  localparam MIRROR_W = `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_RANK_W + `KAY_EPOCH_W + REDUCE_W
      + COLL_W;

  wire mirror_push = dec_valid && dec_ack_mirror && (dec_ack_port == THIS_PORT);
  // Read by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire mirror_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mirror_valid;
  wire mirror_ready;
  wire [MIRROR_W-1:0] mirror_out;
  wire [`KAY_GROUP_W-1:0] mirror_group;
  wire [`KAY_CHUNK_W-1:0] mirror_chunk;
  wire [`KAY_RANK_W-1:0] mirror_rank;
  wire [`KAY_EPOCH_W-1:0] mirror_epoch;
  wire [`KAY_REDUCE_W-1:0] mirror_reduce;
  wire [COLL_W-1:0] mirror_coll;

  kay_fifo #(
      .WIDTH(MIRROR_W),
      .DEPTH(MIRROR_DEPTH)
  ) u_mirror (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mirror_push),
      .in_ready (mirror_in_ready),
      .in_data  ({dec_wire_group, dec_chunk, dec_rank, dec_epoch, dec_reduce, dec_coll}),
      .out_valid(mirror_valid),
      .out_ready(mirror_ready),
      .out_data (mirror_out),
      .count    (mirror_level)
  );

  assign {mirror_group, mirror_chunk, mirror_rank, mirror_epoch, mirror_reduce, mirror_coll} =
      mirror_out;

  // Replies go first, as they hold the ingress credits
  wire reply_valid = nack_valid || mirror_valid;
  wire reply_ready;

  assign nack_ready   = reply_ready && nack_valid;
  assign mirror_ready = reply_ready && !nack_valid;

  wire [3:0] reply_opcode = nack_valid ? nack_opcode : `KAY_OP_ACK;
  wire [`KAY_GROUP_W-1:0] reply_group = nack_valid ? nack_group : mirror_group;
  wire [`KAY_CHUNK_W-1:0] reply_chunk = nack_valid ? nack_chunk : mirror_chunk;
  wire [`KAY_RANK_W-1:0] reply_rank = nack_valid ? nack_rank : mirror_rank;
  wire [`KAY_EPOCH_W-1:0] reply_epoch = nack_valid ? nack_epoch : mirror_epoch;
  wire [`KAY_REDUCE_W-1:0] reply_reduce = nack_valid ? nack_reduce : mirror_reduce;
  wire [COLL_W-1:0] reply_coll = nack_valid ? nack_coll : mirror_coll;

  // ==========================================================================
  // Sender
  // ==========================================================================

  kay_egress_sender #(
      .LANES      (LANES),
      .MAX_MEMBERS(MAX_MEMBERS),
      .DATA_W     (DATA_W),
      .QUAD_W     (QUAD_W),
      .SEQ_W      (SEQ_W)
  ) u_sender (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_copy       (job_copy),
      .job_child      (job_child),
      .job_opcode     (job_opcode),
      .job_fmt        (job_fmt),
      .job_out_fmt    (job_out_fmt),
      .job_group      (job_group),
      .job_chunk      (job_chunk),
      .job_count      (job_count),
      .job_flags      (job_flags),
      .job_event      (job_event),
      .job_fixed_rank (job_fixed_rank),
      .job_void       (job_void),
      .job_rank       (job_rank),
      .job_epoch      (job_epoch),
      .job_reduce     (job_reduce),
      .job_coll       (job_coll),
      .job_held       (job_held),
      .job_link_gen   (job_link_gen),
      .job_members    (job_members),
      .job_rows_m1    (job_rows_m1),
      .job_last_elems (job_last_elems),
      .nack_valid     (reply_valid),
      .nack_ready     (reply_ready),
      .nack_credit    (nack_valid),
      .nack_opcode    (reply_opcode),
      .nack_group     (reply_group),
      .nack_chunk     (reply_chunk),
      .nack_rank      (reply_rank),
      .nack_epoch     (reply_epoch),
      .nack_reduce    (reply_reduce),
      .nack_coll      (reply_coll),
      .write_seq      (write_seq),
      .rows_written   (rows_written),
      .ecc_running    (ecc_running),
      .ecc_done       (ecc_done),
      .free_ptr       (free_ptr),
      .qr_en          (qr_en),
      .qr_word        (qr_word),
      .qr_data        (qr_data),
      .credit_egress  (credit_egress),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .ev_result_sent (ev_result_sent),
      .ev_abort_sent  (ev_abort_sent),
      .ev_nack_sent   (ev_nack_sent),
      .ev_ecc_flagged (ev_ecc_flagged),
      .ev_partial_sent(ev_partial_sent),
      .ev_ack_sent    (ev_ack_sent),
      .ev_status_sent (ev_status_sent),
      .ev_replay_sent (ev_replay_sent),
      .status_done    (status_done)
  );

endmodule

`default_nettype wire
