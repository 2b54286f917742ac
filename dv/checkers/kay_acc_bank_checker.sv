// ============================================================================
// kay_acc_bank_checker.sv
// Assertions for kay_acc_bank, bound to every instance
// ============================================================================

`include "kay_defs.vh"

module kay_acc_bank_checker #(
    parameter int PORTS  = 8,
    parameter int LANES  = 128,
    parameter int SLOTS  = 64,
    parameter int RPB    = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter int ADDR_W = $clog2(SLOTS * RPB)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      op_valid,
    input logic                      op_kind,
    input logic [   `KAY_SLOT_W-1:0] op_slot,
    input logic [        ADDR_W-1:0] op_addr,
    input logic [`KAY_MEMBERS_W-1:0] op_member_count,
    input logic [`KAY_MEMBERS_W-1:0] arrivals_now,
    input logic [ `KAY_REDUCE_W-1:0] op_reduce,
    input logic                      op_range,
    input logic [         LANES-1:0] grid_range,
    input logic [         LANES-1:0] lane_range,
    input logic [         LANES-1:0] exact_range,
    input logic                      alloc_valid,
    input logic [   `KAY_SLOT_W-1:0] alloc_slot,
    input logic                      row_valid,
    input logic                      row_range,
    input logic                      poison_valid,
    input logic                      ecc_corr,
    input logic                      rb_rd_en,
    input logic [        ADDR_W-1:0] rb_rd_addr
);

  localparam int BANK_ROWS = SLOTS * RPB;
  localparam int PAIRS = (SLOTS + 1) / 2;
  localparam int GRID_STAGE = 3;
  localparam int WRITE_STAGE = 6;
  localparam int ROW_EVENT = WRITE_STAGE + `KAY_CONV_LAT + 1;

  // Cycles after an allocation in which no op of the slot may arrive
  localparam int ALLOC_QUIET = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Op geometry
  a_op_known :
  assert property (!$isunknown(op_valid))
  else $error("%m: op_valid unknown");

  a_op_addr_range :
  assert property (op_valid |-> op_addr < BANK_ROWS)
  else $error("%m: op to bank row %0d of %0d", op_addr, BANK_ROWS);

  a_op_addr_slot :
  assert property (op_valid |-> op_addr / RPB == op_slot)
  else $error("%m: bank row %0d does not belong to slot %0d", op_addr, op_slot);

  a_op_members :
  assert property (op_valid && op_kind == `KAY_OPK_ADD |-> op_member_count != 0)
  else $error("%m: add op with no members");

  // Exact rows
  wire op_exact = op_reduce[`KAY_REDUCE_EXACT_BIT];
  wire add_exact = op_valid && (op_kind == `KAY_OPK_ADD) && op_exact;

  a_exact_even_slot :
  assert property (op_valid && op_exact |-> !op_slot[0])
  else $error("%m: exact op to odd slot %0d", op_slot);

  // Every op of a row since its allocation is exact, or none is
  logic [BANK_ROWS-1:0] row_used;
  logic [BANK_ROWS-1:0] row_exact;

  // A pair is held by an exact chunk from its first exact op until either
  // slot is allocated again, and its odd slot takes no op meanwhile
  logic [PAIRS-1:0] pair_exact;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_used   <= '0;
      pair_exact <= '0;
    end else begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        if (alloc_valid && alloc_slot == row / RPB) begin
          row_used[row] <= 1'b0;
        end else if (op_valid && op_addr == row) begin
          row_used[row]  <= 1'b1;
          row_exact[row] <= op_exact;
        end
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (alloc_valid && alloc_slot / 2 == pair) pair_exact[pair] <= 1'b0;
        else if (add_exact && op_slot / 2 == pair) pair_exact[pair] <= 1'b1;
      end
    end
  end

  a_exact_row :
  assert property (op_valid && row_used[op_addr] |-> op_exact == row_exact[op_addr])
  else $error("%m: exact and ordinary ops to bank row %0d", op_addr);

  a_odd_slot_reserved :
  assert property (op_valid && op_slot[0] |-> !pair_exact[op_slot/2])
  else $error("%m: op to slot %0d while its pair holds an exact chunk", op_slot);

  // Ops to one bank row are at least three cycles apart
  a_row_spacing_1 :
  assert property (op_valid && $past(op_valid) |-> op_addr != $past(op_addr))
  else $error("%m: ops to bank row %0d one cycle apart", op_addr);

  a_row_spacing_2 :
  assert property (op_valid && $past(op_valid, 2) |-> op_addr != $past(op_addr, 2))
  else $error("%m: ops to bank row %0d two cycles apart", op_addr);

  // No add op reaches a row whose last member was already added
  a_after_final :
  assert property (op_valid && op_kind == `KAY_OPK_ADD |-> arrivals_now < op_member_count)
  else
    $error(
        "%m: add op to bank row %0d with %0d of %0d arrivals",
        op_addr,
        arrivals_now,
        op_member_count
    );

  // The arrival counters of a slot are cleared before its ops come
  logic [  ALLOC_QUIET:0] alloc_recent;
  logic [`KAY_SLOT_W-1:0] alloc_recent_slot[ALLOC_QUIET+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_recent <= '0;
    end else begin
      alloc_recent <= {alloc_recent[ALLOC_QUIET-1:0], alloc_valid};
    end
    alloc_recent_slot[0] <= alloc_slot;
    for (int k = 1; k <= ALLOC_QUIET; k++) alloc_recent_slot[k] <= alloc_recent_slot[k-1];
  end

  function automatic logic slot_quiet(input logic [`KAY_SLOT_W-1:0] slot);
    if (alloc_valid && alloc_slot == slot) return 0;
    for (int k = 0; k < ALLOC_QUIET; k++) begin
      if (alloc_recent[k] && alloc_recent_slot[k] == slot) return 0;
    end
    return 1;
  endfunction

  a_alloc_before_ops :
  assert property (op_valid |-> slot_quiet(op_slot))
  else $error("%m: op of slot %0d within %0d cycles of its allocation", op_slot, ALLOC_QUIET);

  // Events
  a_events_known :
  assert property (!$isunknown({row_valid, poison_valid, ecc_corr}))
  else $error("%m: row or error event unknown");

  a_row_range_known :
  assert property (row_valid |-> !$isunknown(row_range))
  else $error("%m: row_range unknown");

  // Range flag. The op_range bits of a row are gathered as its ops arrive,
  // the grid's roundings and clamps of exact ops at adder entry, the lanes'
  // clamps and flushes as its ops are written, and every row event reports
  // the OR of all three up to its own op.
  logic [BANK_ROWS-1:0] op_range_seen;
  logic [BANK_ROWS-1:0] grid_range_seen;
  logic [BANK_ROWS-1:0] lane_range_seen;
  logic [WRITE_STAGE:1] stage_valid;
  logic [WRITE_STAGE:1] stage_exact;
  logic [WRITE_STAGE:1] stage_range;
  logic [ADDR_W-1:0] stage_addr[1:WRITE_STAGE];
  logic [ROW_EVENT:WRITE_STAGE+1] expected_range;

  wire [ADDR_W-1:0] grid_addr = stage_addr[GRID_STAGE];
  wire [ADDR_W-1:0] write_addr = stage_addr[WRITE_STAGE];
  wire grid_any = stage_valid[GRID_STAGE] && stage_exact[GRID_STAGE] && (|grid_range);
  wire write_lane_range = stage_valid[WRITE_STAGE] &&
      (stage_exact[WRITE_STAGE] ? (|exact_range) : (|lane_range));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_range_seen   <= '0;
      grid_range_seen <= '0;
      lane_range_seen <= '0;
      stage_valid     <= '0;
    end else begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        if (alloc_valid && alloc_slot == row / RPB) begin
          op_range_seen[row]   <= 1'b0;
          grid_range_seen[row] <= 1'b0;
          lane_range_seen[row] <= 1'b0;
        end else begin
          if (op_valid && op_range && op_addr == row) op_range_seen[row] <= 1'b1;
          if (grid_any && grid_addr == row) grid_range_seen[row] <= 1'b1;
          if (write_lane_range && write_addr == row) lane_range_seen[row] <= 1'b1;
        end
      end
      stage_valid <= {stage_valid[WRITE_STAGE-1:1], op_valid};
    end
    stage_exact   <= {stage_exact[WRITE_STAGE-1:1], add_exact};
    stage_range   <= {stage_range[WRITE_STAGE-1:1], op_range || op_range_seen[op_addr]};
    stage_addr[1] <= op_addr;
    for (int k = 2; k <= WRITE_STAGE; k++) stage_addr[k] <= stage_addr[k-1];
    expected_range <= {
      expected_range[ROW_EVENT-1:WRITE_STAGE+1],
      stage_range[WRITE_STAGE] || grid_range_seen[write_addr] || lane_range_seen[write_addr] ||
          write_lane_range
    };
  end

  a_row_range :
  assert property (row_valid |-> row_range == expected_range[ROW_EVENT])
  else
    $error(
        "%m: row range %b, expected %b", $sampled(row_range), $sampled(expected_range[ROW_EVENT])
    );

  a_rb_addr_range :
  assert property (rb_rd_en |-> rb_rd_addr < BANK_ROWS)
  else $error("%m: result read of bank row %0d of %0d", rb_rd_addr, BANK_ROWS);

endmodule

bind kay_acc_bank kay_acc_bank_checker #(
    .PORTS(PORTS),
    .LANES(LANES),
    .SLOTS(SLOTS),
    .RPB(RPB),
    .ADDR_W(ADDR_W)
) u_acc_bank_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .op_valid       (op_valid),
    .op_kind        (op_kind),
    .op_slot        (op_slot),
    .op_addr        (op_addr),
    .op_member_count(op_member_count),
    .arrivals_now   (arrivals_now),
    .op_reduce      (op_reduce),
    .op_range       (op_range),
    .grid_range     (grid_range),
    .lane_range     (lane_range),
    .exact_range    (exact_range),
    .alloc_valid    (alloc_valid),
    .alloc_slot     (alloc_slot),
    .row_valid      (row_valid),
    .row_range      (row_range),
    .poison_valid   (poison_valid),
    .ecc_corr       (ecc_corr),
    .rb_rd_en       (rb_rd_en),
    .rb_rd_addr     (rb_rd_addr)
);
