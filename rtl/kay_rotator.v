// ============================================================================
// kay_rotator.v
// Registered rotation crossbar, input p to output p+phase
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_rotator #(
    parameter PORTS = 8,
    parameter WIDTH = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`KAY_PORT_W-1:0] phase,
    input  wire [      PORTS-1:0] in_valid,
    input  wire [PORTS*WIDTH-1:0] in_data,
    output wire [      PORTS-1:0] out_valid,
    output wire [PORTS*WIDTH-1:0] out_data
);

  localparam INDEX_W = `KAY_PORT_W + 1;
  localparam [31:0] PORTS_VALUE = PORTS;
  localparam [INDEX_W-1:0] PORT_COUNT = PORTS_VALUE[INDEX_W-1:0];

  reg  [      PORTS-1:0] out_valid_reg;
  reg  [PORTS*WIDTH-1:0] out_data_reg;

  wire [    INDEX_W-1:0] phase_wide = {1'b0, phase};

  genvar out_port;
  generate
    for (out_port = 0; out_port < PORTS; out_port = out_port + 1) begin : g_out
      localparam [31:0] OUT_VALUE = out_port;
      localparam [INDEX_W-1:0] OUT_INDEX = OUT_VALUE[INDEX_W-1:0];

      // Source port (out_port - phase) mod PORTS
      wire [INDEX_W-1:0] source = (phase_wide > OUT_INDEX) ? OUT_INDEX + PORT_COUNT - phase_wide
                                                           : OUT_INDEX - phase_wide;
      reg chosen_valid;
      reg [WIDTH-1:0] chosen_data;
      integer in_port;

      always @(*) begin
        chosen_valid = 1'b0;
        chosen_data  = {WIDTH{1'b0}};
        for (in_port = 0; in_port < PORTS; in_port = in_port + 1) begin
          if (source == in_port[INDEX_W-1:0]) begin
            chosen_valid = in_valid[in_port];
            chosen_data  = in_data[in_port*WIDTH+:WIDTH];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg[out_port] <= 1'b0;
        end else begin
          out_valid_reg[out_port] <= chosen_valid;
        end
      end

      always @(posedge clk) begin
        out_data_reg[out_port*WIDTH+:WIDTH] <= chosen_data;
      end
    end
  endgenerate

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;

endmodule

`default_nettype wire
