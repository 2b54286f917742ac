// ============================================================================
// kay_stats_props.sv
// Per-group counter count, clear and read properties
// ============================================================================

`include "kay_defs.vh"

module kay_stats_props #(
    parameter int PORTS = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic [              PORTS-1:0] drop_valid,
    input logic [              PORTS-1:0] drop_ready,
    input logic [ PORTS*`KAY_GROUP_W-1:0] drop_group,
    input logic                           dec_valid,
    input logic [      `KAY_REASON_W-1:0] dec_outcome,
    input logic [       `KAY_GROUP_W-1:0] dec_group,
    input logic                           gev_valid,
    input logic [       `KAY_GROUP_W-1:0] gev_group,
    input logic                           gev_completed,
    input logic                           gev_aborted,
    input logic                           gev_saturated,
    input logic                           gev_tree_error,
    input logic                           group_rd_en,
    input logic [       `KAY_GROUP_W-1:0] group_rd_group,
    input logic [                    2:0] group_rd_index,
    input logic [                   31:0] group_rd_data
);

  localparam int GROUP_W = `KAY_GROUP_W;
  localparam int COUNT_W = 32;
  localparam int COUNTERS = 8;
  localparam int DROP_W = $clog2(PORTS + 1);

  // Every read includes the drops taken at least DROP_AGE cycles before it,
  // from the pop bound of kay_stats_drop_props and three cycles to the array.
  localparam int DROP_AGE = 4 * PORTS + 2;
  localparam int HISTORY = DROP_AGE - 1;

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  function automatic logic [COUNT_W-1:0] add_sat(input logic [COUNT_W-1:0] value,
                                                input logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + {1'b0, amount};
    return sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  // ==========================================================================
  // Tracked group
  // ==========================================================================
  // One group is followed. The proof starts the register at any value, the
  // simulation picks it at random in reset.

  logic [GROUP_W-1:0] tracked_reg;

  always_ff @(posedge clk) begin
`ifndef FORMAL
    if (!rst_n) begin
      tracked_reg <= GROUP_W'($urandom_range(3) == 0 ? 0 : $urandom_range(`KAY_GROUPS - 1));
    end
