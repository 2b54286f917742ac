// ============================================================================
// kay_acc_bank_props.sv
// Accumulator operand chains and first-arrival properties
// ============================================================================

`include "kay_defs.vh"

module kay_acc_bank_props #(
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
    input logic [        ADDR_W-1:0] op_addr,
    input logic [`KAY_MEMBERS_W-1:0] op_member_count,
    input logic                      op_exact,
    input logic                      alloc_valid,
    input logic [   `KAY_SLOT_W-1:0] alloc_slot,
    input logic [ `KAY_REDUCE_W-1:0] s3_lane_reduce_reg,
    input logic [      LANES*32-1:0] operand,
    input logic [      LANES*32-1:0] write_sum,
    input logic [      LANES*64-1:0] exact_operand,
    input logic [      LANES*64-1:0] exact_sum,
    input logic                      sram_used,
    input logic                      double_any_reg
);

  localparam int BANK_ROWS = SLOTS * RPB;
  localparam int ROW_W = LANES * 32;
  localparam int WIDE_W = LANES * 64;
  localparam int COUNT_W = `KAY_MEMBERS_W;
  localparam int OPERAND_STAGE = 3;
  localparam int WRITE_STAGE = 6;

  localparam logic [ROW_W-1:0] NEGATIVE_ZEROS = {LANES{32'h8000_0000}};

  // ==========================================================================
  // Op stages
  // ==========================================================================
  // Each add op carries its row and whether it is the row's first arrival
  // since the slot was allocated, taken from an arrival count of its own.

  logic [BANK_ROWS*COUNT_W-1:0] arrivals_reg;

  wire add_in = op_valid && (op_kind == `KAY_OPK_ADD);
  wire [COUNT_W-1:0] arrivals_now = arrivals_reg[op_addr*COUNT_W+:COUNT_W];
  wire first_in = (arrivals_now == '0);

  genvar row;
  generate
    for (row = 0; row < BANK_ROWS; row = row + 1) begin : g_row
      localparam logic [`KAY_SLOT_W-1:0] ROW_SLOT = `KAY_SLOT_W'(row / RPB);
      localparam logic [ADDR_W-1:0] ROW_ADDR = ADDR_W'(row);

      wire [COUNT_W-1:0] count = arrivals_reg[row*COUNT_W+:COUNT_W];

      always_ff @(posedge clk) begin
        if (!rst_n || (alloc_valid && (alloc_slot == ROW_SLOT))) begin
          arrivals_reg[row*COUNT_W+:COUNT_W] <= '0;
        end else if (add_in && (op_addr == ROW_ADDR)) begin
          arrivals_reg[row*COUNT_W+:COUNT_W] <=
              (count + 1'b1 == op_member_count) ? '0 : count + 1'b1;
        end
      end
    end
  endgenerate

  logic [WRITE_STAGE:1] stage_add_reg;
  logic [WRITE_STAGE:1] stage_first_reg;
  logic [WRITE_STAGE:1] stage_exact_reg;
  logic [WRITE_STAGE:1][ADDR_W-1:0] stage_addr_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_add_reg <= '0;
    end else begin
      stage_add_reg <= {stage_add_reg[WRITE_STAGE-1:1], add_in};
    end
    stage_first_reg <= {stage_first_reg[WRITE_STAGE-1:1], first_in};
    stage_exact_reg <= {stage_exact_reg[WRITE_STAGE-1:1], op_exact};
    stage_addr_reg  <= {stage_addr_reg[WRITE_STAGE-1:1], op_addr};
  end

  // ==========================================================================
  // Row sums
  // ==========================================================================
  // The sum of the last add op of each row, taken at its write stage, from
  // the fp32 lanes or the exact lanes

  logic [BANK_ROWS-1:0][ ROW_W-1:0] last_sum_reg;
  logic [BANK_ROWS-1:0][WIDE_W-1:0] last_exact_reg;

  always_ff @(posedge clk) begin
    for (int index = 0; index < BANK_ROWS; index++) begin
      if (stage_add_reg[WRITE_STAGE] && (stage_addr_reg[WRITE_STAGE] == ADDR_W'(index))) begin
        last_sum_reg[index]   <= write_sum;
        last_exact_reg[index] <= exact_sum;
      end
    end
  end

  wire operand_add = stage_add_reg[OPERAND_STAGE];
  wire operand_exact = stage_exact_reg[OPERAND_STAGE];
  wire [ADDR_W-1:0] operand_addr = stage_addr_reg[OPERAND_STAGE];
  wire previous_writing = stage_add_reg[WRITE_STAGE] &&
                          (stage_addr_reg[WRITE_STAGE] == operand_addr);
  wire [ROW_W-1:0] previous_sum = previous_writing ? write_sum : last_sum_reg[operand_addr];
  wire [WIDE_W-1:0] previous_exact = previous_writing ? exact_sum : last_exact_reg[operand_addr];

  // An uncorrectable SRAM word poisons the chunk and its operand is not used
  wire operand_poisoned = sram_used && double_any_reg;

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_operand_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(operand_add && stage_first_reg[OPERAND_STAGE]) || (operand == NEGATIVE_ZEROS))
  else $error("%m: first op of row %0d adds %h instead of -0", operand_addr, operand);

  // Its -0 is added whatever the group's operator, so its value is written
  a_operand_first_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(operand_add && stage_first_reg[OPERAND_STAGE]) ||
      (s3_lane_reduce_reg == `KAY_REDUCE_SUM))
  else
    $error(
        "%m: first op of row %0d enters the lanes with operator %0d",
        operand_addr,
        s3_lane_reduce_reg
    );

  a_operand_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(operand_add && !operand_exact && !stage_first_reg[OPERAND_STAGE] && !operand_poisoned) ||
      (operand == previous_sum))
  else
    $error(
        "%m: op of row %0d adds %h, the previous op of the row made %h",
        operand_addr,
        operand,
        previous_sum
    );

  // An exact op adds the zero word first, then the word of the row's
  // previous op, from both halves of the array or from the forwarding
  a_exact_operand_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(operand_add && operand_exact && stage_first_reg[OPERAND_STAGE]) ||
      (exact_operand == '0))
  else $error("%m: first exact op of row %0d adds %h", operand_addr, exact_operand);

  a_exact_operand_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(operand_add && operand_exact && !stage_first_reg[OPERAND_STAGE] && !operand_poisoned) ||
      (exact_operand == previous_exact))
  else
    $error(
        "%m: exact op of row %0d adds %h, the previous op of the row made %h",
        operand_addr,
        exact_operand,
        previous_exact
    );

endmodule

bind kay_acc_bank kay_acc_bank_props #(
    .PORTS (PORTS),
    .LANES (LANES),
    .SLOTS (SLOTS),
    .RPB   (RPB),
    .ADDR_W(ADDR_W)
) u_acc_bank_props (.*);
