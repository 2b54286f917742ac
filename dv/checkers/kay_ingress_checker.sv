// ============================================================================
// kay_ingress_checker.sv
// Assertions for the ingress handshakes, credits, scales and owner
// ============================================================================

`include "kay_defs.vh"

module kay_ingress_checker #(
    parameter int LANES       = 128,
    parameter int MAX_MEMBERS = 64,
    parameter int PORT_INDEX  = 0
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          s_axis_tvalid,
    input logic                                          s_axis_tready,
    input logic                                          expect_header_reg,
    input logic                                          lookup_req_valid,
    input logic                                          lookup_req_ready,
    input logic [                      `KAY_GROUP_W-1:0] lookup_req_group,
    input logic                                          lookup_resp_valid,
    input logic                                          pb_alloc_avail,
    input logic [                   `KAY_PB_BLOCK_W-1:0] pb_alloc_block,
    input logic                                          pb_alloc_en,
    input logic                                          pb_wr_en,
    input logic [                   `KAY_PB_BLOCK_W-1:0] pb_wr_block,
    input logic [                           LANES/4-1:0] pb_wr_side,
    input logic [                    `KAY_PB_BLOCKS-1:0] pb_free_mask,
    input logic                                          desc_valid,
    input logic                                          desc_ready,
    input logic [                                   3:0] desc_opcode,
    input logic [                      `KAY_GROUP_W-1:0] desc_group,
    input logic [                      `KAY_CHUNK_W-1:0] desc_chunk,
    input logic [                       `KAY_RANK_W-1:0] desc_rank,
    input logic [                      `KAY_COUNT_W-1:0] desc_count,
    input logic [                        `KAY_GEN_W-1:0] desc_generation,
    input logic [                       MAX_MEMBERS-1:0] desc_members,
    input logic                                          desc_credited,
    input logic [                     `KAY_REDUCE_W-1:0] desc_reduce,
    input logic [                       `KAY_COLL_W-1:0] desc_coll,
    input logic [                       `KAY_RANK_W-1:0] desc_owner,
    input logic [                     `KAY_REASON_W-1:0] desc_fault,
    input logic [                       `KAY_PORT_W-1:0] desc_parent_port,
    input logic [                       `KAY_PORT_W-1:0] desc_parent2_port,
    input logic                                          desc_parent2_en,
    input logic                                          desc_link,
    input logic [                       `KAY_PORT_W-1:0] desc_link_port,
    input logic [                     `KAY_REDUCE_W-1:0] rec_reduce,
    input logic [                    `KAY_MEMBERS_W-1:0] rec_member_count,
    input logic                                          format_match,
    input logic                                          format_ok,
    input logic                                          format_checked,
    input logic [                                   3:0] resp_opcode,
    input logic [                     `KAY_REDUCE_W-1:0] lk_reduce,
    input logic [                        `KAY_FMT_W-1:0] lk_out_fmt,
    input logic [                       `KAY_COLL_W-1:0] lk_coll,
    input logic [                    `KAY_MEMBERS_W-1:0] lk_member_count,
    input logic                                          rank_ok,
    input logic                                          gather,
    input logic                                          owner_valid,
    input logic [                                   1:0] owner_tag,
    input logic                                          owner_match,
    input logic [                                   3:0] entry_resolved_reg,
    input logic                                          head_fault,
    input logic                                          rec_valid,
    input logic [`KAY_PB_PKT_BLOCKS*`KAY_PB_BLOCK_W-1:0] rec_blocks,
    input logic                                          credit_tracker,
    input logic                                          credit_egress,
    input logic                                          drop_valid,
    input logic                                          drop_ready,
    input logic [                      `KAY_GROUP_W-1:0] drop_group,
    input logic [                      `KAY_CHUNK_W-1:0] drop_chunk,
    input logic [                                   7:0] drop_rank,
    input logic                                          desc_child,
    input logic                                          rec_kind,
    input logic                                          rec_range,
    input logic [                      `KAY_COUNT_W-1:0] rec_count,
    input logic [                     `KAY_REASON_W-1:0] drop_reason,
    input logic [                                   3:0] credit_reg,
    input logic [                                   2:0] reserved_reg,
    input logic [                                   2:0] req_ptr_reg,
    input logic [                                   2:0] resp_ptr_reg,
    input logic [                                   2:0] head_ptr_reg,
    input logic [                                   2:0] tail_ptr_reg,
    input logic [                                   1:0] resp,
    input logic                                          head_ready,
    input logic [                                   3:0] head_hot_reg,
    input logic [                                   1:0] head,
    input logic                                          beat_header,
    input logic                                          beat_last_reg,
    input logic                                          beat_user_reg,
    input logic [                           LANES*8-1:0] beat_data_reg,
    input logic [                             LANES-1:0] beat_keep_reg,
    input logic [                                   3:0] header_format,
    input logic [                                  15:0] header_count,
    input logic                                          header_only,
    input logic                                          keep_reg,
    input logic                                          final_beat,
    input logic [                                   5:0] stored_reg
);

  localparam int CREDITS = 8;
  localparam int PENDING = 4;
  localparam int SIDE_W = LANES / 4;
  localparam int SIDE_BYTES = LANES / 32;
  localparam int SCALE_BYTES = LANES / 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  a_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axis_tready)
  else $error("ingress %0d: tready high in reset", PORT_INDEX);

  // Lookup request handshake
  a_lookup_hold :
  assert property (rst_n && lookup_req_valid && !lookup_req_ready |=> lookup_req_valid && $stable(
      lookup_req_group
  ))
  else $error("ingress %0d: lookup request withdrawn or changed", PORT_INDEX);

  a_lookup_outstanding :
  assert property (lookup_resp_valid |-> resp_ptr_reg != req_ptr_reg)
  else $error("ingress %0d: lookup response with no request outstanding", PORT_INDEX);

  // Descriptor handshake
  a_desc_hold :
  assert property (rst_n && desc_valid && !desc_ready |=> desc_valid && $stable(
      {desc_opcode, desc_group, desc_chunk, desc_rank, desc_count, desc_generation, desc_members,
       desc_reduce, desc_coll, desc_owner, desc_fault}
  ))
  else $error("ingress %0d: descriptor withdrawn or changed", PORT_INDEX);

  a_desc_opcode :
  assert property (desc_valid |-> desc_opcode <= `KAY_OP_ACK)
  else $error("ingress %0d: descriptor with opcode %0d", PORT_INDEX, desc_opcode);

  a_desc_ack_child :
  assert property (desc_valid && desc_opcode == `KAY_OP_ACK |-> desc_child)
  else $error("ingress %0d: acknowledgement from a member that is not a child", PORT_INDEX);

  a_record_kind :
  assert property (rec_valid |-> rec_kind == (desc_opcode == `KAY_OP_RESULT))
  else $error("ingress %0d: record kind %0d for opcode %0d", PORT_INDEX, rec_kind, desc_opcode);

  a_record_count :
  assert property (rec_valid |-> rec_count == desc_count)
  else $error("ingress %0d: record count differs from the descriptor", PORT_INDEX);

  a_desc_reduce :
  assert property (desc_valid |-> desc_reduce inside {`KAY_REDUCE_SUM, `KAY_REDUCE_MIN, `KAY_REDUCE_MAX,
                                                       `KAY_REDUCE_EXACT})
  else $error("ingress %0d: descriptor with operator %0d", PORT_INDEX, desc_reduce);

  a_record_reduce :
  assert property (rec_valid |-> rec_reduce == desc_reduce)
  else $error("ingress %0d: record operator differs from the descriptor", PORT_INDEX);

  a_desc_rank :
  assert property (desc_valid |-> desc_rank < MAX_MEMBERS)
  else $error("ingress %0d: descriptor rank %0d out of range", PORT_INDEX, desc_rank);

  a_desc_count :
  assert property (desc_valid && desc_fault == `KAY_RSN_ACCEPTED && desc_opcode <= `KAY_OP_RESULT
                   |-> desc_count != 0 && desc_count <= 16 * LANES)
  else $error("ingress %0d: descriptor count %0d out of range", PORT_INDEX, desc_count);

  a_desc_header_only :
  assert property (desc_valid && desc_opcode > `KAY_OP_RESULT |-> desc_count == 0 &&
                   rec_blocks == '0)
  else $error("ingress %0d: header-only descriptor with count %0d", PORT_INDEX, desc_count);

  a_record_with_desc :
  assert property (rec_valid == (desc_valid && desc_ready && desc_fault == `KAY_RSN_ACCEPTED))
  else $error("ingress %0d: lane record apart from the descriptor transfer", PORT_INDEX);

  // Drops
  a_drop_alone :
  assert property (!(drop_valid && desc_valid))
  else $error("ingress %0d: drop and descriptor together", PORT_INDEX);

  a_drop_reason :
  assert property (drop_valid |-> drop_reason >= `KAY_RSN_ERRORED && drop_reason <= `KAY_RSN_FORMAT)
  else $error("ingress %0d: drop reason %0d", PORT_INDEX, drop_reason);

  a_drop_length_opcode :
  assert property (drop_valid && drop_reason == `KAY_RSN_LENGTH |-> desc_opcode <= `KAY_OP_STATUS)
  else $error("ingress %0d: length drop for reserved opcode %0d", PORT_INDEX, desc_opcode);

  a_free_with_drop :
  assert property (pb_free_mask != '0 |-> (drop_valid && drop_ready) ||
                   (desc_valid && desc_ready && desc_fault != `KAY_RSN_ACCEPTED))
  else $error("ingress %0d: blocks freed without a drop or a fault", PORT_INDEX);

  a_drop_hold :
  assert property (rst_n && drop_valid && !drop_ready |=> drop_valid && $stable(
      {drop_reason, drop_group, drop_chunk, drop_rank}
  ))
  else $error("ingress %0d: drop withdrawn or changed while held", PORT_INDEX);

  // Credits
  a_credit_range :
  assert property (credit_reg <= CREDITS)
  else $error("ingress %0d: %0d credits", PORT_INDEX, credit_reg);

  a_credited :
  assert property (desc_valid |-> desc_credited == (credit_reg != 0))
  else
    $error(
        "ingress %0d: descriptor credited %0d with %0d credits",
        PORT_INDEX,
        desc_credited,
        credit_reg
    );

  // A waiting descriptor may gain a credit, never lose it
  a_credit_kept :
  assert property (rst_n && desc_valid && !desc_ready && desc_credited |=> desc_credited)
  else $error("ingress %0d: waiting descriptor lost its credit", PORT_INDEX);

  a_credit_return :
  assert property (credit_tracker || credit_egress |-> credit_reg < CREDITS)
  else $error("ingress %0d: credit returned while every credit is held", PORT_INDEX);

  // Buffer use
  a_alloc_avail :
  assert property (pb_alloc_en |-> pb_alloc_avail)
  else $error("ingress %0d: block taken with none free", PORT_INDEX);

  a_alloc_write :
  assert property (pb_alloc_en |-> pb_wr_en && pb_wr_block == pb_alloc_block)
  else $error("ingress %0d: allocated block not written", PORT_INDEX);

  // Pending entries
  a_reserved_range :
  assert property (reserved_reg <= PENDING)
  else $error("ingress %0d: %0d entries reserved", PORT_INDEX, reserved_reg);

  a_pointer_order :
  assert property (3'(tail_ptr_reg - req_ptr_reg) <= 3'(tail_ptr_reg - resp_ptr_reg) &&
                   3'(tail_ptr_reg - resp_ptr_reg) <= 3'(tail_ptr_reg - head_ptr_reg) &&
                   3'(tail_ptr_reg - head_ptr_reg) <= PENDING)
  else $error("ingress %0d: pending pointers out of order", PORT_INDEX);

  // The one-hot head and the per-entry pass and fault flags give the
  // judgement of the binary head
  a_head_hot :
  assert property (head_hot_reg == 4'(1 << head_ptr_reg[1:0]))
  else $error("ingress %0d: one-hot head %b, head pointer %0d", PORT_INDEX, head_hot_reg, head_ptr_reg);

  wire pass = (drop_reason == `KAY_RSN_ACCEPTED);

  a_desc_valid_judged :
  assert property (desc_valid == (head_ready && (pass || head_fault)))
  else $error("ingress %0d: desc_valid %0b against head ready %0b, pass %0b and fault %0b",
              PORT_INDEX, desc_valid, head_ready, pass, head_fault);

  a_drop_valid_judged :
  assert property (drop_valid == (head_ready && !pass && !head_fault))
  else $error("ingress %0d: drop_valid %0b against head ready %0b, pass %0b and fault %0b",
              PORT_INDEX, drop_valid, head_ready, pass, head_fault);

  a_fault_judged :
  assert property (desc_valid && head_fault |-> desc_fault == drop_reason)
  else $error("ingress %0d: fault %0d against reason %0d", PORT_INDEX, desc_fault, drop_reason);

  a_header_entry :
  assert property (s_axis_tvalid && s_axis_tready && expect_header_reg |-> reserved_reg < PENDING)
  else $error("ingress %0d: header accepted with every entry taken", PORT_INDEX);

  a_record_range :
  assert property (rec_valid && rec_range |-> desc_opcode == `KAY_OP_RESULT ||
                   (desc_opcode == `KAY_OP_CONTRIB && desc_child))
  else $error("ingress %0d: range flag in the record of opcode %0d, child %0b", PORT_INDEX,
              desc_opcode, desc_child);

  // ==========================================================================
  // MX scales
  // ==========================================================================

  // Scale byte k of an MX header is needed while 32k is below its count
  logic header_mx;
  logic scale_missing;

  always_comb begin
    header_mx = (header_format == 4'd5) || (header_format == 4'd6);
    scale_missing = 1'b0;
    for (int block = 0; block < SCALE_BYTES; block++) begin
      if (header_mx && !header_only && block * 32 < header_count &&
          !beat_keep_reg[`KAY_HDR_BYTES+block]) begin
        scale_missing = 1'b1;
      end
    end
  end

  a_scale_keep :
  assert property (beat_header && !beat_last_reg && scale_missing |=> keep_reg)
  else $error("ingress %0d: MX header without tkeep on a needed scale byte passed", PORT_INDEX);

  // The packet being received, taken from its header
  logic packet_mx;
  logic packet_wide;
  logic [15:0] packet_count;
  logic [8*SCALE_BYTES-1:0] packet_scales;
  logic [SIDE_W-1:0] row_scales;

  always_ff @(posedge clk) begin
    if (beat_header) begin
      packet_mx <= header_mx;
      packet_wide <= (header_format == 4'd3) || (header_format == 4'd4);
      packet_count <= header_count;
      packet_scales <= beat_data_reg[`KAY_HDR_SCALES_LSB+:8*SCALE_BYTES];
    end
  end

  // Payload beat k of an MX packet is row k, which carries blocks k x LANES/32 and up
  always_comb begin
    row_scales = '0;
    for (int slot = 0; slot < SIDE_BYTES; slot++) begin
      int block;
      block = int'(stored_reg) * SIDE_BYTES + slot;
      if (packet_mx && block < SCALE_BYTES && block * 32 < packet_count) begin
        row_scales[slot*8+:8] = packet_scales[block*8+:8];
      end
    end
  end

  a_side_row :
  assert property (pb_wr_en |-> pb_wr_side == row_scales)
  else $error("ingress %0d: side word %h at payload beat %0d, expected %h", PORT_INDEX,
              pb_wr_side, stored_reg, row_scales);

  // ==========================================================================
  // Operator, exact flag and output format
  // ==========================================================================

  // Header fields of each pending packet, as received
  logic [`KAY_REDUCE_W-1:0] wire_reduce[PENDING];
  logic [   `KAY_FMT_W-1:0] wire_out_fmt[PENDING];
  logic [  `KAY_COLL_W-1:0] wire_coll[PENDING];
  logic                     header_user[PENDING];

  always_ff @(posedge clk) begin
    if (beat_header) begin
      wire_reduce[tail_ptr_reg[1:0]]  <= beat_data_reg[`KAY_HDR_REDUCE];
      wire_out_fmt[tail_ptr_reg[1:0]] <= beat_data_reg[`KAY_HDR_OUT_FMT];
      wire_coll[tail_ptr_reg[1:0]]    <= beat_data_reg[`KAY_HDR_COLL];
      header_user[tail_ptr_reg[1:0]]  <= beat_user_reg;
    end
  end

  wire reduce_same = (wire_reduce[resp] == lk_reduce);
  wire exact_only = (wire_reduce[resp][1:0] == lk_reduce[1:0]) && !reduce_same;
  wire out_fmt_used = (resp_opcode == `KAY_OP_RESULT) && lk_reduce[`KAY_REDUCE_EXACT_BIT];
  wire out_fmt_same = (wire_out_fmt[resp] == lk_out_fmt);
  wire coll_same = (wire_coll[resp] == lk_coll);

  a_format_fields :
  assert property (lookup_resp_valid |-> format_ok == (!format_checked ||
                   (format_match && reduce_same && coll_same && (!out_fmt_used || out_fmt_same))))
  else
    $error(
        "ingress %0d: format %0b, opcode %0d, operator %0d/%0d, out_fmt %0d/%0d, coll %0d/%0d",
        PORT_INDEX,
        $sampled(format_ok),
        $sampled(resp_opcode),
        $sampled(wire_reduce[resp]),
        $sampled(lk_reduce),
        $sampled(wire_out_fmt[resp]),
        $sampled(lk_out_fmt),
        $sampled(wire_coll[resp]),
        $sampled(lk_coll)
    );

  // ==========================================================================
  // Owner and fault descriptors
  // ==========================================================================

  localparam int OWNER_LATENCY = 3;

  // Member count of each pending packet's group, as looked up
  logic [`KAY_MEMBERS_W-1:0] group_count[PENDING];

  always_ff @(posedge clk) begin
    if (lookup_resp_valid) begin
      group_count[resp] <= lk_member_count;
    end
  end

  // Only reduce-scatter and all-gather entries start the owner
  wire owner_start = lookup_resp_valid && (lk_coll != `KAY_COLL_ALLREDUCE);

  a_owner_latency :
  assert property (owner_start |-> ##OWNER_LATENCY owner_valid && owner_tag == $past(
      resp, OWNER_LATENCY
  ))
  else $error("ingress %0d: owner not back %0d cycles after the lookup", PORT_INDEX, OWNER_LATENCY);

  a_owner_started :
  assert property (owner_valid |-> $past(owner_start, OWNER_LATENCY))
  else $error("ingress %0d: owner with no lookup response before it", PORT_INDEX);

  a_owner_once :
  assert property (owner_valid |-> !entry_resolved_reg[owner_tag])
  else $error("ingress %0d: owner returned to entry %0d twice", PORT_INDEX, owner_tag);

  a_desc_owner_range :
  assert property (desc_valid && desc_coll != `KAY_COLL_ALLREDUCE && group_count[head] != 0 |->
                   desc_owner < group_count[head])
  else
    $error("ingress %0d: owner %0d of a group of %0d members", PORT_INDEX, $sampled(desc_owner),
           $sampled(group_count[head]));

  a_desc_owner :
  assert property (desc_valid && desc_coll != `KAY_COLL_ALLREDUCE && group_count[head] != 0 |->
                   desc_owner == desc_chunk % group_count[head])
  else
    $error(
        "ingress %0d: owner %0d of chunk %0d in a group of %0d members",
        PORT_INDEX,
        $sampled(desc_owner),
        $sampled(desc_chunk),
        $sampled(group_count[head])
    );

  a_gather_owner :
  assert property (desc_valid && desc_coll == `KAY_COLL_GATHER && desc_opcode == `KAY_OP_CONTRIB |->
                   desc_rank == desc_owner && desc_members == MAX_MEMBERS'(1) << desc_owner)
  else
    $error(
        "ingress %0d: all-gather contribution of rank %0d to owner %0d with members %h",
        PORT_INDEX,
        $sampled(desc_rank),
        $sampled(desc_owner),
        $sampled(desc_members)
    );

  a_gather_record :
  assert property (rec_valid && desc_coll == `KAY_COLL_GATHER |-> rec_member_count == 1)
  else
    $error("ingress %0d: all-gather record with member count %0d", PORT_INDEX,
           $sampled(rec_member_count));

  a_fault_reason :
  assert property (desc_valid |-> desc_fault inside {`KAY_RSN_ACCEPTED, `KAY_RSN_ERRORED,
                                                     `KAY_RSN_LENGTH, `KAY_RSN_KEEP})
  else $error("ingress %0d: descriptor with fault %0d", PORT_INDEX, $sampled(desc_fault));

  a_fault_gather :
  assert property (desc_valid && desc_fault != `KAY_RSN_ACCEPTED |->
                   desc_coll == `KAY_COLL_GATHER && desc_opcode == `KAY_OP_CONTRIB)
  else
    $error(
        "ingress %0d: fault %0d for collective %0d opcode %0d",
        PORT_INDEX,
        $sampled(desc_fault),
        $sampled(desc_coll),
        $sampled(desc_opcode)
    );

  a_fault_no_record :
  assert property (desc_valid && desc_ready && desc_fault != `KAY_RSN_ACCEPTED |-> !rec_valid)
  else $error("ingress %0d: lane record with a fault descriptor", PORT_INDEX);

  a_fault_clean_header :
  assert property (desc_valid && desc_fault != `KAY_RSN_ACCEPTED |-> !header_user[head])
  else $error("ingress %0d: fault descriptor for a header beat with tuser", PORT_INDEX);

  // ==========================================================================
  // Second tree
  // ==========================================================================

  localparam logic [`KAY_PORT_W-1:0] THIS_PORT = `KAY_PORT_W'(PORT_INDEX);

  wire desc_down = desc_opcode inside {`KAY_OP_RESULT, `KAY_OP_NACK_BUSY, `KAY_OP_NACK_ABORT,
                                       `KAY_OP_NACK_DRAIN};
  wire on_second_parent = desc_parent2_en && (desc_parent2_port == THIS_PORT);

  // The parent's packets pass on the parent port or the enabled second one
  a_parent_port :
  assert property (desc_valid && desc_down |-> desc_parent_port == THIS_PORT || on_second_parent)
  else $error("ingress %0d: packet from the parent passed on another port", PORT_INDEX);

  // A packet that did not come by a second port names this port
  a_link_port :
  assert property (desc_valid && !desc_link |-> desc_link_port == THIS_PORT)
  else $error("ingress %0d: first-link packet names port %0d", PORT_INDEX,
              $sampled(desc_link_port));

  c_child_on_second_port :
  cover property (desc_valid && desc_ready && desc_link && desc_child &&
                  desc_opcode == `KAY_OP_CONTRIB);

  c_parent_on_second_port :
  cover property (desc_valid && desc_ready && desc_down && on_second_parent &&
                  desc_parent_port != THIS_PORT);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // The single cause of each pending packet's format drop, taken at its
  // lookup. Format is the last check, so a format drop with one cause was
  // caused by it alone.
  logic [PENDING-1:0] format_fine;
  logic [PENDING-1:0] exact_cause;
  logic [PENDING-1:0] out_fmt_cause;
  logic [PENDING-1:0] out_fmt_other;
  logic [PENDING-1:0] coll_cause;

  always_ff @(posedge clk) begin
    if (lookup_resp_valid) begin
      format_fine[resp] <= format_match && coll_same && (!out_fmt_used || out_fmt_same);
      exact_cause[resp] <= format_match && exact_only && coll_same &&
          (!out_fmt_used || out_fmt_same);
      out_fmt_cause[resp] <= format_match && reduce_same && coll_same && out_fmt_used &&
          !out_fmt_same;
      out_fmt_other[resp] <= !out_fmt_same;
      coll_cause[resp] <= format_match && reduce_same && !coll_same &&
          (!out_fmt_used || out_fmt_same);
    end
  end

  wire format_drop = drop_valid && drop_ready && drop_reason == `KAY_RSN_FORMAT;

  c_format_drop_reduce_only :
  cover property (format_drop && format_fine[head]);

  c_format_drop_exact_only :
  cover property (format_drop && exact_cause[head]);

  c_format_drop_out_fmt :
  cover property (format_drop && out_fmt_cause[head]);

  c_format_drop_coll :
  cover property (format_drop && coll_cause[head]);

  // A rank drop of an all-gather contribution whose rank is a member on this
  // port but not the chunk's owner
  logic [PENDING-1:0] rank_fine;
  logic [PENDING-1:0] owner_cause;

  always_ff @(posedge clk) begin
    if (lookup_resp_valid) begin
      rank_fine[resp] <= rank_ok && gather;
    end
    if (owner_valid) begin
      owner_cause[owner_tag] <= rank_fine[owner_tag] && !owner_match;
    end
  end

  c_rank_drop_owner :
  cover property (drop_valid && drop_ready && drop_reason == `KAY_RSN_RANK && owner_cause[head]);

  c_gather_accepted :
  cover property (rec_valid && desc_coll == `KAY_COLL_GATHER);

  c_scatter_accepted :
  cover property (rec_valid && desc_coll == `KAY_COLL_SCATTER);

  c_fault_errored :
  cover property (desc_valid && desc_ready && desc_fault == `KAY_RSN_ERRORED);

  c_fault_length :
  cover property (desc_valid && desc_ready && desc_fault == `KAY_RSN_LENGTH);

  c_fault_keep :
  cover property (desc_valid && desc_ready && desc_fault == `KAY_RSN_KEEP);

  c_fault_uncredited :
  cover property (desc_valid && desc_ready && desc_fault != `KAY_RSN_ACCEPTED && !desc_credited);

  // Another output format passes in a result of an ordinary group
  c_out_fmt_unchecked_result :
  cover property (rec_valid && desc_opcode == `KAY_OP_RESULT && !desc_reduce[`KAY_REDUCE_EXACT_BIT] &&
                  out_fmt_other[head]);

  // Whether each pending packet's header missed a scale byte only
  logic [PENDING-1:0] scale_only;

  always_ff @(posedge clk) begin
    if (beat_header) begin
      scale_only[tail_ptr_reg[1:0]] <= scale_missing && (beat_keep_reg[15:0] == 16'hFFFF);
    end
  end

  c_mx_keep_drop :
  cover property (drop_valid && drop_ready && drop_reason == `KAY_RSN_KEEP && scale_only[head]);

  c_side_scales :
  cover property (pb_wr_en && pb_wr_side != '0);

  c_side_scales_row_15 :
  cover property (pb_wr_en && stored_reg == 6'd15 && pb_wr_side != '0);

  c_wide_last_beat_ragged :
  cover property (pb_wr_en && packet_wide && final_beat && beat_keep_reg != '1);

  c_wide_beat_33 :
  cover property (pb_wr_en && packet_wide && stored_reg == 6'd31);

  c_ingress_range_partial :
  cover property (rec_valid && rec_range && desc_opcode == `KAY_OP_CONTRIB);

  c_ingress_range_result :
  cover property (rec_valid && rec_range && desc_opcode == `KAY_OP_RESULT);

endmodule

bind kay_ingress kay_ingress_checker #(
    .LANES      (LANES),
    .MAX_MEMBERS(MAX_MEMBERS),
    .PORT_INDEX (PORT_INDEX)
) u_ingress_checker (.*);
