// ============================================================================
// kay_completion_link.v
// Current uplink, link generation and hold-off per group
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion_link #(
    parameter SLOTS  = 64,
    parameter GROUPS = 256
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Slot records
    input  wire                      alloc_valid,
    input  wire [   `KAY_SLOT_W-1:0] alloc_slot,
    input  wire [  `KAY_GROUP_W-1:0] alloc_group,
    input  wire [`KAY_TIMEOUT_W-1:0] alloc_ptimeout,
    input  wire [               2:0] alloc_parent_port,
    input  wire [               2:0] alloc_parent2_port,
    // Link decisions asked by waiting slots
    input  wire [         SLOTS-1:0] ask,
    input  wire [         SLOTS-1:0] sent_link,
    output wire [         SLOTS-1:0] busy,
    // LOAD and LINK commands
    input  wire                      cmd_valid,
    input  wire [  `KAY_GROUP_W-1:0] cmd_group,
    input  wire                      cmd_load,
    input  wire                      cmd_value,
    // Cycle count
    input  wire [  `KAY_TIMEOUT_W:0] now,
    // Group state
    output wire [        GROUPS-1:0] link_current,
    output wire [      2*GROUPS-1:0] link_gen,
    output wire                      tog_valid,
    output wire [  `KAY_GROUP_W-1:0] tog_group,
    output wire [               2:0] tog_port
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam TIMEOUT_W = `KAY_TIMEOUT_W;
  localparam GEN_W = `KAY_LINK_GEN_W;
  localparam TIME_W = TIMEOUT_W + 1;
  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  localparam [GEN_W-1:0] GEN_ONE = 1;
  localparam [TIME_W-1:0] TIME_ONE = 1;

  // Slot record fields
  localparam PARENT2_LSB = 0;
  localparam PARENT_LSB = PARENT2_LSB + 3;
  localparam PTIMEOUT_LSB = PARENT_LSB + 3;
  localparam GROUP_LSB = PTIMEOUT_LSB + TIMEOUT_W;
  localparam RECORD_W = GROUP_LSB + GROUP_W;

  integer              k;

  // ==========================================================================
  // Time of the last toggle or LINK
  // ==========================================================================
  // The RAM keeps the low 24 bits of the cycle count at a group's last
  // change. Its era, bit 24, is kept as one of two recent bits, and every
  // bit of an era is cleared when that era begins again, 2^24 to 2^25 cycles
  // after the change. While a bit is set the 25-bit age is exact, and once
  // both are clear the age is above every parent timeout, so a group left
  // alone for 2^24 cycles or more is never seen in its hold-off.

  reg     [GROUPS-1:0] current_reg;
  reg     [ GEN_W-1:0] gen_reg                              [0:GROUPS-1];
  reg     [GROUPS-1:0] recent0_reg;
  reg     [GROUPS-1:0] recent1_reg;

  wire                 era = now[TIME_W-1];
  wire                 era_last = &now[TIME_W-2:0];

  // Toggle or LINK decided this cycle
  wire                 change;

  // ==========================================================================
  // Requests
  // ==========================================================================
  // One decision a cycle. A command takes the lane ahead of the slots.

  reg     [ SLOTS-1:0] ask_reg;
  wire    [ SLOTS-1:0] grant;
  wire                 slot_pick = (|ask_reg) && !cmd_valid;

  kay_rr_arb #(
      .N(SLOTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ask_reg),
      .advance(slot_pick),
      .grant  (grant)
  );

  reg [SLOT_W-1:0] grant_slot;

  always @* begin
    grant_slot = {SLOT_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      grant_slot = grant_slot | ({SLOT_W{grant[k]}} & k[SLOT_W-1:0]);
    end
  end

  wire [RECORD_W-1:0] record_word;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(RECORD_W)
  ) u_record_ram (
      .clk    (clk),
      .wr_en  (alloc_valid),
      .wr_addr(alloc_slot[ADDR_W-1:0]),
      .wr_data({alloc_group, alloc_ptimeout, alloc_parent_port, alloc_parent2_port}),
      .rd_en  (slot_pick),
      .rd_addr(grant_slot[ADDR_W-1:0]),
      .rd_data(record_word)
  );

  // ==========================================================================
  // Lane
  // ==========================================================================
  // Stage 1 reads the slot record, stage 2 the time of the group's last
  // change, stage 3 takes its age and stage 4 decides.

  reg                 s1_valid_reg;
  reg                 s1_cmd_reg;
  reg                 s1_load_reg;
  reg                 s1_value_reg;
  reg [   SLOT_W-1:0] s1_slot_reg;
  reg [  GROUP_W-1:0] s1_group_reg;

  reg                 s2_valid_reg;
  reg                 s2_cmd_reg;
  reg                 s2_load_reg;
  reg                 s2_value_reg;
  reg [   SLOT_W-1:0] s2_slot_reg;
  reg [  GROUP_W-1:0] s2_group_reg;
  reg [TIMEOUT_W-1:0] s2_ptimeout_reg;
  reg [          2:0] s2_parent_reg;
  reg [          2:0] s2_parent2_reg;

  reg                 s3_valid_reg;
  reg                 s3_cmd_reg;
  reg                 s3_load_reg;
  reg                 s3_value_reg;
  reg [   SLOT_W-1:0] s3_slot_reg;
  reg [  GROUP_W-1:0] s3_group_reg;
  reg [TIMEOUT_W-1:0] s3_ptimeout_reg;
  reg [          2:0] s3_parent_reg;
  reg [          2:0] s3_parent2_reg;
  reg                 s3_timed_reg;
  reg [   TIME_W-1:0] s3_age_reg;

  // Slots named by the allocation and the lane stages
  reg [    SLOTS-1:0] alloc_hot;
  reg [    SLOTS-1:0] s1_hot;
  reg [    SLOTS-1:0] s2_hot;
  reg [    SLOTS-1:0] s3_hot;

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      alloc_hot[k] = alloc_valid && (alloc_slot == k[SLOT_W-1:0]);
      s1_hot[k] = (s1_slot_reg == k[SLOT_W-1:0]);
      s2_hot[k] = (s2_slot_reg == k[SLOT_W-1:0]);
      s3_hot[k] = (s3_slot_reg == k[SLOT_W-1:0]);
    end
  end

  // A new allocation drops the slot's request and its decision in flight
  wire [SLOTS-1:0] taken = grant & {SLOTS{slot_pick}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ask_reg <= {SLOTS{1'b0}};
    end else begin
      ask_reg <= ((ask_reg & ~taken) | ask) & ~alloc_hot;
    end
  end

  wire s1_live = s1_valid_reg && (s1_cmd_reg || !(|(alloc_hot & s1_hot)));
  wire s2_live = s2_valid_reg && (s2_cmd_reg || !(|(alloc_hot & s2_hot)));
  wire s3_live = s3_valid_reg && (s3_cmd_reg || !(|(alloc_hot & s3_hot)));

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= cmd_valid || slot_pick;
      s2_valid_reg <= s1_live;
      s3_valid_reg <= s2_live;
    end
  end

  // Stage 1
  always @(posedge clk) begin
    s1_cmd_reg   <= cmd_valid;
    s1_load_reg  <= cmd_load;
    s1_value_reg <= cmd_value;
    s1_slot_reg  <= grant_slot;
    s1_group_reg <= cmd_group;
  end

  // Stage 2
  wire [  GROUP_W-1:0] s1_group = s1_cmd_reg ? s1_group_reg : record_word[GROUP_LSB+:GROUP_W];
  wire [TIMEOUT_W-1:0] time_word;

  kay_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(TIMEOUT_W)
  ) u_time_ram (
      .clk    (clk),
      .wr_en  (change),
      .wr_addr(s3_group_reg[INDEX_W-1:0]),
      .wr_data(now[TIMEOUT_W-1:0]),
      .rd_en  (s1_valid_reg),
      .rd_addr(s1_group[INDEX_W-1:0]),
      .rd_data(time_word)
  );

  always @(posedge clk) begin
    s2_cmd_reg      <= s1_cmd_reg;
    s2_load_reg     <= s1_load_reg;
    s2_value_reg    <= s1_value_reg;
    s2_slot_reg     <= s1_slot_reg;
    s2_group_reg    <= s1_group;
    s2_ptimeout_reg <= record_word[PTIMEOUT_LSB+:TIMEOUT_W];
    s2_parent_reg   <= record_word[PARENT_LSB+:3];
    s2_parent2_reg  <= record_word[PARENT2_LSB+:3];
  end

  // Age at the decision, one cycle on
  wire [INDEX_W-1:0] s2_index = s2_group_reg[INDEX_W-1:0];
  wire [ TIME_W-1:0] s2_changed = {recent1_reg[s2_index], time_word};
  wire [ TIME_W-1:0] s2_age = now + TIME_ONE - s2_changed;

  always @(posedge clk) begin
    s3_cmd_reg      <= s2_cmd_reg;
    s3_load_reg     <= s2_load_reg;
    s3_value_reg    <= s2_value_reg;
    s3_slot_reg     <= s2_slot_reg;
    s3_group_reg    <= s2_group_reg;
    s3_ptimeout_reg <= s2_ptimeout_reg;
    s3_parent_reg   <= s2_parent_reg;
    s3_parent2_reg  <= s2_parent2_reg;
    s3_timed_reg    <= recent0_reg[s2_index] || recent1_reg[s2_index];
    s3_age_reg      <= s2_age;
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  // A change in the two cycles before the decision is missing from the time
  // read, so the latest such change of the group decides the hold-off. The
  // hold-off then lasts at least two cycles, which only matters for a parent
  // timeout below 3.

  reg                last1_valid_reg;
  reg  [INDEX_W-1:0] last1_group_reg;
  reg                last1_load_reg;
  reg                last2_valid_reg;
  reg  [INDEX_W-1:0] last2_group_reg;
  reg                last2_load_reg;

  wire [INDEX_W-1:0] s3_index = s3_group_reg[INDEX_W-1:0];
  wire               last1_hit = last1_valid_reg && (last1_group_reg == s3_index);
  wire               last2_hit = last2_valid_reg && (last2_group_reg == s3_index);
  wire               aged = s3_timed_reg && (s3_age_reg < {1'b0, s3_ptimeout_reg});

  reg                hold;

  always @* begin
    if (last1_hit) begin
      hold = !last1_load_reg;
    end else if (last2_hit) begin
      hold = !last2_load_reg;
    end else begin
      hold = aged;
    end
  end

  wire current = current_reg[s3_index];
  wire matched = ((|(s3_hot & sent_link)) == current);
  wire toggle = s3_live && !s3_cmd_reg && matched && !hold;
  wire link_set = s3_live && s3_cmd_reg && !s3_load_reg && (s3_value_reg != current);
  wire load = s3_live && s3_cmd_reg && s3_load_reg;
  assign change = toggle || link_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      last1_valid_reg <= 1'b0;
      last2_valid_reg <= 1'b0;
    end else begin
      last1_valid_reg <= change || load;
      last2_valid_reg <= last1_valid_reg;
    end
  end

  always @(posedge clk) begin
    last1_group_reg <= s3_index;
    last1_load_reg  <= load;
    last2_group_reg <= last1_group_reg;
    last2_load_reg  <= last1_load_reg;
  end

  // Group state
  always @(posedge clk) begin
    if (!rst_n) begin
      current_reg <= {GROUPS{1'b0}};
      recent0_reg <= {GROUPS{1'b0}};
      recent1_reg <= {GROUPS{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        gen_reg[k] <= {GEN_W{1'b0}};
      end
    end else begin
      // Changes two eras old
      if (era_last && era) begin
        recent0_reg <= {GROUPS{1'b0}};
      end
      if (era_last && !era) begin
        recent1_reg <= {GROUPS{1'b0}};
      end

      if (change) begin
        current_reg[s3_index] <= !current;
        gen_reg[s3_index]     <= gen_reg[s3_index] + GEN_ONE;
        recent0_reg[s3_index] <= !era;
        recent1_reg[s3_index] <= era;
      end
      if (load) begin
        current_reg[s3_index] <= 1'b0;
        gen_reg[s3_index]     <= {GEN_W{1'b0}};
        recent0_reg[s3_index] <= 1'b0;
        recent1_reg[s3_index] <= 1'b0;
      end
    end
  end

  // Toggle event, with the port of the uplink left
  reg               tog_valid_reg;
  reg [GROUP_W-1:0] tog_group_reg;
  reg [        2:0] tog_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tog_valid_reg <= 1'b0;
    end else begin
      tog_valid_reg <= toggle;
    end
  end

  always @(posedge clk) begin
    tog_group_reg <= s3_group_reg;
    tog_port_reg  <= current ? s3_parent2_reg : s3_parent_reg;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // A slot's resend waits until its decision is made. The decision lands at
  // the end of stage 4, before the resend can read the uplink.

  assign busy = ask_reg | (s1_hot & {SLOTS{s1_valid_reg && !s1_cmd_reg}}) |
      (s2_hot & {SLOTS{s2_valid_reg && !s2_cmd_reg}});

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign link_gen[group*GEN_W+:GEN_W] = gen_reg[group];
    end
  endgenerate

  assign link_current = current_reg;
  assign tog_valid    = tog_valid_reg;
  assign tog_group    = tog_group_reg;
  assign tog_port     = tog_port_reg;

endmodule

`default_nettype wire
