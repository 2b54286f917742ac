// ============================================================================
// kay_lookup_arb.v
// Round-robin arbiter for group-table lookups
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_lookup_arb #(
    parameter PORTS = 8
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [             PORTS-1:0] req_valid,
    output wire [             PORTS-1:0] req_ready,
    input  wire [PORTS*`KAY_GROUP_W-1:0] req_group,
    input  wire [             PORTS-1:0] req_down,
    output wire                          lk_valid,
    input  wire                          lk_ready,
    output reg  [      `KAY_GROUP_W-1:0] lk_group,
    output reg  [       `KAY_PORT_W-1:0] lk_port,
    output reg                           lk_down,
    input  wire                          lk_resp_valid,
    input  wire [       `KAY_PORT_W-1:0] lk_resp_port,
    output reg  [             PORTS-1:0] resp_valid
);

  // ==========================================================================
  // Grant
  // ==========================================================================
  // A grant the table has not taken is held by offering the arbiter that
  // requester alone, so that a request arriving ahead of it in round-robin
  // order cannot replace it and the pointer still moves past it when taken.

  reg              hold_reg;
  reg  [PORTS-1:0] hold_grant_reg;
  wire [PORTS-1:0] grant;

  wire [PORTS-1:0] arb_request = hold_reg ? hold_grant_reg : req_valid;
  wire             advance = lk_valid && lk_ready;

  kay_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb_request),
      .advance(advance),
      .grant  (grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg       <= 1'b0;
      hold_grant_reg <= {PORTS{1'b0}};
    end else begin
      hold_reg       <= lk_valid && !lk_ready;
      hold_grant_reg <= grant;
    end
  end

  assign lk_valid  = |req_valid;
  assign req_ready = grant & {PORTS{lk_ready}};

  // ==========================================================================
  // Request fields
  // ==========================================================================

  integer port;

  always @(*) begin
    lk_group = {`KAY_GROUP_W{1'b0}};
    lk_port  = {`KAY_PORT_W{1'b0}};
    lk_down  = 1'b0;
    for (port = 0; port < PORTS; port = port + 1) begin
      if (grant[port]) begin
        lk_group = lk_group | req_group[port*`KAY_GROUP_W+:`KAY_GROUP_W];
        lk_port  = lk_port | port[`KAY_PORT_W-1:0];
        lk_down  = lk_down | req_down[port];
      end
    end
  end

  // ==========================================================================
  // Response steering
  // ==========================================================================

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      resp_valid[port] = lk_resp_valid && (lk_resp_port == port[`KAY_PORT_W-1:0]);
    end
  end

endmodule

`default_nettype wire
