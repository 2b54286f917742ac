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
    input wire [  `KAY_SCALE_W-1:0] op_in_scale,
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
  localparam HALF_ROWS = (SLOTS + 1) / 2 * RPB;
  localparam HALF_W = (HALF_ROWS > 1) ? $clog2(HALF_ROWS) : 1;
  localparam ROW_W = LANES * 32;
  localparam WORD_W = `KAY_EXACT_W;
  localparam WIDE_W = LANES * WORD_W;
  localparam CODE_W = LANES * `KAY_ECC_W;
  localparam COUNT_W = `KAY_MEMBERS_W;
  localparam MATH_W = ADDR_W + `KAY_SLOT_W;
  localparam EVENT_W = `KAY_SLOT_W + `KAY_ALLOC_W + `KAY_ROW_W + ADDR_W + `KAY_FMT_W +
      `KAY_SCALE_W + 1;
  localparam DELAY_W = `KAY_CONV_LAT * EVENT_W;

  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [BANK_ROWS-1:0] FIRST_ROW = 1;
  localparam [31:0] NEGATIVE_ZERO = 32'h8000_0000;
  localparam [`KAY_REDUCE_W-1:0] LANE_SUM = `KAY_REDUCE_SUM;
  localparam [`KAY_SLOT_W:0] SLOT_ONE = 1;
  localparam [31:0] RPB_VALUE = RPB;
  localparam [MATH_W-1:0] MATH_RPB = RPB_VALUE[MATH_W-1:0];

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
  // Half address
  // ==========================================================================

  // Row r of slot s sits at (s >> 1) x RPB + r div PORTS of its half, taken
  // as the bank row less ceil(s / 2) x RPB so that no divider is needed
  // verilator lint_off UNUSEDSIGNAL
  wire [    `KAY_SLOT_W:0] slot_rounded = {1'b0, op_slot} + SLOT_ONE;
  wire [       MATH_W-1:0] pairs_below = {{ADDR_W{1'b0}}, slot_rounded[`KAY_SLOT_W:1]};
  wire [       MATH_W-1:0] half_wide = {{`KAY_SLOT_W{1'b0}}, op_addr} - pairs_below * MATH_RPB;
  // verilator lint_on UNUSEDSIGNAL
  wire [       HALF_W-1:0] half_addr = half_wide[HALF_W-1:0];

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
  reg                      s1_exact_reg;
  reg                      s1_forwarded_reg;
  reg                      s1_ahead3_reg;
  reg                      s1_ahead4_reg;
  reg                      s1_ahead5_reg;
  reg                      s1_ahead6_reg;
  reg  [       ADDR_W-1:0] s1_addr_reg;
  reg  [       HALF_W-1:0] s1_half_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s1_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s1_alloc_reg;
  reg                      s1_range_reg;
  reg  [   `KAY_ROW_W-1:0] s1_row_reg;
  reg  [   `KAY_FMT_W-1:0] s1_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s1_out_scale_reg;
  reg  [ `KAY_SCALE_W-1:0] s1_in_scale_reg;
  reg  [`KAY_REDUCE_W-1:0] s1_reduce_reg;
  reg  [        ROW_W-1:0] s1_data_reg;

  reg                      s2_accumulate_reg;
  reg                      s2_to_result_reg;
  reg                      s2_check_reg;
  reg                      s2_use_zero_reg;
  reg                      s2_exact_reg;
  reg                      s2_forwarded_reg;
  reg                      s2_ahead3_reg;
  reg                      s2_ahead4_reg;
  reg  [       ADDR_W-1:0] s2_addr_reg;
  reg  [       HALF_W-1:0] s2_half_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s2_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s2_alloc_reg;
  reg                      s2_range_reg;
  reg  [   `KAY_ROW_W-1:0] s2_row_reg;
  reg  [   `KAY_FMT_W-1:0] s2_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s2_out_scale_reg;
  reg  [ `KAY_SCALE_W-1:0] s2_in_scale_reg;
  reg  [`KAY_REDUCE_W-1:0] s2_reduce_reg;
  reg  [        ROW_W-1:0] s2_data_reg;

  reg                      s3_accumulate_reg;
  reg                      s3_to_result_reg;
  reg                      s3_check_reg;
  reg                      s3_use_zero_reg;
  reg                      s3_exact_reg;
  reg                      s3_exact_zero_reg;
  reg                      s3_forwarded_reg;
  reg                      s3_ahead3_reg;
  reg                      s3_exact_ahead_reg;
  reg  [       ADDR_W-1:0] s3_addr_reg;
  reg  [       HALF_W-1:0] s3_half_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s3_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s3_alloc_reg;
  reg                      s3_range_reg;
  reg  [   `KAY_ROW_W-1:0] s3_row_reg;
  reg  [   `KAY_FMT_W-1:0] s3_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s3_out_scale_reg;
  reg  [ `KAY_SCALE_W-1:0] s3_in_scale_reg;
  reg  [`KAY_REDUCE_W-1:0] s3_lane_reduce_reg;
  reg  [        ROW_W-1:0] s3_data_reg;

  reg                      s4_accumulate_reg;
  reg                      s4_to_result_reg;
  reg                      s4_exact_reg;
  reg  [       ADDR_W-1:0] s4_addr_reg;
  reg  [       HALF_W-1:0] s4_half_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s4_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s4_alloc_reg;
  reg                      s4_range_reg;
  reg  [   `KAY_ROW_W-1:0] s4_row_reg;
  reg  [   `KAY_FMT_W-1:0] s4_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s4_out_scale_reg;
  reg  [ `KAY_SCALE_W-1:0] s4_in_scale_reg;

  reg                      s5_accumulate_reg;
  reg                      s5_to_result_reg;
  reg                      s5_exact_reg;
  reg  [       ADDR_W-1:0] s5_addr_reg;
  reg  [       HALF_W-1:0] s5_half_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s5_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s5_alloc_reg;
  reg                      s5_range_reg;
  reg  [   `KAY_ROW_W-1:0] s5_row_reg;
  reg  [   `KAY_FMT_W-1:0] s5_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s5_out_scale_reg;
  reg  [ `KAY_SCALE_W-1:0] s5_in_scale_reg;

  reg                      s6_accumulate_reg;
  reg                      s6_to_result_reg;
  reg                      s6_exact_reg;
  reg  [       ADDR_W-1:0] s6_addr_reg;
  reg  [       HALF_W-1:0] s6_half_addr_reg;
  reg  [  `KAY_SLOT_W-1:0] s6_slot_reg;
  reg  [ `KAY_ALLOC_W-1:0] s6_alloc_reg;
  reg                      s6_range_reg;
  reg  [   `KAY_ROW_W-1:0] s6_row_reg;
  reg  [   `KAY_FMT_W-1:0] s6_out_fmt_reg;
  reg  [ `KAY_SCALE_W-1:0] s6_out_scale_reg;
  reg  [ `KAY_SCALE_W-1:0] s6_in_scale_reg;

  // Writes to this row still ahead in the pipeline, which the SRAM read misses
  wire                     ahead3 = op_add && s3_accumulate_reg && (s3_addr_reg == op_addr);
  wire                     ahead4 = op_add && s4_accumulate_reg && (s4_addr_reg == op_addr);
  wire                     ahead5 = op_add && s5_accumulate_reg && (s5_addr_reg == op_addr);
  wire                     ahead6 = op_add && s6_accumulate_reg && (s6_addr_reg == op_addr);

  // An exact op always names the even slot of its pair
  wire                     op_exact = op_add && op_reduce[`KAY_REDUCE_EXACT_BIT];

  // Grid rounding or clamp of an exact op, folded into its range bit
  wire                     grid_range_any;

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

  // The exact operand takes selects of its own, so that neither select
  // drives both operand muxes
  always @(posedge clk) begin
    s1_use_zero_reg    <= op_result || first_arrival;
    s1_exact_reg       <= op_exact;
    s1_forwarded_reg   <= ahead3 || ahead4 || ahead5 || ahead6;
    s1_ahead3_reg      <= ahead3;
    s1_ahead4_reg      <= ahead4;
    s1_ahead5_reg      <= ahead5;
    s1_ahead6_reg      <= ahead6;
    s1_addr_reg        <= op_addr;
    s1_half_addr_reg   <= half_addr;
    s1_slot_reg        <= op_slot;
    s1_alloc_reg       <= op_alloc;
    s1_range_reg       <= op_range;
    s1_row_reg         <= op_row;
    s1_out_fmt_reg     <= op_out_fmt;
    s1_out_scale_reg   <= op_out_scale;
    s1_in_scale_reg    <= op_in_scale;
    s1_reduce_reg      <= op_reduce;
    s1_data_reg        <= op_data;

    s2_use_zero_reg    <= s1_use_zero_reg;
    s2_exact_reg       <= s1_exact_reg;
    s2_forwarded_reg   <= s1_forwarded_reg;
    s2_ahead3_reg      <= s1_ahead3_reg;
    s2_ahead4_reg      <= s1_ahead4_reg;
    s2_addr_reg        <= s1_addr_reg;
    s2_half_addr_reg   <= s1_half_addr_reg;
    s2_slot_reg        <= s1_slot_reg;
    s2_alloc_reg       <= s1_alloc_reg;
    s2_range_reg       <= s1_range_reg;
    s2_row_reg         <= s1_row_reg;
    s2_out_fmt_reg     <= s1_out_fmt_reg;
    s2_out_scale_reg   <= s1_out_scale_reg;
    s2_in_scale_reg    <= s1_in_scale_reg;
    s2_reduce_reg      <= s1_reduce_reg;
    s2_data_reg        <= s1_data_reg;

    s3_use_zero_reg    <= s2_use_zero_reg;
    s3_exact_reg       <= s2_exact_reg;
    s3_exact_zero_reg  <= s2_use_zero_reg || !s2_exact_reg;
    s3_forwarded_reg   <= s2_forwarded_reg;
    s3_ahead3_reg      <= s2_ahead3_reg;
    s3_exact_ahead_reg <= s2_ahead3_reg && s2_exact_reg;
    s3_addr_reg        <= s2_addr_reg;
    s3_half_addr_reg   <= s2_half_addr_reg;
    s3_slot_reg        <= s2_slot_reg;
    s3_alloc_reg       <= s2_alloc_reg;
    s3_range_reg       <= s2_range_reg;
    s3_row_reg         <= s2_row_reg;
    s3_out_fmt_reg     <= s2_out_fmt_reg;
    s3_out_scale_reg   <= s2_out_scale_reg;
    s3_in_scale_reg    <= s2_in_scale_reg;
    s3_lane_reduce_reg <= s2_use_zero_reg ? LANE_SUM : s2_reduce_reg;
    s3_data_reg        <= s2_data_reg;

    s4_exact_reg       <= s3_exact_reg;
    s4_addr_reg        <= s3_addr_reg;
    s4_half_addr_reg   <= s3_half_addr_reg;
    s4_slot_reg        <= s3_slot_reg;
    s4_alloc_reg       <= s3_alloc_reg;
    s4_range_reg       <= s3_range_reg || grid_range_any;
    s4_row_reg         <= s3_row_reg;
    s4_out_fmt_reg     <= s3_out_fmt_reg;
    s4_out_scale_reg   <= s3_out_scale_reg;
    s4_in_scale_reg    <= s3_in_scale_reg;

    s5_exact_reg       <= s4_exact_reg;
    s5_addr_reg        <= s4_addr_reg;
    s5_half_addr_reg   <= s4_half_addr_reg;
    s5_slot_reg        <= s4_slot_reg;
    s5_alloc_reg       <= s4_alloc_reg;
    s5_range_reg       <= s4_range_reg;
    s5_row_reg         <= s4_row_reg;
    s5_out_fmt_reg     <= s4_out_fmt_reg;
    s5_out_scale_reg   <= s4_out_scale_reg;
    s5_in_scale_reg    <= s4_in_scale_reg;

    s6_exact_reg       <= s5_exact_reg;
    s6_addr_reg        <= s5_addr_reg;
    s6_half_addr_reg   <= s5_half_addr_reg;
    s6_slot_reg        <= s5_slot_reg;
    s6_alloc_reg       <= s5_alloc_reg;
    s6_range_reg       <= s5_range_reg;
    s6_row_reg         <= s5_row_reg;
    s6_out_fmt_reg     <= s5_out_fmt_reg;
    s6_out_scale_reg   <= s5_out_scale_reg;
    s6_in_scale_reg    <= s5_in_scale_reg;
  end

  // ==========================================================================
  // Accumulator halves
  // ==========================================================================

  // An ordinary op uses the half of its slot's parity. An exact op keeps bits
  // 31:0 of each lane in the even half and bits 63:32 in the odd half, at
  // the same half address.
  wire [ ROW_W-1:0] write_sum;
  wire [ LANES-1:0] lane_range;
  wire [WIDE_W-1:0] exact_sum;
  wire [ LANES-1:0] exact_range;
  wire [ ROW_W-1:0] write_low;
  wire [ ROW_W-1:0] write_high;
  wire [CODE_W-1:0] code_low;
  wire [CODE_W-1:0] code_high;
  wire [CODE_W-1:0] even_rd_data;
  wire [CODE_W-1:0] odd_rd_data;

  wire              even_read = op_add && !op_slot[0];
  wire              odd_read = op_add && (op_exact || op_slot[0]);
  wire              even_write = s6_accumulate_reg && !s6_slot_reg[0];
  wire              odd_write = s6_accumulate_reg && (s6_exact_reg || s6_slot_reg[0]);

  kay_ram_1r1w #(
      .DEPTH(HALF_ROWS),
      .WIDTH(CODE_W)
  ) u_even_ram (
      .clk    (clk),
      .wr_en  (even_write),
      .wr_addr(s6_half_addr_reg),
      .wr_data(code_low),
      .rd_en  (even_read),
      .rd_addr(half_addr),
      .rd_data(even_rd_data)
  );

  kay_ram_1r1w #(
      .DEPTH(HALF_ROWS),
      .WIDTH(CODE_W)
  ) u_odd_ram (
      .clk    (clk),
      .wr_en  (odd_write),
      .wr_addr(s6_half_addr_reg),
      .wr_data(code_high),
      .rd_en  (odd_read),
      .rd_addr(half_addr),
      .rd_data(odd_rd_data)
  );

  // ==========================================================================
  // SRAM word and correction stages
  // ==========================================================================

  // Each write the SRAM read misses is taken by the first stage that sees
  // it. Writes in the read cycle and the next replace the raw word, the one
  // after replaces the corrected word, and a write three cycles ahead is
  // picked at adder entry. A replaced word is a fresh code word and raises
  // no ECC flag. An ordinary op's half is picked before the raw register,
  // and an ordinary sum is written to both halves' data, so the low word
  // serves every ordinary op.
  reg  [CODE_W-1:0] history_low_reg;
  reg  [CODE_W-1:0] history_high_reg;
  reg  [CODE_W-1:0] raw_low_reg;
  reg  [CODE_W-1:0] raw_high_reg;

  wire [CODE_W-1:0] sram_low = s1_slot_reg[0] ? odd_rd_data : even_rd_data;

  always @(posedge clk) begin
    history_low_reg  <= code_low;
    history_high_reg <= code_high;
    raw_low_reg      <= s1_ahead5_reg ? code_low : s1_ahead6_reg ? history_low_reg : sram_low;
    raw_high_reg     <= s1_ahead5_reg ? code_high : s1_ahead6_reg ? history_high_reg : odd_rd_data;
  end

  wire [ROW_W-1:0] decoded_low;
  wire [ROW_W-1:0] decoded_high;
  wire [LANES-1:0] single_low;
  wire [LANES-1:0] single_high;
  wire [LANES-1:0] double_low;
  wire [LANES-1:0] double_high;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_decode
      kay_secded_dec u_dec_low (
          .code        (raw_low_reg[lane*`KAY_ECC_W+:`KAY_ECC_W]),
          .data        (decoded_low[lane*32+:32]),
          .single_error(single_low[lane]),
          .double_error(double_low[lane])
      );

      kay_secded_dec u_dec_high (
          .code        (raw_high_reg[lane*`KAY_ECC_W+:`KAY_ECC_W]),
          .data        (decoded_high[lane*32+:32]),
          .single_error(single_high[lane]),
          .double_error(double_high[lane])
      );
    end
  endgenerate

  // The odd half is judged for exact ops only
  wire [LANES-1:0] single_error = single_low | (single_high & {LANES{s2_exact_reg}});
  wire [LANES-1:0] double_error = double_low | (double_high & {LANES{s2_exact_reg}});

  reg  [ROW_W-1:0] corrected_low_reg;
  reg  [ROW_W-1:0] corrected_high_reg;
  reg              single_any_reg;
  reg              double_any_reg;

  always @(posedge clk) begin
    corrected_low_reg  <= s2_ahead4_reg ? write_low : decoded_low;
    corrected_high_reg <= s2_ahead4_reg ? write_high : decoded_high;
  end

  always @(posedge clk) begin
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
  // An exact first arrival adds the zero word. Ordinary and exact ops never
  // share a row, so each adder forwards only its own sum at spacing 3.
  wire [ROW_W-1:0] operand = s3_use_zero_reg ? {LANES{NEGATIVE_ZERO}}
                           : s3_ahead3_reg    ? write_sum
                           :                   corrected_low_reg;

  wire [WIDE_W-1:0] corrected_word;
  wire [WIDE_W-1:0] exact_operand = s3_exact_zero_reg   ? {WIDE_W{1'b0}}
                                  : s3_exact_ahead_reg ? exact_sum
                                  :                       corrected_word;

  wire [WIDE_W-1:0] grid_word;
  wire [LANES-1:0] grid_range;

  assign grid_range_any = s3_exact_reg && (|grid_range);

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign corrected_word[lane*WORD_W+:WORD_W] = {
        corrected_high_reg[lane*32+:32], corrected_low_reg[lane*32+:32]
      };

      kay_fp32_add u_add (
          .clk   (clk),
          .reduce(s3_lane_reduce_reg),
          .a     (s3_data_reg[lane*32+:32]),
          .b     (operand[lane*32+:32]),
          .sum   (write_sum[lane*32+:32]),
          .range (lane_range[lane])
      );

      kay_exact_grid u_grid (
          .clk      (clk),
          .in_data  (s1_data_reg[lane*32+:32]),
          .in_scale (s1_in_scale_reg),
          .out_word (grid_word[lane*WORD_W+:WORD_W]),
          .out_range(grid_range[lane])
      );

      kay_exact_add u_exact_add (
          .clk  (clk),
          .a    (grid_word[lane*WORD_W+:WORD_W]),
          .b    (exact_operand[lane*WORD_W+:WORD_W]),
          .sum  (exact_sum[lane*WORD_W+:WORD_W]),
          .range(exact_range[lane])
      );

      // An ordinary sum goes to both halves
      assign write_low[lane*32+:32]  = s6_exact_reg ? exact_sum[lane*WORD_W+:32]
                                                    : write_sum[lane*32+:32];
      assign write_high[lane*32+:32] = s6_exact_reg ? exact_sum[lane*WORD_W+32+:32]
                                                    : write_sum[lane*32+:32];

      kay_secded_enc u_enc_low (
          .data(write_low[lane*32+:32]),
          .code(code_low[lane*`KAY_ECC_W+:`KAY_ECC_W])
      );

      kay_secded_enc u_enc_high (
          .data(write_high[lane*32+:32]),
          .code(code_high[lane*`KAY_ECC_W+:`KAY_ECC_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Range flags
  // ==========================================================================

  // One flag per row, cleared with the arrival counters and set at the
  // write stage. Ops to one row reach that stage in issue order, so a
  // final op finds the bits of every older op of its row in the flag.
  reg  [BANK_ROWS-1:0] range_flags_reg;

  wire                 adder_range = s6_exact_reg ? (|exact_range) : (|lane_range);
  wire                 write_valid = s6_accumulate_reg || s6_to_result_reg;
  wire                 own_range = s6_range_reg || adder_range;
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
  // Conversion stages
  // ==========================================================================

  // Every op that writes the result slice passes here, so that result
  // writes and row events keep one depth. Exact sums are rounded to odd
  // unless the op's output is fp32, in which case the downcast never
  // rounds again.
  wire [ROW_W-1:0] result_data;
  wire             round_odd = (s6_out_fmt_reg != `KAY_FMT_FP32);

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_convert
      kay_exact_round u_round (
          .clk     (clk),
          .in_exact(s6_exact_reg),
          .in_odd  (round_odd),
          .in_scale(s6_in_scale_reg),
          .in_word (exact_sum[lane*WORD_W+:WORD_W]),
          .in_data (write_sum[lane*32+:32]),
          .out_data(result_data[lane*32+:32])
      );
    end
  endgenerate

  reg [`KAY_CONV_LAT-1:0] slice_write_reg;
  reg [DELAY_W-1:0] slice_fields_reg;

  wire [EVENT_W-1:0] write_fields = {
    s6_slot_reg,
    s6_alloc_reg,
    s6_row_reg,
    s6_addr_reg,
    s6_out_fmt_reg,
    s6_out_scale_reg,
    own_range || held_range
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_write_reg <= {`KAY_CONV_LAT{1'b0}};
    end else begin
      slice_write_reg <= {slice_write_reg[`KAY_CONV_LAT-2:0], s6_to_result_reg};
    end
  end

  always @(posedge clk) begin
    slice_fields_reg <= {slice_fields_reg[DELAY_W-EVENT_W-1:0], write_fields};
  end

  wire                    slice_write = slice_write_reg[`KAY_CONV_LAT-1];
  wire [ `KAY_SLOT_W-1:0] slice_slot;
  wire [`KAY_ALLOC_W-1:0] slice_alloc;
  wire [  `KAY_ROW_W-1:0] slice_row;
  wire [      ADDR_W-1:0] slice_addr;
  wire [  `KAY_FMT_W-1:0] slice_out_fmt;
  wire [`KAY_SCALE_W-1:0] slice_out_scale;
  wire                    slice_range;

  assign {slice_slot, slice_alloc, slice_row, slice_addr, slice_out_fmt, slice_out_scale,
          slice_range} = slice_fields_reg[DELAY_W-1-:EVENT_W];

  // ==========================================================================
  // Result slice
  // ==========================================================================

  wire [CODE_W-1:0] result_code;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_result_code
      kay_secded_enc u_enc (
          .data(result_data[lane*32+:32]),
          .code(result_code[lane*`KAY_ECC_W+:`KAY_ECC_W])
      );
    end
  endgenerate

  kay_ram_1r1w #(
      .DEPTH(BANK_ROWS),
      .WIDTH(CODE_W)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (slice_write),
      .wr_addr(slice_addr),
      .wr_data(result_code),
      .rd_en  (rb_rd_en),
      .rd_addr(rb_rd_addr),
      .rd_data(rb_rd_data)
  );

  // ==========================================================================
  // Row events
  // ==========================================================================

  kay_sat_check #(
      .LANES(LANES)
  ) u_sat_check (
      .clk      (clk),
      .in_data  (result_data),
      .out_fmt  (slice_out_fmt),
      .out_scale(slice_out_scale),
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
      row_valid_reg <= slice_write;
    end
  end

  always @(posedge clk) begin
    row_slot_reg  <= slice_slot;
    row_alloc_reg <= slice_alloc;
    row_index_reg <= slice_row;
    row_range_reg <= slice_range;
  end

  assign row_valid = row_valid_reg;
  assign row_slot  = row_slot_reg;
  assign row_alloc = row_alloc_reg;
  assign row_index = row_index_reg;
  assign row_range = row_range_reg;

endmodule

`default_nettype wire
