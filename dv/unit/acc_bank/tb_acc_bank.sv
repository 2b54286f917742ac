// ============================================================================
// tb_acc_bank.sv
// Self-checking testbench for kay_acc_bank
// ============================================================================

`include "kay_defs.vh"

module tb_acc_bank #(
    parameter PORTS = 8,
    parameter LANES = 128,
    parameter SLOTS = 64
);

  localparam int RPB = (`KAY_ROWS_MAX + PORTS - 1) / PORTS;
  localparam int BANK_ROWS = SLOTS * RPB;
  localparam int PAIRS = SLOTS / 2;
  localparam int ADDR_W = $clog2(BANK_ROWS);
  localparam int ROW_W = LANES * 32;
  localparam int CODE_W = LANES * `KAY_ECC_W;
  localparam int MAX_REPORTS = 20;

  // Cycles from the bank input to each event
  localparam int EVENT_LAT = 4;
  localparam int ROW_LAT = 7 + `KAY_CONV_LAT;
  localparam int SRAM_GAP = 7;

  // Cycles a slot rests between its last op and the next allocation
  localparam int SLOT_REST = 40;
  localparam int ALLOC_LEAD = 4;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      op_valid = 1'b0;
  logic                      op_kind = 1'b0;
  logic [   `KAY_SLOT_W-1:0] op_slot = '0;
  logic [  `KAY_ALLOC_W-1:0] op_alloc = '0;
  logic [    `KAY_ROW_W-1:0] op_row = '0;
  logic [        ADDR_W-1:0] op_addr = '0;
  logic [`KAY_MEMBERS_W-1:0] op_member_count = '0;
  logic [    `KAY_FMT_W-1:0] op_out_fmt = '0;
  logic [  `KAY_SCALE_W-1:0] op_out_scale = '0;
  logic [  `KAY_SCALE_W-1:0] op_in_scale = '0;
  logic [ `KAY_REDUCE_W-1:0] op_reduce = `KAY_REDUCE_SUM;
  logic                      op_range = 1'b0;
  logic [         ROW_W-1:0] op_data = '0;
  logic                      alloc_valid = 1'b0;
  logic [   `KAY_SLOT_W-1:0] alloc_slot = '0;
  wire                       row_valid;
  wire  [   `KAY_SLOT_W-1:0] row_slot;
  wire  [  `KAY_ALLOC_W-1:0] row_alloc;
  wire  [    `KAY_ROW_W-1:0] row_index;
  wire                       row_saturated;
  wire                       row_range;
  wire                       poison_valid;
  wire  [   `KAY_SLOT_W-1:0] poison_slot;
  wire  [  `KAY_ALLOC_W-1:0] poison_alloc;
  wire                       ecc_corr;
  logic                      rb_rd_en = 1'b0;
  logic [        ADDR_W-1:0] rb_rd_addr = '0;
  wire  [        CODE_W-1:0] rb_rd_data;

  always #5 clk = ~clk;

  kay_acc_bank #(
      .PORTS(PORTS),
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) dut (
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

  // Result words decoded with the design's own decoder
  wire [ROW_W-1:0] rb_value;
  wire [LANES-1:0] rb_single;
  wire [LANES-1:0] rb_double;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rb_dec
    kay_secded_dec u_dec (
        .code        (rb_rd_data[lane*`KAY_ECC_W+:`KAY_ECC_W]),
        .data        (rb_value[lane*32+:32]),
        .single_error(rb_single[lane]),
        .double_error(rb_double[lane])
    );
  end

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================

  localparam logic [31:0] DEFAULT_NAN = 32'h7FC0_0000;
  localparam logic [31:0] NEG_ZERO = 32'h8000_0000;

  // fp32 sum with round to nearest even, subnormals read and written as
  // signed zero, computed exactly on wide integers and rounded once. A
  // rounded sum past the largest finite value is clamped to it, one below
  // 2^-126 is flushed, and either sets out_of_range. The metacomment keeps
  // this and random_row out of line in Verilator, where their copies in the
  // unrolled schedule loops gave 300 MB of C++.
  function automatic logic [31:0] ref_add(input logic [31:0] x, input logic [31:0] y,
                                          output bit out_of_range);
    /*verilator no_inline_task*/
    logic [299:0] ax, ay, total, rest, half;
    logic [24:0] keep;
    logic sign;
    int ex, ey, emin, top, exponent, shift;
    bit x_nan, y_nan, x_inf, y_inf;

    out_of_range = 0;
    ex = x[30:23];
    ey = y[30:23];
    x_nan = (ex == 255) && (x[22:0] != 0);
    y_nan = (ey == 255) && (y[22:0] != 0);
    x_inf = (ex == 255) && (x[22:0] == 0);
    y_inf = (ey == 255) && (y[22:0] == 0);
    if (x_nan || y_nan) return DEFAULT_NAN;
    if (x_inf && y_inf) return (x[31] == y[31]) ? x : DEFAULT_NAN;
    if (x_inf) return x;
    if (y_inf) return y;
    if (ex == 0 && ey == 0) return {x[31] & y[31], 31'h0};
    if (ex == 0) return y;
    if (ey == 0) return x;

    emin = (ex < ey) ? ex : ey;
    ax   = 300'({1'b1, x[22:0]}) << (ex - emin);
    ay   = 300'({1'b1, y[22:0]}) << (ey - emin);
    if (x[31] == y[31]) begin
      total = ax + ay;
      sign  = x[31];
    end else if (ax >= ay) begin
      total = ax - ay;
      sign  = x[31];
    end else begin
      total = ay - ax;
      sign  = y[31];
    end
    if (total == 0) return 32'h0;

    top = 0;
    for (int i = 299; i >= 0; i--) begin
      if (total[i]) begin
        top = i;
        break;
      end
    end
    exponent = top + emin - 23;
    if (top > 23) begin
      shift = top - 23;
      keep  = 25'(total >> shift);
      rest  = total & ((300'd1 << shift) - 300'd1);
      half  = 300'd1 << (shift - 1);
      if (rest > half || (rest == half && keep[0])) keep = keep + 25'd1;
      if (keep[24]) begin
        keep = keep >> 1;
        exponent++;
      end
    end else begin
      keep = 25'(total << (23 - top));
    end
    out_of_range = (exponent >= 255) || (exponent <= 0);
    if (exponent >= 255) return {sign, 31'h7F7F_FFFF};
    if (exponent <= 0) return {sign, 31'h0};
    return {sign, exponent[7:0], keep[22:0]};
  endfunction

  function automatic bit is_nan(input logic [31:0] x);
    return (x[30:23] == 8'hFF) && (x[22:0] != 0);
  endfunction

  // An operand as the lanes read it: NaN is the default NaN and a subnormal
  // is zero of its sign. A row's first arrival is written this way.
  function automatic logic [31:0] ref_read(input logic [31:0] x);
    if (is_nan(x)) return DEFAULT_NAN;
    if (x[30:23] == 0) return {x[31], 31'h0};
    return x;
  endfunction

  // IEEE 754-2019 minimum or maximum of two operands as read
  function automatic logic [31:0] ref_order(input logic [31:0] x, input logic [31:0] y,
                                            input bit take_max);
    logic [31:0] low, high;
    real vx, vy;
    x = ref_read(x);
    y = ref_read(y);
    if (is_nan(x) || is_nan(y)) return DEFAULT_NAN;
    if (x[30:0] == 0 && y[30:0] == 0) begin
      low  = {x[31] | y[31], 31'h0};
      high = {x[31] & y[31], 31'h0};
    end else if (x == 32'hFF80_0000 || y == 32'h7F80_0000) begin
      low  = x;
      high = y;
    end else if (y == 32'hFF80_0000 || x == 32'h7F80_0000) begin
      low  = y;
      high = x;
    end else begin
      vx   = x[31] ? -magnitude(x) : magnitude(x);
      vy   = y[31] ? -magnitude(y) : magnitude(y);
      low  = (vy < vx) ? y : x;
      high = (vy > vx) ? y : x;
    end
    return take_max ? high : low;
  endfunction

  function automatic logic [31:0] ref_reduce(input logic [`KAY_REDUCE_W-1:0] reduce,
                                             input logic [31:0] x, input logic [31:0] y,
                                             output bit out_of_range);
    out_of_range = 0;
    case (reduce)
      `KAY_REDUCE_MIN: return ref_order(x, y, 0);
      `KAY_REDUCE_MAX: return ref_order(x, y, 1);
      default: return ref_add(x, y, out_of_range);
    endcase
  endfunction

  // ==========================================================================
  // Exact reference
  // ==========================================================================

  typedef struct packed {
    logic [`KAY_XST_W-1:0] state;
    logic signed [63:0]    count;
  } exact_t;

  localparam logic signed [63:0] COUNT_MAX = 64'sh1FFF_FFFF_FFFF_FFFF;

  // Count of grid units 2^(scale - 16) in an operand, rounded to nearest
  // even and clamped to 2^61 - 1, either of which sets off_grid
  function automatic exact_t ref_grid(input logic [31:0] x, input int scale, output bit off_grid);
    /*verilator no_inline_task*/
    exact_t word;
    logic [127:0] magnitude, rest, half;
    int shift;
    word.state = `KAY_XST_FINITE;
    word.count = 0;
    off_grid   = 0;
    if (x[30:23] == 8'hFF) begin
      word.state = (x[22:0] != 0) ? `KAY_XST_NAN : x[31] ? `KAY_XST_NEG_INF : `KAY_XST_POS_INF;
      return word;
    end
    if (x[30:23] == 0) return word;

    shift = int'(x[30:23]) - 134 - scale;
    magnitude = 128'({1'b1, x[22:0]});
    if (shift >= 64) begin
      magnitude = 128'd1 << 64;
    end else if (shift >= 0) begin
      magnitude = magnitude << shift;
    end else if (shift > -40) begin
      rest = magnitude & ((128'd1 << -shift) - 128'd1);
      half = 128'd1 << (-shift - 1);
      magnitude = magnitude >> -shift;
      off_grid = rest != 0;
      if (rest > half || (rest == half && magnitude[0])) magnitude = magnitude + 128'd1;
    end else begin
      magnitude = 0;
      off_grid  = 1;
    end
    if (magnitude > 128'(COUNT_MAX)) begin
      magnitude = 128'(COUNT_MAX);
      off_grid  = 1;
    end
    word.count = x[31] ? -$signed(magnitude[63:0]) : $signed(magnitude[63:0]);
    return word;
  endfunction

  function automatic exact_t ref_exact_add(input exact_t a, input exact_t b, output bit clamped);
    exact_t word;
    logic signed [63:0] total;
    bit opposite;
    clamped = 0;
    word.count = 0;
    opposite = (a.state == `KAY_XST_POS_INF && b.state == `KAY_XST_NEG_INF) ||
        (a.state == `KAY_XST_NEG_INF && b.state == `KAY_XST_POS_INF);
    if (a.state == `KAY_XST_NAN || b.state == `KAY_XST_NAN || opposite) begin
      word.state = `KAY_XST_NAN;
    end else if (a.state != `KAY_XST_FINITE) begin
      word.state = a.state;
    end else if (b.state != `KAY_XST_FINITE) begin
      word.state = b.state;
    end else begin
      word.state = `KAY_XST_FINITE;
      total = a.count + b.count;
      clamped = (total > COUNT_MAX) || (total < -COUNT_MAX);
      if (total > COUNT_MAX) total = COUNT_MAX;
      if (total < -COUNT_MAX) total = -COUNT_MAX;
      word.count = total;
    end
    return word;
  endfunction

  // fp32 value of a word, rounded once to nearest even or to odd
  function automatic logic [31:0] ref_exact_round(input exact_t word, input int scale,
                                                  input bit odd);
    /*verilator no_inline_task*/
    logic [63:0] magnitude, rest, half;
    logic [24:0] keep;
    int top, exponent, shift;
    case (word.state)
      `KAY_XST_NAN: return DEFAULT_NAN;
      `KAY_XST_POS_INF: return 32'h7F80_0000;
      `KAY_XST_NEG_INF: return 32'hFF80_0000;
      default: ;
    endcase
    if (word.count == 0) return 32'h0;

    magnitude = (word.count < 0) ? -word.count : word.count;
    top = 0;
    for (int i = 63; i >= 0; i--) begin
      if (magnitude[i]) begin
        top = i;
        break;
      end
    end
    exponent = top + scale - 16 + 127;
    if (top > 23) begin
      shift = top - 23;
      keep  = 25'(magnitude >> shift);
      rest  = magnitude & ((64'd1 << shift) - 64'd1);
      half  = 64'd1 << (shift - 1);
      if (odd) begin
        if (rest != 0) keep[0] = 1'b1;
      end else if (rest > half || (rest == half && keep[0])) begin
        keep = keep + 25'd1;
      end
      if (keep[24]) begin
        keep = keep >> 1;
        exponent++;
      end
    end else begin
      keep = 25'(magnitude << (23 - top));
    end
    return {word.count < 0, exponent[7:0], keep[22:0]};
  endfunction

  // A real power with a variable exponent stops Verilator 5.052, so the
  // power is built by exact doubling or halving instead.
  function automatic real power_of_two(input int exponent);
    real result = 1.0;
    for (int k = 0; k < exponent; k++) result = result * 2.0;
    for (int k = 0; k > exponent; k--) result = result / 2.0;
    return result;
  endfunction

  function automatic real magnitude(input logic [31:0] value);
    int exponent = value[30:23];
    if (exponent == 0) return 0.0;
    return (1.0 + real'(value[22:0]) / 8388608.0) * power_of_two(exponent - 127);
  endfunction

  // A finite lane overflows the output format after scaling
  function automatic bit ref_saturated(input logic [ROW_W-1:0] row,
                                       input logic [`KAY_FMT_W-1:0] fmt, input logic [6:0] scale);
    real limit, scaled;
    bit inclusive;
    int shift = $signed(scale);
    case (fmt)
      `KAY_FMT_E4M3: begin
        limit = 464.0;
        inclusive = 0;
      end
      `KAY_FMT_E5M2: begin
        limit = 61440.0;
        inclusive = 1;
      end
      `KAY_FMT_BF16: begin
        limit = (2.0 - 2.0 ** -8) * (2.0 ** 127);
        inclusive = 1;
      end
      `KAY_FMT_FP16: begin
        limit = 65520.0;
        inclusive = 1;
      end
      default: begin
        limit = (2.0 - 2.0 ** -24) * (2.0 ** 127);
        inclusive = 1;
      end
    endcase
    for (int lane = 0; lane < LANES; lane++) begin
      logic [31:0] value = row[lane*32+:32];
      if (value[30:23] == 8'hFF) continue;
      scaled = magnitude(value) * power_of_two(shift);
      if (scaled > limit || (inclusive && scaled == limit)) return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Values
  // ==========================================================================

  typedef enum int {
    VAL_NORMAL,
    VAL_FP8,
    VAL_WIDE,
    VAL_SPECIAL,
    VAL_E5M2,
    VAL_OFF_GRID,
    VAL_HUGE
  } value_kind_e;

  function automatic logic [31:0] special_value();
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h0000_0000;
      1: return NEG_ZERO;
      2: return 32'h7F80_0000;
      3: return 32'hFF80_0000;
      4: return {1'b0, 8'hFF, 23'($urandom_range(1, 32'h7F_FFFF))};
      5: return {1'($urandom), 8'h00, 23'($urandom_range(1, 32'h7F_FFFF))};
      6: return {1'($urandom), 31'h7F7F_FFFF};
      7: return {1'($urandom), 31'h0080_0000};
      8: return {1'($urandom), 8'd254, 23'($urandom)};
      default: return {1'($urandom), 8'd1, 23'($urandom)};
    endcase
  endfunction

  function automatic logic [31:0] random_value(input value_kind_e kind);
    case (kind)
      VAL_FP8: return {1'($urandom), 8'($urandom_range(110, 140)), 3'($urandom), 20'h0};
      VAL_WIDE: return {1'($urandom), 8'($urandom_range(1, 254)), 23'($urandom)};
      VAL_SPECIAL: return special_value();
      default: return {1'($urandom), 8'($urandom_range(100, 154)), 23'($urandom)};
    endcase
  endfunction

  // ==========================================================================
  // Schedule
  // ==========================================================================

  typedef struct {
    int slot;
    int alloc;
    int addr;
    int row;
    int members;
    bit kind;
    logic [`KAY_REDUCE_W-1:0] reduce;
    int in_scale;
    logic [`KAY_FMT_W-1:0] out_fmt;
    logic [6:0] out_scale;
    logic [ROW_W-1:0] expected;
    bit range;
    int range_from;
    bit [LANES-1:0] unknown;
    bit complete;
    int cycles[$];
  } job_t;

  typedef struct {
    int job;
    bit range;
    logic [ROW_W-1:0] data;
  } op_t;

  typedef struct {
    int job;
    int lane;
    int bits;
    bit odd_half;
  } inject_t;

  job_t jobs[$];
  op_t ops_at[int];
  int alloc_at[int];
  inject_t inject_at[int];
  int slot_ready[SLOTS];
  int slot_alloc[SLOTS];
  int slot_scale[SLOTS];
  int last_cycle = 0;

  // Words of exact rows, by job x LANES + lane
  exact_t exact_words[int];

  int exp_corr[int];
  int exp_poison[int];
  int exp_row[int];

  int errors = 0;
  int checked_rows = 0;
  int checked_events = 0;
  int checked_ranges = 0;
  int checked_exact = 0;
  int injected = 0;
  int expected_rows = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: %s", text);
    if ($test$plusargs("stop_on_error")) begin
      $display("TEST FAILED: first error at %0t", $time);
      $finish;
    end
  endtask

  function automatic bit cycle_free(input int cycle);
    return !ops_at.exists(cycle);
  endfunction

  function automatic int first_free(input int cycle);
    while (!cycle_free(cycle)) cycle++;
    return cycle;
  endfunction

  // Allocation of a slot no earlier than the given cycle, returns its cycle
  function automatic int allocate(input int slot, input int cycle);
    cycle = (cycle > slot_ready[slot]) ? cycle : slot_ready[slot];
    while (alloc_at.exists(cycle)) cycle++;
    alloc_at[cycle]  = slot;
    slot_alloc[slot] = (slot_alloc[slot] + 1) % 16;
    slot_scale[slot] = $urandom_range(0, 127) - 64;
    return cycle;
  endfunction

  // An exact chunk also holds the odd slot of its pair
  function automatic int allocate_pair(input int slot, input int cycle);
    cycle = (cycle > slot_ready[slot+1]) ? cycle : slot_ready[slot+1];
    return allocate(slot, cycle);
  endfunction

  // An exact op's words: the first arrival writes its grid word and later
  // ones add to the row's word. The result is the row's word rounded.
  function automatic void fold_exact(input int job, input logic [ROW_W-1:0] data);
    exact_t word;
    bit off_grid;
    bit clamped;
    int key;
    bit first = jobs[job].cycles.size() == 0;
    for (int lane = 0; lane < LANES; lane++) begin
      key = job * LANES + lane;
      word = ref_grid(data[lane*32+:32], jobs[job].in_scale, off_grid);
      clamped = 0;
      if (!first) word = ref_exact_add(word, exact_words[key], clamped);
      exact_words[key] = word;
      jobs[job].range |= off_grid || clamped;
      jobs[job].expected[lane*32+:32] =
          ref_exact_round(word, jobs[job].in_scale, jobs[job].out_fmt != `KAY_FMT_FP32);
    end
  endfunction

  // A job's op k in cycle with its op_range bit, folding its value and its
  // range into the reference
  function automatic void place_range_op(input int job, input int cycle,
                                         input logic [ROW_W-1:0] data, input bit range);
    op_t op;
    bit  lane_range;
    op.job = job;
    op.range = range;
    op.data = data;
    ops_at[cycle] = op;
    jobs[job].range |= range;
    if (jobs[job].kind == `KAY_OPK_ADD && is_exact(job)) begin
      fold_exact(job, data);
    end else if (jobs[job].kind == `KAY_OPK_RESULT || jobs[job].cycles.size() == 0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        jobs[job].expected[lane*32+:32] = ref_read(data[lane*32+:32]);
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        jobs[job].expected[lane*32+:32] = ref_reduce(jobs[job].reduce, data[lane*32+:32],
                                                     jobs[job].expected[lane*32+:32], lane_range);
        jobs[job].range |= lane_range;
      end
    end
    jobs[job].cycles.push_back(cycle);
    if (cycle > last_cycle) last_cycle = cycle;
  endfunction

  // The same with op_range set on one op in sixteen
  function automatic void place_op(input int job, input int cycle, input logic [ROW_W-1:0] data);
    place_range_op(job, cycle, data, $urandom_range(0, 15) == 0);
  endfunction

  function automatic int new_job(input int slot, input int index, input int members, input bit kind,
                                 input logic [`KAY_REDUCE_W-1:0] reduce);
    job_t job;
    job.slot = slot;
    job.alloc = slot_alloc[slot];
    job.addr = slot * RPB + index;
    job.row = index * PORTS;
    job.members = members;
    job.kind = kind;
    job.reduce = reduce;
    job.in_scale = slot_scale[slot];
    job.out_fmt = `KAY_FMT_W'($urandom_range(`KAY_FMT_E4M3, `KAY_FMT_FP16));
    job.out_scale = 7'($urandom_range(0, 127));
    job.expected = '0;
    job.unknown = '0;
    job.range = 0;
    job.range_from = -1;
    job.complete = 0;
    jobs.push_back(job);
    return jobs.size() - 1;
  endfunction

  function automatic logic [ROW_W-1:0] random_row(input value_kind_e kind);
    /*verilator no_inline_task*/
    logic [ROW_W-1:0] row;
    for (int lane = 0; lane < LANES; lane++) begin
      row[lane*32+:32] = ($urandom_range(0, 19) == 0) ? special_value() : random_value(kind);
    end
    return row;
  endfunction

  function automatic logic [ROW_W-1:0] same_row(input logic [31:0] value);
    return {LANES{value}};
  endfunction

  function automatic logic [ROW_W-1:0] signed_row(input value_kind_e kind, input bit sign);
    logic [ROW_W-1:0] row = random_row(kind);
    for (int lane = 0; lane < LANES; lane++) row[lane*32+31] = sign;
    return row;
  endfunction

  // An E5M2 element times 2^scale, as the upcast gives it, with one lane in
  // special_odds a zero, an infinity or a NaN
  function automatic logic [31:0] e5m2_value(input int scale, input int special_odds);
    bit sign = 1'($urandom);
    logic [1:0] fraction = 2'($urandom);
    int exponent = $urandom_range(0, 29) - 14 + scale + 127;
    if ($urandom_range(1, special_odds) == 1) begin
      case ($urandom_range(
          0, 3
      ))
        0: return {sign, 31'h0};
        1: return {sign, 31'h7F80_0000};
        2: return {sign, 8'hFF, 2'b11, 21'h0};
        default: begin
          // Subnormal element m x 2^-16 with m of 1 to 3
          fraction = 2'($urandom_range(1, 3));
          return {sign, 8'(scale + 127 - 16 + int'(fraction >= 2)), fraction == 3, 22'h0};
        end
      endcase
    end
    return {sign, 8'(exponent), fraction, 21'h0};
  endfunction

  // Rows of an exact chunk: E5M2 elements, fp32 partials on and off the
  // grid with subnormals, values near the 2^61 clamp, and rows rich in
  // infinities and NaNs
  function automatic logic [ROW_W-1:0] exact_row(input value_kind_e kind, input int scale);
    /*verilator no_inline_task*/
    logic [ROW_W-1:0] row;
    int exponent;
    for (int lane = 0; lane < LANES; lane++) begin
      case (kind)
        VAL_OFF_GRID: begin
          exponent = scale + 134 + $urandom_range(0, 42) - 26;
          row[lane*32+:32] = ($urandom_range(0, 9) == 0) ?
              {1'($urandom), 8'h00, 23'($urandom_range(1, 32'h7F_FFFF))} :
              {1'($urandom), 8'(exponent), 23'($urandom)};
        end
        VAL_HUGE: begin
          exponent = scale + 134 + $urandom_range(36, 38);
          row[lane*32+:32] = {1'($urandom), 8'(exponent), 23'($urandom)};
        end
        VAL_SPECIAL: row[lane*32+:32] = e5m2_value(scale, 3);
        default: row[lane*32+:32] = e5m2_value(scale, 40);
      endcase
    end
    return row;
  endfunction

  function automatic bit is_exact(input int job);
    return jobs[job].reduce[`KAY_REDUCE_EXACT_BIT];
  endfunction

  function automatic logic [ROW_W-1:0] chunk_row(input int job, input value_kind_e kind);
    return is_exact(job) ? exact_row(kind, jobs[job].in_scale) : random_row(kind);
  endfunction

  function automatic logic [`KAY_REDUCE_W-1:0] random_reduce();
    return `KAY_REDUCE_W'($urandom_range(`KAY_REDUCE_SUM, `KAY_REDUCE_MAX));
  endfunction

  function automatic void finish_job(input int job, input int ops);
    if (ops == jobs[job].members || jobs[job].kind == `KAY_OPK_RESULT) begin
      jobs[job].complete = 1;
      exp_row[jobs[job].cycles[$]+ROW_LAT] = job;
    end
    if (jobs[job].cycles[$] + SLOT_REST > slot_ready[jobs[job].slot]) begin
      slot_ready[jobs[job].slot] = jobs[job].cycles[$] + SLOT_REST;
    end
    if (is_exact(job) && jobs[job].cycles[$] + SLOT_REST > slot_ready[jobs[job].slot+1]) begin
      slot_ready[jobs[job].slot+1] = jobs[job].cycles[$] + SLOT_REST;
    end
  endfunction

  // Every row of a chunk gets its members at exactly the given spacing
  function automatic void plan_even_chunk(input int slot, input int start, input int members,
                                          input int spacing, input value_kind_e kind,
                                          input logic [`KAY_REDUCE_W-1:0] reduce);
    int base;
    int job;
    bit fits;
    int alloc_cycle = reduce[`KAY_REDUCE_EXACT_BIT] ? allocate_pair(
        slot, start
    ) : allocate(
        slot, start
    );
    base = alloc_cycle + ALLOC_LEAD;
    for (int index = 0; index < RPB; index++) begin
      job = new_job(slot, index, members, `KAY_OPK_ADD, reduce);
      forever begin
        fits = 1;
        for (int k = 0; k < members; k++) fits &= cycle_free(base + k * spacing);
        if (fits) break;
        base++;
      end
      for (int k = 0; k < members; k++) place_op(job, base + k * spacing, chunk_row(job, kind));
      finish_job(job, members);
      base++;
    end
  endfunction

  // Rows of a chunk with random spacings of 3 to 12, ops issued may stop
  // short of the member count. With range_all every op sets op_range. An
  // exact chunk takes the pair of an even slot.
  function automatic void plan_random_chunk(input int slot, input int start, input int members,
                                            input int issued, input bit range_all, input bit exact);
    int cycle;
    int job;
    int rows = $urandom_range(1, RPB);
    value_kind_e kind = exact ? value_kind_e'($urandom_range(
        VAL_SPECIAL, VAL_HUGE
    )) : value_kind_e'($urandom_range(
        VAL_NORMAL, VAL_SPECIAL
    ));
    int alloc_cycle = exact ? allocate_pair(slot, start) : allocate(slot, start);
    for (int index = 0; index < rows; index++) begin
      job =
          new_job(slot, index, members, `KAY_OPK_ADD, exact ? `KAY_REDUCE_EXACT : random_reduce());
      cycle = first_free(alloc_cycle + ALLOC_LEAD + $urandom_range(0, 8));
      for (int k = 0; k < issued; k++) begin
        if (range_all) place_range_op(job, cycle, chunk_row(job, kind), 1'b1);
        else place_op(job, cycle, chunk_row(job, kind));
        cycle = first_free(cycle + $urandom_range(3, 12));
      end
      finish_job(job, issued);
    end
  endfunction

  // Directed rows: lone -0, +0 and -0 in both orders, x and -x
  function automatic void plan_zero_chunk(input int slot, input int start);
    int job;
    int cycle;
    logic [ROW_W-1:0] row;
    int alloc_cycle = allocate(slot, start);
    cycle = alloc_cycle + ALLOC_LEAD;
    for (int index = 0; index < RPB; index++) begin
      case (index % 4)
        0: begin
          job   = new_job(slot, index, 1, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          cycle = first_free(cycle);
          place_op(job, cycle, same_row(NEG_ZERO));
          finish_job(job, 1);
        end
        1: begin
          job   = new_job(slot, index, 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          cycle = first_free(cycle);
          place_op(job, cycle, same_row(32'h0));
          cycle = first_free(cycle + 3 + index % 5);
          place_op(job, cycle, same_row(NEG_ZERO));
          finish_job(job, 2);
        end
        2: begin
          job   = new_job(slot, index, 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          cycle = first_free(cycle);
          place_op(job, cycle, same_row(NEG_ZERO));
          cycle = first_free(cycle + 3 + index % 7);
          place_op(job, cycle, same_row(32'h0));
          finish_job(job, 2);
        end
        default: begin
          job   = new_job(slot, index, 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          row   = random_row(VAL_WIDE);
          cycle = first_free(cycle);
          place_op(job, cycle, row);
          for (int lane = 0; lane < LANES; lane++) row[lane*32+31] = ~row[lane*32+31];
          cycle = first_free(cycle + 3 + index % 9);
          place_op(job, cycle, row);
          finish_job(job, 2);
        end
      endcase
      cycle++;
    end
  endfunction

  // Directed rows of minimum and maximum: single arrivals, rows of one sign,
  // signed zeros in both orders and NaN against values
  function automatic void plan_order_chunk(input int slot, input int start, input int variant);
    int job;
    int cycle;
    int members;
    int index;
    logic [`KAY_REDUCE_W-1:0] reduce;
    logic [31:0] first_value;
    logic [31:0] second_value;
    int alloc_cycle = allocate(slot, start);
    cycle = alloc_cycle + ALLOC_LEAD;
    for (int row = 0; row < RPB; row++) begin
      index  = variant * RPB + row;
      reduce = (index % 2 == 0) ? `KAY_REDUCE_MIN : `KAY_REDUCE_MAX;
      case ((index / 2) % 6)
        0: begin
          job   = new_job(slot, row, 1, `KAY_OPK_ADD, `KAY_REDUCE_W'(index % 3));
          cycle = first_free(cycle);
          place_op(job, cycle, random_row(value_kind_e'(index % 4)));
          finish_job(job, 1);
        end
        1: begin
          members = 2 + index % 4;
          job = new_job(slot, row, members, `KAY_OPK_ADD, reduce);
          for (int k = 0; k < members; k++) begin
            cycle = first_free(cycle);
            place_op(job, cycle, signed_row(VAL_NORMAL, reduce == `KAY_REDUCE_MAX));
            cycle = cycle + 3 + (index + k) % 6;
          end
          finish_job(job, members);
        end
        2: begin
          job   = new_job(slot, row, 2, `KAY_OPK_ADD, `KAY_REDUCE_MIN);
          cycle = first_free(cycle);
          place_op(job, cycle, same_row(32'h4000_0000));
          cycle = first_free(cycle + 3 + index % 5);
          place_op(job, cycle, same_row(32'h4040_0000));
          finish_job(job, 2);
        end
        3, 4: begin
          first_value  = ((index / 2) % 6 == 3) ? 32'h0000_0000 : NEG_ZERO;
          second_value = first_value ^ NEG_ZERO;
          job          = new_job(slot, row, 2, `KAY_OPK_ADD, reduce);
          cycle        = first_free(cycle);
          place_op(job, cycle, same_row(first_value));
          cycle = first_free(cycle + 3 + index % 4);
          place_op(job, cycle, same_row(second_value));
          finish_job(job, 2);
        end
        default: begin
          job   = new_job(slot, row, 3, `KAY_OPK_ADD, reduce);
          cycle = first_free(cycle);
          place_op(job, cycle, random_row(VAL_WIDE));
          cycle = first_free(cycle + 3 + index % 3);
          place_op(job, cycle, (index % 4 < 2) ? same_row(32'h7FC0_0000) : same_row(
                   {1'b1, 8'hFF, 23'h12_3456}));
          cycle = first_free(cycle + 3 + index % 5);
          place_op(job, cycle, random_row(VAL_WIDE));
          finish_job(job, 3);
        end
      endcase
      cycle++;
    end
  endfunction

  // Result writes of a waiting slot
  function automatic void plan_result_chunk(input int slot, input int start);
    int job;
    int cycle;
    int alloc_cycle = allocate(slot, start);
    cycle = alloc_cycle + ALLOC_LEAD;
    for (int index = 0; index < RPB; index++) begin
      job   = new_job(slot, index, 2, `KAY_OPK_RESULT, random_reduce());
      cycle = first_free(cycle);
      place_range_op(job, cycle, random_row(VAL_NORMAL), 1'($urandom));
      finish_job(job, 1);
      cycle++;
    end
  endfunction

  // Directed range rows: op_range on a middle op, a clamp in one lane,
  // opposite clamped values that cancel, flushes of both signs and plain
  // values. Some rows take a result write after their final op, which
  // reports its own op_range or the row's flag.
  function automatic void plan_range_chunk(input int slot, input int start, input int variant);
    int job;
    int result_job;
    int cycle;
    int lane;
    bit result_range;
    logic [ROW_W-1:0] row;
    int alloc_cycle = allocate(slot, start);
    cycle = alloc_cycle + ALLOC_LEAD;
    for (int index = 0; index < RPB; index++) begin
      result_range = 0;
      case ((variant * RPB + index) % 5)
        0: begin
          job = new_job(slot, index, 3, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          for (int k = 0; k < 3; k++) begin
            cycle = first_free(cycle);
            place_range_op(job, cycle, random_row(VAL_NORMAL), k == 1);
            cycle = cycle + 3 + index % 4;
          end
          finish_job(job, 3);
        end
        1: begin
          job = new_job(slot, index, 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          row = same_row(32'h3F80_0000);
          lane = $urandom_range(0, LANES - 1);
          row[lane*32+:32] = 32'h7F7F_FFFF;
          for (int k = 0; k < 2; k++) begin
            cycle = first_free(cycle);
            place_range_op(job, cycle, row, 1'b0);
            cycle = cycle + 3 + index % 5;
          end
          finish_job(job, 2);
        end
        2: begin
          job   = new_job(slot, index, 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          cycle = first_free(cycle);
          place_range_op(job, cycle, same_row(32'h7F7F_FFFF), 1'b0);
          cycle = first_free(cycle + 3 + index % 3);
          place_range_op(job, cycle, same_row(32'hFF7F_FFFF), 1'b0);
          finish_job(job, 2);
          result_range = 1;
        end
        3: begin
          job   = new_job(slot, index, 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          cycle = first_free(cycle);
          place_range_op(job, cycle, same_row((index % 2) ? 32'h0080_0001 : 32'h8080_0001), 1'b0);
          cycle = first_free(cycle + 3 + index % 6);
          place_range_op(job, cycle, same_row((index % 2) ? 32'h8080_0000 : 32'h0080_0000), 1'b0);
          finish_job(job, 2);
        end
        default: begin
          job   = new_job(slot, index, 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
          cycle = first_free(cycle);
          place_range_op(job, cycle, same_row(32'h3F80_0000), 1'b0);
          cycle = first_free(cycle + 3 + index % 7);
          place_range_op(job, cycle, same_row(32'h4000_0000), 1'b0);
          finish_job(job, 2);
        end
      endcase

      // A result write to the row, as the parent's result in tree mode
      if ((variant * RPB + index) % 5 != 3) begin
        result_job = new_job(slot, index, 2, `KAY_OPK_RESULT, `KAY_REDUCE_SUM);
        jobs[result_job].range_from = job;
        cycle = first_free(jobs[job].cycles[$] + 3 + index % 4);
        place_range_op(result_job, cycle, random_row(VAL_NORMAL), result_range);
        finish_job(result_job, 1);
      end
      cycle++;
    end
  endfunction

  // Ordinary chunks in both slots of a pair, whose rows share half
  // addresses, with the ops of the odd slot one cycle behind the even one's
  function automatic void plan_pair_chunks(input int slot, input int start);
    int even_job;
    int odd_job;
    int cycle;
    int members = $urandom_range(2, 5);
    int alloc_cycle = allocate(slot, start);
    alloc_cycle = allocate(slot + 1, alloc_cycle);
    cycle = alloc_cycle + ALLOC_LEAD;
    for (int index = 0; index < RPB; index++) begin
      even_job = new_job(slot, index, members, `KAY_OPK_ADD, random_reduce());
      odd_job  = new_job(slot + 1, index, members, `KAY_OPK_ADD, random_reduce());
      for (int k = 0; k < members; k++) begin
        cycle = first_free(cycle);
        while (!cycle_free(cycle + 1)) cycle = first_free(cycle + 1);
        place_op(even_job, cycle, random_row(VAL_NORMAL));
        place_op(odd_job, cycle + 1, random_row(VAL_NORMAL));
        cycle = cycle + 3 + $urandom_range(0, 4);
      end
      finish_job(even_job, members);
      finish_job(odd_job, members);
    end
  endfunction

  // A final op and a result write of another pair gap idle cycles apart, in
  // both orders, for ordinary and exact rows, and from a spacing of 3 a
  // result write to the final op's own row after it
  function automatic void plan_interleave(input int gap, input int start);
    int final_job;
    int result_job;
    int final_slot;
    int result_slot;
    int alloc_cycle;
    int base;
    int offsets[3];
    int lowest;
    bit exact;
    bit own_row;
    bit result_first;
    int distance = gap + 1;
    for (int variant = 0; variant < 6; variant++) begin
      exact = variant % 2;
      own_row = variant >= 4;
      result_first = variant == 2 || variant == 3;
      if (own_row && distance < 3) continue;
      final_slot  = 2 * ((gap * 6 + variant) % PAIRS);
      result_slot = own_row ? final_slot : 2 * ((gap * 6 + variant + 1) % PAIRS);
      alloc_cycle = exact ? allocate_pair(final_slot, start) : allocate(final_slot, start);
      if (!own_row) begin
        alloc_cycle = exact ? allocate_pair(result_slot, alloc_cycle) :
            allocate(result_slot, alloc_cycle);
      end
      final_job =
          new_job(final_slot, 0, 2, `KAY_OPK_ADD, exact ? `KAY_REDUCE_EXACT : `KAY_REDUCE_SUM);
      result_job =
          new_job(result_slot, 0, 2, `KAY_OPK_RESULT, exact ? `KAY_REDUCE_EXACT : random_reduce());
      if (own_row) jobs[result_job].range_from = final_job;

      // First op, final op and result write, moved to the first free cycles
      offsets[1] = (distance == 4) ? 5 : 4;
      offsets[0] = 0;
      offsets[2] = offsets[1] + (result_first ? -distance : distance);
      lowest = (offsets[2] < 0) ? offsets[2] : 0;
      base = alloc_cycle + ALLOC_LEAD - lowest;
      while (!cycle_free(
          base + offsets[0]
      ) || !cycle_free(
          base + offsets[1]
      ) || !cycle_free(
          base + offsets[2]
      )) begin
        base++;
      end
      place_op(final_job, base + offsets[0], chunk_row(final_job, VAL_E5M2));
      place_op(final_job, base + offsets[1], chunk_row(final_job, VAL_E5M2));
      place_range_op(result_job, base + offsets[2], random_row(VAL_NORMAL), 1'($urandom));
      finish_job(final_job, 2);
      finish_job(result_job, 1);
    end
  endfunction

  // Rows of a slot used straight out of reset, with no allocation. Reset
  // must leave the arrival counters and range flags as an allocation does.
  function automatic void plan_reset_chunk(input int slot);
    int job;
    int cycle = 0;
    for (int index = 0; index < RPB; index++) begin
      job = new_job(slot, index, 1 + index % 2, `KAY_OPK_ADD, `KAY_REDUCE_SUM);
      for (int k = 0; k <= index % 2; k++) begin
        place_range_op(job, cycle, same_row(32'h3F80_0000), 1'b0);
        cycle = cycle + 3;
      end
      finish_job(job, 1 + index % 2);
    end
  endfunction

  // Half of a job's word that takes an error: its slot's own, or either
  // for an exact row
  function automatic bit word_half(input int job);
    return is_exact(job) ? 1'($urandom) : 1'(jobs[job].slot % 2);
  endfunction

  // Errors written into the accumulator array between two ops of a row
  function automatic void plan_injections();
    int job;
    int gap;
    int lane;
    int bits;
    int cycle;
    for (int k = 0; k < jobs.size(); k++) begin
      if (jobs[k].kind != `KAY_OPK_ADD || jobs[k].cycles.size() < 2) continue;
      if ($urandom_range(0, 3) != 0) continue;
      for (int n = 1; n < jobs[k].cycles.size(); n++) begin
        gap  = jobs[k].cycles[n] - jobs[k].cycles[n-1];
        bits = $urandom_range(1, 2);
        lane = $urandom_range(0, LANES - 1);
        if (gap >= SRAM_GAP) begin
          cycle = jobs[k].cycles[n-1] + SRAM_GAP + $urandom_range(0, gap - SRAM_GAP);
        end else begin
          // The read misses the write ahead of it, so the word is not used
          cycle = jobs[k].cycles[n];
        end
        if (inject_at.exists(cycle)) continue;
        inject_at[cycle] = '{job: k, lane: lane, bits: bits, odd_half: word_half(k)};
        injected++;
        if (gap >= SRAM_GAP) begin
          if (bits == 1) begin
            exp_corr[jobs[k].cycles[n]+EVENT_LAT] = k;
          end else begin
            exp_poison[jobs[k].cycles[n]+EVENT_LAT] = k;
            jobs[k].unknown[lane] = 1'b1;
          end
        end
        break;
      end
    end
  endfunction

  // Never-written rows reached by a first arrival must raise nothing
  function automatic void plan_first_arrival_errors();
    int cycle;
    for (int k = 0; k < jobs.size(); k++) begin
      if (jobs[k].kind != `KAY_OPK_ADD || $urandom_range(0, 7) != 0) continue;
      cycle = jobs[k].cycles[0];
      if (inject_at.exists(cycle)) continue;
      inject_at[cycle] = '{
          job: k,
          lane: $urandom_range(0, LANES - 1),
          bits: 2,
          odd_half: word_half(k)
      };
      injected++;
    end
  endfunction

  task automatic build_schedule();
    int start;
    int slot;
    int members;
    bit exact;

    // Directed values
    plan_reset_chunk(SLOTS - 1);
    plan_zero_chunk(0, 10);
    plan_result_chunk(1, 10);

    // Minimum and maximum rows
    for (int variant = 0; variant < 12; variant++) begin
      plan_order_chunk((2 + variant) % SLOTS, 10 + 2 * variant, variant);
    end

    // Range rows
    for (int variant = 0; variant < 5; variant++) begin
      plan_range_chunk((3 + variant) % SLOTS, 12 + 2 * variant, variant);
    end

    // Same-row spacing sweep for each operator. Spacings 1 and 2 are
    // refused by the bank's own op rules.
    start = 40;
    slot  = 14 % SLOTS;
    for (int reduce = `KAY_REDUCE_SUM; reduce <= `KAY_REDUCE_MAX; reduce++) begin
      for (int spacing = 3; spacing <= 12; spacing++) begin
        for (int choice = 0; choice < 4; choice++) begin
          members = (choice == 0) ? 2 : (choice == 1) ? 3 : (choice == 2) ? 5 : 8;
          plan_even_chunk(slot, start, members, spacing, value_kind_e'(choice),
                          `KAY_REDUCE_W'(reduce));
          slot = (slot + 1) % SLOTS;
          start += 4;
        end
      end
    end

    // The same for exact sums, with E5M2 elements, partials off the grid,
    // values near the clamp and rows rich in infinities and NaNs
    slot = 0;
    for (int spacing = 3; spacing <= 12; spacing++) begin
      for (int choice = 0; choice < 4; choice++) begin
        members = (choice == 0) ? 2 : (choice == 1) ? 3 : (choice == 2) ? 5 : 8;
        plan_even_chunk(2 * slot, start, members, spacing, value_kind_e'(VAL_SPECIAL + choice),
                        `KAY_REDUCE_EXACT);
        slot = (slot + 1) % PAIRS;
        start += 4;
      end
    end

    // Final ops and result writes side by side
    for (int gap = 0; gap <= 8; gap++) begin
      plan_interleave(gap, start);
      start += 8;
    end

    // Reallocation of a partly filled slot
    for (int k = 0; k < 4; k++) begin
      slot = $urandom_range(0, SLOTS - 1);
      members = $urandom_range(1, 8);
      plan_random_chunk(slot, last_cycle / 2, 6, $urandom_range(1, 5), 1'b1, 1'b0);
      plan_random_chunk(slot, 0, members, members, 1'b0, 1'b0);
    end

    // An exact chunk left short, then ordinary chunks in both slots of the
    // pair, then an exact chunk again
    for (int k = 0; k < 2; k++) begin
      slot = 2 * $urandom_range(0, PAIRS - 1);
      plan_random_chunk(slot, last_cycle / 2, 6, $urandom_range(1, 5), 1'b0, 1'b1);
      plan_pair_chunks(slot, 0);
      plan_random_chunk(slot, 0, 4, 4, 1'b0, 1'b1);
    end

    // Random chunks, one in four exact
    for (int k = 0; k < 40 + 4 * SLOTS; k++) begin
      members = $urandom_range(1, 8);
      exact = $urandom_range(0, 3) == 0;
      slot = exact ? 2 * $urandom_range(0, PAIRS - 1) : $urandom_range(0, SLOTS - 1);
      plan_random_chunk(slot, $urandom_range(0, last_cycle), members, members, 1'b0, exact);
    end

    plan_injections();
    plan_first_arrival_errors();
  endtask

  // ==========================================================================
  // Drive
  // ==========================================================================

  int cycle = 0;

  task automatic apply_cycle();
    op_valid    <= 1'b0;
    alloc_valid <= 1'b0;
    if (ops_at.exists(cycle)) begin
      op_t  op = ops_at[cycle];
      job_t job = jobs[op.job];
      op_valid        <= 1'b1;
      op_kind         <= job.kind;
      op_slot         <= `KAY_SLOT_W'(job.slot);
      op_alloc        <= `KAY_ALLOC_W'(job.alloc);
      op_row          <= `KAY_ROW_W'(job.row);
      op_addr         <= ADDR_W'(job.addr);
      op_member_count <= `KAY_MEMBERS_W'(job.members);
      op_out_fmt      <= job.out_fmt;
      op_out_scale    <= job.out_scale;
      op_in_scale     <= `KAY_SCALE_W'(job.in_scale);
      op_reduce       <= job.reduce;
      op_range        <= op.range;
      op_data         <= op.data;
    end
    if (alloc_at.exists(cycle)) begin
      alloc_valid <= 1'b1;
      alloc_slot  <= `KAY_SLOT_W'(alloc_at[cycle]);
    end
  endtask

  // Flip bits of one lane of the stored word, between clock edges
  task automatic inject(input inject_t event_info);
    int slot = jobs[event_info.job].slot;
    int addr = jobs[event_info.job].addr - (slot - slot / 2) * RPB;
    int first_bit = event_info.lane * `KAY_ECC_W + $urandom_range(0, `KAY_ECC_W - 1);
    int second_bit = event_info.lane * `KAY_ECC_W +
        (first_bit - event_info.lane * `KAY_ECC_W + $urandom_range(
        1, `KAY_ECC_W - 1
    )) % `KAY_ECC_W;
    if (event_info.odd_half) begin
      dut.u_odd_ram.g_flops.mem[addr][first_bit] ^= 1'b1;
      if (event_info.bits == 2) dut.u_odd_ram.g_flops.mem[addr][second_bit] ^= 1'b1;
    end else begin
      dut.u_even_ram.g_flops.mem[addr][first_bit] ^= 1'b1;
      if (event_info.bits == 2) dut.u_even_ram.g_flops.mem[addr][second_bit] ^= 1'b1;
    end
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================

  int read_job[int];

  task automatic check_events();
    // ECC events
    if (ecc_corr !== exp_corr.exists(cycle)) begin
      fail($sformatf("cycle %0d: ecc_corr %b, expected %0d", cycle, ecc_corr, exp_corr.exists(cycle)
           ));
    end
    if (poison_valid !== exp_poison.exists(cycle)) begin
      fail($sformatf(
           "cycle %0d: poison_valid %b, expected %0d", cycle, poison_valid, exp_poison.exists(cycle)
           ));
    end else if (poison_valid) begin
      job_t job = jobs[exp_poison[cycle]];
      if (poison_slot != job.slot || poison_alloc != job.alloc) begin
        fail($sformatf(
             "cycle %0d: poison for slot %0d alloc %0d, expected %0d %0d",
             cycle,
             poison_slot,
             poison_alloc,
             job.slot,
             job.alloc
             ));
      end
      checked_events++;
    end
    if (ecc_corr === 1'b1 && exp_corr.exists(cycle)) checked_events++;

    // Row events
    if (row_valid !== exp_row.exists(cycle)) begin
      fail($sformatf(
           "cycle %0d: row_valid %b, expected %0d", cycle, row_valid, exp_row.exists(cycle)));
    end else if (row_valid) begin
      int k = exp_row[cycle];
      if (row_slot != jobs[k].slot || row_alloc != jobs[k].alloc || row_index != jobs[k].row) begin
        fail($sformatf(
             "cycle %0d: row event slot %0d alloc %0d row %0d, expected %0d %0d %0d",
             cycle,
             row_slot,
             row_alloc,
             row_index,
             jobs[k].slot,
             jobs[k].alloc,
             jobs[k].row
             ));
      end
      if (jobs[k].unknown == '0 && row_saturated !== ref_saturated(
              jobs[k].expected, jobs[k].out_fmt, jobs[k].out_scale
          )) begin
        fail($sformatf("cycle %0d: row of job %0d saturated %b", cycle, k, row_saturated));
      end
      check_range(k);
      read_job[cycle+1] = k;
    end

    // Result slice read one cycle after the row event
    rb_rd_en <= 1'b0;
    if (read_job.exists(cycle)) begin
      rb_rd_en   <= 1'b1;
      rb_rd_addr <= ADDR_W'(jobs[read_job[cycle]].addr);
    end
    if (read_job.exists(cycle - 1)) check_result(read_job[cycle-1]);
  endtask

  // A result write also reports the flag of the row's ops before it. A
  // lane with an uncorrectable operand leaves the range bit open.
  task automatic check_range(input int k);
    int from = jobs[k].range_from;
    bit expected = jobs[k].range;
    if (jobs[k].unknown != '0) return;
    if (from >= 0) begin
      if (jobs[from].unknown != '0) return;
      expected |= jobs[from].range;
    end
    if (row_range !== expected) begin
      fail($sformatf(
           "cycle %0d: row of job %0d range %b, expected %b", cycle, k, row_range, expected));
    end else if (expected) begin
      checked_ranges++;
    end
  endtask

  task automatic check_result(input int k);
    logic [31:0] got, want;
    int bad = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (jobs[k].unknown[lane]) continue;
      got  = rb_value[lane*32+:32];
      want = jobs[k].expected[lane*32+:32];
      if (got !== want || rb_single[lane] || rb_double[lane]) begin
        bad++;
        if (bad <= 2) begin
          fail($sformatf(
               "job %0d (operator %0d, addr %0d, %0d members, cycles %p) lane %0d: got %h, expected %h",
               k,
               jobs[k].reduce,
               jobs[k].addr,
               jobs[k].members,
               jobs[k].cycles,
               lane,
               got,
               want
               ));
        end
      end
    end
    checked_rows++;
    if (jobs[k].kind == `KAY_OPK_ADD && is_exact(k)) checked_exact++;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_ready[slot] = 0;
      slot_alloc[slot] = $urandom_range(0, 15);
    end
    build_schedule();
    $display("schedule: %0d jobs, %0d ops, %0d injections, %0d cycles", jobs.size(), ops_at.size(),
             injected, last_cycle);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (cycle <= last_cycle + ROW_LAT + 4) begin
      apply_cycle();
      @(negedge clk);
      if (inject_at.exists(cycle)) inject(inject_at[cycle]);
      check_events();
      @(posedge clk);
      cycle++;
    end

    foreach (jobs[k]) begin
      if (jobs[k].complete) expected_rows++;
    end
    if (checked_rows != expected_rows) begin
      fail($sformatf("%0d result rows read, expected %0d", checked_rows, expected_rows));
    end

    $display("checked %0d rows, %0d of them exact and %0d with range, and %0d error events",
             checked_rows, checked_exact, checked_ranges, checked_events);
    if (errors == 0 && checked_rows > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
