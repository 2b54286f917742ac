// ============================================================================
// kay_acc_bank.v
// Accumulator bank with arrival counters and result slice
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_acc_bank #(
    parameter PORTS  = 8,
    parameter LANES  = 128,
    parameter SLOTS  = 64,
    parameter RPB    = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter ADDR_W = $clog2(SLOTS * RPB)
) (
    input wire clk,
    input wire rst_n,

    // Op from the rotator
    input wire                      op_valid,
    input wire                      op_kind,
    input wire [   `KAY_SLOT_W-1:0] op_slot,
    input wire [  `KAY_ALLOC_W-1:0] op_alloc,
    input wire [    `KAY_ROW_W-1:0] op_row,
    input wire [        ADDR_W-1:0] op_addr,
    input wire [`KAY_MEMBERS_W-1:0] op_member_count,
    input wire [    `KAY_FMT_W-1:0] op_out_fmt,
    input wire [  `KAY_SCALE_W-1:0] op_out_scale,
    // verilator lint_off UNUSEDSIGNAL
    input wire [  `KAY_SCALE_W-1:0] op_in_scale,
    // verilator lint_on UNUSEDSIGNAL
    input wire [ `KAY_REDUCE_W-1:0] op_reduce,
    input wire                      op_range,
    input wire [      LANES*32-1:0] op_data,

    // Slot allocation
    input wire                   alloc_valid,
    input wire [`KAY_SLOT_W-1:0] alloc_slot,

    // Row and error events
    output wire                    row_valid,
    output wire [ `KAY_SLOT_W-1:0] row_slot,
    output wire [`KAY_ALLOC_W-1:0] row_alloc,
    output wire [  `KAY_ROW_W-1:0] row_index,
    output wire                    row_saturated,
    output wire                    row_range,
    output wire                    poison_valid,
    output wire [ `KAY_SLOT_W-1:0] poison_slot,
    output wire [`KAY_ALLOC_W-1:0] poison_alloc,
    output wire                    ecc_corr,

    // Result slice read port
    input  wire                        rb_rd_en,
    input  wire [          ADDR_W-1:0] rb_rd_addr,
    output wire [LANES*`KAY_ECC_W-1:0] rb_rd_data
);

  localparam BANK_ROWS = SLOTS * RPB;
  localparam ROW_W = LANES * 32;
  localparam CODE_W = LANES * `KAY_ECC_W;
  localparam COUNT_W = `KAY_MEMBERS_W;

  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [BANK_ROWS-1:0] FIRST_ROW = 1;
  localparam [31:0] NEGATIVE_ZERO = 32'h8000_0000;
  localparam [`KAY_REDUCE_W-1:0] LANE_SUM = `KAY_REDUCE_SUM;

  genvar row;
  genvar lane;

  // ==========================================================================
  // Arrival counters
  // ==========================================================================

  // Allocation clears the slot one cycle after the event. The tracker keeps
  // the slot's ops at least four cycles behind it.
  reg                   clear_valid_reg;
  reg [`KAY_SLOT_W-1:0] clear_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_valid_reg <= 1'b0;
    end else begin
      clear_valid_reg <= alloc_valid;
    end
  end

  always @(posedge clk) begin
    clear_slot_reg <= alloc_slot;
  end

  reg [BANK_ROWS*COUNT_W-1:0] arrivals_reg;
  wire [BANK_ROWS-1:0] clear_rows;

  wire op_add = op_valid && (op_kind == `KAY_OPK_ADD);
  wire op_result = op_valid && (op_kind == `KAY_OPK_RESULT);
  wire [COUNT_W-1:0] arrivals_now = arrivals_reg[op_addr*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] arrivals_next = arrivals_now + COUNT_ONE;
  wire first_arrival = (arrivals_now == {COUNT_W{1'b0}});
  wire last_arrival = (arrivals_next == op_member_count);

  generate
    for (row = 0; row < BANK_ROWS; row = row + 1) begin : g_counter
      localparam [31:0] ROW_VALUE = row;
      localparam [31:0] SLOT_VALUE = row / RPB;
      localparam [ADDR_W-1:0] ROW_ADDR = ROW_VALUE[ADDR_W-1:0];
      localparam [`KAY_SLOT_W-1:0] ROW_SLOT = SLOT_VALUE[`KAY_SLOT_W-1:0];

      assign clear_rows[row] = clear_valid_reg && (clear_slot_reg == ROW_SLOT);

      always @(posedge clk) begin
        if (!rst_n) begin
          arrivals_reg[row*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (clear_rows[row]) begin
          arrivals_reg[row*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (op_add && (op_addr == ROW_ADDR)) begin
          arrivals_reg[row*COUNT_W+:COUNT_W] <= arrivals_next;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Issue stage
  // ==========================================================================

  // Stage k holds the op that arrived k cycles ago, stage 6 is the write
  // stage. An op at the bank input sees those of stages 3 to 6 still in
  // flight, and those that accumulate to its row must be forwarded.
  reg                      s1_accumulate_reg;
  reg                      s1_to_result_reg;
  reg                      s1_check_reg;
  reg                      s1_use_zero_reg;
  reg                      s1_forwarded_reg;
  reg                      s1_ahead3_reg;
  reg                      s1_ahead4_reg;
  reg                      s1_ahead5_reg;
  reg                      s1_ahead6_reg;
  reg  [       ADDR_W-1:0] s1_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s1_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s1_alloc_reg;
  reg                      s1_range_reg;
  reg  [   `KAY_ROW_W-1:0] s1_row_reg;
  reg  [   `KAY_FMT_W-1:0] s1_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s1_out_scale_reg;
  reg  [`KAY_REDUCE_W-1:0] s1_reduce_reg;
  reg  [        ROW_W-1:0] s1_data_reg;

  reg                      s2_accumulate_reg;
  reg                      s2_to_result_reg;
  reg                      s2_check_reg;
  reg                      s2_use_zero_reg;
  reg                      s2_forwarded_reg;
  reg                      s2_ahead3_reg;
  reg                      s2_ahead4_reg;
  reg  [       ADDR_W-1:0] s2_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s2_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s2_alloc_reg;
  reg                      s2_range_reg;
  reg  [   `KAY_ROW_W-1:0] s2_row_reg;
  reg  [   `KAY_FMT_W-1:0] s2_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s2_out_scale_reg;
  reg  [`KAY_REDUCE_W-1:0] s2_reduce_reg;
  reg  [        ROW_W-1:0] s2_data_reg;

  reg                      s3_accumulate_reg;
  reg                      s3_to_result_reg;
  reg                      s3_check_reg;
  reg                      s3_use_zero_reg;
  reg                      s3_forwarded_reg;
  reg                      s3_ahead3_reg;
  reg  [       ADDR_W-1:0] s3_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s3_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s3_alloc_reg;
  reg                      s3_range_reg;
  reg  [   `KAY_ROW_W-1:0] s3_row_reg;
  reg  [   `KAY_FMT_W-1:0] s3_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s3_out_scale_reg;
  reg  [`KAY_REDUCE_W-1:0] s3_lane_reduce_reg;
  reg  [        ROW_W-1:0] s3_data_reg;

  reg                      s4_accumulate_reg;
  reg                      s4_to_result_reg;
  reg  [       ADDR_W-1:0] s4_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s4_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s4_alloc_reg;
  reg                      s4_range_reg;
  reg  [   `KAY_ROW_W-1:0] s4_row_reg;
  reg  [   `KAY_FMT_W-1:0] s4_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s4_out_scale_reg;

  reg                      s5_accumulate_reg;
  reg                      s5_to_result_reg;
  reg  [       ADDR_W-1:0] s5_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s5_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s5_alloc_reg;
  reg                      s5_range_reg;
  reg  [   `KAY_ROW_W-1:0] s5_row_reg;
  reg  [   `KAY_FMT_W-1:0] s5_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s5_out_scale_reg;

  reg                      s6_accumulate_reg;
  reg                      s6_to_result_reg;
  reg  [       ADDR_W-1:0] s6_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s6_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s6_alloc_reg;
  reg                      s6_range_reg;
  reg  [   `KAY_ROW_W-1:0] s6_row_reg;
  reg  [   `KAY_FMT_W-1:0] s6_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s6_out_scale_reg;

  // Writes to this row still ahead in the pipeline, which the SRAM read misses
  wire                     ahead3 = op_add && s3_accumulate_reg && (s3_addr_reg == op_addr);
  wire                     ahead4 = op_add && s4_accumulate_reg && (s4_addr_reg == op_addr);
  wire                     ahead5 = op_add && s5_accumulate_reg && (s5_addr_reg == op_addr);
  wire                     ahead6 = op_add && s6_accumulate_reg && (s6_addr_reg == op_addr);

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_accumulate_reg <= 1'b0;
      s1_to_result_reg  <= 1'b0;
      s1_check_reg      <= 1'b0;
      s2_accumulate_reg <= 1'b0;
      s2_to_result_reg  <= 1'b0;
      s2_check_reg      <= 1'b0;
      s3_accumulate_reg <= 1'b0;
      s3_to_result_reg  <= 1'b0;
      s3_check_reg      <= 1'b0;
      s4_accumulate_reg <= 1'b0;
      s4_to_result_reg  <= 1'b0;
      s5_accumulate_reg <= 1'b0;
      s5_to_result_reg  <= 1'b0;
      s6_accumulate_reg <= 1'b0;
      s6_to_result_reg  <= 1'b0;
    end else begin
      s1_accumulate_reg <= op_add && !last_arrival;
      s1_to_result_reg  <= op_result || (op_add && last_arrival);
      s1_check_reg      <= op_add && !first_arrival;
      s2_accumulate_reg <= s1_accumulate_reg;
      s2_to_result_reg  <= s1_to_result_reg;
      s2_check_reg      <= s1_check_reg;
      s3_accumulate_reg <= s2_accumulate_reg;
      s3_to_result_reg  <= s2_to_result_reg;
      s3_check_reg      <= s2_check_reg;
      s4_accumulate_reg <= s3_accumulate_reg;
      s4_to_result_reg  <= s3_to_result_reg;
      s5_accumulate_reg <= s4_accumulate_reg;
      s5_to_result_reg  <= s4_to_result_reg;
      s6_accumulate_reg <= s5_accumulate_reg;
      s6_to_result_reg  <= s5_to_result_reg;
    end
  end

  always @(posedge clk) begin
    s1_use_zero_reg    <= op_result || first_arrival;
    s1_forwarded_reg   <= ahead3 || ahead4 || ahead5 || ahead6;
    s1_ahead3_reg      <= ahead3;
    s1_ahead4_reg      <= ahead4;
    s1_ahead5_reg      <= ahead5;
    s1_ahead6_reg      <= ahead6;
    s1_addr_reg        <= op_addr;
    s1_slot_reg        <= op_slot;
    s1_alloc_reg       <= op_alloc;
    s1_range_reg       <= op_range;
    s1_row_reg         <= op_row;
    s1_out_fmt_reg     <= op_out_fmt;
    s1_out_scale_reg   <= op_out_scale;
    s1_reduce_reg      <= op_reduce;
    s1_data_reg        <= op_data;

    s2_use_zero_reg    <= s1_use_zero_reg;
    s2_forwarded_reg   <= s1_forwarded_reg;
    s2_ahead3_reg      <= s1_ahead3_reg;
    s2_ahead4_reg      <= s1_ahead4_reg;
    s2_addr_reg        <= s1_addr_reg;
    s2_slot_reg        <= s1_slot_reg;
    s2_alloc_reg       <= s1_alloc_reg;
    s2_range_reg       <= s1_range_reg;
    s2_row_reg         <= s1_row_reg;
    s2_out_fmt_reg     <= s1_out_fmt_reg;
    s2_out_scale_reg   <= s1_out_scale_reg;
    s2_reduce_reg      <= s1_reduce_reg;
    s2_data_reg        <= s1_data_reg;

    s3_use_zero_reg    <= s2_use_zero_reg;
    s3_forwarded_reg   <= s2_forwarded_reg;
    s3_ahead3_reg      <= s2_ahead3_reg;
    s3_addr_reg        <= s2_addr_reg;
    s3_slot_reg        <= s2_slot_reg;
    s3_alloc_reg       <= s2_alloc_reg;
    s3_range_reg       <= s2_range_reg;
    s3_row_reg         <= s2_row_reg;
    s3_out_fmt_reg     <= s2_out_fmt_reg;
    s3_out_scale_reg   <= s2_out_scale_reg;
    s3_lane_reduce_reg <= s2_use_zero_reg ? LANE_SUM : s2_reduce_reg;
    s3_data_reg        <= s2_data_reg;

    s4_addr_reg        <= s3_addr_reg;
    s4_slot_reg        <= s3_slot_reg;
    s4_alloc_reg       <= s3_alloc_reg;
    s4_range_reg       <= s3_range_reg;
    s4_row_reg         <= s3_row_reg;
    s4_out_fmt_reg     <= s3_out_fmt_reg;
    s4_out_scale_reg   <= s3_out_scale_reg;

    s5_addr_reg        <= s4_addr_reg;
    s5_slot_reg        <= s4_slot_reg;
    s5_alloc_reg       <= s4_alloc_reg;
    s5_range_reg       <= s4_range_reg;
    s5_row_reg         <= s4_row_reg;
    s5_out_fmt_reg     <= s4_out_fmt_reg;
    s5_out_scale_reg   <= s4_out_scale_reg;

    s6_addr_reg        <= s5_addr_reg;
    s6_slot_reg        <= s5_slot_reg;
    s6_alloc_reg       <= s5_alloc_reg;
    s6_range_reg       <= s5_range_reg;
    s6_row_reg         <= s5_row_reg;
    s6_out_fmt_reg     <= s5_out_fmt_reg;
    s6_out_scale_reg   <= s5_out_scale_reg;
  end

  // ==========================================================================
  // Accumulator array
  // ==========================================================================

  wire [ ROW_W-1:0] write_sum;
  wire [ LANES-1:0] lane_range;
  wire [CODE_W-1:0] write_code;
  wire [CODE_W-1:0] acc_rd_data;

  kay_ram_1r1w #(
      .DEPTH(BANK_ROWS),
      .WIDTH(CODE_W)
  ) u_acc_ram (
      .clk    (clk),
      .wr_en  (s6_accumulate_reg),
      .wr_addr(s6_addr_reg),
      .wr_data(write_code),
      .rd_en  (op_add),
      .rd_addr(op_addr),
      .rd_data(acc_rd_data)
  );

  // ==========================================================================
  // SRAM word and correction stages
  // ==========================================================================

  // Each write the SRAM read misses is taken by the first stage that sees
  // it. Writes in the read cycle and the next replace the raw word, the one
  // after replaces the corrected word, and a write three cycles ahead is
  // picked at adder entry. A replaced word is a fresh code word and raises
  // no ECC flag.
  reg [CODE_W-1:0] history_code_reg;
  reg [CODE_W-1:0] raw_reg;

  always @(posedge clk) begin
    history_code_reg <= write_code;
    raw_reg <= s1_ahead5_reg ? write_code : s1_ahead6_reg ? history_code_reg : acc_rd_data;
  end

  wire [ROW_W-1:0] decoded;
  wire [LANES-1:0] single_error;
  wire [LANES-1:0] double_error;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_decode
      kay_secded_dec u_dec (
          .code        (raw_reg[lane*`KAY_ECC_W+:`KAY_ECC_W]),
          .data        (decoded[lane*32+:32]),
          .single_error(single_error[lane]),
          .double_error(double_error[lane])
      );
    end
  endgenerate

  reg [ROW_W-1:0] corrected_reg;
  reg             single_any_reg;
  reg             double_any_reg;

  always @(posedge clk) begin
    corrected_reg  <= s2_ahead4_reg ? write_sum : decoded;
    single_any_reg <= |single_error;
    double_any_reg <= |double_error;
  end

  // ==========================================================================
  // Error events
  // ==========================================================================

  // Only a word that becomes the operand is judged
  wire                    sram_used = s3_check_reg && !s3_forwarded_reg;

  reg                     ecc_corr_reg;
  reg                     poison_valid_reg;
  reg  [ `KAY_SLOT_W-1:0] poison_slot_reg;
  reg  [`KAY_ALLOC_W-1:0] poison_alloc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg     <= 1'b0;
      poison_valid_reg <= 1'b0;
    end else begin
      ecc_corr_reg     <= sram_used && single_any_reg;
      poison_valid_reg <= sram_used && double_any_reg;
    end
  end

  always @(posedge clk) begin
    poison_slot_reg  <= s3_slot_reg;
    poison_alloc_reg <= s3_alloc_reg;
  end

  assign ecc_corr     = ecc_corr_reg;
  assign poison_valid = poison_valid_reg;
  assign poison_slot  = poison_slot_reg;
  assign poison_alloc = poison_alloc_reg;

  // ==========================================================================
  // Operand select and adders
  // ==========================================================================

  // A first arrival or a result write adds -0 under every operator, which
  // leaves its value as is, where a minimum with -0 would not. The lane
  // operator is settled a stage early to keep it off the operand select.
  wire [ROW_W-1:0] operand = s3_use_zero_reg ? {LANES{NEGATIVE_ZERO}}
                           : s3_ahead3_reg    ? write_sum
                           :                   corrected_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kay_fp32_add u_add (
          .clk   (clk),
          .reduce(s3_lane_reduce_reg),
          .a     (s3_data_reg[lane*32+:32]),
          .b     (operand[lane*32+:32]),
          .sum   (write_sum[lane*32+:32]),
          .range (lane_range[lane])
      );

      kay_secded_enc u_enc (
          .data(write_sum[lane*32+:32]),
          .code(write_code[lane*`KAY_ECC_W+:`KAY_ECC_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Result slice
  // ==========================================================================

  kay_ram_1r1w #(
      .DEPTH(BANK_ROWS),
      .WIDTH(CODE_W)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (s6_to_result_reg),
      .wr_addr(s6_addr_reg),
      .wr_data(write_code),
      .rd_en  (rb_rd_en),
      .rd_addr(rb_rd_addr),
      .rd_data(rb_rd_data)
  );

  // ==========================================================================
  // Range flags
  // ==========================================================================

  // One flag per row, cleared with the arrival counters and set at the
  // write stage. Ops to one row reach that stage in issue order, so a
  // final op finds the bits of every older op of its row in the flag.
  reg  [BANK_ROWS-1:0] range_flags_reg;

  wire                 write_valid = s6_accumulate_reg || s6_to_result_reg;
  wire                 own_range = s6_range_reg || (|lane_range);
  wire                 write_range = write_valid && own_range;
  wire                 held_range = range_flags_reg[s6_addr_reg];

  wire [BANK_ROWS-1:0] range_rows = write_range ? (FIRST_ROW << s6_addr_reg) : {BANK_ROWS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      range_flags_reg <= {BANK_ROWS{1'b0}};
    end else begin
      range_flags_reg <= (range_flags_reg | range_rows) & ~clear_rows;
    end
  end

  // ==========================================================================
  // Row events
  // ==========================================================================

  kay_sat_check #(
      .LANES(LANES)
  ) u_sat_check (
      .clk      (clk),
      .in_data  (write_sum),
      .out_fmt  (s6_out_fmt_reg),
      .out_scale(s6_out_scale_reg),
      .saturated(row_saturated)
  );

  reg                    row_valid_reg;
  reg [ `KAY_SLOT_W-1:0] row_slot_reg;
  reg [`KAY_ALLOC_W-1:0] row_alloc_reg;
  reg [  `KAY_ROW_W-1:0] row_index_reg;
  reg                    row_range_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg <= 1'b0;
    end else begin
      row_valid_reg <= s6_to_result_reg;
    end
  end

  always @(posedge clk) begin
    row_slot_reg  <= s6_slot_reg;
    row_alloc_reg <= s6_alloc_reg;
    row_index_reg <= s6_row_reg;
    row_range_reg <= own_range || held_range;
  end

  assign row_valid = row_valid_reg;
  assign row_slot  = row_slot_reg;
  assign row_alloc = row_alloc_reg;
  assign row_index = row_index_reg;
  assign row_range = row_range_reg;

endmodule

`default_nettype wire
