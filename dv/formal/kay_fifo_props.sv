// ============================================================================
// kay_fifo_props.sv
// FIFO order, loss and duplication properties
// ============================================================================

module kay_fifo_props #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  wire  push = in_valid && in_ready;
  wire  pop = out_valid && out_ready;

  // ==========================================================================
  // Tracked word
  // ==========================================================================
  // One pushed word is followed through the FIFO with the number of words
  // ahead of it. The proof picks the word freely, the simulation at random.

  // Left undriven in the proof, where it becomes a free input
  logic pick;

`ifndef FORMAL
  always_ff @(posedge clk) begin
    pick <= ($urandom_range(3) == 0);
  end
`endif

  logic               tracking_reg;
  logic [  WIDTH-1:0] tracked_data_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic [COUNT_W-1:0] held_reg;

  wire                tracked_leaves = tracking_reg && pop && (ahead_reg == '0);
  wire                start_tracking = push && pick && (!tracking_reg || tracked_leaves);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_reg <= 1'b0;
      held_reg     <= '0;
    end else begin
      held_reg <= held_reg + COUNT_W'(push) - COUNT_W'(pop);
      if (start_tracking) begin
        tracking_reg <= 1'b1;
        ahead_reg    <= held_reg - COUNT_W'(pop);
      end else if (tracked_leaves) begin
        tracking_reg <= 1'b0;
      end else if (tracking_reg && pop) begin
        ahead_reg <= ahead_reg - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_tracking) begin
      tracked_data_reg <= in_data;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == held_reg)
  else $error("%m: count %0d, %0d words held", count, held_reg);

  a_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held_reg != COUNT_FULL))
  else $error("%m: in_ready %0b with %0d words held", in_ready, held_reg);

  a_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_reg != '0))
  else $error("%m: out_valid %0b with %0d words held", out_valid, held_reg);

  a_tracked_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !tracking_reg || (ahead_reg < held_reg))
  else $error("%m: tracked word lost, %0d ahead of %0d held", ahead_reg, held_reg);

  a_tracked_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracked_leaves || (out_data == tracked_data_reg))
  else $error("%m: out_data %h where the tracked word %h was due", out_data, tracked_data_reg);

  // Head held while it waits
  logic             waiting_reg;
  logic [WIDTH-1:0] waiting_data_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 1'b0;
    end else begin
      waiting_reg <= out_valid && !out_ready;
    end
    waiting_data_reg <= out_data;
  end

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_reg || (out_valid && (out_data == waiting_data_reg)))
  else $error("%m: head changed before it was taken");

`ifndef FORMAL
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("%m: head changed before it was taken");
`endif

endmodule

bind kay_fifo kay_fifo_props #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_props (.*);
