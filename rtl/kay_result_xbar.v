// ============================================================================
// kay_result_xbar.v
// Egress rotation over the result-buffer slices
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_result_xbar #(
    parameter PORTS  = 8,
    parameter LANES  = 128,
    parameter SLOTS  = 64,
    parameter RPB    = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter ADDR_W = (SLOTS * RPB > 1) ? $clog2(SLOTS * RPB) : 1,
    parameter CODE_W = LANES * `KAY_ECC_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [ `KAY_PORT_W-1:0] phase,
    input  wire [       PORTS-1:0] rq_en,
    input  wire [PORTS*ADDR_W-1:0] rq_addr,
    output wire [PORTS*CODE_W-1:0] rs_data,
    output wire [       PORTS-1:0] rb_rd_en,
    output wire [PORTS*ADDR_W-1:0] rb_rd_addr,
    input  wire [PORTS*CODE_W-1:0] rb_rd_data
);

  // Request register, slice read, response register
  localparam LATENCY = 3;

  // ==========================================================================
  // Rotation
  // ==========================================================================
  // Egress q reaches slice (q + phase) mod PORTS. route[q*PORTS + b] is set
  // when egress q is connected to slice b.

  wire    [           31:0] phase_value = {{(32 - `KAY_PORT_W) {1'b0}}, phase};
  reg     [PORTS*PORTS-1:0] route;
  integer                   port;
  integer                   slice;

  always @(*) begin
    route = {(PORTS * PORTS) {1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (slice = 0; slice < PORTS; slice = slice + 1) begin
        route[port*PORTS+slice] = (port + phase_value == slice)
            || (port + phase_value == slice + PORTS);
      end
    end
  end

  // ==========================================================================
  // Request stage
  // ==========================================================================

  reg     [       PORTS-1:0] rb_rd_en_reg;
  reg     [       PORTS-1:0] rb_rd_en_next;
  reg     [PORTS*ADDR_W-1:0] rb_rd_addr_reg;
  reg     [PORTS*ADDR_W-1:0] rb_rd_addr_next;
  reg     [ PORTS*PORTS-1:0] route_pipe_reg  [0:LATENCY-2];
  integer                    stage;

  always @(*) begin
    rb_rd_en_next   = {PORTS{1'b0}};
    rb_rd_addr_next = {(PORTS * ADDR_W) {1'b0}};
    for (slice = 0; slice < PORTS; slice = slice + 1) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (route[port*PORTS+slice]) begin
          rb_rd_en_next[slice] = rb_rd_en_next[slice] | rq_en[port];
          rb_rd_addr_next[slice*ADDR_W+:ADDR_W] = rb_rd_addr_next[slice*ADDR_W+:ADDR_W]
              | rq_addr[port*ADDR_W+:ADDR_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_rd_en_reg <= {PORTS{1'b0}};
      for (stage = 0; stage < LATENCY - 1; stage = stage + 1) begin
        route_pipe_reg[stage] <= {(PORTS * PORTS) {1'b0}};
      end
    end else begin
      rb_rd_en_reg      <= rb_rd_en_next;
      route_pipe_reg[0] <= route;
      for (stage = 1; stage < LATENCY - 1; stage = stage + 1) begin
        route_pipe_reg[stage] <= route_pipe_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    rb_rd_addr_reg <= rb_rd_addr_next;
  end

  assign rb_rd_en   = rb_rd_en_reg;
  assign rb_rd_addr = rb_rd_addr_reg;

  // ==========================================================================
  // Response stage
  // ==========================================================================

  reg  [PORTS*CODE_W-1:0] rs_data_reg;
  reg  [PORTS*CODE_W-1:0] rs_data_next;
  wire [ PORTS*PORTS-1:0] route_data = route_pipe_reg[LATENCY-2];

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      rs_data_next[port*CODE_W+:CODE_W] = {CODE_W{1'b0}};
      for (slice = 0; slice < PORTS; slice = slice + 1) begin
        if (route_data[port*PORTS+slice]) begin
          rs_data_next[port*CODE_W+:CODE_W] = rs_data_next[port*CODE_W+:CODE_W]
              | rb_rd_data[slice*CODE_W+:CODE_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    rs_data_reg <= rs_data_next;
  end

  assign rs_data = rs_data_reg;

endmodule

`default_nettype wire
