// ============================================================================
// kay_egress_sender.v
// Per-member packets, NACK merge and the output stream
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_egress_sender #(
    parameter LANES       = 128,
    parameter MAX_MEMBERS = 64,
    parameter DATA_W      = LANES * 8,
    parameter QUAD_W      = 5,
    parameter SEQ_W       = 3
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Jobs in work order
    input  wire                       job_valid,
    output wire                       job_ready,
    input  wire                       job_copy,
    input  wire                       job_child,
    input  wire [                3:0] job_opcode,
    input  wire [     `KAY_FMT_W-1:0] job_fmt,
    input  wire [     `KAY_FMT_W-1:0] job_out_fmt,
    input  wire [   `KAY_GROUP_W-1:0] job_group,
    input  wire [   `KAY_CHUNK_W-1:0] job_chunk,
    input  wire [   `KAY_COUNT_W-1:0] job_count,
    input  wire [                7:0] job_flags,
    input  wire [                2:0] job_event,
    input  wire                       job_fixed_rank,
    input  wire                       job_void,
    input  wire [    `KAY_RANK_W-1:0] job_rank,
    input  wire [   `KAY_EPOCH_W-1:0] job_epoch,
    input  wire [  `KAY_REDUCE_W-1:0] job_reduce,
    input  wire [    `KAY_COLL_W-1:0] job_coll,
    input  wire                       job_held,
    input  wire [`KAY_LINK_GEN_W-1:0] job_link_gen,
    input  wire [    MAX_MEMBERS-1:0] job_members,
    input  wire [     `KAY_ROW_W-1:0] job_rows_m1,
    input  wire [                7:0] job_last_elems,
    // Busy, draining and abort NACKs and acknowledgements
    input  wire                       nack_valid,
    output wire                       nack_ready,
    input  wire                       nack_credit,
    input  wire [                3:0] nack_opcode,
    input  wire [   `KAY_GROUP_W-1:0] nack_group,
    input  wire [   `KAY_CHUNK_W-1:0] nack_chunk,
    input  wire [    `KAY_RANK_W-1:0] nack_rank,
    input  wire [   `KAY_EPOCH_W-1:0] nack_epoch,
    input  wire [  `KAY_REDUCE_W-1:0] nack_reduce,
    input  wire [    `KAY_COLL_W-1:0] nack_coll,
    // Copy progress
    input  wire [          SEQ_W-1:0] write_seq,
    input  wire [       `KAY_ROW_W:0] rows_written,
    input  wire                       ecc_running,
    input  wire [     (1<<SEQ_W)-1:0] ecc_done,
    output wire [           QUAD_W:0] free_ptr,
    // Result queue read
    output wire [                3:0] qr_en,
    output wire [         QUAD_W-1:0] qr_word,
    input  wire [       4*DATA_W-1:0] qr_data,
    // Output stream and events
    output wire                       credit_egress,
    output wire [         DATA_W-1:0] m_axis_tdata,
    output wire [          LANES-1:0] m_axis_tkeep,
    output wire                       m_axis_tlast,
    output wire                       m_axis_tuser,
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire                       ev_result_sent,
    output wire                       ev_abort_sent,
    output wire                       ev_nack_sent,
    output wire                       ev_ecc_flagged,
    output wire                       ev_partial_sent,
    output wire                       ev_ack_sent,
    output wire                       ev_status_sent,
    output wire                       ev_replay_sent,
    output wire                       status_done
);

  localparam MM = MAX_MEMBERS;
  localparam BEAT_W = `KAY_ROW_W + 2;
  localparam HDR_W = 83;
  localparam EVENT_W = 3;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [31:0] LANES_VALUE = LANES;
  localparam [31:0] OUT_CREDITS_VALUE = OUT_DEPTH - 1;
  localparam [7:0] FULL_KEEP = LANES_VALUE[7:0];
  localparam [OUT_COUNT_W-1:0] OUT_CREDITS = OUT_CREDITS_VALUE[OUT_COUNT_W-1:0];
  localparam [9:0] ONE_BEAT = LANES_VALUE[9:0];
  localparam [9:0] TWO_BEATS = 2 * ONE_BEAT;
  localparam [9:0] THREE_BEATS = 3 * ONE_BEAT;

  // Event codes carried with the last beat of a packet, as in the egress
  localparam [EVENT_W-1:0] EVENT_NONE = 3'd0;
  localparam [EVENT_W-1:0] EVENT_RESULT = 3'd1;
  localparam [EVENT_W-1:0] EVENT_ABORT = 3'd2;
  localparam [EVENT_W-1:0] EVENT_NACK = 3'd3;
  localparam [EVENT_W-1:0] EVENT_PARTIAL = 3'd4;
  localparam [EVENT_W-1:0] EVENT_ACK = 3'd5;
  localparam [EVENT_W-1:0] EVENT_STATUS = 3'd6;
  localparam [EVENT_W-1:0] EVENT_REPLAY = 3'd7;

  // Beat, keep, last, user, event, mark and credit. The mark flags a result
  // with the ecc_error flag, or the last packet of a status job.
  localparam OUT_W = DATA_W + LANES + 1 + 1 + EVENT_W + 1 + 1;

  // ==========================================================================
  // Current job
  // ==========================================================================

  reg                       job_active_reg;
  reg     [         MM-1:0] members_left_reg;
  reg                       packet_active_reg;
  reg     [     BEAT_W-1:0] beat_reg;
  reg     [     BEAT_W-1:0] beats_m1_reg;
  reg     [            7:0] last_bytes_reg;
  reg     [            1:0] shift_reg;
  reg     [      SEQ_W-1:0] send_seq_reg;
  reg     [       QUAD_W:0] free_ptr_reg;

  // Jobs without a copy send one header-only packet per member
  wire                      job_header_only = !job_copy;
  wire    [         MM-1:0] members = job_active_reg ? members_left_reg : job_members;
  wire    [         MM-1:0] member_pick = members & (~members + {{(MM - 1) {1'b0}}, 1'b1});
  wire    [         MM-1:0] members_rest = members & ~member_pick;
  wire                      copy_done = (send_seq_reg != write_seq);
  wire                      ecc_final = ecc_done[send_seq_reg];
  wire                      ecc_known = copy_done ? ecc_final : ecc_running;

  // Rank of the picked member
  reg     [`KAY_RANK_W-1:0] member_rank;
  integer                   member;

  always @(*) begin
    member_rank = {`KAY_RANK_W{1'b0}};
    for (member = 0; member < MM; member = member + 1) begin
      if (member_pick[member]) begin
        member_rank = member_rank | member[`KAY_RANK_W-1:0];
      end
    end
  end

  // Payload geometry of the head job: beats per row as a shift, beats in
  // the last row and bytes on the last beat.
  reg [1:0] job_shift;
  wire [9:0] last_row_bytes = {2'b00, job_last_elems} << job_shift;
  reg [1:0] last_beats_m1;
  reg [7:0] last_beat_bytes;
  wire [   BEAT_W-1:0] job_beats_m1 = ({2'b00, job_rows_m1} << job_shift)
      + {{(BEAT_W - 2) {1'b0}}, last_beats_m1};
  wire [     QUAD_W:0] job_quads = {{(QUAD_W + 1 - `KAY_ROW_W) {1'b0}}, job_rows_m1 >> (2 - job_shift)}
      + {{QUAD_W{1'b0}}, 1'b1};

  always @(*) begin
    case (job_fmt)
      `KAY_FMT_FP32: job_shift = 2'd2;
      `KAY_FMT_BF16: job_shift = 2'd1;
      `KAY_FMT_FP16: job_shift = 2'd1;
      default:       job_shift = 2'd0;
    endcase
    if (last_row_bytes > THREE_BEATS) begin
      last_beats_m1   = 2'd3;
      last_beat_bytes = last_row_bytes[7:0] - THREE_BEATS[7:0];
    end else if (last_row_bytes > TWO_BEATS) begin
      last_beats_m1   = 2'd2;
      last_beat_bytes = last_row_bytes[7:0] - TWO_BEATS[7:0];
    end else if (last_row_bytes > ONE_BEAT) begin
      last_beats_m1   = 2'd1;
      last_beat_bytes = last_row_bytes[7:0] - ONE_BEAT[7:0];
    end else begin
      last_beats_m1   = 2'd0;
      last_beat_bytes = last_row_bytes[7:0];
    end
  end

  // ==========================================================================
  // Beat choice
  // ==========================================================================
  // Between packets a waiting NACK goes first, then the next member of the
  // head job. A payload beat leaves only once its row is in the queue.
  //
  // A partial, the only job with a fixed rank, starts only when its copy is
  // complete, and is removed without a packet if its slot's partial_void
  // bit was seen since the job was queued. A partial that leaves was thus
  // copied before the parent's result could reach its rows.

  wire [OUT_COUNT_W-1:0] out_count;
  reg stage_valid_reg;
  wire [OUT_COUNT_W-1:0] out_used = out_count + {{(OUT_COUNT_W - 1) {1'b0}}, stage_valid_reg};
  wire credit_ok = (out_used <= OUT_CREDITS);

  wire [BEAT_W-1:0] beat_row = beat_reg >> shift_reg;
  wire beat_ready = copy_done || (beat_row < {1'b0, rows_written});

  wire between = !packet_active_reg;
  wire send_payload = credit_ok && packet_active_reg && beat_ready;
  wire payload_last = send_payload && (beat_reg == beats_m1_reg);
  wire send_nack = credit_ok && between && nack_valid;
  wire has_member = |members;
  wire partial_wait = job_fixed_rank && !copy_done;
  wire partial_drop = job_fixed_rank && job_void;
  wire send_header = credit_ok && between && !nack_valid && job_valid && has_member
      && !partial_wait && !partial_drop;
  wire skip_job = between && !nack_valid && job_valid && (!has_member || partial_drop)
      && (job_header_only || copy_done);
  wire last_packet = payload_last && !(|members_left_reg);
  wire header_job_done = send_header && job_header_only && !(|members_rest);
  wire result_done = last_packet || (skip_job && !job_header_only);
  wire job_done = last_packet || header_job_done || skip_job;

  assign job_ready  = job_done;
  assign nack_ready = send_nack;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg    <= 1'b0;
      packet_active_reg <= 1'b0;
      beat_reg          <= {BEAT_W{1'b0}};
      send_seq_reg      <= {SEQ_W{1'b0}};
      free_ptr_reg      <= {(QUAD_W + 1) {1'b0}};
    end else begin
      if (job_done) begin
        job_active_reg <= 1'b0;
      end else if (send_header) begin
        job_active_reg <= 1'b1;
      end

      if (send_header && !job_header_only) begin
        packet_active_reg <= 1'b1;
        beat_reg          <= {BEAT_W{1'b0}};
      end else if (payload_last) begin
        packet_active_reg <= 1'b0;
      end else if (send_payload) begin
        beat_reg <= beat_reg + 1'b1;
      end

      if (result_done) begin
        send_seq_reg <= send_seq_reg + 1'b1;
        free_ptr_reg <= free_ptr_reg + job_quads;
      end
    end
  end

  // Members left, and the geometry taken with the first header of a job
  always @(posedge clk) begin
    if (send_header) begin
      members_left_reg <= members_rest;
    end
    if (send_header && !job_active_reg) begin
      beats_m1_reg   <= job_beats_m1;
      last_bytes_reg <= last_beat_bytes;
      shift_reg      <= job_shift;
    end
  end

  assign free_ptr = free_ptr_reg;

  // Queue read, beat k of the copy at quad free_ptr + k div 4, way k mod 4
  assign qr_word = free_ptr_reg[QUAD_W-1:0] + {{(QUAD_W - BEAT_W + 2) {1'b0}}, beat_reg[BEAT_W-1:2]};

  genvar way;
  generate
    for (way = 0; way < 4; way = way + 1) begin : g_read
      assign qr_en[way] = send_payload && (beat_reg[1:0] == way);
    end
  endgenerate

  // ==========================================================================
  // Header
  // ==========================================================================
  // Only packets with a copy show the format, count and the group's output
  // format. A result shows the ecc_error flag once the copy's error is known.

  reg [HDR_W-1:0] header;
  wire header_ecc = job_flags[`KAY_FLAG_ECC_ERROR] || ((job_opcode == `KAY_OP_RESULT) && ecc_known);

  always @(*) begin
    header = {HDR_W{1'b0}};
    if (send_nack) begin
      header[`KAY_HDR_OPCODE] = nack_opcode;
      header[`KAY_HDR_GROUP]  = nack_group;
      header[`KAY_HDR_CHUNK]  = nack_chunk;
      header[`KAY_HDR_RANK]   = {{(8 - `KAY_RANK_W) {1'b0}}, nack_rank};
      header[`KAY_HDR_EPOCH]  = nack_epoch;
      header[`KAY_HDR_REDUCE] = nack_reduce;
      header[`KAY_HDR_COLL]   = nack_coll;
    end else begin
      header[`KAY_HDR_OPCODE] = job_opcode;
      header[`KAY_HDR_GROUP] = job_group;
      header[`KAY_HDR_CHUNK] = job_chunk;
      header[`KAY_HDR_RANK] = {{(8 - `KAY_RANK_W) {1'b0}}, job_fixed_rank ? job_rank : member_rank};
      header[`KAY_HDR_FLAGS] = job_flags;
      header[`KAY_HDR_FLAGS_LSB+`KAY_FLAG_ECC_ERROR] = header_ecc;
      header[`KAY_HDR_EPOCH] = job_epoch;
      header[`KAY_HDR_REDUCE] = job_reduce;
      header[`KAY_HDR_COLL] = job_coll;
      header[`KAY_HDR_HELD] = job_held;
      header[`KAY_HDR_LINK_GEN] = job_link_gen;
      if (job_copy) begin
        header[`KAY_HDR_FORMAT]  = {1'b0, job_fmt};
        header[`KAY_HDR_COUNT]   = {{(16 - `KAY_COUNT_W) {1'b0}}, job_count};
        header[`KAY_HDR_OUT_FMT] = job_out_fmt;
      end
    end
  end

  // A packet to a child whose header carried the ecc_error flag leaves without
  // tuser, so that the child keeps the flagged result. The flag may come from
  // an earlier copy of the same result.
  reg hdr_flag_reg;

  always @(posedge clk) begin
    if (send_header) begin
      hdr_flag_reg <= header_ecc;
    end
  end

  wire last_user = ecc_final && !(job_child && hdr_flag_reg);
  wire last_flagged = ((job_event == EVENT_RESULT) || (job_event == EVENT_REPLAY)) && hdr_flag_reg;

  // ==========================================================================
  // Beat stage, while the queue read is under way
  // ==========================================================================
  // A header or NACK beat needs no queue read. With the stage empty it goes
  // straight into the output queue, a cycle ahead of the stage. Behind a
  // payload beat it takes the stage to keep the order.

  reg stage_header_reg;
  reg [HDR_W-1:0] stage_hdr_reg;
  reg [1:0] stage_way_reg;
  reg stage_last_reg;
  reg stage_user_reg;
  reg [7:0] stage_keep_reg;
  reg [EVENT_W-1:0] stage_event_reg;
  reg stage_flagged_reg;
  reg stage_credit_reg;

  wire send_any = send_payload || send_nack || send_header;
  wire send_direct = (send_nack || send_header) && !stage_valid_reg;
  wire header_last = send_nack || (send_header && job_header_only);
  wire status_last = header_job_done && (job_event == EVENT_STATUS);
  reg [EVENT_W-1:0] header_event;

  always @(*) begin
    if (send_nack) begin
      case (nack_opcode)
        `KAY_OP_ACK:        header_event = EVENT_ACK;
        `KAY_OP_NACK_ABORT: header_event = EVENT_ABORT;
        default:            header_event = EVENT_NACK;
      endcase
    end else if (send_header && job_header_only) begin
      header_event = job_event;
    end else begin
      header_event = EVENT_NONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= send_any && !send_direct;
    end
  end

  always @(posedge clk) begin
    if (send_any) begin
      stage_header_reg  <= !send_payload;
      stage_hdr_reg     <= header;
      stage_way_reg     <= beat_reg[1:0];
      stage_last_reg    <= payload_last || header_last;
      stage_user_reg    <= payload_last && last_user;
      stage_keep_reg    <= payload_last ? last_bytes_reg : FULL_KEEP;
      stage_event_reg   <= payload_last ? job_event : header_event;
      stage_flagged_reg <= (payload_last && last_flagged) || status_last;
      stage_credit_reg  <= send_nack && nack_credit;
    end
  end

  // Beat assembly
  reg     [DATA_W-1:0] stage_data;
  reg     [ LANES-1:0] stage_keep;
  reg     [ OUT_W-1:0] out_beat;
  integer              byte_index;

  always @(*) begin
    if (stage_header_reg) begin
      stage_data = {{(DATA_W - HDR_W) {1'b0}}, stage_hdr_reg};
    end else begin
      stage_data = qr_data[stage_way_reg*DATA_W+:DATA_W];
    end
    for (byte_index = 0; byte_index < LANES; byte_index = byte_index + 1) begin
      stage_keep[byte_index] = (byte_index < stage_keep_reg);
    end
    if (stage_valid_reg) begin
      out_beat = {
        stage_credit_reg,
        stage_flagged_reg,
        stage_event_reg,
        stage_user_reg,
        stage_last_reg,
        stage_keep,
        stage_data
      };
    end else begin
      out_beat = {
        send_nack && nack_credit,
        status_last,
        header_event,
        1'b0,
        header_last,
        {LANES{1'b1}},
        {(DATA_W - HDR_W) {1'b0}},
        header
      };
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // The beat choice counts the queue's entries and the beat in the stage, so
  // m_axis_tready never reaches the queue read.

  wire [  OUT_W-1:0] out_data;
  wire [EVENT_W-1:0] out_event;
  wire               out_flagged;
  wire               out_credit;
  wire               out_valid;

  // Always high by the credit rule, checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire               out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  kay_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_reg || send_direct),
      .in_ready (out_in_ready),
      .in_data  (out_beat),
      .out_valid(out_valid),
      .out_ready(m_axis_tready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {
    out_credit, out_flagged, out_event, m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata
  } = out_data;

  // The queue clears on the first edge in reset, and tvalid must already be
  // low in the cycle before it, so reset also gates it directly.
  assign m_axis_tvalid = out_valid && rst_n;

  // ==========================================================================
  // Events
  // ==========================================================================

  reg  [EVENT_W-1:0] event_reg;
  reg                ev_ecc_reg;
  reg                status_done_reg;
  reg                credit_reg;

  wire               sent = m_axis_tvalid && m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg       <= EVENT_NONE;
      ev_ecc_reg      <= 1'b0;
      status_done_reg <= 1'b0;
      credit_reg      <= 1'b0;
    end else begin
      event_reg       <= sent ? out_event : EVENT_NONE;
      ev_ecc_reg      <= sent && out_flagged && (out_event != EVENT_STATUS);
      status_done_reg <= sent && out_flagged && (out_event == EVENT_STATUS);
      credit_reg      <= sent && out_credit;
    end
  end

  assign ev_result_sent  = (event_reg == EVENT_RESULT);
  assign ev_abort_sent   = (event_reg == EVENT_ABORT);
  assign ev_nack_sent    = (event_reg == EVENT_NACK);
  assign ev_partial_sent = (event_reg == EVENT_PARTIAL);
  assign ev_ack_sent     = (event_reg == EVENT_ACK);
  assign ev_status_sent  = (event_reg == EVENT_STATUS);
  assign ev_replay_sent  = (event_reg == EVENT_REPLAY);
  assign ev_ecc_flagged  = ev_ecc_reg;
  assign status_done     = status_done_reg;

  // A NACK credit comes back only when its reply has left on the stream
  assign credit_egress   = credit_reg;

endmodule

`default_nettype wire
