// ============================================================================
// kay_phase_checker.sv
// Assertions for the rotation phase copies
// ============================================================================

module kay_phase_checker #(
    parameter int PORTS  = 8,
    parameter int COPIES = 1,
    parameter int WIDTH  = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [COPIES*WIDTH-1:0] phase
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Copies that differ from copy 0
  logic [COPIES-1:0] copy_differs;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_differs[copy] = phase[copy*WIDTH+:WIDTH] != phase[0+:WIDTH];
    end
  end

  a_copies_equal :
  assert property (copy_differs == '0)
  else $error("%m: phase copies differ (%b)", copy_differs);

  a_phase_range :
  assert property (phase[0+:WIDTH] < PORTS)
  else $error("%m: phase %0d out of range", phase[0+:WIDTH]);

  a_phase_step :
  assert property ($past(rst_n) |-> phase[0+:WIDTH] ==
                   (($past(phase[0+:WIDTH]) == PORTS - 1) ? 0 : $past(phase[0+:WIDTH]) + 1))
  else $error("%m: phase went from %0d to %0d", $past(phase[0+:WIDTH]), phase[0+:WIDTH]);

endmodule

bind kay_phase kay_phase_checker #(
    .PORTS (PORTS),
    .COPIES(COPIES),
    .WIDTH (`KAY_PORT_W)
) u_phase_checker (
    .*
);
