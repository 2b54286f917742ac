// ============================================================================
// kay_egress.v
// Egress port: work intake, result queue, NACK queue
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
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `KAY_PORT_W-1:0] phase,
    // Work items
    input  wire                     work_valid,
    output wire                     work_ready,
    input  wire [  `KAY_SLOT_W-1:0] work_slot,
    input  wire [  `KAY_WORK_W-1:0] work_kind,
    input  wire [ `KAY_GROUP_W-1:0] work_group,
    input  wire [ `KAY_CHUNK_W-1:0] work_chunk,
    input  wire [ `KAY_COUNT_W-1:0] work_count,
    input  wire [              1:0] work_out_fmt,
    input  wire [ `KAY_SCALE_W-1:0] work_out_scale,
    input  wire                     work_sat_policy,
    // Only the saturated bit is taken; the ecc bit is made here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              7:0] work_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  MAX_MEMBERS-1:0] work_members,
    // Child engines belong to tree mode, which is not built.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  MAX_MEMBERS-1:0] work_children,
    input  wire [ `KAY_EPOCH_W-1:0] work_epoch,
    input  wire [ `KAY_GROUP_W-1:0] work_uplink_group,
    input  wire [  `KAY_RANK_W-1:0] work_uplink_rank,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     copy_taken_valid,
    output wire [  `KAY_SLOT_W-1:0] copy_taken_slot,
    output wire                     copy_taken_ecc,
    // Result crossbar
    output wire                     rq_en,
    output wire [       ADDR_W-1:0] rq_addr,
    input  wire [       CODE_W-1:0] rs_data,
    // Tracker decisions
    input  wire                     dec_valid,
    input  wire [  `KAY_PORT_W-1:0] dec_port,
    input  wire [`KAY_REASON_W-1:0] dec_outcome,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              3:0] dec_opcode,
    input  wire [ `KAY_EPOCH_W-1:0] dec_epoch,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `KAY_GROUP_W-1:0] dec_wire_group,
    input  wire [ `KAY_CHUNK_W-1:0] dec_chunk,
    input  wire [  `KAY_RANK_W-1:0] dec_rank,
    input  wire                     dec_credited,
    output wire                     credit_egress,
    // Stream
    output wire [       DATA_W-1:0] m_axis_tdata,
    output wire [        LANES-1:0] m_axis_tkeep,
    output wire                     m_axis_tlast,
    output wire                     m_axis_tuser,
    output wire                     m_axis_tvalid,
    input  wire                     m_axis_tready,
    // Events
    output wire                     ev_result_sent,
    output wire                     ev_abort_sent,
    output wire                     ev_nack_sent,
    output wire                     ev_ecc_flagged,
    output wire                     ev_partial_sent,
    output wire                     ev_ack_sent,
    output wire                     ev_status_sent,
    output wire                     ev_replay_sent,
    output wire                     ecc_corr,
    output wire                     ecc_uncorr
);

  localparam MM = MAX_MEMBERS;
  localparam QUAD_W = 5;
  localparam QUADS = 1 << QUAD_W;
  localparam SEQ_W = 3;
  localparam JOB_DEPTH = 4;
  localparam COPY_DEPTH = 4;
  localparam NACK_DEPTH = 8;
  localparam [31:0] PORT_VALUE = PORT_INDEX;
  localparam [`KAY_PORT_W-1:0] THIS_PORT = PORT_VALUE[`KAY_PORT_W-1:0];
  localparam KIND_W = `KAY_WORK_W;
  localparam [KIND_W-1:0] KIND_RESULT = `KAY_WORK_RESULT;
  localparam [KIND_W-1:0] KIND_ABORT = `KAY_WORK_ABORT;

  // Queue levels for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ $clog2(JOB_DEPTH+1)-1:0] job_level;
  wire    [$clog2(COPY_DEPTH+1)-1:0] copy_level;
  wire    [$clog2(NACK_DEPTH+1)-1:0] nack_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Work intake
  // ==========================================================================
  // Rows and elements in the last row come from compares against multiples
  // of LANES, so no divider is needed.

  wire    [       `KAY_ROWS_MAX-1:0] row_hit;
  wire    [     `KAY_ROWS_MAX*8-1:0] row_left;
  reg     [          `KAY_ROW_W-1:0] work_rows_m1;
  reg     [                     7:0] work_last_elems;
  integer                            row;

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

  wire job_in_ready;
  wire copy_in_ready;
  reg  abort_wait_reg;
  wire work_result = (work_kind == KIND_RESULT);
  wire work_abort = (work_kind == KIND_ABORT);
  wire take = work_valid && work_ready;

  assign work_ready = job_in_ready && copy_in_ready && !abort_wait_reg;

  // Job queue for the sender
  localparam JOB_W = KIND_W + `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_COUNT_W + 2 + 1 + MM
      + `KAY_ROW_W + 8;

  wire                    job_valid;
  wire                    job_ready;
  wire [      KIND_W-1:0] job_kind;
  wire [`KAY_GROUP_W-1:0] job_group;
  wire [`KAY_CHUNK_W-1:0] job_chunk;
  wire [`KAY_COUNT_W-1:0] job_count;
  wire [             1:0] job_out_fmt;
  wire                    job_saturated;
  wire [          MM-1:0] job_members;
  wire [  `KAY_ROW_W-1:0] job_rows_m1;
  wire [             7:0] job_last_elems;

  kay_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(job_in_ready),
      .in_data({
        work_kind,
        work_group,
        work_chunk,
        work_count,
        work_out_fmt,
        work_flags[`KAY_FLAG_SATURATED],
        work_members,
        work_rows_m1,
        work_last_elems
      }),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data({
        job_kind,
        job_group,
        job_chunk,
        job_count,
        job_out_fmt,
        job_saturated,
        job_members,
        job_rows_m1,
        job_last_elems
      }),
      .count(job_level)
  );

  // Copy queue for the row reader, results only
  localparam COPY_W = `KAY_SLOT_W + `KAY_ROW_W + 2 + `KAY_SCALE_W + 1 + 1;

  wire                    copy_valid;
  wire                    copy_ready;
  wire [ `KAY_SLOT_W-1:0] copy_slot;
  wire [  `KAY_ROW_W-1:0] copy_rows_m1;
  wire [             1:0] copy_out_fmt;
  wire [`KAY_SCALE_W-1:0] copy_out_scale;
  wire                    copy_sat_policy;
  wire                    copy_saturated;

  kay_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(COPY_DEPTH)
  ) u_copies (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take && work_result),
      .in_ready(copy_in_ready),
      .in_data({
        work_slot,
        work_rows_m1,
        work_out_fmt,
        work_out_scale,
        work_sat_policy,
        work_flags[`KAY_FLAG_SATURATED]
      }),
      .out_valid(copy_valid),
      .out_ready(copy_ready),
      .out_data({
        copy_slot, copy_rows_m1, copy_out_fmt, copy_out_scale, copy_sat_policy, copy_saturated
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
  wire [`KAY_SLOT_W-1:0] done_slot;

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
      .SEQ_W     (SEQ_W)
  ) u_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy_slot      (copy_slot),
      .copy_rows_m1   (copy_rows_m1),
      .copy_out_fmt   (copy_out_fmt),
      .copy_out_scale (copy_out_scale),
      .copy_sat_policy(copy_sat_policy),
      .copy_saturated (copy_saturated),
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
      .done_slot      (done_slot),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr)
  );

  // ==========================================================================
  // Copy reports
  // ==========================================================================
  // An abort is reported as it is taken. When a copy completes in the same
  // cycle, the abort waits one cycle and the intake stops meanwhile. A group
  // busy item belongs to no slot and is not reported.

  reg                    taken_valid_reg;
  reg  [`KAY_SLOT_W-1:0] taken_slot_reg;
  reg  [`KAY_SLOT_W-1:0] abort_slot_reg;

  wire                   abort_take = take && work_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_valid_reg <= 1'b0;
      abort_wait_reg  <= 1'b0;
    end else begin
      taken_valid_reg <= done_valid || abort_wait_reg || abort_take;
      abort_wait_reg  <= done_valid && (abort_take || abort_wait_reg);
    end
  end

  always @(posedge clk) begin
    if (done_valid) begin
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
  assign copy_taken_ecc   = 1'b0;
  assign ev_partial_sent  = 1'b0;
  assign ev_ack_sent      = 1'b0;
  assign ev_status_sent   = 1'b0;
  assign ev_replay_sent   = 1'b0;
  assign copy_taken_slot  = taken_slot_reg;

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
  // Busy and draining NACKs
  // ==========================================================================

  localparam NACK_W = 1 + `KAY_GROUP_W + `KAY_CHUNK_W + `KAY_RANK_W;

  // Only refusals that hold a credit wait here. The others come back as
  // group busy work items.
  wire                    nack_push = dec_valid && dec_credited && (dec_port == THIS_PORT)
      && ((dec_outcome == `KAY_RSN_BUSY) || (dec_outcome == `KAY_RSN_DRAINING));
  wire nack_valid;
  wire nack_ready;
  wire nack_drain;
  wire [`KAY_GROUP_W-1:0] nack_group;
  wire [`KAY_CHUNK_W-1:0] nack_chunk;
  wire [`KAY_RANK_W-1:0] nack_rank;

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
      .in_data  ({dec_outcome == `KAY_RSN_DRAINING, dec_wire_group, dec_chunk, dec_rank}),
      .out_valid(nack_valid),
      .out_ready(nack_ready),
      .out_data ({nack_drain, nack_group, nack_chunk, nack_rank}),
      .count    (nack_level)
  );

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
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_kind      (job_kind),
      .job_group     (job_group),
      .job_chunk     (job_chunk),
      .job_count     (job_count),
      .job_out_fmt   (job_out_fmt),
      .job_saturated (job_saturated),
      .job_members   (job_members),
      .job_rows_m1   (job_rows_m1),
      .job_last_elems(job_last_elems),
      .nack_valid    (nack_valid),
      .nack_ready    (nack_ready),
      .nack_drain    (nack_drain),
      .nack_group    (nack_group),
      .nack_chunk    (nack_chunk),
      .nack_rank     (nack_rank),
      .write_seq     (write_seq),
      .rows_written  (rows_written),
      .ecc_running   (ecc_running),
      .ecc_done      (ecc_done),
      .free_ptr      (free_ptr),
      .qr_en         (qr_en),
      .qr_word       (qr_word),
      .qr_data       (qr_data),
      .credit_egress (credit_egress),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .ev_result_sent(ev_result_sent),
      .ev_abort_sent (ev_abort_sent),
      .ev_nack_sent  (ev_nack_sent),
      .ev_ecc_flagged(ev_ecc_flagged)
  );

endmodule

`default_nettype wire
