// ============================================================================
// kay_rr_arb_props.sv
// Round-robin arbiter grant and progress properties
// ============================================================================

module kay_rr_arb_props #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  localparam int PASS_W = $clog2(N + 1);
  localparam logic [PASS_W-1:0] PASS_LIMIT = PASS_W'(N);

  // ==========================================================================
  // Grant shape
  // ==========================================================================

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0)
  else $error("%m: grant %b is not one-hot", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("%m: grant %b outside request %b", grant, request);

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) (request == '0) || (grant != '0))
  else $error("%m: request %b with no grant", request);

  // ==========================================================================
  // Progress
  // ==========================================================================
  // Each requester counts the advances that passed it over while it was held.
  // Round robin grants it by its N-th advance at the latest.

  genvar requester;
  generate
    for (requester = 0; requester < N; requester = requester + 1) begin : g_requester
      logic [PASS_W-1:0] passed_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || !request[requester] || (grant[requester] && advance)) begin
          passed_reg <= '0;
        end else if (advance && (passed_reg != PASS_LIMIT)) begin
          passed_reg <= passed_reg + 1'b1;
        end
      end

      a_progress :
      assert property (@(posedge clk) disable iff (!rst_n) passed_reg < PASS_LIMIT)
      else $error("%m: requester %0d passed over %0d times", requester, passed_reg);
    end
  endgenerate

endmodule

bind kay_rr_arb kay_rr_arb_props #(.N(N)) u_rr_arb_props (.*);
