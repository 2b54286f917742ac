// ============================================================================
// fakeregfile_32x46.v
// Simulation model of the 32x46 1R1W register file
// ============================================================================

`default_nettype none

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  localparam DEPTH = 32;

  reg [45:0] mem[0:DEPTH-1];
  integer row;

  // Write, masked per bit
  // An unknown enable or address spoils the whole array.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem[row] <= {46{1'bx}};
      end
    end
  end

  // Registered read, old word on a same-cycle write
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule

`default_nettype wire