`else
    tracked_reg <= tracked_reg;
`endif
  end

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  wire dec_here = dec_valid && (dec_group == tracked_reg);
  wire gev_here = gev_valid && (gev_group == tracked_reg);

  logic [COUNTERS-1:0] event_inc;

  always_comb begin
    event_inc[`KAY_GCNT_ACCEPTED] = dec_here && (dec_outcome == `KAY_RSN_ACCEPTED);
    event_inc[`KAY_GCNT_FAULT] = dec_here && (dec_outcome >= `KAY_RSN_ERRORED) &&
        (dec_outcome <= `KAY_RSN_FORMAT);
    event_inc[`KAY_GCNT_REDUNDANT] = dec_here && ((dec_outcome == `KAY_RSN_DUPLICATE) ||
        (dec_outcome == `KAY_RSN_LATE) || (dec_outcome == `KAY_RSN_REPLAY) ||
        (dec_outcome == `KAY_RSN_REACK));
    event_inc[`KAY_GCNT_NACKED] = dec_here && ((dec_outcome == `KAY_RSN_BUSY) ||
        (dec_outcome == `KAY_RSN_DRAINING));
    event_inc[`KAY_GCNT_COMPLETED] = gev_here && gev_completed;
    event_inc[`KAY_GCNT_ABORTED] = gev_here && gev_aborted;
    event_inc[`KAY_GCNT_SATURATED] = gev_here && gev_completed && gev_saturated;
    event_inc[`KAY_GCNT_TREE_ERROR] = gev_here && gev_tree_error;
  end

  logic [DROP_W-1:0] drops_now;

  always_comb begin
    drops_now = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (drop_valid[port] && drop_ready[port] &&
          (drop_group[port*GROUP_W+:GROUP_W] == tracked_reg)) begin
        drops_now = drops_now + 1'b1;
      end
    end
  end

  // count_reg holds the counts up to the previous cycle, seen_reg what a read
  // in this cycle returns: the counts up to two cycles back, or zero after a
  // clear in the previous cycle. An event in the cycle of a clear counts from
  // zero.
  logic [COUNTERS*COUNT_W-1:0] count_reg;
  logic [COUNTERS*COUNT_W-1:0] seen_reg;
  logic [         COUNT_W-1:0] drops_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= '0;
      seen_reg  <= '0;
      drops_reg <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        count_reg[index*COUNT_W+:COUNT_W] <= clear ? COUNT_W'(event_inc[index]) :
            add_sat(count_reg[index*COUNT_W+:COUNT_W], COUNT_W'(event_inc[index]));
        seen_reg[index*COUNT_W+:COUNT_W] <= clear ? '0 : count_reg[index*COUNT_W+:COUNT_W];
      end
      drops_reg <= clear ? COUNT_W'(drops_now) : add_sat(drops_reg, COUNT_W'(drops_now));
    end
  end

  // ==========================================================================
  // Drop history
  // ==========================================================================
  // old_drops_reg holds the drops since the last clear that are at least
  // DROP_AGE cycles old. It counts only when no clear is in the history.

  logic [HISTORY*DROP_W-1:0] history_drops_reg;
  logic [       HISTORY-1:0] history_clear_reg;
  logic [       COUNT_W-1:0] old_drops_reg;

  wire  [        DROP_W-1:0] oldest_drops = history_drops_reg[(HISTORY-1)*DROP_W+:DROP_W];
  wire                       oldest_clear = history_clear_reg[HISTORY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_drops_reg <= '0;
      history_clear_reg <= '1;
      old_drops_reg     <= '0;
    end else begin
      history_drops_reg <= {history_drops_reg[(HISTORY-1)*DROP_W-1:0], drops_now};
      history_clear_reg <= {history_clear_reg[HISTORY-2:0], clear};
      old_drops_reg <= oldest_clear ? COUNT_W'(oldest_drops) :
          add_sat(old_drops_reg, COUNT_W'(oldest_drops));
    end
  end

  wire [COUNT_W-1:0] drops_least = (|history_clear_reg) ? '0 : old_drops_reg;

  // ==========================================================================
  // Reads
  // ==========================================================================
  // The value of a read is due three cycles later. For the fault counter it
  // must lie between the counts with the old drops and with every drop taken.

  wire                 read_here = group_rd_en && (group_rd_group == tracked_reg);
  wire [COUNT_W-1:0] seen_fault = seen_reg[`KAY_GCNT_FAULT*COUNT_W+:COUNT_W];

  logic [COUNT_W-1:0] least_now;
  logic [COUNT_W-1:0] most_now;

  // The proof takes the decisions alone as the least fault count, because
  // the age of every held drop is beyond induction. It shows the drops
  // counted instead, through the drop properties and a count of held drops.
  always_comb begin
    if (group_rd_index == `KAY_GCNT_FAULT) begin
`ifdef FORMAL
      least_now = seen_fault;
`else
      least_now = add_sat(seen_fault, drops_least);
`endif
      most_now  = add_sat(seen_fault, drops_reg);
    end else begin
      least_now = seen_reg[group_rd_index*COUNT_W+:COUNT_W];
      most_now  = least_now;
    end
  end

  logic [      2:0] read_valid_reg;
  logic [3*COUNT_W-1:0] read_least_reg;
  logic [3*COUNT_W-1:0] read_most_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= '0;
    end else begin
      read_valid_reg <= {read_valid_reg[1:0], read_here};
    end
    read_least_reg <= {read_least_reg[2*COUNT_W-1:0], least_now};
    read_most_reg  <= {read_most_reg[2*COUNT_W-1:0], most_now};
  end

  wire [COUNT_W-1:0] due_least = read_least_reg[2*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] due_most = read_most_reg[2*COUNT_W+:COUNT_W];

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_valid_reg[2] || ((group_rd_data >= due_least) && (group_rd_data <= due_most)))
  else $error("%m: group %0d read %0d, expected %0d to %0d", tracked_reg, group_rd_data,
      due_least, due_most);

endmodule

bind kay_stats kay_stats_props #(.PORTS(PORTS)) u_stats_props (.*);
