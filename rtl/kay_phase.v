// ============================================================================
// kay_phase.v
// Rotation phase counters, one copy per user
// ============================================================================
`default_nettype none
`include "kay_defs.vh"

module kay_phase #(
    parameter PORTS  = 8,
    parameter COPIES = 1
) (
    input  wire                          clk,
    input  wire                          rst_n,
    output wire [COPIES*`KAY_PORT_W-1:0] phase
);

  localparam [31:0] LAST_PHASE_WIDE = PORTS - 1;
  localparam [`KAY_PORT_W-1:0] LAST_PHASE = LAST_PHASE_WIDE[`KAY_PORT_W-1:0];

  // Each copy is its own counter, so that no one register drives every lane
  // and egress port. The copies leave reset together and stay equal. Keep
  // them apart in synthesis, which could otherwise merge equal registers.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg [`KAY_PORT_W-1:0] phase_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          phase_reg <= {`KAY_PORT_W{1'b0}};
        end else if (phase_reg == LAST_PHASE) begin
          phase_reg <= {`KAY_PORT_W{1'b0}};
        end else begin
          phase_reg <= phase_reg + 1'b1;
        end
      end

      assign phase[copy*`KAY_PORT_W+:`KAY_PORT_W] = phase_reg;
    end
  endgenerate

endmodule

`default_nettype wire
