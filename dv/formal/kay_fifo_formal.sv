// ============================================================================
// kay_fifo_formal.sv
// Proof harness for the first-word fall-through FIFO
// ============================================================================

module kay_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             reset_again,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n = 1'b0;
  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
