// ============================================================================
// kay_completion_timer_free.sv
// Proof stand-in for the timeout scanner, free expiry
// ============================================================================

`include "kay_defs.vh"

// Any watched slot may expire in any cycle, which covers every deadline the
// scanner could compute.
module kay_completion_timer #(
    parameter SLOTS  = 64,
    parameter GROUPS = 256
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      wr_en,
    input  wire [   `KAY_SLOT_W-1:0] wr_slot,
    input  wire [`KAY_TIMEOUT_W-1:0] wr_timeout,
    input  wire [  `KAY_GROUP_W-1:0] wr_group,
    input  wire                      tree_wr_en,
    input  wire [   `KAY_SLOT_W-1:0] tree_wr_slot,
    input  wire [`KAY_TIMEOUT_W-1:0] tree_wr_timeout,
    input  wire                      delay_wr_en,
    input  wire [   `KAY_SLOT_W-1:0] delay_wr_slot,
    input  wire [  `KAY_DELAY_W-1:0] delay_wr_timeout,
    input  wire                      bound_wr_en,
    input  wire [   `KAY_SLOT_W-1:0] bound_wr_slot,
    input  wire [`KAY_TIMEOUT_W+`KAY_RETRY_W-1:0] bound_wr_length,
    input  wire [         SLOTS-1:0] watch,
    input  wire [         SLOTS-1:0] tree_watch,
    input  wire [         SLOTS-1:0] link_watch,
    input  wire [         SLOTS-1:0] link_sent,
    input  wire [        GROUPS-1:0] link_current,
    input  wire [         SLOTS-1:0] bound_watch,
    output wire                      expire_valid,
    output wire [   `KAY_SLOT_W-1:0] expire_slot,
    output wire                      expire_delay,
    output wire                      expire_link,
    output wire                      expire_bound,
    output wire [  `KAY_TIMEOUT_W:0] now
);

  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // Left undriven, so that the proof treats them as free inputs
  wire                   expire_free;
  wire [`KAY_SLOT_W-1:0] expire_choice;
  wire                   delay_free;
  wire                   link_free;
  wire                   bound_free;
  wire [`KAY_TIMEOUT_W:0] now_start;

  wire [SLOTS-1:0] watched = watch | tree_watch;
  wire chosen = (expire_choice < SLOTS);

  assign expire_valid = expire_free && chosen && watched[expire_choice[ADDR_W-1:0]];
  assign expire_slot  = expire_choice;
  assign expire_delay = delay_free;
  assign expire_link  = link_free && chosen && link_watch[expire_choice[ADDR_W-1:0]];
  assign expire_bound = bound_free && chosen && bound_watch[expire_choice[ADDR_W-1:0]];

  // The count starts anywhere
  reg [`KAY_TIMEOUT_W:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= now_start;
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  assign now = now_reg;

endmodule
