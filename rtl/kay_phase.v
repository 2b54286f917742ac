// ============================================================================
// kay_phase.v
// Rotation phase counter shared by both rotations
// ============================================================================
`default_nettype none
`include "kay_defs.vh"

module kay_phase #(
    parameter PORTS = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    output wire [`KAY_PORT_W-1:0] phase
);

  localparam [31:0] LAST_PHASE_WIDE = PORTS - 1;
  localparam [`KAY_PORT_W-1:0] LAST_PHASE = LAST_PHASE_WIDE[`KAY_PORT_W-1:0];

  reg [`KAY_PORT_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`KAY_PORT_W{1'b0}};
    end else if (phase_reg == LAST_PHASE) begin
      phase_reg <= {`KAY_PORT_W{1'b0}};
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  assign phase = phase_reg;

endmodule

`default_nettype wire
