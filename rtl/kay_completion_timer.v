// ============================================================================
// kay_completion_timer.v
// Slot deadlines and the one-slot-per-cycle timeout scanner
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion_timer #(
    parameter SLOTS  = 64,
    parameter GROUPS = 256
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Deadline write at allocation
    input  wire                                   wr_en,
    input  wire [                `KAY_SLOT_W-1:0] wr_slot,
    input  wire [             `KAY_TIMEOUT_W-1:0] wr_timeout,
    input  wire [               `KAY_GROUP_W-1:0] wr_group,
    // Tree timer start at a hand-off
    input  wire                                   tree_wr_en,
    input  wire [                `KAY_SLOT_W-1:0] tree_wr_slot,
    input  wire [             `KAY_TIMEOUT_W-1:0] tree_wr_timeout,
    // Busy retry delay start
    input  wire                                   delay_wr_en,
    input  wire [                `KAY_SLOT_W-1:0] delay_wr_slot,
    input  wire [               `KAY_DELAY_W-1:0] delay_wr_timeout,
    // Time bound start at the first partial of a second-tree slot
    input  wire                                   bound_wr_en,
    input  wire [                `KAY_SLOT_W-1:0] bound_wr_slot,
    input  wire [`KAY_TIMEOUT_W+`KAY_RETRY_W-1:0] bound_wr_length,
    // Slots that may still time out, and slots with a tree timer running
    input  wire [                      SLOTS-1:0] watch,
    input  wire [                      SLOTS-1:0] tree_watch,
    // Second-tree slots checked for their link and for their time bound
    input  wire [                      SLOTS-1:0] link_watch,
    input  wire [                      SLOTS-1:0] link_sent,
    input  wire [                     GROUPS-1:0] link_current,
    input  wire [                      SLOTS-1:0] bound_watch,
    // One expired slot per cycle
    output wire                                   expire_valid,
    output wire [                `KAY_SLOT_W-1:0] expire_slot,
    output wire                                   expire_delay,
    output wire                                   expire_link,
    output wire                                   expire_bound,
    // Cycle count
    output wire [               `KAY_TIMEOUT_W:0] now
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam TIMEOUT_W = `KAY_TIMEOUT_W;
  localparam DELAY_W = `KAY_DELAY_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // One bit above the timeout keeps the deadline compare in serial arithmetic,
  // because a watched slot is checked at least once every SLOTS cycles.
  localparam TIME_W = TIMEOUT_W + 1;

  // The time bound of a waiting slot reaches 16 parent timeouts ahead, so it
  // is kept on a count of 30 bits, two above its length, in the same way.
  localparam LENGTH_W = TIMEOUT_W + `KAY_RETRY_W;
  localparam LONG_W = LENGTH_W + 2;
  localparam EPOCH_W = LONG_W - TIME_W;
  localparam [EPOCH_W-1:0] EPOCH_ONE = 1;

  localparam [31:0] LAST_INDEX = SLOTS - 1;
  localparam [SLOT_W-1:0] SCAN_LAST = LAST_INDEX[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SCAN_ONE = 1;
  localparam [TIME_W-1:0] TIME_ONE = 1;

  // An expired slot reaches the tracker's abort output 8 cycles later at the
  // soonest, so the scanner looks 8 cycles ahead to keep the abort close to
  // its deadline.
  localparam [TIME_W-1:0] LEAD = 8;

  // ==========================================================================
  // Cycle counter and deadlines
  // ==========================================================================
  // The write lands one cycle after the allocation, hence one cycle less

  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TIME_W{1'b0}};
    end else begin
      now_reg <= now_reg + TIME_ONE;
    end
  end

  // High bits of the count
  reg [EPOCH_W-1:0] epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= {EPOCH_W{1'b0}};
    end else if (&now_reg) begin
      epoch_reg <= epoch_reg + EPOCH_ONE;
    end
  end

  wire [LONG_W-1:0] now_long = {epoch_reg, now_reg};

  wire [TIME_W-1:0] deadline = now_reg + {1'b0, wr_timeout} - TIME_ONE - LEAD;
  wire [TIME_W-1:0] tree_deadline = now_reg + {1'b0, tree_wr_timeout};
  wire [TIME_W-1:0] delay_deadline = now_reg + {{(TIME_W - DELAY_W) {1'b0}}, delay_wr_timeout};
  wire [TIME_W-1:0] rd_deadline;
  wire [TIME_W-1:0] rd_tree_deadline;
  wire [TIME_W-1:0] rd_delay_deadline;

  reg  [SLOT_W-1:0] scan_reg;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(TIME_W)
  ) u_deadline_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_slot[ADDR_W-1:0]),
      .wr_data(deadline),
      .rd_en  (1'b1),
      .rd_addr(scan_reg[ADDR_W-1:0]),
      .rd_data(rd_deadline)
  );

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(TIME_W)
  ) u_tree_ram (
      .clk    (clk),
      .wr_en  (tree_wr_en),
      .wr_addr(tree_wr_slot[ADDR_W-1:0]),
      .wr_data(tree_deadline),
      .rd_en  (1'b1),
      .rd_addr(scan_reg[ADDR_W-1:0]),
      .rd_data(rd_tree_deadline)
  );

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(TIME_W)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (delay_wr_en),
      .wr_addr(delay_wr_slot[ADDR_W-1:0]),
      .wr_data(delay_deadline),
      .rd_en  (1'b1),
      .rd_addr(scan_reg[ADDR_W-1:0]),
      .rd_data(rd_delay_deadline)
  );

  // Group of each slot and end of its time bound
  wire [GROUP_W-1:0] rd_group;
  wire [ LONG_W-1:0] bound_deadline = now_long + {2'b00, bound_wr_length};
  wire [ LONG_W-1:0] rd_bound_deadline;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(GROUP_W)
  ) u_group_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_slot[ADDR_W-1:0]),
      .wr_data(wr_group),
      .rd_en  (1'b1),
      .rd_addr(scan_reg[ADDR_W-1:0]),
      .rd_data(rd_group)
  );

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LONG_W)
  ) u_bound_ram (
      .clk    (clk),
      .wr_en  (bound_wr_en),
      .wr_addr(bound_wr_slot[ADDR_W-1:0]),
      .wr_data(bound_deadline),
      .rd_en  (1'b1),
      .rd_addr(scan_reg[ADDR_W-1:0]),
      .rd_data(rd_bound_deadline)
  );

  // Which tree deadline is live, the hand-off timer or the busy delay. A
  // hand-off in the cycle of a delay write of the same slot wins.
  reg [SLOTS-1:0] delay_live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_live_reg <= {SLOTS{1'b0}};
    end else begin
      if (delay_wr_en) begin
        delay_live_reg[delay_wr_slot[ADDR_W-1:0]] <= 1'b1;
      end
      if (tree_wr_en) begin
        delay_live_reg[tree_wr_slot[ADDR_W-1:0]] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Scanner
  // ==========================================================================
  // A read that meets a write of the same slot returns the old deadline, so
  // that visit is dropped and the slot is seen on the next round.

  reg check_valid_reg;
  reg [SLOT_W-1:0] check_slot_reg;

  wire scan_written = (wr_en && (wr_slot == scan_reg)) ||
      (tree_wr_en && (tree_wr_slot == scan_reg)) || (delay_wr_en && (delay_wr_slot == scan_reg)) ||
      (bound_wr_en && (bound_wr_slot == scan_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg        <= {SLOT_W{1'b0}};
      check_valid_reg <= 1'b0;
    end else begin
      scan_reg        <= (scan_reg == SCAN_LAST) ? {SLOT_W{1'b0}} : scan_reg + SCAN_ONE;
      check_valid_reg <= !scan_written;
    end
  end

  always @(posedge clk) begin
    check_slot_reg <= scan_reg;
  end

  wire [ADDR_W-1:0] check_index = check_slot_reg[ADDR_W-1:0];
  wire [TIME_W-1:0] tree_read = delay_live_reg[check_index] ? rd_delay_deadline : rd_tree_deadline;
  wire [TIME_W-1:0] past_deadline = now_reg - rd_deadline;
  wire [TIME_W-1:0] past_tree = now_reg - tree_read;
  wire expired = !past_deadline[TIME_W-1];
  wire tree_expired = !past_tree[TIME_W-1];

  // The expiry is registered for timing. A deadline written in the check
  // cycle makes it stale, and the unit checks the watch again when it is used.
  wire check_written = (wr_en && (wr_slot == check_slot_reg)) ||
      (tree_wr_en && (tree_wr_slot == check_slot_reg)) ||
      (delay_wr_en && (delay_wr_slot == check_slot_reg)) ||
      (bound_wr_en && (bound_wr_slot == check_slot_reg));

  // A waiting second-tree slot whose last partial left on the other uplink
  wire [LONG_W-1:0] past_bound = now_long - rd_bound_deadline;
  wire bound_expired = !past_bound[LONG_W-1];
  wire stale = link_sent[check_index] != link_current[rd_group[INDEX_W-1:0]];
  wire check_live = check_valid_reg && !check_written;

  reg expire_valid_reg;
  reg [SLOT_W-1:0] expire_slot_reg;
  reg expire_delay_reg;
  reg expire_link_reg;
  reg expire_bound_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expire_valid_reg <= 1'b0;
      expire_link_reg  <= 1'b0;
      expire_bound_reg <= 1'b0;
    end else begin
      expire_valid_reg <= check_valid_reg && !check_written &&
          ((expired && watch[check_index]) || (tree_expired && tree_watch[check_index]));
      expire_link_reg <= check_live && stale && link_watch[check_index];
      expire_bound_reg <= check_live && bound_expired && bound_watch[check_index];
    end
  end

  always @(posedge clk) begin
    expire_slot_reg  <= check_slot_reg;
    expire_delay_reg <= delay_live_reg[check_index];
  end

  assign expire_valid = expire_valid_reg;
  assign expire_slot  = expire_slot_reg;
  assign expire_delay = expire_delay_reg;
  assign expire_link  = expire_link_reg;
  assign expire_bound = expire_bound_reg;
  assign now          = now_reg;

endmodule

`default_nettype wire
