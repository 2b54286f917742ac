// ============================================================================
// kay_tracker_cover.sv
// Cover points of the tracker decisions
// ============================================================================

`include "kay_defs.vh"

module kay_tracker_decide_cover (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      is_desc,
    input logic                      is_ctl,
    input logic                      is_abort,
    input logic                      is_fault,
    input logic                      ev_force,
    input logic                      slot_current,
    input logic                      ev_ctl_op,
    input logic                      ev_child,
    input logic                      ev_tree,
    input logic                      group_unknown,
    input logic                      group_draining,
    input logic                      has_parent,
    input logic                      is_result,
    input logic                      is_parent_nack,
    input logic                      is_ack,
    input logic                      hit,
    input logic                      hit_waiting,
    input logic                      hit_holding,
    input logic                      hit_retained,
    input logic                      chunk_finished,
    input logic                      rank_seen,
    input logic                      quota_reached,
    input logic                      quota_blocks,
    input logic                      at_base,
    input logic                      free_open,
    input logic                      in_window,
    input logic                      ev_exact,
    input logic                      quota_one_reached,
    input logic                      single_open,
    input logic                      pair_open,
    input logic                      half_first_open,
    input logic                      half_second_open,
    input logic                      half_after_take,
    input logic                      half_after_give,
    input logic                      free_apply,
    input logic                      cur_pair,
    input logic [               2:0] cur_state,
    input logic [               1:0] cur_status,
    input logic [`KAY_COUNT_W-1:0] ev_count,
    input logic [`KAY_COUNT_W-1:0] cur_count,
    input logic [`KAY_MEMBERS_W-1:0] cur_slots
);

  localparam logic [2:0] SLOT_ACCEPTING = 3'd0;
  localparam logic [2:0] SLOT_WAITING = 3'd3;
  localparam logic [2:0] SLOT_HOLDING = 3'd4;

  localparam int ROW_ROOT_PARENT = 18;
  localparam int ROW_FAULT = 19;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Decision row
  // ==========================================================================
  // Rows follow the tracker table in its order. A result or NACK for a root
  // group is a protocol drop ahead of rows 2 to 6 and gets a row of its own,
  // which has no cover point because ingress already drops such packets. A
  // fault descriptor is decided ahead of every row.

  int row;

  always_comb begin
    if (!is_desc) row = 0;
    else if (is_fault) row = ROW_FAULT;
    else if (group_unknown) row = 1;
    else if ((is_result || is_parent_nack) && !has_parent) row = ROW_ROOT_PARENT;
    else if (is_result && hit_waiting) row = 2;
    else if (is_result && (hit_holding || hit_retained || (!hit && chunk_finished))) row = 3;
    else if (is_result) row = 4;
    else if (is_parent_nack && hit_waiting) row = 5;
    else if (is_parent_nack) row = 6;
    else if (is_ack && hit_retained) row = 7;
    else if (is_ack) row = 8;
    else if (ev_child && hit_retained) row = 9;
    else if (chunk_finished) row = 10;
    else if (hit && cur_state != SLOT_ACCEPTING) row = 11;
    else if (hit && rank_seen) row = 12;
    else if (hit && ev_count != cur_count) row = 13;
    else if (hit) row = 14;
    else if (group_draining) row = 15;
    else if (quota_blocks || !free_open || !in_window) row = 16;
    else row = 17;
  end

  c_decide_row_1 :
  cover property (row == 1);
  c_decide_row_2 :
  cover property (row == 2);
  c_decide_row_3 :
  cover property (row == 3);
  c_decide_row_4 :
  cover property (row == 4);
  c_decide_row_5 :
  cover property (row == 5);
  c_decide_row_6 :
  cover property (row == 6);
  c_decide_row_7 :
  cover property (row == 7);
  c_decide_row_8 :
  cover property (row == 8);
  c_decide_row_9 :
  cover property (row == 9);
  c_decide_row_10 :
  cover property (row == 10);
  c_decide_row_11 :
  cover property (row == 11);
  c_decide_row_12 :
  cover property (row == 12);
  c_decide_row_13 :
  cover property (row == 13);
  c_decide_row_14 :
  cover property (row == 14);
  c_decide_row_15 :
  cover property (row == 15);
  c_decide_row_16 :
  cover property (row == 16);
  c_decide_row_17 :
  cover property (row == 17);

  // ==========================================================================
  // Refusals and exceptions
  // ==========================================================================

  c_busy_quota :
  cover property (row == 16 && quota_blocks);

  c_busy_no_slot :
  cover property (row == 16 && !free_open);

  c_busy_window :
  cover property (row == 16 && !in_window);

  c_decide_fault :
  cover property (row == ROW_FAULT);

  c_fault_on_hit :
  cover property (row == ROW_FAULT && hit);

  c_quota_base_exempt :
  cover property (row == 17 && quota_reached && ev_tree && at_base);

  // ==========================================================================
  // Slot pairs
  // ==========================================================================

  wire half_open = half_first_open || half_second_open || half_after_take || half_after_give;

  c_pair_alloc_with_half :
  cover property (row == 17 && ev_exact && half_open);

  c_pair_alloc_without_half :
  cover property (row == 17 && ev_exact && !half_open);

  // The ordinary preference keeps a free pair
  c_half_preferred :
  cover property (row == 17 && !ev_exact && half_open && pair_open);

  c_busy_pair_single_free :
  cover property (row == 16 && ev_exact && !quota_blocks && in_window && single_open);

  c_busy_pair_quota :
  cover property (row == 16 && ev_exact && quota_blocks && !quota_one_reached);

  c_pair_base_exempt :
  cover property (row == 17 && ev_exact && quota_reached && ev_tree && at_base);

  c_pair_free :
  cover property (free_apply && cur_pair);

  c_teardown_in_flight :
  cover property (is_ctl && ev_ctl_op == `KAY_CTL_TEARDOWN && cur_status == `KAY_GSTAT_ACTIVE &&
                  cur_slots != 0);

  // ==========================================================================
  // Forced aborts
  // ==========================================================================

  c_forced_abort_waiting :
  cover property (is_abort && ev_force && slot_current && cur_state == SLOT_WAITING);

  // The parent's result was taken first, so the abort is dropped
  c_forced_abort_holding :
  cover property (is_abort && ev_force && slot_current && cur_state == SLOT_HOLDING);

