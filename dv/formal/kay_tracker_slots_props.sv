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
    input logic [`KAY_GROUP_W-1:0] group_reg    [SLOTS],
    input logic [`KAY_CHUNK_W-1:0] chunk_reg    [SLOTS]
);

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

endmodule

bind kay_tracker_slots kay_tracker_slots_props #(.SLOTS(SLOTS)) u_tracker_slots_props (.*);
