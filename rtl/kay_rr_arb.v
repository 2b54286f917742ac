// ============================================================================
// kay_rr_arb.v
// Round-robin arbiter with one-hot combinational grant
// ============================================================================

`default_nettype none

module kay_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // Requesters after the last grant
  reg  [N-1:0] above_reg;

  wire [N-1:0] request_above = request & above_reg;
  wire         use_above = |request_above;
  wire [N-1:0] candidates = use_above ? request_above : request;

  // Lowest set bit
  assign grant = candidates & (~candidates + {{(N - 1) {1'b0}}, 1'b1});

  // Mask of the requesters above the grant
  wire [N-1:0] at_or_below = grant | (grant - {{(N - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b1}};
    end else if (advance && (|grant)) begin
      above_reg <= ~at_or_below;
    end
  end

endmodule

`default_nettype wire