endmodule

module kay_chunk_tracker_cover (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abreq_valid,
    input logic                   abreq_force,
    input logic [`KAY_SLOT_W-1:0] abreq_slot,
    input logic                   full_valid,
    input logic [`KAY_SLOT_W-1:0] full_slot,
    input logic                   alloc_valid,
    input logic [`KAY_COLL_W-1:0] dec_coll
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A timeout's abort request is waiting while the last member is decided
  c_abort_meets_last_member :
  cover property (abreq_valid && !abreq_force && full_valid && full_slot == abreq_slot);

  // An all-gather chunk is full at its allocation
  c_gather_alloc_full :
  cover property (alloc_valid && dec_coll == `KAY_COLL_GATHER && full_valid);

endmodule

module kay_tracker_links_cover #(
    parameter int PORTS = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              update,
    input logic                              read_take_last,
    input logic                              take_last,
    input logic [                 PORTS-1:0] port_hit,
    input logic [                 PORTS-1:0] port_stale,
    input logic [                 PORTS-1:0] cur_bits,
    input logic [PORTS*`KAY_LINK_GEN_W-1:0] cur_gens,
    input logic                              ev_link,
    input logic [     `KAY_LINK_GEN_W-1:0] ev_link_gen,
    input logic [         `KAY_PORT_W-1:0] ev_port,
    input logic [         `KAY_PORT_W-1:0] ev_parent2_port,
    input logic                              result_moved,
    input logic                              reack_both,
    input logic                              uplink
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire fresh = update && |(port_hit & ~port_stale);
  wire bit_was_set = |(port_hit & cur_bits);

  // Stored generation of the partial's port
  logic [`KAY_LINK_GEN_W-1:0] stored_gen;

  always_comb begin
    stored_gen = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_hit[p]) stored_gen = cur_gens[p*`KAY_LINK_GEN_W+:`KAY_LINK_GEN_W];
    end
  end

  // ==========================================================================
  // Port bits
  // ==========================================================================

  c_port_bit_to_second :
  cover property (fresh && ev_link && !bit_was_set);

  c_port_bit_to_first :
  cover property (fresh && !ev_link && bit_was_set);

  c_port_bit_stale_kept :
  cover property (update && |(port_hit & port_stale));

  c_port_bit_gen_wrap :
  cover property (fresh && stored_gen == 2'd3 && ev_link_gen == 2'd0);

  c_port_bit_child_on_second :
  cover property (update && ev_link);

  // A partial of a group decided right behind another one of the same group,
  // and one decided two events behind it
  c_port_bit_after_last :
  cover property (update && take_last);

  c_port_bit_read_after_last :
  cover property (read_take_last ##1 update);

  // ==========================================================================
  // Acknowledgement mirror
  // ==========================================================================

  c_ack_moved_to_first :
  cover property (result_moved && !uplink);

  c_ack_moved_to_second :
  cover property (result_moved && uplink);

  c_ack_again_from_first :
  cover property (reack_both && ev_port != ev_parent2_port);

  c_ack_again_from_second :
  cover property (reack_both && ev_port == ev_parent2_port);

endmodule

bind kay_tracker_decide kay_tracker_decide_cover u_decide_cover (.*);

bind kay_chunk_tracker kay_chunk_tracker_cover u_tracker_cover (.*);

bind kay_tracker_links kay_tracker_links_cover #(.PORTS(PORTS)) u_links_cover (.*);
