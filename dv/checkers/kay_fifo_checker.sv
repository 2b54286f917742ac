// ============================================================================
// kay_fifo_checker.sv
// Assertions for kay_fifo, bound to every instance
// ============================================================================

module kay_fifo_checker #(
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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Occupancy
  a_count_range :
  assert property (count <= DEPTH)
  else $error("%m: count %0d above depth %0d", count, DEPTH);

  a_ready_full :
  assert property (in_ready == (count != DEPTH))
  else $error("%m: in_ready %0b with count %0d", in_ready, count);

  a_valid_count :
  assert property (out_valid == (count != 0))
  else $error("%m: out_valid %0b with count %0d", out_valid, count);

  a_count_up :
  assert property (rst_n && push && !pop |=> count == $past(count) + 1)
  else $error("%m: count did not rise on a push");

  a_count_down :
  assert property (rst_n && pop && !push |=> count == $past(count) - 1)
  else $error("%m: count did not fall on a pop");

  a_count_hold :
  assert property (rst_n && push == pop |=> count == $past(count))
  else $error("%m: count moved without a lone push or pop");

  // Output handshake
  a_out_hold :
  assert property (rst_n && out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("%m: head changed before it was taken");

  // Data order, tracked with a small reference queue
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (pop) begin
        if (shadow.size() == 0) begin
          $error("%m: pop from an empty reference queue");
        end else begin
          if (out_data !== shadow[0]) begin
            $error("%m: out_data %h, expected %h", out_data, shadow[0]);
          end
          void'(shadow.pop_front());
        end
      end
      if (push) begin
        shadow.push_back(in_data);
      end
    end
  end

endmodule

bind kay_fifo kay_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (.*);
