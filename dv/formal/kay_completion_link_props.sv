// ============================================================================
// kay_completion_link_props.sv
// Uplink toggle and hold-off properties
// ============================================================================

`include "kay_defs.vh"

module kay_completion_link_props #(
    parameter int SLOTS  = 64,
    parameter int GROUPS = 256
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      toggle,
    input logic                      link_set,
    input logic                      load,
    input logic                      s3_live,
    input logic                      s3_cmd_reg,
    input logic [  `KAY_GROUP_W-1:0] s3_group_reg,
    input logic [`KAY_TIMEOUT_W-1:0] s3_ptimeout_reg,
    input logic                      matched,
    input logic [        GROUPS-1:0] link_current,
    input logic [      2*GROUPS-1:0] link_gen
);

  localparam int INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Cycles since a change are counted to two above the largest parent
  // timeout and then held
  localparam int SINCE_W = `KAY_TIMEOUT_W + 1;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  // The hold-off of a change lasts at least two cycles
  localparam logic [SINCE_W-1:0] SINCE_BYPASS = SINCE_W'(3);

  wire [INDEX_W-1:0] group_index = s3_group_reg[INDEX_W-1:0];
  wire change = toggle || link_set;

  logic [GROUPS-1:0] timed_reg;
  logic [SINCE_W-1:0] since_reg[GROUPS];
  logic [GROUPS-1:0] current_reg;
  logic [2*GROUPS-1:0] gen_reg;
  logic valid_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed_reg <= '0;
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= 1'b1;
      if (change) timed_reg[group_index] <= 1'b1;
      if (load) timed_reg[group_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    current_reg <= link_current;
    gen_reg <= link_gen;
    for (int group = 0; group < GROUPS; group++) begin
      if ((change || load) && (group_index == INDEX_W'(group))) begin
        since_reg[group] <= SINCE_W'(1);
      end else if (since_reg[group] != SINCE_MAX) begin
        since_reg[group] <= since_reg[group] + 1'b1;
      end
    end
  end

  wire [SINCE_W-1:0] since = since_reg[group_index];
  wire holding = timed_reg[group_index] && (since < {1'b0, s3_ptimeout_reg});
  wire free_to_toggle = !timed_reg[group_index] ||
      (!holding && (since >= SINCE_BYPASS));

  // No toggle within the hold-off of a toggle or LINK, so a burst of events
  // toggles a group once
  a_toggle_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) !(toggle && holding))
  else $error("%m: group %0d toggled %0d cycles after its last change", group_index, since);

  // Past the hold-off, however long ago the change, a decision on a slot
  // last sent on the current uplink toggles
  a_toggle_after_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s3_live && !s3_cmd_reg && matched && free_to_toggle) || toggle)
  else $error("%m: group %0d held %0d cycles after its last change", group_index, since);

  // One step per change: the uplink flips and the generation moves on, and
  // LOAD clears both
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    wire       here = (group_index == INDEX_W'(group));
    wire [1:0] gen_now = link_gen[2*group+:2];
    wire [1:0] gen_before = gen_reg[2*group+:2];

    a_group_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_reg ||
        ($past(change) && $past(here) ?
            (link_current[group] != current_reg[group]) && (gen_now == gen_before + 2'd1) :
         $past(load) && $past(here) ?
            !link_current[group] && (gen_now == 2'd0) :
            (link_current[group] == current_reg[group]) && (gen_now == gen_before)))
    else $error("%m: group %0d uplink %0d generation %0d after %0d %0d", group,
        link_current[group], gen_now, current_reg[group], gen_before);
  end

endmodule

bind kay_completion_link kay_completion_link_props #(
    .SLOTS (SLOTS),
    .GROUPS(GROUPS)
) u_completion_link_props (.*);
