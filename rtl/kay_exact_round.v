// ============================================================================
// kay_exact_round.v
// Exact grid word to fp32, or fp32 passed through
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_exact_round (
    input  wire                    clk,
    input  wire                    in_exact,
    input  wire                    in_odd,
    input  wire [`KAY_SCALE_W-1:0] in_scale,
    input  wire [`KAY_EXACT_W-1:0] in_word,
    input  wire [            31:0] in_data,
    output wire [            31:0] out_data
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam COUNT_W = `KAY_EXACT_COUNT_W;
  localparam STATE_W = `KAY_XST_W;
  localparam LZC_W = 6;
  localparam DROP_W = COUNT_W - SIG_W;

  // Normalized bits kept for stage 3: the significand, guard and eight
  // sticky bits, or a passed word under its marker bit
  localparam KEEP_LOW = COUNT_W - 33;
  localparam LOW_2 = KEEP_LOW - 15;
  localparam LOW_3 = LOW_2 + 8;
  localparam LOW_4 = LOW_3 + 4;
  localparam LOW_5 = LOW_4 + 2;

  localparam [STATE_W-1:0] STATE_FINITE = `KAY_XST_FINITE;
  localparam [STATE_W-1:0] STATE_POS_INF = `KAY_XST_POS_INF;
  localparam [STATE_W-1:0] STATE_NEG_INF = `KAY_XST_NEG_INF;

  localparam [31:0] DEFAULT_NAN = 32'h7FC0_0000;
  localparam [31:0] POS_INF = 32'h7F80_0000;
  localparam [31:0] NEG_INF = 32'hFF80_0000;

  // Biased exponent of a count whose leading one is at bit COUNT_W - 1:
  // (COUNT_W - 1) + in_scale - 16 + 127
  localparam [EXP_W-1:0] EXP_TOP = COUNT_W - 1 - `KAY_EXACT_GRID_BIAS + 127;

  // ==========================================================================
  // Stage 1: magnitude of the count
  // ==========================================================================

  wire [STATE_W-1:0] state = in_word[`KAY_EXACT_W-1:COUNT_W];
  wire [COUNT_W-1:0] count = in_word[COUNT_W-1:0];
  wire count_sign = count[COUNT_W-1];
  wire [COUNT_W-1:0] magnitude = count_sign ? (~count + {{(COUNT_W - 1) {1'b0}}, 1'b1}) : count;

  // A passed word enters under a set marker bit, so the normalization below
  // leaves it in place.
  wire [COUNT_W-1:0] stage_in = in_exact ? magnitude : {1'b1, in_data, {KEEP_LOW{1'b0}}};

  wire [EXP_W-1:0] scale_ext = {{(EXP_W - `KAY_SCALE_W) {in_scale[`KAY_SCALE_W-1]}}, in_scale};

  reg s1_exact_reg;
  reg s1_odd_reg;
  reg [STATE_W-1:0] s1_state_reg;
  reg s1_zero_reg;
  reg s1_sign_reg;
  reg [EXP_W-1:0] s1_exp_reg;
  reg [COUNT_W-1:0] s1_value_reg;

  always @(posedge clk) begin
    s1_exact_reg <= in_exact;
    s1_odd_reg   <= in_odd;
    s1_state_reg <= state;
    s1_zero_reg  <= (count == {COUNT_W{1'b0}});
    s1_sign_reg  <= count_sign;
    s1_exp_reg   <= scale_ext + EXP_TOP;
    s1_value_reg <= stage_in;
  end

  // ==========================================================================
  // Stage 2: leading-zero count and normalizing shift
  // ==========================================================================

  // Each level drops the bits that can no longer reach the kept window into
  // a sticky bit, so the levels narrow as the remaining shift shrinks.
  wire [COUNT_W-1:0] norm_0 = s1_value_reg;
  wire lead_32 = (norm_0[COUNT_W-1-:32] == 32'd0);
  wire [COUNT_W-1:0] norm_1 = lead_32 ? {norm_0[COUNT_W-33:0], 32'd0} : norm_0;

  wire lead_16 = (norm_1[COUNT_W-1-:16] == 16'd0);
  wire [COUNT_W-1:LOW_2] norm_2 = lead_16 ? {norm_1[COUNT_W-17:0], {(16 - LOW_2) {1'b0}}}
                                          : norm_1[COUNT_W-1:LOW_2];
  wire drop_2 = !lead_16 && (norm_1[LOW_2-1:0] != {LOW_2{1'b0}});

  wire lead_8 = (norm_2[COUNT_W-1-:8] == 8'd0);
  wire [COUNT_W-1:LOW_3] norm_3 = lead_8 ? norm_2[COUNT_W-9:LOW_2] : norm_2[COUNT_W-1:LOW_3];
  wire drop_3 = !lead_8 && (norm_2[LOW_3-1:LOW_2] != 8'd0);

  wire lead_4 = (norm_3[COUNT_W-1-:4] == 4'd0);
  wire [COUNT_W-1:LOW_4] norm_4 = lead_4 ? norm_3[COUNT_W-5:LOW_3] : norm_3[COUNT_W-1:LOW_4];
  wire drop_4 = !lead_4 && (norm_3[LOW_4-1:LOW_3] != 4'd0);

  wire lead_2 = (norm_4[COUNT_W-1-:2] == 2'd0);
  wire [COUNT_W-1:LOW_5] norm_5 = lead_2 ? norm_4[COUNT_W-3:LOW_4] : norm_4[COUNT_W-1:LOW_5];
  wire drop_5 = !lead_2 && (norm_4[LOW_5-1:LOW_4] != 2'd0);

  wire lead_1 = !norm_5[COUNT_W-1];
  wire [COUNT_W-1:KEEP_LOW] norm_6 = lead_1 ? norm_5[COUNT_W-2:LOW_5] : norm_5[COUNT_W-1:KEEP_LOW];
  wire drop_6 = !lead_1 && norm_5[LOW_5];

  wire [LZC_W-1:0] lead_zeros = {lead_32, lead_16, lead_8, lead_4, lead_2, lead_1};

  reg s2_exact_reg;
  reg s2_odd_reg;
  reg [STATE_W-1:0] s2_state_reg;
  reg s2_zero_reg;
  reg s2_sign_reg;
  reg [EXP_W-1:0] s2_exp_reg;
  reg [COUNT_W-1:KEEP_LOW] s2_norm_reg;
  reg s2_dropped_reg;

  always @(posedge clk) begin
    s2_exact_reg <= s1_exact_reg;
    s2_odd_reg   <= s1_odd_reg;
    s2_state_reg <= s1_state_reg;
    s2_zero_reg  <= s1_zero_reg;
    s2_sign_reg  <= s1_sign_reg;
    s2_exp_reg   <= s1_exp_reg - {{(EXP_W - LZC_W) {1'b0}}, lead_zeros};
    s2_norm_reg    <= norm_6;
    s2_dropped_reg <= drop_2 || drop_3 || drop_4 || drop_5 || drop_6;
  end

  // ==========================================================================
  // Stage 3: round to nearest even or to odd, pack
  // ==========================================================================

  wire [SIG_W-1:0] significand = s2_norm_reg[COUNT_W-1:DROP_W];
  wire guard = s2_norm_reg[DROP_W-1];
  wire sticky = s2_dropped_reg || (s2_norm_reg[DROP_W-2:KEEP_LOW] != {(DROP_W - 1 - KEEP_LOW) {1'b0}});

  // The increment is formed beside the sticky OR and selected after it
  wire [SIG_W:0] incremented = {1'b0, significand} + {{SIG_W{1'b0}}, 1'b1};
  wire round_up = guard && (sticky || significand[0]);
  wire carry = round_up && incremented[SIG_W];
  wire [FRAC_W-1:0] even_frac = round_up ? incremented[FRAC_W-1:0] : significand[FRAC_W-1:0];
  wire [FRAC_W-1:0] odd_frac = {significand[FRAC_W-1:1], significand[0] || guard || sticky};

  wire [FRAC_W-1:0] frac = s2_odd_reg ? odd_frac : even_frac;
  wire [EXP_W-1:0] exp = s2_exp_reg + {{(EXP_W - 1) {1'b0}}, carry && !s2_odd_reg};

  wire [31:0] special_value = (s2_state_reg == STATE_POS_INF) ? POS_INF
                            : (s2_state_reg == STATE_NEG_INF) ? NEG_INF
                            :                                   DEFAULT_NAN;

  wire [31:0] out_next = !s2_exact_reg                   ? s2_norm_reg[COUNT_W-2:KEEP_LOW]
                       : (s2_state_reg != STATE_FINITE)  ? special_value
                       : s2_zero_reg                     ? 32'd0
                       :                                   {s2_sign_reg, exp, frac};

  reg [31:0] out_data_reg;

  always @(posedge clk) begin
    out_data_reg <= out_next;
  end

  assign out_data = out_data_reg;

endmodule

`default_nettype wire
