// ============================================================================
// kay_completion_link_formal.sv
// Proof harness for the uplink of second-tree groups
// ============================================================================

`include "kay_defs.vh"

module kay_completion_link_formal #(
    parameter int SLOTS  = 2,
    parameter int GROUPS = 4
) (
    input logic                      clk,
    input logic                      alloc_valid,
    input logic [   `KAY_SLOT_W-1:0] alloc_slot,
    input logic [  `KAY_GROUP_W-1:0] alloc_group,
    input logic [`KAY_TIMEOUT_W-1:0] alloc_ptimeout,
    input logic [               2:0] alloc_parent_port,
    input logic [               2:0] alloc_parent2_port,
    input logic [         SLOTS-1:0] ask,
    input logic [         SLOTS-1:0] sent_link,
    input logic                      cmd_valid,
    input logic [  `KAY_GROUP_W-1:0] cmd_group,
    input logic                      cmd_load,
    input logic                      cmd_value,
    input logic [  `KAY_TIMEOUT_W:0] now_start
);

  localparam int TIME_W = `KAY_TIMEOUT_W + 1;

  logic                    rst_n = 1'b0;
  logic [      TIME_W-1:0] now_reg;
  logic [       SLOTS-1:0] busy;
  logic [      GROUPS-1:0] link_current;
  logic [    2*GROUPS-1:0] link_gen;
  logic                    tog_valid;
  logic [`KAY_GROUP_W-1:0] tog_group;
  logic [             2:0] tog_port;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // The count starts anywhere, so that the proof meets the era changes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= now_start;
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  kay_completion_link #(
      .SLOTS (SLOTS),
      .GROUPS(GROUPS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_group       (alloc_group),
      .alloc_ptimeout    (alloc_ptimeout),
      .alloc_parent_port (alloc_parent_port),
      .alloc_parent2_port(alloc_parent2_port),
      .ask               (ask),
      .sent_link         (sent_link),
      .busy              (busy),
      .cmd_valid         (cmd_valid),
      .cmd_group         (cmd_group),
      .cmd_load          (cmd_load),
      .cmd_value         (cmd_value),
      .now               (now_reg),
      .link_current      (link_current),
      .link_gen          (link_gen),
      .tog_valid         (tog_valid),
      .tog_group         (tog_group),
      .tog_port          (tog_port)
  );

  // Slots and groups within the build
  always_comb begin
    if (alloc_valid) assume (alloc_slot < SLOTS);
    assume (alloc_group < GROUPS);
    assume (cmd_group < GROUPS);
  end

  // Reachability: two toggles of a group, and a decision after the era
  // changes that follows a toggle
  logic [3:0] toggle_age_reg;
  logic [`KAY_GROUP_W-1:0] toggle_group_reg;
  logic era_crossed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      toggle_age_reg  <= '1;
      era_crossed_reg <= 1'b0;
    end else begin
      if (tog_valid) begin
        toggle_age_reg   <= '0;
        toggle_group_reg <= tog_group;
      end else if (toggle_age_reg != '1) begin
        toggle_age_reg <= toggle_age_reg + 1'b1;
      end
      if (u_dut.era_last && (toggle_age_reg != '1)) era_crossed_reg <= 1'b1;
    end
  end

  c_toggle_twice :
  cover property (@(posedge clk) rst_n && tog_valid && (toggle_age_reg != '1) &&
                  (tog_group == toggle_group_reg));

  c_era_change :
  cover property (@(posedge clk) rst_n && era_crossed_reg && u_dut.s3_live && !u_dut.s3_cmd_reg &&
                  u_dut.matched);

endmodule
