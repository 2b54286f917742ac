// ============================================================================
// kay_axis_if.sv
// One stream port at the widest build
// ============================================================================

interface kay_axis_if (
    input logic clk,
    input logic rst_n
);

  logic [1023:0] tdata;
  logic [ 127:0] tkeep;
  logic          tlast;
  logic          tuser;
  logic          tvalid;
  logic          tready;

endinterface
