// ============================================================================
// kay_work_marks.v
// Per-port group marks with a rotating candidate search
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_work_marks #(
    parameter PORTS          = 8,
    parameter CLEAR_ON_SERVE = 1
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [             PORTS-1:0] set_valid,
    input  wire [      `KAY_GROUP_W-1:0] set_group,
    input  wire                          clear_valid,
    input  wire [      `KAY_GROUP_W-1:0] clear_group,
    input  wire [             PORTS-1:0] serve,
    input  wire [             PORTS-1:0] release_valid,
    input  wire [PORTS*`KAY_GROUP_W-1:0] release_group,
    output wire [ PORTS*`KAY_GROUPS-1:0] marks,
    output wire [             PORTS-1:0] cand_ready,
    output wire [PORTS*`KAY_GROUP_W-1:0] cand_group
);

  localparam GROUPS = `KAY_GROUPS;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam BLOCK = 16;
  localparam BLOCKS = GROUPS / BLOCK;

  reg  [ PORTS*GROUPS-1:0] mark_reg;
  reg  [        PORTS-1:0] cand_valid_reg;
  reg  [PORTS*GROUP_W-1:0] cand_group_reg;
  reg  [PORTS*GROUP_W-1:0] pointer_reg;
  reg  [        PORTS-1:0] moved_reg;
  reg  [        PORTS-1:0] dropped_reg;
  wire [        PORTS-1:0] dropped;
  wire [        PORTS-1:0] passed;

  wire [       GROUPS-1:0] set_hot;
  wire [       GROUPS-1:0] clear_hot;
  wire [ PORTS*GROUPS-1:0] mark_set;
  wire [ PORTS*GROUPS-1:0] mark_clear;
  wire [        PORTS-1:0] cand_found;
  wire [PORTS*GROUP_W-1:0] cand_index;

  // Lowest set bit of a 16-bit block
  function [3:0] first_set;
    input [BLOCK-1:0] bits;
    integer k;
    begin
      first_set = 4'd0;
      for (k = BLOCK - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          first_set = k[3:0];
        end
      end
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_decode
      localparam [31:0] GROUP_VALUE = g;
      assign set_hot[g]   = (set_group == GROUP_VALUE[GROUP_W-1:0]);
      assign clear_hot[g] = clear_valid && (clear_group == GROUP_VALUE[GROUP_W-1:0]);
    end
  endgenerate

  // ==========================================================================
  // Marks and candidate search
  // ==========================================================================

  genvar m;
  generate
    for (m = 0; m < PORTS; m = m + 1) begin : g_port
      wire [ GROUPS-1:0] port_marks = mark_reg[m*GROUPS+:GROUPS];
      wire [GROUP_W-1:0] pointer = pointer_reg[m*GROUP_W+:GROUP_W];

      genvar b;
      for (b = 0; b < GROUPS; b = b + 1) begin : g_bit
        localparam [31:0] BIT_VALUE = b;
        assign mark_set[m*GROUPS+b] = set_valid[m] && set_hot[b];
        if (CLEAR_ON_SERVE != 0) begin : g_serve
          assign mark_clear[m*GROUPS+b] = serve[m]
              && (cand_group_reg[m*GROUP_W+:GROUP_W] == BIT_VALUE[GROUP_W-1:0]);
        end else begin : g_release
          assign mark_clear[m*GROUPS+b] = release_valid[m]
              && (release_group[m*GROUP_W+:GROUP_W] == BIT_VALUE[GROUP_W-1:0]);
        end
      end

      // First mark at or after the pointer, two-level search
      wire [  GROUPS-1:0] ahead = port_marks & ({GROUPS{1'b1}} << pointer);
      wire [  BLOCKS-1:0] block_any;
      wire [BLOCKS*4-1:0] block_first;

      for (b = 0; b < BLOCKS; b = b + 1) begin : g_block
        assign block_any[b] = |ahead[b*BLOCK+:BLOCK];
        assign block_first[b*4+:4] = first_set(ahead[b*BLOCK+:BLOCK]);
      end

      wire [3:0] high = first_set(block_any);

      assign cand_found[m] = |block_any;
      assign cand_index[m*GROUP_W+:GROUP_W] = {high, block_first[high*4+:4]};

      // The candidate lags the marks by a cycle, so it is not offered in the
      // cycle after its serve, or after a clear or release of its group. A
      // dropped candidate moves the pointer on as a serve does, because a
      // group loaded and marked again in turn would otherwise hold it. The
      // candidate found in the cycle of a move is not offered, and does not
      // move the pointer when dropped, since it would take the pointer back.
      assign dropped[m] = (clear_valid && (clear_group == cand_index[m*GROUP_W+:GROUP_W]))
          || (release_valid[m] && (release_group[m*GROUP_W+:GROUP_W]
          == cand_index[m*GROUP_W+:GROUP_W]));
      assign cand_ready[m] = cand_valid_reg[m] && !moved_reg[m] && !dropped_reg[m];
      assign passed[m] = cand_valid_reg[m] && dropped_reg[m] && !moved_reg[m];
    end
  endgenerate

  // A load clears the group's marks and wins over a set in the same cycle,
  // which can only come from the context before it. A set wins over a serve,
  // so that refusal is answered again.
  integer mark_port;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_reg       <= {(PORTS * GROUPS) {1'b0}};
      cand_valid_reg <= {PORTS{1'b0}};
      pointer_reg    <= {(PORTS * GROUP_W) {1'b0}};
      moved_reg      <= {PORTS{1'b0}};
      dropped_reg    <= {PORTS{1'b0}};
    end else begin
      mark_reg       <= ((mark_reg & ~mark_clear) | mark_set) & ~{PORTS{clear_hot}};
      cand_valid_reg <= cand_found;
      moved_reg      <= serve | passed;
      dropped_reg    <= dropped;
      for (mark_port = 0; mark_port < PORTS; mark_port = mark_port + 1) begin
        if (serve[mark_port] || passed[mark_port]) begin
          pointer_reg[mark_port*GROUP_W+:GROUP_W] <=
              cand_group_reg[mark_port*GROUP_W+:GROUP_W] + 1'b1;
        end else if (!cand_found[mark_port]) begin
          pointer_reg[mark_port*GROUP_W+:GROUP_W] <= {GROUP_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    cand_group_reg <= cand_index;
  end

  assign marks      = mark_reg;
  assign cand_group = cand_group_reg;

endmodule

`default_nettype wire
