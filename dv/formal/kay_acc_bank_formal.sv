// ============================================================================
// kay_acc_bank_formal.sv
// Proof harness for the accumulator bank
// ============================================================================

`include "kay_defs.vh"

module kay_acc_bank_formal #(
    parameter int PORTS       = 2,
    parameter int LANES       = 1,
    parameter int SLOTS       = 2,
    parameter int MEMBERS_MAX = 4,
    parameter int DATA_BITS   = 8
) (
    input logic                      clk,
    input logic                      op_valid,
    input logic                      op_kind,
    input logic [   `KAY_SLOT_W-1:0] op_slot,
    input logic [  `KAY_ALLOC_W-1:0] op_alloc,
    input logic [    `KAY_ROW_W-1:0] op_row,
    input logic [    `KAY_FMT_W-1:0] op_out_fmt,
    input logic [  `KAY_SCALE_W-1:0] op_out_scale,
    input logic [  `KAY_SCALE_W-1:0] op_in_scale,
    input logic [ `KAY_REDUCE_W-1:0] op_reduce,
    input logic                      op_range,
    input logic [      LANES*32-1:0] op_data,
    input logic                      alloc_valid,
    input logic [   `KAY_SLOT_W-1:0] alloc_slot,
    input logic [`KAY_MEMBERS_W-1:0] alloc_members,
    input logic                      alloc_exact,
    input logic                      rb_rd_en,
    input logic [               7:0] rb_rd_row
);

  localparam int PORT_BITS = $clog2(PORTS);
  localparam int RPB = (`KAY_ROWS_MAX + PORTS - 1) / PORTS;
  localparam int BANK_ROWS = SLOTS * RPB;
  localparam int ADDR_W = $clog2(BANK_ROWS);
  localparam int COUNT_W = `KAY_MEMBERS_W;
  localparam int SUM_W = 31;
  localparam int WRITE_STAGE = 6;
  localparam int SLOT_QUIET = 8;
  localparam int ALLOC_LEAD = 4;
  localparam int WAIT_W = 4;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Bank row of the op, from its slot and chunk row. The harness takes a
  // power-of-two PORTS and the rows of bank 0.
  wire  [          ADDR_W-1:0] op_addr = ADDR_W'(op_slot * RPB + (op_row >> PORT_BITS));
  wire  [          ADDR_W-1:0] rb_rd_addr = rb_rd_row[ADDR_W-1:0];

  logic [   SLOTS*COUNT_W-1:0] members_reg;
  logic [         COUNT_W-1:0] op_member_count;

  logic                        row_valid;
  logic [     `KAY_SLOT_W-1:0] row_slot;
  logic [    `KAY_ALLOC_W-1:0] row_alloc;
  logic [      `KAY_ROW_W-1:0] row_index;
  logic                        row_saturated;
  logic                        row_range;
  logic                        poison_valid;
  logic [     `KAY_SLOT_W-1:0] poison_slot;
  logic [    `KAY_ALLOC_W-1:0] poison_alloc;
  logic                        ecc_corr;
  logic [LANES*`KAY_ECC_W-1:0] rb_rd_data;

  kay_acc_bank #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (op_valid),
      .op_kind        (op_kind),
      .op_slot        (op_slot),
      .op_alloc       (op_alloc),
      .op_row         (op_row),
      .op_addr        (op_addr),
      .op_member_count(op_member_count),
      .op_out_fmt     (op_out_fmt),
      .op_out_scale   (op_out_scale),
      .op_in_scale    (op_in_scale),
      .op_reduce      (op_reduce),
      .op_range       (op_range),
      .op_data        (op_data),
      .alloc_valid    (alloc_valid),
      .alloc_slot     (alloc_slot),
      .row_valid      (row_valid),
      .row_slot       (row_slot),
      .row_alloc      (row_alloc),
      .row_index      (row_index),
      .row_saturated  (row_saturated),
      .row_range      (row_range),
      .poison_valid   (poison_valid),
      .poison_slot    (poison_slot),
      .poison_alloc   (poison_alloc),
      .ecc_corr       (ecc_corr),
      .rb_rd_en       (rb_rd_en),
      .rb_rd_addr     (rb_rd_addr),
      .rb_rd_data     (rb_rd_data)
  );

  // ==========================================================================
  // Scheduler rules
  // ==========================================================================
  // Ops of one row are three cycles apart at least and stop at the member
  // count. A slot is allocated only when no op of it is in the bank, and its
  // first op comes four cycles after the allocation. Reset leaves every slot
  // as if just allocated, with a free member count. An exact chunk takes an
  // even slot whose odd partner is quiet, and the partner takes no op and no
  // allocation until the even slot is allocated again.

  wire add_in = op_valid && (op_kind == `KAY_OPK_ADD);

  logic [1:0] recent_valid_reg;
  logic [ADDR_W-1:0] recent_addr_reg[2];
  logic [SLOTS*WAIT_W-1:0] since_op_reg;
  logic [SLOTS*WAIT_W-1:0] since_alloc_reg;
  logic [BANK_ROWS-1:0] complete_reg;
  logic [BANK_ROWS*COUNT_W-1:0] count_reg;
  logic [BANK_ROWS*SUM_W-1:0] total_reg;
  logic [SLOTS-1:0] exact_reg;

  wire [COUNT_W-1:0] count_now = count_reg[op_addr*COUNT_W+:COUNT_W];
  wire [SUM_W-1:0] total_before = total_reg[op_addr*SUM_W+:SUM_W];
  wire [SUM_W-1:0] data_in = op_data[SUM_W-1:0];
  logic [SUM_W-1:0] total_now;

  // Running value of the row under the op's own operator
  always_comb begin
    if (count_now == '0) begin
      total_now = data_in;
    end else begin
      case (op_reduce)
        `KAY_REDUCE_MIN: total_now = (data_in < total_before) ? data_in : total_before;
        `KAY_REDUCE_MAX: total_now = (data_in > total_before) ? data_in : total_before;
        default:         total_now = total_before + data_in;
      endcase
    end
  end
  wire final_in = (count_now + 1'b1 == op_member_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_reg <= '0;
      since_op_reg     <= '1;
      since_alloc_reg  <= '1;
      complete_reg     <= '0;
      count_reg        <= '0;
      total_reg        <= '0;
      exact_reg        <= '0;
    end else begin
      recent_valid_reg <= {recent_valid_reg[0], op_valid};
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (op_valid && (op_slot == `KAY_SLOT_W'(slot))) begin
          since_op_reg[slot*WAIT_W+:WAIT_W] <= '0;
        end else if (since_op_reg[slot*WAIT_W+:WAIT_W] != '1) begin
          since_op_reg[slot*WAIT_W+:WAIT_W] <= since_op_reg[slot*WAIT_W+:WAIT_W] + 1'b1;
        end
        if (alloc_valid && (alloc_slot == `KAY_SLOT_W'(slot))) begin
          since_alloc_reg[slot*WAIT_W+:WAIT_W] <= '0;
          exact_reg[slot] <= alloc_exact;
        end else if (since_alloc_reg[slot*WAIT_W+:WAIT_W] != '1) begin
          since_alloc_reg[slot*WAIT_W+:WAIT_W] <= since_alloc_reg[slot*WAIT_W+:WAIT_W] + 1'b1;
        end
      end
      for (int row = 0; row < BANK_ROWS; row++) begin
        if (alloc_valid && (alloc_slot == `KAY_SLOT_W'(row / RPB))) begin
          complete_reg[row] <= 1'b0;
          count_reg[row*COUNT_W+:COUNT_W] <= '0;
          total_reg[row*SUM_W+:SUM_W] <= '0;
        end else if (add_in && (op_addr == ADDR_W'(row))) begin
          complete_reg[row] <= final_in;
          count_reg[row*COUNT_W+:COUNT_W] <= count_now + 1'b1;
          total_reg[row*SUM_W+:SUM_W] <= total_now;
        end
      end
    end
    recent_addr_reg[0] <= op_addr;
    recent_addr_reg[1] <= recent_addr_reg[0];
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (alloc_valid && (alloc_slot == `KAY_SLOT_W'(slot))) begin
        members_reg[slot*COUNT_W+:COUNT_W] <= alloc_members;
      end
    end
  end

  // Slot lookups, with slot numbers past SLOTS left to the range assumptions
  logic [WAIT_W-1:0] op_since_alloc;
  logic [WAIT_W-1:0] alloc_since_op;
  logic [WAIT_W-1:0] partner_since_op;
  logic              op_slot_exact;

  always_comb begin
    op_member_count  = '0;
    op_since_alloc   = '0;
    op_slot_exact    = 1'b0;
    alloc_since_op   = '0;
    partner_since_op = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (op_slot == `KAY_SLOT_W'(slot)) begin
        op_member_count = members_reg[slot*COUNT_W+:COUNT_W];
        op_since_alloc  = since_alloc_reg[slot*WAIT_W+:WAIT_W];
        op_slot_exact   = exact_reg[slot];
      end
      if (alloc_slot == `KAY_SLOT_W'(slot)) begin
        alloc_since_op = since_op_reg[slot*WAIT_W+:WAIT_W];
      end
      if ((alloc_slot ^ `KAY_SLOT_W'(1)) == `KAY_SLOT_W'(slot)) begin
        partner_since_op = since_op_reg[slot*WAIT_W+:WAIT_W];
      end
    end
  end

  // The even slot of the pair of a slot holds an exact chunk
  function automatic logic pair_held(input logic [`KAY_SLOT_W-1:0] slot);
    for (int even = 0; even < SLOTS; even += 2) begin
      if ((slot & ~`KAY_SLOT_W'(1)) == `KAY_SLOT_W'(even)) return exact_reg[even];
    end
    return 1'b0;
  endfunction

  always_comb begin
    if (rst_n) begin
      assume ((alloc_members != '0) && (alloc_members <= COUNT_W'(MEMBERS_MAX)));
      for (int slot = 0; slot < SLOTS; slot++) begin
        assume ((members_reg[slot*COUNT_W+:COUNT_W] != '0) &&
                (members_reg[slot*COUNT_W+:COUNT_W] <= COUNT_W'(MEMBERS_MAX)));
      end
      assume (rb_rd_row < BANK_ROWS);
      if (alloc_valid) begin
        assume (alloc_slot < SLOTS);
        assume (alloc_since_op >= WAIT_W'(SLOT_QUIET));
        assume (!op_valid || (op_slot != alloc_slot));
        assume (!alloc_slot[0] || !pair_held(alloc_slot));
        if (alloc_exact) begin
          assume (!alloc_slot[0] && (alloc_slot + 1'b1 < SLOTS));
          assume (partner_since_op >= WAIT_W'(SLOT_QUIET));
          assume (!op_valid || (op_slot != (alloc_slot | `KAY_SLOT_W'(1))));
        end
      end
      if (op_valid) begin
        assume ((op_data >> DATA_BITS) == '0);
        assume (op_slot_exact ? (op_reduce == `KAY_REDUCE_EXACT) : (op_reduce <= `KAY_REDUCE_MAX));
        assume (!op_slot[0] || !pair_held(op_slot));
        assume (op_slot < SLOTS);
        assume (op_since_alloc >= WAIT_W'(ALLOC_LEAD));
        assume ((op_row & `KAY_ROW_W'(PORTS - 1)) == '0);
        assume (!(recent_valid_reg[0] && (recent_addr_reg[0] == op_addr)));
        assume (!(recent_valid_reg[1] && (recent_addr_reg[1] == op_addr)));
      end
      if (add_in) begin
        assume (!complete_reg[op_addr]);
      end
    end
  end

  // ==========================================================================
  // Running sum
  // ==========================================================================
  // With the integer stand-ins, every add op writes the sum, minimum or
  // maximum of all add ops of its row since the allocation, its own included,
  // and an exact op writes that sum in both halves of its word.

  logic [WRITE_STAGE:1] stage_add_reg;
  logic [WRITE_STAGE:1] stage_exact_reg;
  logic [WRITE_STAGE:1][SUM_W-1:0] stage_total_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_add_reg <= '0;
    end else begin
      stage_add_reg <= {stage_add_reg[WRITE_STAGE-1:1], add_in};
    end
    stage_exact_reg <= {stage_exact_reg[WRITE_STAGE-1:1], op_reduce == `KAY_REDUCE_EXACT};
    stage_total_reg <= {stage_total_reg[WRITE_STAGE-1:1], total_now};
  end

  wire [SUM_W-1:0] written_sum = u_dut.write_sum[SUM_W-1:0];
  wire [SUM_W-1:0] expected_sum = stage_total_reg[WRITE_STAGE];
  wire [63:0] written_word = u_dut.exact_sum[63:0];
  wire [63:0] expected_word = {1'b0, expected_sum, expected_sum, 1'b0};
  wire write_exact = stage_add_reg[WRITE_STAGE] && stage_exact_reg[WRITE_STAGE];

  a_running_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_add_reg[WRITE_STAGE] || write_exact || (written_sum == expected_sum))
  else $error("%m: row sum %h, expected %h", written_sum, expected_sum);

  a_running_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_exact || (written_word == expected_word))
  else $error("%m: exact row word %h, expected %h", written_word, expected_word);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // Checked by the cover task: a later op of a row takes its operand from
  // each forwarding source.

  wire [WRITE_STAGE:1] stage_add = u_dut.u_acc_bank_props.stage_add_reg;
  wire [WRITE_STAGE:1] stage_first = u_dut.u_acc_bank_props.stage_first_reg;

  c_spacing_three :
  cover property (@(posedge clk) rst_n && stage_add[3] && !stage_first[3] && u_dut.s3_ahead3_reg);

  c_spacing_four :
  cover property (@(posedge clk) rst_n && stage_add[2] && !stage_first[2] && u_dut.s2_ahead4_reg);

  c_spacing_five :
  cover property (@(posedge clk) rst_n && stage_add[1] && !stage_first[1] && u_dut.s1_ahead5_reg);

  c_spacing_six :
  cover property (@(posedge clk) rst_n && stage_add[1] && !stage_first[1] && u_dut.s1_ahead6_reg);

  c_from_array :
  cover property (@(posedge clk) rst_n && stage_add[3] && !stage_first[3] && u_dut.sram_used);

  wire [WRITE_STAGE:1] stage_exact = u_dut.u_acc_bank_props.stage_exact_reg;

  c_exact_spacing_three :
  cover property (@(posedge clk) rst_n && stage_add[3] && stage_exact[3] && !stage_first[3] &&
                  u_dut.s3_ahead3_reg);

  c_exact_spacing_four :
  cover property (@(posedge clk) rst_n && stage_add[2] && stage_exact[2] && !stage_first[2] &&
                  u_dut.s2_ahead4_reg);

  c_exact_spacing_five :
  cover property (@(posedge clk) rst_n && stage_add[1] && stage_exact[1] && !stage_first[1] &&
                  u_dut.s1_ahead5_reg);

  c_exact_spacing_six :
  cover property (@(posedge clk) rst_n && stage_add[1] && stage_exact[1] && !stage_first[1] &&
                  u_dut.s1_ahead6_reg);

  c_exact_from_array :
  cover property (@(posedge clk) rst_n && stage_add[3] && stage_exact[3] && !stage_first[3] &&
                  u_dut.sram_used);

endmodule
