// ============================================================================
// kay_stats_rmw.v
// Per-group saturating counters in RAM, read-modify-write
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_stats_rmw #(
    parameter COUNTERS = 4
) (
    input wire clk,
    input wire rst_n,

    // Clear of every group, or of one
    input wire                    clear_all,
    input wire                    clear_one,
    input wire [`KAY_GROUP_W-1:0] clear_group,

    // Event, one per cycle
    input wire                    ev_valid,
    input wire [`KAY_GROUP_W-1:0] ev_group,
    input wire [    COUNTERS-1:0] ev_inc,

    // Host read, data two cycles later
    input  wire                    rd_en,
    input  wire [`KAY_GROUP_W-1:0] rd_group,
    output wire [ COUNTERS*32-1:0] rd_data
);

  localparam GROUPS = `KAY_GROUPS;
  localparam COUNT_W = 32;
  localparam WORD_W = COUNTERS * COUNT_W;

  // ==========================================================================
  // Presence bits
  // ==========================================================================
  // A group's word counts only once it has been written since the last clear,
  // so a clear is one cycle whatever the RAM holds.

  reg     [      GROUPS-1:0] present_reg;

  // Stage registers
  reg                        s1_valid_reg;
  reg     [`KAY_GROUP_W-1:0] s1_group_reg;
  reg     [    COUNTERS-1:0] s1_inc_reg;
  reg                        s1_present_reg;
  reg                        s1_rd_present_reg;
  reg     [`KAY_GROUP_W-1:0] s1_rd_group_reg;
  reg                        s2_valid_reg;
  reg     [`KAY_GROUP_W-1:0] s2_group_reg;
  reg     [      WORD_W-1:0] s2_value_reg;
  reg                        s3_valid_reg;
  reg     [`KAY_GROUP_W-1:0] s3_group_reg;
  reg     [      WORD_W-1:0] s3_value_reg;
  reg     [      WORD_W-1:0] rd_data_reg;

  wire                       s0_clear = clear_all || (clear_one && (clear_group == ev_group));
  wire                       s0_rd_clear = clear_all || (clear_one && (clear_group == rd_group));
  wire                       s1_clear = clear_all || (clear_one && (clear_group == s1_group_reg));
  wire                       s2_clear = clear_all || (clear_one && (clear_group == s2_group_reg));
  wire                       s2_write = s2_valid_reg && !s2_clear;

  integer                    group;
  always @(posedge clk) begin
    if (!rst_n) begin
      present_reg <= {GROUPS{1'b0}};
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (clear_all || (clear_one && (clear_group == group[`KAY_GROUP_W-1:0]))) begin
          present_reg[group] <= 1'b0;
        end else if (s2_write && (s2_group_reg == group[`KAY_GROUP_W-1:0])) begin
          present_reg[group] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Arrays
  // ==========================================================================
  // The second copy serves host reads, so that an event is never held back.

  wire [WORD_W-1:0] ev_rd_word;
  wire [WORD_W-1:0] host_rd_word;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(WORD_W)
  ) u_event_copy (
      .clk    (clk),
      .wr_en  (s2_write),
      .wr_addr(s2_group_reg),
      .wr_data(s2_value_reg),
      .rd_en  (ev_valid),
      .rd_addr(ev_group),
      .rd_data(ev_rd_word)
  );

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(WORD_W)
  ) u_host_copy (
      .clk    (clk),
      .wr_en  (s2_write),
      .wr_addr(s2_group_reg),
      .wr_data(s2_value_reg),
      .rd_en  (rd_en),
      .rd_addr(rd_group),
      .rd_data(host_rd_word)
  );

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  // S0 reads, S1 forwards and adds, S2 writes. The word in S2 is not yet in
  // the array and the one in S3 was written in the cycle of the S1 read, so
  // both are forwarded.

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= ev_valid;
      s2_valid_reg <= s1_valid_reg && !s1_clear;
      s3_valid_reg <= s2_write;
    end
  end

  always @(posedge clk) begin
    s1_group_reg      <= ev_group;
    s1_inc_reg        <= ev_inc;
    s1_present_reg    <= present_reg[ev_group] && !s0_clear;
    s1_rd_group_reg   <= rd_group;
    s1_rd_present_reg <= present_reg[rd_group] && !s0_rd_clear;
    s3_group_reg      <= s2_group_reg;
    s3_value_reg      <= s2_value_reg;
  end

  wire ev_from_s2 = s2_valid_reg && (s2_group_reg == s1_group_reg);
  wire ev_from_s3 = s3_valid_reg && (s3_group_reg == s1_group_reg);
  wire host_from_s2 = s2_valid_reg && (s2_group_reg == s1_rd_group_reg);
  wire host_from_s3 = s3_valid_reg && (s3_group_reg == s1_rd_group_reg);

  wire [WORD_W-1:0] ev_old = ev_from_s2 ? s2_value_reg : ev_from_s3 ? s3_value_reg :
      s1_present_reg ? ev_rd_word : {WORD_W{1'b0}};
  wire [WORD_W-1:0] host_old = host_from_s2 ? s2_value_reg : host_from_s3 ? s3_value_reg :
      s1_rd_present_reg ? host_rd_word : {WORD_W{1'b0}};

  // Saturating add
  reg [WORD_W-1:0] ev_new;
  reg [COUNT_W:0] sum;
  integer index;

  always @(*) begin
    for (index = 0; index < COUNTERS; index = index + 1) begin
      sum = {1'b0, ev_old[index*COUNT_W+:COUNT_W]} + {{COUNT_W{1'b0}}, s1_inc_reg[index]};
      ev_new[index*COUNT_W+:COUNT_W] = sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];
    end
  end

  always @(posedge clk) begin
    s2_group_reg <= s1_group_reg;
    s2_value_reg <= ev_new;
    rd_data_reg  <= host_old;
  end

  assign rd_data = rd_data_reg;

endmodule

`default_nettype wire
