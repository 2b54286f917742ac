// ============================================================================
// kay_tracker_slots_props.sv
// Exclusive ownership of the tracker slot CAM
// ============================================================================

`include "kay_defs.vh"

module kay_tracker_slots_props #(
    parameter int SLOTS = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       SLOTS-1:0] cam_valid_reg,
    input logic [       SLOTS-1:0] in_use_reg,
    input logic [       SLOTS-1:0] pair_reg,
    input logic [       SLOTS-1:0] search_match,
    input logic [`KAY_GROUP_W-1:0] group_reg    [SLOTS],
    input logic [`KAY_CHUNK_W-1:0] chunk_reg    [SLOTS],
    input logic [             2:0] state_reg    [SLOTS],
    input logic                    wr_en,
    input logic [ `KAY_SLOT_W-1:0] wr_slot,
    input logic                    wr_in_use,
    input logic [             2:0] wr_state
);

  localparam logic [2:0] SLOT_WAITING = 3'd3;
  localparam logic [2:0] SLOT_HOLDING = 3'd4;
  localparam logic [2:0] SLOT_RETAINED = 3'd5;

  // Valid entries that hold the key of a lower valid entry
  logic [SLOTS-1:0] shared;

  always_comb begin
    shared = '0;
    for (int upper = 1; upper < SLOTS; upper++) begin
      for (int lower = 0; lower < upper; lower++) begin
        if (cam_valid_reg[upper] && cam_valid_reg[lower] &&
            (group_reg[upper] == group_reg[lower]) && (chunk_reg[upper] == chunk_reg[lower])) begin
          shared[upper] = 1'b1;
        end
      end
    end
  end

  a_cam_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) shared == '0)
  else $error("%m: CAM entries %b share a group and chunk", shared);

  a_cam_held :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_valid_reg & ~in_use_reg) == '0)
  else $error("%m: CAM entries %b on free slots", cam_valid_reg & ~in_use_reg);

  // ==========================================================================
  // Slot pairs
  // ==========================================================================
  // An exact chunk holds its even slot with the pair bit, and its odd slot in
  // use with the pair bit and out of the CAM, reserved for as long.

  logic [SLOTS-1:0] holds_pair;
  logic [SLOTS-1:0] reserved;
  logic [SLOTS-1:0] unpaired;

  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      holds_pair[index] = !index[0] && in_use_reg[index] && pair_reg[index];
      reserved[index]   = index[0] && in_use_reg[index] && pair_reg[index];
    end
    for (int index = 0; index < SLOTS; index++) begin
      unpaired[index] = holds_pair[index] ? !reserved[index^1] :
                        reserved[index] ? !holds_pair[index^1] : 1'b0;
    end
  end

  a_pair_whole :
  assert property (@(posedge clk) disable iff (!rst_n) unpaired == '0)
  else $error("%m: slots %b hold half of a pair", unpaired);

  a_reserved_out_of_cam :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_valid_reg & reserved) == '0)
  else $error("%m: reserved slots %b in the CAM", cam_valid_reg & reserved);

  a_reserved_unmatched :
  assert property (@(posedge clk) disable iff (!rst_n) (search_match & reserved) == '0)
  else $error("%m: reserved slots %b matched a key", search_match & reserved);


  // State of the slot that the commit writes, before the write
  logic [2:0] written_state;
  logic written_in_use;

  always_comb begin
    written_state  = '0;
    written_in_use = 1'b0;
    for (int index = 0; index < SLOTS; index++) begin
      if (wr_slot == `KAY_SLOT_W'(index)) begin
        written_state  = state_reg[index];
        written_in_use = in_use_reg[index];
      end
    end
  end

  // The parent's result is taken only into a waiting slot
  a_hold_from_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_en && wr_in_use && (wr_state == SLOT_HOLDING)) || (written_state == SLOT_WAITING))
  else $error("%m: slot %0d holds a result from state %0d", wr_slot, written_state);

  // A holding slot is only freed. A forced abort that finds it holding is
  // dropped, because the parent's result was taken first.
  a_holding_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_en && written_in_use && (written_state == SLOT_HOLDING)) || !wr_in_use)
  else $error("%m: holding slot %0d written", wr_slot);

  // A retained slot is only freed
  a_retained_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_en && written_in_use && (written_state == SLOT_RETAINED)) || !wr_in_use)
  else $error("%m: retained slot %0d written", wr_slot);

endmodule

bind kay_tracker_slots kay_tracker_slots_props #(.SLOTS(SLOTS)) u_tracker_slots_props (.*);
