// ============================================================================
// kay_egress_copy.v
// Result copy: crossbar reads, correction, downcast, queue writes
// ============================================================================

`default_nettype none

`include "kay_defs.vh"

module kay_egress_copy #(
    parameter PORTS      = 8,
    parameter LANES      = 128,
    parameter SLOTS      = 64,
    parameter PORT_INDEX = 0,
    parameter RPB        = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter ADDR_W     = (SLOTS * RPB > 1) ? $clog2(SLOTS * RPB) : 1,
    parameter DATA_W     = LANES * 8,
    parameter CODE_W     = LANES * `KAY_ECC_W,
    parameter QUAD_W     = 5,
    parameter SEQ_W      = 3,
    parameter TAG_W      = 3
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [ `KAY_PORT_W-1:0] phase,
    // Copy requests in work order
    input  wire                    copy_valid,
    output wire                    copy_ready,
    input  wire                    copy_report,
    input  wire [ `KAY_SLOT_W-1:0] copy_slot,
    input  wire [  `KAY_ROW_W-1:0] copy_rows_m1,
    input  wire [  `KAY_FMT_W-1:0] copy_out_fmt,
    input  wire [`KAY_SCALE_W-1:0] copy_out_scale,
    input  wire                    copy_sat_policy,
    input  wire                    copy_saturated,
    input  wire [       TAG_W-1:0] copy_tag,
    // Queue space released by the sender
    input  wire [        QUAD_W:0] free_ptr,
    // Crossbar
    output wire                    rq_en,
    output wire [      ADDR_W-1:0] rq_addr,
    input  wire [      CODE_W-1:0] rs_data,
    // Result queue write, one quad word in up to four ways
    output wire [             3:0] qw_en,
    output wire [      QUAD_W-1:0] qw_word,
    output wire [    4*DATA_W-1:0] qw_data,
    // Write progress for the sender
    output wire [       SEQ_W-1:0] write_seq,
    output wire [    `KAY_ROW_W:0] rows_written,
    output wire                    ecc_running,
    output wire [  (1<<SEQ_W)-1:0] ecc_done,
    // Copy complete
    output wire                    done_valid,
    output wire                    done_report,
    output wire                    done_ecc,
    output wire [ `KAY_SLOT_W-1:0] done_slot,
    output wire [       TAG_W-1:0] done_tag,
    output wire                    ecc_corr,
    output wire                    ecc_uncorr
);

  localparam ROW_W = LANES * 32;
  localparam WORD_W = (RPB > 1) ? $clog2(RPB) : 1;
  localparam QUADS = 1 << QUAD_W;
  localparam SLOT_BITS = $clog2(SLOTS);
  localparam [31:0] RPB_VALUE = RPB;
  localparam [ADDR_W-1:0] ADDR_RPB = RPB_VALUE[ADDR_W-1:0];

  // Crossbar request to corrected row, then the downcast
  localparam XBAR_LAT = 3;
  localparam DECODE_STAGE = XBAR_LAT + 1;
  localparam WRITE_STAGE = DECODE_STAGE + `KAY_DOWNCAST_LAT;

  // In the cycle before phase (PORTS - PORT_INDEX) mod PORTS this port is
  // next connected to slice 0, which holds row 0 of every chunk.
  localparam [31:0] START_VALUE = PORTS - 1 - PORT_INDEX;
  localparam [31:0] LAST_BANK_VALUE = PORTS - 1;
  localparam [`KAY_PORT_W-1:0] START_PHASE = START_VALUE[`KAY_PORT_W-1:0];
  localparam [`KAY_PORT_W-1:0] LAST_BANK = LAST_BANK_VALUE[`KAY_PORT_W-1:0];

  // ==========================================================================
  // Space check and load
  // ==========================================================================

  reg  [       1:0] copy_shift;
  reg  [  QUAD_W:0] quads_needed;
  reg  [  QUAD_W:0] alloc_ptr_reg;
  wire [  QUAD_W:0] quads_used = alloc_ptr_reg - free_ptr;
  wire [QUAD_W+1:0] quads_after = {1'b0, quads_used} + {1'b0, quads_needed};
  wire              space_ok = (quads_after <= QUADS);

  // Beats per row as a shift: fp8 1, bf16 and fp16 2, fp32 4
  always @(*) begin
    case (copy_out_fmt)
      `KAY_FMT_FP32: copy_shift = 2'd2;
      `KAY_FMT_BF16: copy_shift = 2'd1;
      `KAY_FMT_FP16: copy_shift = 2'd1;
      default:       copy_shift = 2'd0;
    endcase
    quads_needed = {{(QUAD_W + 1 - `KAY_ROW_W) {1'b0}}, copy_rows_m1 >> (2 - copy_shift)}
        + {{QUAD_W{1'b0}}, 1'b1};
  end

  // ==========================================================================
  // Row reader
  // ==========================================================================
  // Rows are read in order, one per cycle, starting when slice 0 comes round.
  // Row r is in slice r mod PORTS, word slot x RPB + r div PORTS.

  reg                     rd_loaded_reg;
  reg                     rd_streaming_reg;
  reg  [  `KAY_ROW_W-1:0] rd_row_reg;
  reg  [  `KAY_ROW_W-1:0] rd_rows_m1_reg;
  reg  [ `KAY_PORT_W-1:0] rd_bank_reg;
  reg  [      WORD_W-1:0] rd_word_reg;
  reg  [      ADDR_W-1:0] rd_base_reg;
  reg  [      QUAD_W-1:0] rd_quad_reg;
  reg  [ `KAY_SLOT_W-1:0] rd_slot_reg;
  reg  [  `KAY_FMT_W-1:0] rd_fmt_reg;
  reg  [`KAY_SCALE_W-1:0] rd_scale_reg;
  reg                     rd_sat_policy_reg;
  reg                     rd_saturated_reg;
  reg                     rd_report_reg;
  reg  [       TAG_W-1:0] rd_tag_reg;

  wire                    issue = rd_loaded_reg && (rd_streaming_reg || (phase == START_PHASE));
  wire                    issue_last = issue && (rd_row_reg == rd_rows_m1_reg);
  wire                    load = (!rd_loaded_reg || issue_last) && copy_valid && space_ok;

  assign copy_ready = load;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_loaded_reg    <= 1'b0;
      rd_streaming_reg <= 1'b0;
      rd_row_reg       <= {`KAY_ROW_W{1'b0}};
      rd_bank_reg      <= {`KAY_PORT_W{1'b0}};
      rd_word_reg      <= {WORD_W{1'b0}};
      alloc_ptr_reg    <= {(QUAD_W + 1) {1'b0}};
    end else if (load) begin
      rd_loaded_reg    <= 1'b1;
      rd_streaming_reg <= 1'b0;
      rd_row_reg       <= {`KAY_ROW_W{1'b0}};
      rd_bank_reg      <= {`KAY_PORT_W{1'b0}};
      rd_word_reg      <= {WORD_W{1'b0}};
      alloc_ptr_reg    <= alloc_ptr_reg + quads_needed;
    end else if (issue_last) begin
      rd_loaded_reg    <= 1'b0;
      rd_streaming_reg <= 1'b0;
    end else if (issue) begin
      rd_streaming_reg <= 1'b1;
      rd_row_reg       <= rd_row_reg + 1'b1;
      if (rd_bank_reg == LAST_BANK) begin
        rd_bank_reg <= {`KAY_PORT_W{1'b0}};
        rd_word_reg <= rd_word_reg + 1'b1;
      end else begin
        rd_bank_reg <= rd_bank_reg + 1'b1;
      end
    end
  end

  wire [ADDR_W-1:0] slot_wide = {{(ADDR_W - SLOT_BITS) {1'b0}}, copy_slot[SLOT_BITS-1:0]};
  wire [ADDR_W-1:0] slot_base = slot_wide * ADDR_RPB;

  always @(posedge clk) begin
    if (load) begin
      rd_rows_m1_reg    <= copy_rows_m1;
      rd_base_reg       <= slot_base;
      rd_quad_reg       <= alloc_ptr_reg[QUAD_W-1:0];
      rd_slot_reg       <= copy_slot;
      rd_fmt_reg        <= copy_out_fmt;
      rd_scale_reg      <= copy_out_scale;
      rd_sat_policy_reg <= copy_sat_policy;
      rd_saturated_reg  <= copy_saturated;
      rd_report_reg     <= copy_report;
      rd_tag_reg        <= copy_tag;
    end
  end

  // ==========================================================================
  // Row tokens
  // ==========================================================================
  // A token follows each read to the queue write: queue word and ways, the
  // conversion settings and the copy it belongs to.

  reg [QUAD_W-1:0] issue_word;
  reg [       3:0] issue_ways;

  always @(*) begin
    case (rd_fmt_reg)
      `KAY_FMT_FP32: begin
        issue_word = rd_quad_reg + {{(QUAD_W - `KAY_ROW_W) {1'b0}}, rd_row_reg};
        issue_ways = 4'b1111;
      end
      `KAY_FMT_BF16, `KAY_FMT_FP16: begin
        issue_word = rd_quad_reg + {{(QUAD_W - `KAY_ROW_W + 1) {1'b0}}, rd_row_reg[`KAY_ROW_W-1:1]};
        issue_ways = rd_row_reg[0] ? 4'b1100 : 4'b0011;
      end
      default: begin
        issue_word = rd_quad_reg + {{(QUAD_W - `KAY_ROW_W + 2) {1'b0}}, rd_row_reg[`KAY_ROW_W-1:2]};
        issue_ways = 4'b0001 << rd_row_reg[1:0];
      end
    endcase
  end

  // Token fields, report and last first
  localparam TOKEN_W = 2 + `KAY_SLOT_W + TAG_W + `KAY_FMT_W + `KAY_SCALE_W + 1 + 1 + QUAD_W + 4;

  wire [TOKEN_W-1:0] issue_token = {
    rd_report_reg,
    issue_last,
    rd_slot_reg,
    rd_tag_reg,
    rd_fmt_reg,
    rd_scale_reg,
    rd_sat_policy_reg,
    rd_saturated_reg,
    issue_word,
    issue_ways
  };

  reg [TOKEN_W-1:0] token_reg[0:WRITE_STAGE];
  reg [WRITE_STAGE:0] token_valid_reg;
  reg [ADDR_W-1:0] rq_addr_reg;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      token_valid_reg <= {(WRITE_STAGE + 1) {1'b0}};
    end else begin
      token_valid_reg <= {token_valid_reg[WRITE_STAGE-1:0], issue};
    end
  end

  always @(posedge clk) begin
    token_reg[0] <= issue_token;
    for (stage = 1; stage <= WRITE_STAGE; stage = stage + 1) begin
      token_reg[stage] <= token_reg[stage-1];
    end
    rq_addr_reg <= rd_base_reg + {{(ADDR_W - WORD_W) {1'b0}}, rd_word_reg};
  end

  assign rq_en   = token_valid_reg[0];
  assign rq_addr = rq_addr_reg;

  // ==========================================================================
  // SECDED correction
  // ==========================================================================

  wire [ROW_W-1:0] corrected;
  wire [LANES-1:0] lane_single;
  wire [LANES-1:0] lane_double;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kay_secded_dec u_dec (
          .code        (rs_data[lane*`KAY_ECC_W+:`KAY_ECC_W]),
          .data        (corrected[lane*32+:32]),
          .single_error(lane_single[lane]),
          .double_error(lane_double[lane])
      );
    end
  endgenerate

  reg  [          ROW_W-1:0] decoded_reg;
  reg                        ecc_corr_reg;
  reg                        ecc_uncorr_reg;
  reg  [`KAY_DOWNCAST_LAT:0] row_double_reg;

  wire                       read_back = token_valid_reg[XBAR_LAT];

  always @(posedge clk) begin
    decoded_reg <= corrected;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg   <= 1'b0;
      ecc_uncorr_reg <= 1'b0;
      row_double_reg <= {(`KAY_DOWNCAST_LAT + 1) {1'b0}};
    end else begin
      ecc_corr_reg   <= read_back && (|lane_single);
      ecc_uncorr_reg <= read_back && (|lane_double);
      row_double_reg <= {row_double_reg[`KAY_DOWNCAST_LAT-1:0], read_back && (|lane_double)};
    end
  end

  assign ecc_corr   = ecc_corr_reg;
  assign ecc_uncorr = ecc_uncorr_reg;

  // ==========================================================================
  // Downcast
  // ==========================================================================

  wire [     TOKEN_W-1:0] convert_token = token_reg[DECODE_STAGE];
  wire [  `KAY_FMT_W-1:0] convert_fmt;
  wire [`KAY_SCALE_W-1:0] convert_scale;
  wire                    convert_sat_policy;
  wire [       ROW_W-1:0] converted;

  // The overflow output is checked against the saturated flag by the bound
  // checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    converted_overflow;
  wire [     TOKEN_W-1:0] write_token = token_reg[WRITE_STAGE];
  /* verilator lint_on UNUSEDSIGNAL */

  assign convert_fmt        = convert_token[QUAD_W+4+2+`KAY_SCALE_W+:`KAY_FMT_W];
  assign convert_scale      = convert_token[QUAD_W+4+2+:`KAY_SCALE_W];
  assign convert_sat_policy = convert_token[QUAD_W+4+1];

  kay_downcast #(
      .LANES(LANES)
  ) u_downcast (
      .clk         (clk),
      .in_data     (decoded_reg),
      .out_fmt     (convert_fmt),
      .out_scale   (convert_scale),
      .sat_policy  (convert_sat_policy),
      .out_data    (converted),
      .out_overflow(converted_overflow)
  );

  // ==========================================================================
  // Queue write
  // ==========================================================================

  wire                   write_valid = token_valid_reg[WRITE_STAGE];
  wire                   write_report = write_token[TOKEN_W-1];
  wire                   write_last = write_token[TOKEN_W-2];
  wire [`KAY_SLOT_W-1:0] write_slot = write_token[TOKEN_W-3-:`KAY_SLOT_W];
  wire [      TAG_W-1:0] write_tag = write_token[TOKEN_W-3-`KAY_SLOT_W-:TAG_W];
  wire [ `KAY_FMT_W-1:0] write_fmt = write_token[QUAD_W+4+2+`KAY_SCALE_W+:`KAY_FMT_W];
  wire [     QUAD_W-1:0] write_word = write_token[4+:QUAD_W];
  wire [            3:0] write_ways = write_token[3:0];
  wire                   write_double = row_double_reg[`KAY_DOWNCAST_LAT];

  // Way j takes beat j of an fp32 row, beat j mod 2 of a bf16 or fp16 row,
  // or the only beat of an fp8 row.
  genvar way;
  generate
    for (way = 0; way < 4; way = way + 1) begin : g_way
      assign qw_en[way] = write_valid && write_ways[way];
      assign qw_data[way*DATA_W+:DATA_W] =
          (write_fmt == `KAY_FMT_FP32) ? converted[way*DATA_W+:DATA_W] :
          ((write_fmt == `KAY_FMT_BF16) || (write_fmt == `KAY_FMT_FP16)) ?
          converted[(way%2)*DATA_W+:DATA_W] :
          converted[0+:DATA_W];
    end
  endgenerate

  assign qw_word = write_word;

  // ==========================================================================
  // Write progress
  // ==========================================================================

  reg [     SEQ_W-1:0] write_seq_reg;
  reg [  `KAY_ROW_W:0] rows_written_reg;
  reg                  ecc_running_reg;
  reg [(1<<SEQ_W)-1:0] ecc_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_seq_reg    <= {SEQ_W{1'b0}};
      rows_written_reg <= {(`KAY_ROW_W + 1) {1'b0}};
      ecc_running_reg  <= 1'b0;
      ecc_done_reg     <= {(1 << SEQ_W) {1'b0}};
    end else if (write_valid && write_last) begin
      write_seq_reg               <= write_seq_reg + 1'b1;
      rows_written_reg            <= {(`KAY_ROW_W + 1) {1'b0}};
      ecc_running_reg             <= 1'b0;
      ecc_done_reg[write_seq_reg] <= ecc_running_reg || write_double;
    end else if (write_valid) begin
      rows_written_reg <= rows_written_reg + 1'b1;
      ecc_running_reg  <= ecc_running_reg || write_double;
    end
  end

  assign write_seq    = write_seq_reg;
  assign rows_written = rows_written_reg;
  assign ecc_running  = ecc_running_reg;
  assign ecc_done     = ecc_done_reg;
  assign done_valid   = write_valid && write_last;
  assign done_report  = write_report;
  assign done_ecc     = ecc_running_reg || write_double;
  assign done_slot    = write_slot;
  assign done_tag     = write_tag;

endmodule

`default_nettype wire
