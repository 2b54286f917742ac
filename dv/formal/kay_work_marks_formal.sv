// ============================================================================
// kay_work_marks_formal.sv
// Proof harness for the group marks
// ============================================================================

`include "kay_defs.vh"

module kay_work_marks_formal #(
    parameter int PORTS          = 2,
    parameter int CLEAR_ON_SERVE = 1,
    parameter int LOAD_GAP       = 6,
    parameter int SERVE_WAIT     = 6,
    parameter int RELEASE_WAIT   = 4,
    parameter int STEP_WAIT      = 8,
    parameter int MARK_STEPS     = 16
) (
    input logic                          clk,
    input logic                          reset_again,
    input logic [             PORTS-1:0] set_valid,
    input logic [      `KAY_GROUP_W-1:0] set_group,
    input logic                          clear_valid,
    input logic [      `KAY_GROUP_W-1:0] clear_group,
    input logic [             PORTS-1:0] serve,
    input logic [             PORTS-1:0] release_valid
);

  localparam int GROUPS = `KAY_GROUPS;
  localparam int GROUP_W = `KAY_GROUP_W;

  logic                         rst_n = 1'b0;
  logic [PORTS*GROUPS-1:0]      marks;
  logic [       PORTS-1:0]      cand_ready;
  logic [ PORTS*GROUP_W-1:0]    cand_group;
  logic [       PORTS-1:0]      lock_reg;
  logic [ PORTS*GROUP_W-1:0]    lock_group_reg;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_work_marks #(
      .PORTS         (PORTS),
      .CLEAR_ON_SERVE(CLEAR_ON_SERVE)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_valid    (set_valid),
      .set_group    (set_group),
      .clear_valid  (clear_valid),
      .clear_group  (clear_group),
      .serve        (serve),
      .release_valid(release_valid),
      .release_group(lock_group_reg),
      .marks        (marks),
      .cand_ready   (cand_ready),
      .cand_group   (cand_group)
  );

  // ==========================================================================
  // Serving port
  // ==========================================================================
  // Only a ready candidate is served. In release mode a port holds one
  // served group until its release, as the status lock does.

  always_ff @(posedge clk) begin
    if (!rst_n || (CLEAR_ON_SERVE != 0)) begin
      lock_reg <= '0;
    end else begin
      lock_reg <= (lock_reg | serve) & ~release_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (serve[port]) begin
        lock_group_reg[port*GROUP_W+:GROUP_W] <= cand_group[port*GROUP_W+:GROUP_W];
      end
    end
  end

  always_comb begin
    assume (set_group < GROUPS);
    assume (clear_group < GROUPS);
    assume (u_dut.u_work_marks_props.group_reg < GROUPS);
    assume (u_dut.u_work_marks_props.port_reg < PORTS);
    assume ((serve & ~cand_ready) == '0);
    if (CLEAR_ON_SERVE != 0) begin
      assume (release_valid == '0);
    end else begin
      assume (!clear_valid);
      assume ((serve & lock_reg) == '0);
      assume ((release_valid & ~lock_reg) == '0);
    end
  end

`ifdef LIVE
  // ==========================================================================
  // Service
  // ==========================================================================
  // LOADs come LOAD_GAP cycles apart or more, the least spacing that the
  // control unit can produce. A candidate ready for SERVE_WAIT cycles in a
  // row, its port not locked, is served in the last of them, and a locked
  // port releases within RELEASE_WAIT cycles.
  //
  // While the followed mark is owed, its port's pointer moves, by a serve or
  // past a dropped candidate, within STEP_WAIT cycles of the request or of
  // the last move, and fewer than MARK_STEPS moves come before the mark is
  // served, or released. The mark then waits at most MARK_STEPS x STEP_WAIT
  // cycles.

  localparam int WAIT_W = 8;

  logic [      WAIT_W-1:0] load_gap_reg;
  logic [PORTS*WAIT_W-1:0] serve_wait_reg;
  logic [PORTS*WAIT_W-1:0] release_wait_reg;
  logic [      WAIT_W-1:0] step_gap_reg;
  logic [      WAIT_W-1:0] step_count_reg;

  wire owed = u_dut.u_work_marks_props.owed_reg;
  wire owed_done = u_dut.u_work_marks_props.tracked_done ||
      u_dut.u_work_marks_props.tracked_clear;
  wire [GROUP_W-1:0] followed_port = GROUP_W'(u_dut.u_work_marks_props.port_reg);
  wire step = serve[followed_port] || u_dut.passed[followed_port];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_gap_reg     <= WAIT_W'(LOAD_GAP);
      serve_wait_reg   <= '0;
      release_wait_reg <= '0;
      step_gap_reg     <= '0;
      step_count_reg   <= '0;
    end else begin
      if (clear_valid) begin
        load_gap_reg <= WAIT_W'(1);
      end else if (load_gap_reg < LOAD_GAP) begin
        load_gap_reg <= load_gap_reg + 1'b1;
      end
      for (int port = 0; port < PORTS; port++) begin
        serve_wait_reg[port*WAIT_W+:WAIT_W] <=
            (cand_ready[port] && !lock_reg[port] && !serve[port]) ?
            serve_wait_reg[port*WAIT_W+:WAIT_W] + 1'b1 : '0;
        release_wait_reg[port*WAIT_W+:WAIT_W] <= (lock_reg[port] && !release_valid[port]) ?
            release_wait_reg[port*WAIT_W+:WAIT_W] + 1'b1 : '0;
      end
      if (!owed || owed_done) begin
        step_gap_reg   <= '0;
        step_count_reg <= '0;
      end else begin
        step_gap_reg   <= step ? '0 : step_gap_reg + 1'b1;
        step_count_reg <= step_count_reg + WAIT_W'(step);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!clear_valid || (load_gap_reg >= LOAD_GAP));
      for (int port = 0; port < PORTS; port++) begin
        if (cand_ready[port] && !lock_reg[port] &&
            (serve_wait_reg[port*WAIT_W+:WAIT_W] >= SERVE_WAIT - 1)) begin
          assume (serve[port]);
        end
        if (lock_reg[port] && (release_wait_reg[port*WAIT_W+:WAIT_W] >= RELEASE_WAIT - 1)) begin
          assume (release_valid[port]);
        end
      end
      assert (!owed || (step_gap_reg < STEP_WAIT));
      assert (!owed || (step_count_reg < MARK_STEPS));
    end
  end
`endif

endmodule
