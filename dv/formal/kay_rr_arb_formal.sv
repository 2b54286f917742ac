// ============================================================================
// kay_rr_arb_formal.sv
// Proof harness for the round-robin arbiter
// ============================================================================

module kay_rr_arb_formal #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         reset_again,
    input logic [N-1:0] request,
    input logic         advance
);

  // Reset in the first cycle, and again whenever the solver likes
  logic         rst_n = 1'b0;
  logic [N-1:0] grant;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

endmodule
