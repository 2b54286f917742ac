// ============================================================================
// kay_ingress.v
// Stream slave, header parse, payload store and judgement
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_ingress #(
    parameter LANES       = 128,
    parameter MAX_MEMBERS = 64,
    parameter PORT_INDEX  = 0
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [                           LANES*8-1:0] s_axis_tdata,
    input  wire [                             LANES-1:0] s_axis_tkeep,
    input  wire                                          s_axis_tlast,
    input  wire                                          s_axis_tuser,
    input  wire                                          s_axis_tvalid,
    output wire                                          s_axis_tready,
    output wire                                          lookup_req_valid,
    input  wire                                          lookup_req_ready,
    output wire [                      `KAY_GROUP_W-1:0] lookup_req_group,
    output wire                                          lookup_req_down,
    input  wire                                          lookup_resp_valid,
    input  wire                                          lk_group_valid,
    // Draining matters only to the tracker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                          lk_draining,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                        `KAY_GEN_W-1:0] lk_generation,
    input  wire [                       MAX_MEMBERS-1:0] lk_members,
    input  wire [                       MAX_MEMBERS-1:0] lk_port_members,
    input  wire [                       MAX_MEMBERS-1:0] lk_children,
    input  wire [                                   1:0] lk_role,
    input  wire [                       `KAY_PORT_W-1:0] lk_parent_port,
    input  wire [                      `KAY_GROUP_W-1:0] lk_local_group,
    input  wire [                      `KAY_EPOCH_W-1:0] lk_epoch,
    input  wire [                       `KAY_RANK_W-1:0] lk_uplink_rank,
    input  wire [                    `KAY_TIMEOUT_W-1:0] lk_ptimeout,
    input  wire [                      `KAY_RETRY_W-1:0] lk_retry_limit,
    input  wire [                      `KAY_DELAY_W-1:0] lk_retry_delay,
    input  wire [                        `KAY_FMT_W-1:0] lk_in_fmt,
    input  wire [                        `KAY_FMT_W-1:0] lk_out_fmt,
    input  wire [                      `KAY_SCALE_W-1:0] lk_in_scale,
    input  wire [                      `KAY_SCALE_W-1:0] lk_out_scale,
    input  wire                                          lk_sat_policy,
    input  wire [                      `KAY_QUOTA_W-1:0] lk_quota,
    input  wire [                    `KAY_MEMBERS_W-1:0] lk_member_count,
    input  wire [                    `KAY_TIMEOUT_W-1:0] lk_timeout,
    input  wire [                     `KAY_REDUCE_W-1:0] lk_reduce,
    input  wire [                       `KAY_COLL_W-1:0] lk_coll,
    input  wire [                       `KAY_PORT_W-1:0] lk_parent2_port,
    input  wire                                          lk_parent2_en,
    input  wire                                          lk_alt_valid,
    input  wire [                       `KAY_PORT_W-1:0] lk_alt_of,
    input  wire                                          pb_alloc_avail,
    input  wire [                   `KAY_PB_BLOCK_W-1:0] pb_alloc_block,
    output wire                                          pb_alloc_en,
    output wire                                          pb_wr_en,
    output wire [                   `KAY_PB_BLOCK_W-1:0] pb_wr_block,
    output wire [                    `KAY_PB_BEAT_W-1:0] pb_wr_beat,
    output wire [                           LANES*8-1:0] pb_wr_data,
    output wire [                           LANES/4-1:0] pb_wr_side,
    output wire [                    `KAY_PB_BLOCKS-1:0] pb_free_mask,
    output wire                                          desc_valid,
    input  wire                                          desc_ready,
    output wire [                                   3:0] desc_opcode,
    output wire [                      `KAY_GROUP_W-1:0] desc_group,
    output wire [                      `KAY_CHUNK_W-1:0] desc_chunk,
    output wire [                       `KAY_RANK_W-1:0] desc_rank,
    output wire [                      `KAY_COUNT_W-1:0] desc_count,
    output wire [                        `KAY_GEN_W-1:0] desc_generation,
    output wire [                       MAX_MEMBERS-1:0] desc_members,
    output wire [                      `KAY_QUOTA_W-1:0] desc_quota,
    output wire [                    `KAY_TIMEOUT_W-1:0] desc_timeout,
    output wire [                        `KAY_FMT_W-1:0] desc_out_fmt,
    output wire [                      `KAY_SCALE_W-1:0] desc_out_scale,
    output wire                                          desc_sat_policy,
    output wire                                          desc_credited,
    output wire [                      `KAY_GROUP_W-1:0] desc_wire_group,
    output wire [                      `KAY_EPOCH_W-1:0] desc_epoch,
    output wire                                          desc_child,
    output wire                                          desc_ecc_flag,
    output wire [                                   1:0] desc_role,
    output wire [                       MAX_MEMBERS-1:0] desc_children,
    output wire [                    `KAY_TIMEOUT_W-1:0] desc_ptimeout,
    output wire [                      `KAY_RETRY_W-1:0] desc_retry_limit,
    output wire [                      `KAY_DELAY_W-1:0] desc_retry_delay,
    output wire [                     `KAY_REDUCE_W-1:0] desc_reduce,
    output wire [                       `KAY_COLL_W-1:0] desc_coll,
    output wire [                       `KAY_RANK_W-1:0] desc_owner,
    output wire [                     `KAY_REASON_W-1:0] desc_fault,
    output wire [                       `KAY_PORT_W-1:0] desc_parent_port,
    output wire [                       `KAY_PORT_W-1:0] desc_parent2_port,
    output wire                                          desc_parent2_en,
    output wire                                          desc_held,
    output wire [                   `KAY_LINK_GEN_W-1:0] desc_link_gen,
    output wire                                          desc_link,
    output wire [                       `KAY_PORT_W-1:0] desc_link_port,
    output wire                                          rec_valid,
    output wire [`KAY_PB_PKT_BLOCKS*`KAY_PB_BLOCK_W-1:0] rec_blocks,
    output wire [                      `KAY_COUNT_W-1:0] rec_count,
    output wire [                        `KAY_FMT_W-1:0] rec_fmt,
    output wire [                      `KAY_SCALE_W-1:0] rec_in_scale,
    output wire [                    `KAY_MEMBERS_W-1:0] rec_member_count,
    output wire [                        `KAY_FMT_W-1:0] rec_out_fmt,
    output wire [                      `KAY_SCALE_W-1:0] rec_out_scale,
    output wire [                     `KAY_REDUCE_W-1:0] rec_reduce,
    output wire                                          rec_kind,
    output wire                                          rec_range,
    input  wire                                          credit_tracker,
    input  wire                                          credit_egress,
    output wire                                          drop_valid,
    input  wire                                          drop_ready,
    output wire [                     `KAY_REASON_W-1:0] drop_reason,
    output wire [                      `KAY_GROUP_W-1:0] drop_group,
    output wire [                      `KAY_CHUNK_W-1:0] drop_chunk,
    output wire [                                   7:0] drop_rank
);

  localparam DATA_W = LANES * 8;
  localparam SIDE_W = LANES / 4;
  localparam SCALE_BYTES = LANES / 2;
  localparam SCALES_W = SCALE_BYTES * 8;
  localparam BLOCK_W = `KAY_PB_BLOCK_W;
  localparam BLOCKS = `KAY_PB_BLOCKS;
  localparam BEAT_W = `KAY_PB_BEAT_W;
  localparam PKT_BLOCKS = `KAY_PB_PKT_BLOCKS;
  localparam LIST_INDEX_W = 2;
  localparam STORED_W = BEAT_W + LIST_INDEX_W;
  localparam LIST_W = PKT_BLOCKS * BLOCK_W;
  localparam HDR_COUNT_W = 16;
  localparam COUNT_LOW_W = $clog2(16 * LANES + 1);
  localparam BYTES_W = COUNT_LOW_W + 2;
  localparam LAST_W = $clog2(LANES + 1);

  // Pending packets, from header to descriptor transfer
  localparam PENDING = 4;
  localparam PEND_W = 2;
  localparam PTR_W = PEND_W + 1;
  localparam RESERVE_W = PEND_W + 1;

  localparam CREDITS = 8;
  localparam CREDIT_W = 4;

  localparam [31:0] MAX_COUNT_VALUE = 16 * LANES;
  localparam [31:0] LANES_VALUE = LANES;
  localparam [HDR_COUNT_W-1:0] MAX_COUNT = MAX_COUNT_VALUE[HDR_COUNT_W-1:0];
  localparam [HDR_COUNT_W-1:0] MX_BLOCK = `KAY_MX_BLOCK;
  localparam [BYTES_W-1:0] LANE_BYTES = LANES_VALUE[BYTES_W-1:0];
  localparam [RESERVE_W-1:0] RESERVE_FULL = PENDING;
  localparam [RESERVE_W-1:0] RESERVE_ONE = 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = CREDITS;
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [STORED_W-1:0] STORED_ONE = 1;
  localparam [`KAY_MEMBERS_W-1:0] MEMBERS_ONE = 1;
  localparam [15:0] HEADER_KEEP = {`KAY_HDR_BYTES{1'b1}};
  localparam [31:0] PORT_VALUE = PORT_INDEX;
  localparam [`KAY_PORT_W-1:0] THIS_PORT = PORT_VALUE[`KAY_PORT_W-1:0];

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // Ready depends on registers only. A payload beat that starts a block is
  // held back while no block is free, and a header while every pending entry
  // is taken.

  reg expect_header_reg;
  reg [BEAT_W-1:0] payload_index_reg;
  reg [RESERVE_W-1:0] reserved_reg;

  reg beat_valid_reg;
  reg beat_header_reg;
  reg beat_last_reg;
  reg beat_user_reg;
  reg [DATA_W-1:0] beat_data_reg;
  reg [LANES-1:0] beat_keep_reg;

  reg [BYTES_W-1:0] remaining_reg;

  wire [HDR_COUNT_W-1:0] header_count = beat_data_reg[`KAY_HDR_COUNT];
  wire [3:0] header_format = beat_data_reg[`KAY_HDR_FORMAT];
  wire [3:0] header_opcode = beat_data_reg[`KAY_HDR_OPCODE];
  wire header_count_ok = (header_count != {HDR_COUNT_W{1'b0}}) && (header_count <= MAX_COUNT);

  // NACKs, acknowledgements and status packets carry no payload whatever
  // their count field says
  wire header_only = (header_opcode >= `KAY_OP_NACK_BUSY) && (header_opcode <= `KAY_OP_STATUS);
  wire header_payload = header_count_ok && !header_only;
  wire header_data = (header_opcode == `KAY_OP_CONTRIB) || (header_opcode == `KAY_OP_RESULT);
  wire header_reserved = (header_opcode > `KAY_OP_STATUS);

  // Whether the next payload beat is inside the declared length
  reg next_in_length;

  always @(*) begin
    if (!beat_valid_reg) begin
      next_in_length = (remaining_reg != {BYTES_W{1'b0}});
    end else if (beat_header_reg) begin
      next_in_length = header_payload;
    end else begin
      next_in_length = (remaining_reg > LANE_BYTES);
    end
  end

  wire block_wait = (payload_index_reg == {BEAT_W{1'b0}}) && next_in_length && !pb_alloc_avail;
  wire ready_state = expect_header_reg ? (reserved_reg != RESERVE_FULL) : !block_wait;

  assign s_axis_tready = rst_n && ready_state;

  wire accept = s_axis_tvalid && s_axis_tready;
  wire accept_header = accept && expect_header_reg;

  // The beat registers are loaded without rst_n, which arrives late and
  // would otherwise reach the enable of every data bit. beat_valid_reg is
  // reset and qualifies them.
  wire capture = s_axis_tvalid && ready_state;
  wire pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_header_reg <= 1'b1;
      payload_index_reg <= {BEAT_W{1'b0}};
      reserved_reg      <= {RESERVE_W{1'b0}};
      beat_valid_reg    <= 1'b0;
    end else begin
      beat_valid_reg <= accept;
      if (accept) begin
        expect_header_reg <= s_axis_tlast;
        payload_index_reg <= expect_header_reg ? {BEAT_W{1'b0}} : payload_index_reg + BEAT_ONE;
      end
      if (accept_header && !pop) begin
        reserved_reg <= reserved_reg + RESERVE_ONE;
      end else if (pop && !accept_header) begin
        reserved_reg <= reserved_reg - RESERVE_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      beat_header_reg <= expect_header_reg;
      beat_last_reg   <= s_axis_tlast;
      beat_user_reg   <= s_axis_tuser;
      beat_data_reg   <= s_axis_tdata;
      beat_keep_reg   <= s_axis_tkeep;
    end
  end

  // ==========================================================================
  // Beat processing
  // ==========================================================================

  reg [STORED_W-1:0] stored_reg;
  reg [PEND_W-1:0] current_reg;
  reg errored_reg;
  reg length_reg;
  reg reserved_opcode_reg;
  reg keep_reg;
  reg [LIST_W-1:0] list_reg;
  reg [BLOCKS-1:0] mask_reg;

  reg [PTR_W-1:0] tail_ptr_reg;

  // Header decode
  reg [1:0] header_shift;
  wire [BYTES_W-1:0] header_bytes = {2'b00, header_count[COUNT_LOW_W-1:0]} << header_shift;

  always @(*) begin
    case (header_format)
      {1'b0, `KAY_FMT_FP32} : header_shift = 2'd2;
      {1'b0, `KAY_FMT_BF16}, {1'b0, `KAY_FMT_FP16} : header_shift = 2'd1;
      default: header_shift = 2'd0;
    endcase
  end

  // MX block scales. Byte k is needed while 32k is below the count, and the
  // bytes of blocks past the count are kept as zero.
  wire header_mx = (header_format == {1'b0, `KAY_FMT_MX_E4M3}) ||
      (header_format == {1'b0, `KAY_FMT_MX_E5M2});
  reg [SCALE_BYTES-1:0] scale_used;
  reg [SCALES_W-1:0] header_scales;
  integer scale;

  // Header keep, with the scale bytes of a packet that has a payload
  wire [SCALE_BYTES-1:0] scale_keep = beat_keep_reg[`KAY_HDR_BYTES+:SCALE_BYTES];
  wire scale_keep_bad = header_data && |(scale_used & ~scale_keep);
  wire header_bytes_keep_bad = (beat_keep_reg[`KAY_HDR_BYTES-1:0] != HEADER_KEEP);
  wire header_keep_bad = header_bytes_keep_bad || scale_keep_bad;

  always @(*) begin
    for (scale = 0; scale < SCALE_BYTES; scale = scale + 1) begin
      scale_used[scale] = header_mx && (header_count > scale[HDR_COUNT_W-1:0] * MX_BLOCK);
      header_scales[scale*8+:8] = scale_used[scale] ?
          beat_data_reg[`KAY_HDR_SCALES_LSB+scale*8+:8] : 8'h00;
    end
  end

  // Payload checks
  wire                 beat_header = beat_valid_reg && beat_header_reg;
  wire                 beat_payload = beat_valid_reg && !beat_header_reg;
  wire                 in_length = (remaining_reg != {BYTES_W{1'b0}});
  wire                 final_beat = (remaining_reg <= LANE_BYTES);
  wire    [LAST_W-1:0] last_bytes = remaining_reg[LAST_W-1:0];
  reg     [ LANES-1:0] last_keep;
  integer              lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      last_keep[lane] = (lane < last_bytes);
    end
  end

  wire [       LANES-1:0] expected_keep = final_beat ? last_keep : {LANES{1'b1}};
  wire                    payload_keep_bad = in_length && (beat_keep_reg != expected_keep);
  wire                    payload_length_bad = !in_length || (beat_last_reg && !final_beat);

  // Block allocation and write
  wire [LIST_INDEX_W-1:0] list_index = stored_reg[STORED_W-1:BEAT_W];
  wire [      BEAT_W-1:0] block_beat = stored_reg[BEAT_W-1:0];
  wire                    block_start = (block_beat == {BEAT_W{1'b0}});
  wire                    store = beat_payload && in_length;
  wire                    allocate = store && block_start;
  wire [     BLOCK_W-1:0] listed_block = list_reg[list_index*BLOCK_W+:BLOCK_W];

  // The block follows the beat count alone. It is used only with pb_wr_en,
  // and the length check behind store would otherwise reach this output.
  wire [     BLOCK_W-1:0] store_block = block_start ? pb_alloc_block : listed_block;

  assign pb_alloc_en = allocate;
  assign pb_wr_en    = store;
  assign pb_wr_block = store_block;
  assign pb_wr_beat  = block_beat;
  assign pb_wr_data  = beat_data_reg;

  // Side column. Row k of an MX packet takes scale bytes k x LANES/32 and up,
  // which the shift brings to the low bits by its payload beat k.
  reg [SCALES_W-1:0] scales_reg;

  always @(posedge clk) begin
    if (beat_header) begin
      scales_reg <= header_scales;
    end else if (store) begin
      scales_reg <= scales_reg >> SIDE_W;
    end
  end

  assign pb_wr_side = scales_reg[SIDE_W-1:0];

  // Packet status after this beat
  reg [LIST_W-1:0] list_next;
  reg [BLOCKS-1:0] mask_next;

  always @(*) begin
    list_next = list_reg;
    mask_next = mask_reg;
    if (allocate) begin
      list_next[list_index*BLOCK_W+:BLOCK_W] = pb_alloc_block;
      mask_next[pb_alloc_block] = 1'b1;
    end
  end

  wire errored_next = errored_reg || beat_user_reg;
  // A reserved opcode meets no length or payload keep condition and is left
  // to the protocol check, whatever its count and payload
  wire length_next = length_reg || (payload_length_bad && !reserved_opcode_reg);
  wire keep_next = keep_reg || (payload_keep_bad && !reserved_opcode_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      remaining_reg       <= {BYTES_W{1'b0}};
      stored_reg          <= {STORED_W{1'b0}};
      current_reg         <= {PEND_W{1'b0}};
      errored_reg         <= 1'b0;
      length_reg          <= 1'b0;
      reserved_opcode_reg <= 1'b0;
      keep_reg            <= 1'b0;
      list_reg            <= {LIST_W{1'b0}};
      mask_reg            <= {BLOCKS{1'b0}};
      tail_ptr_reg        <= {PTR_W{1'b0}};
    end else if (beat_header) begin
      remaining_reg       <= header_payload ? header_bytes : {BYTES_W{1'b0}};
      stored_reg          <= {STORED_W{1'b0}};
      current_reg         <= tail_ptr_reg[PEND_W-1:0];
      errored_reg         <= beat_user_reg;
      length_reg          <= 1'b0;
      reserved_opcode_reg <= header_reserved;
      keep_reg            <= header_keep_bad;
      list_reg            <= {LIST_W{1'b0}};
      mask_reg            <= {BLOCKS{1'b0}};
      tail_ptr_reg        <= tail_ptr_reg + PTR_ONE;
    end else if (beat_payload) begin
      remaining_reg <= (!in_length || final_beat) ? {BYTES_W{1'b0}} : remaining_reg - LANE_BYTES;
      if (store) begin
        stored_reg <= stored_reg + STORED_ONE;
      end
      errored_reg <= errored_next;
      length_reg  <= length_next;
      keep_reg    <= keep_next;
      list_reg    <= list_next;
      mask_reg    <= mask_next;
    end
  end

  // ==========================================================================
  // Pending packets
  // ==========================================================================
  // Entries are taken in arrival order. The request pointer runs ahead of the
  // response pointer, which runs ahead of the head, so responses land in
  // request order.

  reg [3:0] entry_opcode_reg[0:PENDING-1];
  reg [3:0] entry_format_reg[0:PENDING-1];
  reg [`KAY_GROUP_W-1:0] entry_group_reg[0:PENDING-1];
  reg [`KAY_CHUNK_W-1:0] entry_chunk_reg[0:PENDING-1];
  reg [7:0] entry_rank_reg[0:PENDING-1];
  reg [`KAY_COUNT_W-1:0] entry_count_reg[0:PENDING-1];
  reg [`KAY_EPOCH_W-1:0] entry_wire_epoch_reg[0:PENDING-1];
  reg [`KAY_REDUCE_W-1:0] entry_wire_reduce_reg[0:PENDING-1];
  reg [`KAY_FMT_W-1:0] entry_wire_out_fmt_reg[0:PENDING-1];
  reg [`KAY_COLL_W-1:0] entry_wire_coll_reg[0:PENDING-1];
  reg entry_header_user_reg[0:PENDING-1];
  reg entry_down_reg[0:PENDING-1];
  reg entry_ecc_flag_reg[0:PENDING-1];
  reg entry_range_flag_reg[0:PENDING-1];
  reg entry_held_reg[0:PENDING-1];
  reg [`KAY_LINK_GEN_W-1:0] entry_link_gen_reg[0:PENDING-1];

  reg [PENDING-1:0] entry_complete_reg;
  reg entry_errored_reg[0:PENDING-1];
  reg entry_length_reg[0:PENDING-1];
  reg entry_keep_reg[0:PENDING-1];
  reg [LIST_W-1:0] entry_list_reg[0:PENDING-1];
  reg [BLOCKS-1:0] entry_mask_reg[0:PENDING-1];

  reg entry_known_reg[0:PENDING-1];
  reg entry_rank_ok_reg[0:PENDING-1];
  reg entry_format_ok_reg[0:PENDING-1];
  reg [`KAY_GEN_W-1:0] entry_generation_reg[0:PENDING-1];
  reg [MAX_MEMBERS-1:0] entry_members_reg[0:PENDING-1];
  reg [`KAY_QUOTA_W-1:0] entry_quota_reg[0:PENDING-1];
  reg [`KAY_TIMEOUT_W-1:0] entry_timeout_reg[0:PENDING-1];
  reg [`KAY_FMT_W-1:0] entry_out_fmt_reg[0:PENDING-1];
  reg [`KAY_SCALE_W-1:0] entry_out_scale_reg[0:PENDING-1];
  reg entry_sat_policy_reg[0:PENDING-1];
  reg [`KAY_SCALE_W-1:0] entry_in_scale_reg[0:PENDING-1];
  reg [`KAY_MEMBERS_W-1:0] entry_member_count_reg[0:PENDING-1];
  reg entry_protocol_bad_reg[0:PENDING-1];
  reg entry_child_reg[0:PENDING-1];
  reg [`KAY_GROUP_W-1:0] entry_local_group_reg[0:PENDING-1];
  reg [`KAY_EPOCH_W-1:0] entry_epoch_reg[0:PENDING-1];
  reg [1:0] entry_role_reg[0:PENDING-1];
  reg [MAX_MEMBERS-1:0] entry_children_reg[0:PENDING-1];
  reg [`KAY_TIMEOUT_W-1:0] entry_ptimeout_reg[0:PENDING-1];
  reg [`KAY_RETRY_W-1:0] entry_retry_limit_reg[0:PENDING-1];
  reg [`KAY_DELAY_W-1:0] entry_retry_delay_reg[0:PENDING-1];
  reg [`KAY_REDUCE_W-1:0] entry_reduce_reg[0:PENDING-1];
  reg [`KAY_COLL_W-1:0] entry_coll_reg[0:PENDING-1];
  reg entry_gather_reg[0:PENDING-1];
  reg [`KAY_RANK_W-1:0] entry_owner_reg[0:PENDING-1];
  reg entry_owner_ok_reg[0:PENDING-1];
  reg [`KAY_PORT_W-1:0] entry_parent_port_reg[0:PENDING-1];
  reg [`KAY_PORT_W-1:0] entry_parent2_port_reg[0:PENDING-1];
  reg entry_parent2_en_reg[0:PENDING-1];
  reg entry_link_reg[0:PENDING-1];
  reg [`KAY_PORT_W-1:0] entry_link_port_reg[0:PENDING-1];

  reg [PTR_W-1:0] req_ptr_reg;
  reg [PTR_W-1:0] resp_ptr_reg;
  reg [PTR_W-1:0] head_ptr_reg;

  wire [PEND_W-1:0] tail = tail_ptr_reg[PEND_W-1:0];
  wire [PEND_W-1:0] req = req_ptr_reg[PEND_W-1:0];
  wire [PEND_W-1:0] resp = resp_ptr_reg[PEND_W-1:0];
  wire [PEND_W-1:0] head = head_ptr_reg[PEND_W-1:0];

  // Header fields. Results and NACKs come from the parent and are looked up
  // through the uplink map.
  wire header_result = (header_opcode == `KAY_OP_RESULT);
  wire header_down = header_result || (header_opcode == `KAY_OP_NACK_BUSY) ||
      (header_opcode == `KAY_OP_NACK_ABORT) || (header_opcode == `KAY_OP_NACK_DRAIN);
  wire header_ecc_flag = header_result && beat_data_reg[`KAY_HDR_FLAGS_LSB+`KAY_FLAG_ECC_ERROR];
  wire header_range_flag = (header_result || (header_opcode == `KAY_OP_CONTRIB)) &&
      beat_data_reg[`KAY_HDR_FLAGS_LSB+`KAY_FLAG_RANGE];

  always @(posedge clk) begin
    if (beat_header) begin
      entry_opcode_reg[tail] <= header_opcode;
      entry_format_reg[tail] <= header_format;
      entry_group_reg[tail] <= beat_data_reg[`KAY_HDR_GROUP];
      entry_chunk_reg[tail] <= beat_data_reg[`KAY_HDR_CHUNK];
      entry_rank_reg[tail] <= beat_data_reg[`KAY_HDR_RANK];
      entry_count_reg[tail] <= header_only ? {`KAY_COUNT_W{1'b0}} : header_count[`KAY_COUNT_W-1:0];
      entry_wire_epoch_reg[tail] <= beat_data_reg[`KAY_HDR_EPOCH];
      entry_wire_reduce_reg[tail] <= beat_data_reg[`KAY_HDR_REDUCE];
      entry_wire_out_fmt_reg[tail] <= beat_data_reg[`KAY_HDR_OUT_FMT];
      entry_wire_coll_reg[tail] <= beat_data_reg[`KAY_HDR_COLL];
      entry_header_user_reg[tail] <= beat_user_reg;
      entry_down_reg[tail] <= header_down;
      entry_ecc_flag_reg[tail] <= header_ecc_flag;
      entry_range_flag_reg[tail] <= header_range_flag;
      entry_held_reg[tail] <= beat_data_reg[`KAY_HDR_HELD];
      entry_link_gen_reg[tail] <= beat_data_reg[`KAY_HDR_LINK_GEN];
    end
  end

  // Payload status, written once the packet has ended. A contribution or
  // result that ends on its header is a length fault for any count, and
  // other opcodes are not. With no payload, no scale byte is needed.
  wire finish_header = beat_header && beat_last_reg;
  wire finish_payload = beat_payload && beat_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_complete_reg <= {PENDING{1'b0}};
    end else begin
      if (beat_header) begin
        entry_complete_reg[tail] <= beat_last_reg;
      end
      if (finish_payload) begin
        entry_complete_reg[current_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (finish_header) begin
      entry_errored_reg[tail] <= beat_user_reg;
      entry_length_reg[tail]  <= header_data;
      entry_keep_reg[tail]    <= header_bytes_keep_bad;
      entry_list_reg[tail]    <= {LIST_W{1'b0}};
      entry_mask_reg[tail]    <= {BLOCKS{1'b0}};
    end
    if (finish_payload) begin
      entry_errored_reg[current_reg] <= errored_next;
      entry_length_reg[current_reg]  <= length_next;
      entry_keep_reg[current_reg]    <= keep_next;
      entry_list_reg[current_reg]    <= list_next;
      entry_mask_reg[current_reg]    <= mask_next;
    end
  end

  // ==========================================================================
  // Group lookup
  // ==========================================================================

  assign lookup_req_valid = (req_ptr_reg != tail_ptr_reg);
  assign lookup_req_group = entry_group_reg[req];
  assign lookup_req_down  = entry_down_reg[req];

  wire    [            7:0] resp_rank = entry_rank_reg[resp];
  wire    [            3:0] resp_format = entry_format_reg[resp];
  reg     [MAX_MEMBERS-1:0] rank_select;
  integer                   member;

  // A rank at or above MAX_MEMBERS selects no bit
  always @(*) begin
    for (member = 0; member < MAX_MEMBERS; member = member + 1) begin
      rank_select[member] = (resp_rank == member[7:0]);
    end
  end

  wire [3:0] resp_opcode = entry_opcode_reg[resp];
  wire       resp_down = entry_down_reg[resp];
  wire       rank_child = lk_group_valid && !resp_down && |(rank_select & lk_children);
  wire       resp_tree = resp_down || rank_child;
  wire       epoch_ok = (entry_wire_epoch_reg[resp] == lk_epoch);
  wire       known = lk_group_valid && (!resp_tree || epoch_ok);

  // The parent answers for the engine's own rank in its group, on the parent
  // port or the enabled second parent port. A child engine's packets may
  // also come on the second port of its own port, whose members the lookup
  // then adds to this port's.
  wire       member_ok = |(rank_select & lk_members & lk_port_members);
  wire       parent_here = (lk_parent_port == THIS_PORT);
  wire       parent2_here = lk_parent2_en && (lk_parent2_port == THIS_PORT);
  wire       uplink_ok = (resp_rank == {2'b00, lk_uplink_rank}) && (parent_here || parent2_here);
  wire       rank_ok = resp_down ? uplink_ok : member_ok;

  // Members send contributions only, child engines contributions and
  // acknowledgements, the parent results and NACKs. A result or NACK whose
  // group is no uplink group comes from a member.
  reg        protocol_bad_now;

  always @(*) begin
    case (resp_opcode)
      `KAY_OP_CONTRIB: protocol_bad_now = 1'b0;
      `KAY_OP_RESULT, `KAY_OP_NACK_BUSY, `KAY_OP_NACK_ABORT, `KAY_OP_NACK_DRAIN:
      protocol_bad_now = !lk_group_valid;
      `KAY_OP_ACK: protocol_bad_now = !rank_child;
      default: protocol_bad_now = 1'b1;
    endcase
  end

  // Contributions and results must also carry the group's operator, exact
  // flag and collective, and a result for an exact group its output format,
  // because the root rounded that result for the format.
  wire [`KAY_FMT_W-1:0] expected_format = (rank_child || resp_down) ? `KAY_FMT_FP32 : lk_in_fmt;
  wire format_checked = (resp_opcode == `KAY_OP_CONTRIB) || (resp_opcode == `KAY_OP_RESULT);
  wire format_match = (resp_format == {1'b0, expected_format});
  wire reduce_match = (entry_wire_reduce_reg[resp] == lk_reduce);
  wire out_fmt_checked = (resp_opcode == `KAY_OP_RESULT) && lk_reduce[`KAY_REDUCE_EXACT_BIT];
  wire out_fmt_match = (entry_wire_out_fmt_reg[resp] == lk_out_fmt);
  wire coll_match = (entry_wire_coll_reg[resp] == lk_coll);
  wire format_ok = !format_checked ||
      (format_match && reduce_match && coll_match && (!out_fmt_checked || out_fmt_match));

  // An all-gather chunk has one contributor, its owner, whose contribution
  // is the first and last arrival of every row
  wire gather = (resp_opcode == `KAY_OP_CONTRIB) && (lk_coll == `KAY_COLL_GATHER);
  wire strided = (lk_coll != `KAY_COLL_ALLREDUCE);
  wire [`KAY_MEMBERS_W-1:0] member_count = gather ? MEMBERS_ONE : lk_member_count;

  // A parent packet whose uplink group is not mapped keeps its header group
  wire [`KAY_GROUP_W-1:0] local_group = lk_group_valid ? lk_local_group : entry_group_reg[resp];

  always @(posedge clk) begin
    if (lookup_resp_valid) begin
      entry_protocol_bad_reg[resp] <= protocol_bad_now;
      entry_child_reg[resp]        <= rank_child;
      entry_local_group_reg[resp]  <= local_group;
      entry_epoch_reg[resp]        <= lk_epoch;
      entry_role_reg[resp]         <= lk_role;
      entry_children_reg[resp]     <= lk_children;
      entry_ptimeout_reg[resp]     <= lk_ptimeout;
      entry_retry_limit_reg[resp]  <= lk_retry_limit;
      entry_retry_delay_reg[resp]  <= lk_retry_delay;
      entry_reduce_reg[resp]       <= lk_reduce;
      entry_known_reg[resp]        <= known;
      entry_rank_ok_reg[resp]      <= rank_ok;
      entry_format_ok_reg[resp]    <= format_ok;
      entry_generation_reg[resp]   <= lk_generation;
      entry_quota_reg[resp]        <= lk_quota;
      entry_timeout_reg[resp]      <= lk_timeout;
      entry_out_fmt_reg[resp]      <= lk_out_fmt;
      entry_out_scale_reg[resp]    <= lk_out_scale;
      entry_sat_policy_reg[resp]   <= lk_sat_policy;
      entry_in_scale_reg[resp]     <= lk_in_scale;
      entry_member_count_reg[resp] <= member_count;
      entry_coll_reg[resp]         <= lk_coll;
      entry_gather_reg[resp]       <= gather;
      entry_parent_port_reg[resp]  <= lk_parent_port;
      entry_parent2_port_reg[resp] <= lk_parent2_port;
      entry_parent2_en_reg[resp]   <= lk_parent2_en;
      entry_link_reg[resp]         <= lk_alt_valid;
      entry_link_port_reg[resp]    <= lk_alt_valid ? lk_alt_of : THIS_PORT;
    end
  end

  // ==========================================================================
  // Chunk owner
  // ==========================================================================
  // A reduce-scatter or all-gather entry starts the owner at its lookup
  // response and is judged only once the owner has returned, a fixed number
  // of cycles later and in order. An allreduce entry needs no owner and is
  // judged from its lookup response, as before the collectives existed.

  wire owner_valid;
  wire [`KAY_RANK_W-1:0] owner_rank;
  wire [PEND_W-1:0] owner_tag;

  kay_owner #(
      .MAX_MEMBERS(MAX_MEMBERS),
      .TAG_W      (PEND_W)
  ) u_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(lookup_resp_valid && strided),
      .start_chunk(entry_chunk_reg[resp]),
      .start_count(lk_member_count),
      .start_tag  (resp),
      .owner_valid(owner_valid),
      .owner_rank (owner_rank),
      .owner_tag  (owner_tag)
  );

  wire [PENDING-1:0] owner_tag_hot = {{(PENDING - 1) {1'b0}}, 1'b1} << owner_tag;
  wire [PENDING-1:0] resp_hot = {{(PENDING - 1) {1'b0}}, 1'b1} << resp;
  wire [MAX_MEMBERS-1:0] owner_hot = {{(MAX_MEMBERS - 1) {1'b0}}, 1'b1} << owner_rank;
  wire owner_match = (entry_rank_reg[owner_tag] == {2'b00, owner_rank});

  always @(posedge clk) begin
    if (lookup_resp_valid) begin
      entry_owner_reg[resp]    <= {`KAY_RANK_W{1'b0}};
      entry_owner_ok_reg[resp] <= !gather;
    end
    if (owner_valid) begin
      entry_owner_reg[owner_tag]    <= owner_rank;
      entry_owner_ok_reg[owner_tag] <= !entry_gather_reg[owner_tag] || owner_match;
    end
  end

  // The member bitmap of an all-gather contribution is the owner's bit, so
  // the tracker completes the slot on the owner's contribution alone
  always @(posedge clk) begin
    if (lookup_resp_valid) begin
      entry_members_reg[resp] <= lk_members;
    end
    if (owner_valid && entry_gather_reg[owner_tag]) begin
      entry_members_reg[owner_tag] <= owner_hot;
    end
  end

  // ==========================================================================
  // Judgement
  // ==========================================================================

  reg [CREDIT_W-1:0] credit_reg;
  reg [`KAY_REASON_W-1:0] reason;

  wire protocol_bad = entry_protocol_bad_reg[head];

  // Judged and ready to pass, per entry. desc_valid reaches the tracker's
  // port arbiter, so it is taken from these flags through a one-hot head
  // rather than through the binary head, whose fan-out to every entry field
  // is large.
  reg [PENDING-1:0] head_hot_reg;
  reg [PENDING-1:0] entry_resolved_reg;
  reg [PENDING-1:0] entry_pass;
  reg [PENDING-1:0] entry_fault;

  integer pass_index;

  // An all-gather contribution with a clean header beat that passes the
  // header checks but not the payload checks goes to the tracker as a fault,
  // which answers it with an abort NACK. No other contributor would start
  // the chunk's timeout.
  always @(*) begin
    for (pass_index = 0; pass_index < PENDING; pass_index = pass_index + 1) begin
      entry_pass[pass_index] = !entry_errored_reg[pass_index] && !entry_length_reg[pass_index] &&
          !entry_keep_reg[pass_index] && !entry_protocol_bad_reg[pass_index] &&
          entry_known_reg[pass_index] && entry_rank_ok_reg[pass_index] &&
          entry_owner_ok_reg[pass_index] && entry_format_ok_reg[pass_index];
      entry_fault[pass_index] = entry_gather_reg[pass_index] &&
          !entry_header_user_reg[pass_index] && (entry_errored_reg[pass_index] ||
          entry_length_reg[pass_index] || entry_keep_reg[pass_index]) &&
          !entry_protocol_bad_reg[pass_index] && entry_known_reg[pass_index] &&
          entry_rank_ok_reg[pass_index] && entry_owner_ok_reg[pass_index] &&
          entry_format_ok_reg[pass_index];
    end
  end

  wire [PENDING-1:0] entry_ready = entry_resolved_reg & entry_complete_reg;
  wire [PENDING-1:0] entry_sent = entry_pass | entry_fault;
  wire head_ready = |(head_hot_reg & entry_ready);
  wire head_sent = |(head_hot_reg & entry_sent);
  wire head_fault = |(head_hot_reg & entry_fault);

  // Fault reason of the head, by the order of the checks. It is taken
  // through the one-hot head as desc_valid is.
  reg [`KAY_REASON_W-1:0] fault_reason;
  integer fault_index;

  always @(*) begin
    fault_reason = `KAY_RSN_ACCEPTED;
    for (fault_index = 0; fault_index < PENDING; fault_index = fault_index + 1) begin
      if (head_hot_reg[fault_index] && entry_fault[fault_index]) begin
        if (entry_errored_reg[fault_index]) begin
          fault_reason = fault_reason | `KAY_RSN_ERRORED;
        end else if (entry_length_reg[fault_index]) begin
          fault_reason = fault_reason | `KAY_RSN_LENGTH;
        end else begin
          fault_reason = fault_reason | `KAY_RSN_KEEP;
        end
      end
    end
  end

  always @(*) begin
    if (entry_errored_reg[head]) begin
      reason = `KAY_RSN_ERRORED;
    end else if (entry_length_reg[head]) begin
      reason = `KAY_RSN_LENGTH;
    end else if (entry_keep_reg[head]) begin
      reason = `KAY_RSN_KEEP;
    end else if (protocol_bad) begin
      reason = `KAY_RSN_PROTOCOL;
    end else if (!entry_known_reg[head]) begin
      reason = `KAY_RSN_UNKNOWN;
    end else if (!entry_rank_ok_reg[head] || !entry_owner_ok_reg[head]) begin
      reason = `KAY_RSN_RANK;
    end else if (!entry_format_ok_reg[head]) begin
      reason = `KAY_RSN_FORMAT;
    end else begin
      reason = `KAY_RSN_ACCEPTED;
    end
  end

  // A packet takes a credit when one is left and never waits for one. A
  // refusal without a credit is answered later through the replicator.
  wire credit_left = (credit_reg != {CREDIT_W{1'b0}});
  wire transfer = desc_valid && desc_ready;
  wire credit_taken = transfer && credit_left;

  // A drop waits for the statistics, and the packets behind it wait too
  wire drop_taken = drop_valid && drop_ready;
  wire fault_taken = transfer && head_fault;

  assign desc_valid = head_ready && head_sent;
  assign desc_credited = credit_left;
  assign desc_fault = fault_reason;
  assign rec_valid = transfer && !head_fault;
  assign drop_valid = head_ready && !head_sent;
  assign pop = transfer || drop_taken;

  // Descriptor and record
  assign desc_opcode = entry_opcode_reg[head];
  assign desc_group = entry_local_group_reg[head];
  assign desc_chunk = entry_chunk_reg[head];
  assign desc_rank = entry_rank_reg[head][`KAY_RANK_W-1:0];
  assign desc_count = entry_count_reg[head];
  assign desc_generation = entry_generation_reg[head];
  assign desc_members = entry_members_reg[head];
  assign desc_quota = entry_quota_reg[head];
  assign desc_timeout = entry_timeout_reg[head];
  assign desc_out_fmt = entry_out_fmt_reg[head];
  assign desc_out_scale = entry_out_scale_reg[head];
  assign desc_sat_policy = entry_sat_policy_reg[head];
  assign desc_wire_group = entry_group_reg[head];
  assign desc_epoch = entry_epoch_reg[head];
  assign desc_child = entry_child_reg[head];
  assign desc_ecc_flag = entry_ecc_flag_reg[head];
  assign desc_role = entry_role_reg[head];
  assign desc_children = entry_children_reg[head];
  assign desc_ptimeout = entry_ptimeout_reg[head];
  assign desc_retry_limit = entry_retry_limit_reg[head];
  assign desc_retry_delay = entry_retry_delay_reg[head];
  assign desc_reduce = entry_reduce_reg[head];
  assign desc_coll = entry_coll_reg[head];
  assign desc_owner = entry_owner_reg[head];

  // Second tree fields
  assign desc_parent_port = entry_parent_port_reg[head];
  assign desc_parent2_port = entry_parent2_port_reg[head];
  assign desc_parent2_en = entry_parent2_en_reg[head];
  assign desc_held = entry_held_reg[head];
  assign desc_link_gen = entry_link_gen_reg[head];
  assign desc_link = entry_link_reg[head];
  assign desc_link_port = entry_link_port_reg[head];

  // A partial for the parent is neither scaled nor checked for overflow
  // here. The parent's result is checked when it is written.
  wire head_result = (entry_opcode_reg[head] == `KAY_OP_RESULT);
  wire head_partial = (entry_opcode_reg[head] == `KAY_OP_CONTRIB) &&
      (entry_role_reg[head] != `KAY_ROLE_ROOT);

  assign rec_blocks = entry_list_reg[head];
  assign rec_count = entry_count_reg[head];
  assign rec_fmt = entry_format_reg[head][`KAY_FMT_W-1:0];
  assign rec_in_scale = entry_in_scale_reg[head];
  assign rec_member_count = entry_member_count_reg[head];
  assign rec_out_fmt = head_partial ? `KAY_FMT_FP32 : entry_out_fmt_reg[head];
  assign rec_out_scale = head_partial ? {`KAY_SCALE_W{1'b0}} : entry_out_scale_reg[head];
  assign rec_kind = head_result ? `KAY_OPK_RESULT : `KAY_OPK_ADD;
  assign rec_reduce = entry_reduce_reg[head];
  assign rec_range = entry_range_flag_reg[head] && (head_result || entry_child_reg[head]);

  // Drop event. A drop and a fault descriptor return the packet's blocks.
  assign drop_reason = reason;
  assign drop_group = entry_local_group_reg[head];
  assign drop_chunk = entry_chunk_reg[head];
  assign drop_rank = entry_rank_reg[head];
  assign pb_free_mask = (drop_taken || fault_taken) ? entry_mask_reg[head] : {BLOCKS{1'b0}};

  // ==========================================================================
  // Pointers and credits
  // ==========================================================================

  wire [1:0] credit_returned = {1'b0, credit_tracker} + {1'b0, credit_egress};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_ptr_reg <= {PTR_W{1'b0}};
      resp_ptr_reg <= {PTR_W{1'b0}};
      head_ptr_reg <= {PTR_W{1'b0}};
      credit_reg <= CREDIT_FULL;
      head_hot_reg <= {{(PENDING - 1) {1'b0}}, 1'b1};
      entry_resolved_reg <= {PENDING{1'b0}};
    end else begin
      if (pop) begin
        head_hot_reg <= {head_hot_reg[PENDING-2:0], head_hot_reg[PENDING-1]};
      end
      entry_resolved_reg <= (entry_resolved_reg & ~({PENDING{pop}} & head_hot_reg))
          | ({PENDING{owner_valid}} & owner_tag_hot)
          | ({PENDING{lookup_resp_valid && !strided}} & resp_hot);
      if (lookup_req_valid && lookup_req_ready) begin
        req_ptr_reg <= req_ptr_reg + PTR_ONE;
      end
      if (lookup_resp_valid) begin
        resp_ptr_reg <= resp_ptr_reg + PTR_ONE;
      end
      if (pop) begin
        head_ptr_reg <= head_ptr_reg + PTR_ONE;
      end
      credit_reg <= credit_reg + {2'b00, credit_returned} - {{(CREDIT_W - 1) {1'b0}}, credit_taken};
    end
  end

endmodule

`default_nettype wire
