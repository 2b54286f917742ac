// ============================================================================
// kay_completion_timer_free.sv
// Proof stand-in for the timeout scanner, free expiry
// ============================================================================

`include "kay_defs.vh"

// Any watched slot may expire in any cycle, which covers every deadline the
// scanner could compute.
module kay_completion_timer #(
    parameter SLOTS = 64
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      wr_en,
    input  wire [   `KAY_SLOT_W-1:0] wr_slot,
    input  wire [`KAY_TIMEOUT_W-1:0] wr_timeout,
    input  wire                      tree_wr_en,
    input  wire [   `KAY_SLOT_W-1:0] tree_wr_slot,
    input  wire [`KAY_TIMEOUT_W-1:0] tree_wr_timeout,
    input  wire                      delay_wr_en,
    input  wire [   `KAY_SLOT_W-1:0] delay_wr_slot,
    input  wire [  `KAY_DELAY_W-1:0] delay_wr_timeout,
    input  wire [         SLOTS-1:0] watch,
    input  wire [         SLOTS-1:0] tree_watch,
    output wire                      expire_valid,
    output wire [   `KAY_SLOT_W-1:0] expire_slot
);

  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // Left undriven, so that the proof treats them as free inputs
  wire                   expire_free;
  wire [`KAY_SLOT_W-1:0] expire_choice;

  wire [SLOTS-1:0] watched = watch | tree_watch;

  assign expire_valid = expire_free && (expire_choice < SLOTS) && watched[expire_choice[ADDR_W-1:0]];
  assign expire_slot  = expire_choice;

endmodule
