// ============================================================================
// kay_completion_request.v
// Replication request pick, record read and hand-off
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_completion_request #(
    parameter SLOTS       = 64,
    parameter MAX_MEMBERS = 64,
    parameter GROUPS      = 256
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Record of each allocation
    input  wire                                   wr_en,
    input  wire [              $clog2(SLOTS)-1:0] wr_index,
    input  wire [             `KAY_TIMEOUT_W-1:0] wr_ptimeout,
    input  wire [             `KAY_TIMEOUT_W-1:0] wr_timeout,
    input  wire [               `KAY_GROUP_W-1:0] wr_group,
    input  wire [               `KAY_CHUNK_W-1:0] wr_chunk,
    input  wire [               `KAY_COUNT_W-1:0] wr_count,
    input  wire [                 `KAY_FMT_W-1:0] wr_out_fmt,
    input  wire [               `KAY_SCALE_W-1:0] wr_out_scale,
    input  wire                                   wr_sat_policy,
    input  wire [                `KAY_RANK_W-1:0] wr_owner,
    input  wire [               `KAY_RETRY_W-1:0] wr_retry_limit,
    input  wire                                   wr_dual,
    // Rank bitmap of each abort
    input  wire                                   ranks_wr_en,
    input  wire [              $clog2(SLOTS)-1:0] ranks_wr_index,
    input  wire [                MAX_MEMBERS-1:0] ranks_wr_data,
    // Uplink and link generation of each group
    input  wire [                     GROUPS-1:0] link_current,
    input  wire [                   2*GROUPS-1:0] link_gen,
    // Slots waiting for the replicator
    input  wire [                      SLOTS-1:0] ready,
    input  wire [          SLOTS*`KAY_WORK_W-1:0] slot_kind,
    input  wire [                      SLOTS-1:0] slot_first,
    input  wire [                      SLOTS-1:0] slot_children,
    input  wire [                      SLOTS-1:0] slot_saturated,
    input  wire [                      SLOTS-1:0] slot_range,
    input  wire [                      SLOTS-1:0] slot_ecc,
    input  wire [         SLOTS*`KAY_ALLOC_W-1:0] slot_alloc,
    input  wire [          SLOTS*MAX_MEMBERS-1:0] slot_pending,
    input  wire [                      SLOTS-1:0] slot_seq,
    output wire [                      SLOTS-1:0] grant,
    output wire                                   pick,
    // Hand-off, with the tree timer to start
    output wire                                   handoff,
    output wire [                `KAY_SLOT_W-1:0] handoff_slot,
    output wire                                   handoff_timed,
    output wire [             `KAY_TIMEOUT_W-1:0] handoff_timeout,
    // Replication request
    output wire                                   rep_valid,
    input  wire                                   rep_ready,
    output wire [                `KAY_SLOT_W-1:0] rep_slot,
    output wire [               `KAY_ALLOC_W-1:0] rep_alloc,
    output wire [                `KAY_WORK_W-1:0] rep_kind,
    output wire [               `KAY_GROUP_W-1:0] rep_group,
    output wire [               `KAY_CHUNK_W-1:0] rep_chunk,
    output wire [               `KAY_COUNT_W-1:0] rep_count,
    output wire [                 `KAY_FMT_W-1:0] rep_out_fmt,
    output wire [               `KAY_SCALE_W-1:0] rep_out_scale,
    output wire                                   rep_sat_policy,
    output wire [                            7:0] rep_flags,
    output wire [                MAX_MEMBERS-1:0] rep_members,
    output wire [                `KAY_RANK_W-1:0] rep_owner,
    output wire                                   rep_link,
    output wire [            `KAY_LINK_GEN_W-1:0] rep_link_gen,
    output wire [                MAX_MEMBERS-1:0] rep_ranks,
    output wire                                   rep_seq,
    // Uplink of each partial, as the request is made
    output wire                                   link_wr_valid,
    output wire [                `KAY_SLOT_W-1:0] link_wr_slot,
    output wire                                   link_wr_value,
    // Time bound of a second-tree slot from its first partial
    output wire                                   bound_wr_en,
    output wire [                `KAY_SLOT_W-1:0] bound_wr_slot,
    output wire [`KAY_TIMEOUT_W+`KAY_RETRY_W-1:0] bound_wr_length,
    // Phase change, with the hand-off
    output wire                                   phase_valid,
    output wire [                `KAY_SLOT_W-1:0] phase_slot,
    output wire [               `KAY_ALLOC_W-1:0] phase_alloc,
    output wire [                            1:0] phase_state
);

  localparam SLOT_W = `KAY_SLOT_W;
  localparam ALLOC_W = `KAY_ALLOC_W;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam CHUNK_W = `KAY_CHUNK_W;
  localparam COUNT_W = `KAY_COUNT_W;
  localparam TIMEOUT_W = `KAY_TIMEOUT_W;
  localparam SCALE_W = `KAY_SCALE_W;
  localparam KIND_W = `KAY_WORK_W;
  localparam RANK_W = `KAY_RANK_W;
  localparam RETRY_W = `KAY_RETRY_W;
  localparam GEN_W = `KAY_LINK_GEN_W;
  localparam LENGTH_W = TIMEOUT_W + RETRY_W;
  localparam MM = MAX_MEMBERS;
  localparam INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  localparam [1:0] PHASE_NONE = 2'd0;

  // Record fields
  localparam SAT_LSB = 0;
  localparam SCALE_LSB = SAT_LSB + 1;
  localparam FMT_LSB = SCALE_LSB + SCALE_W;
  localparam COUNT_LSB = FMT_LSB + `KAY_FMT_W;
  localparam CHUNK_LSB = COUNT_LSB + COUNT_W;
  localparam GROUP_LSB = CHUNK_LSB + CHUNK_W;
  localparam TIMEOUT_LSB = GROUP_LSB + GROUP_W;
  localparam PTIMEOUT_LSB = TIMEOUT_LSB + TIMEOUT_W;
  localparam OWNER_LSB = PTIMEOUT_LSB + TIMEOUT_W;
  localparam LIMIT_LSB = OWNER_LSB + RANK_W;
  localparam DUAL_LSB = LIMIT_LSB + RETRY_W;
  localparam RECORD_W = DUAL_LSB + 1;

  integer k;

  // A slot is picked only when the output register will be free one cycle
  // later, so the record read never has to wait.

  reg pick_valid_reg;
  reg [SLOT_W-1:0] pick_slot_reg;
  reg [ALLOC_W-1:0] pick_alloc_reg;
  reg [KIND_W-1:0] pick_kind_reg;
  reg [1:0] pick_phase_reg;
  reg pick_saturated_reg;
  reg pick_range_reg;
  reg pick_ecc_reg;
  reg pick_retained_reg;
  reg pick_seq_reg;

  reg rep_valid_reg;
  reg [SLOT_W-1:0] rep_slot_reg;
  reg [ALLOC_W-1:0] rep_alloc_reg;
  reg [KIND_W-1:0] rep_kind_reg;
  reg [RECORD_W-1:0] rep_record_reg;
  reg [7:0] rep_flags_reg;
  reg [MM-1:0] rep_members_reg;
  reg [1:0] rep_phase_reg;
  reg rep_timed_reg;
  reg rep_seq_reg;

  assign pick = (|ready) && !pick_valid_reg && (!rep_valid_reg || rep_ready);

  kay_rr_arb #(
      .N(SLOTS)
  ) u_rep_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ready),
      .advance(pick),
      .grant  (grant)
  );

  reg [ SLOT_W-1:0] pick_slot;
  reg [ALLOC_W-1:0] pick_alloc;
  reg [ KIND_W-1:0] pick_kind;
  reg               pick_first;

  always @* begin
    pick_slot  = {SLOT_W{1'b0}};
    pick_alloc = {ALLOC_W{1'b0}};
    pick_kind  = {KIND_W{1'b0}};
    pick_first = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      pick_slot  = pick_slot | ({SLOT_W{grant[k]}} & k[SLOT_W-1:0]);
      pick_alloc = pick_alloc | ({ALLOC_W{grant[k]}} & slot_alloc[k*ALLOC_W+:ALLOC_W]);
      pick_kind  = pick_kind | ({KIND_W{grant[k]}} & slot_kind[k*KIND_W+:KIND_W]);
      pick_first = pick_first | (grant[k] && slot_first[k]);
    end
  end

  wire [RECORD_W-1:0] record_word;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(RECORD_W)
  ) u_record_ram (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_index),
      .wr_data({
        wr_dual,
        wr_retry_limit,
        wr_owner,
        wr_ptimeout,
        wr_timeout,
        wr_group,
        wr_chunk,
        wr_count,
        wr_out_fmt,
        wr_out_scale,
        wr_sat_policy
      }),
      .rd_en(pick),
      .rd_addr(pick_slot[ADDR_W-1:0]),
      .rd_data(record_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      rep_valid_reg  <= 1'b0;
    end else begin
      pick_valid_reg <= pick;
      if (pick_valid_reg) begin
        rep_valid_reg <= 1'b1;
      end else if (rep_ready) begin
        rep_valid_reg <= 1'b0;
      end
    end
  end

  // The first partial reports waiting, and a result with children retained
  wire pick_is_result = (pick_kind == `KAY_WORK_RESULT);
  wire pick_children = |(grant & slot_children);

  always @(posedge clk) begin
    if (pick) begin
      pick_slot_reg      <= pick_slot;
      pick_alloc_reg     <= pick_alloc;
      pick_kind_reg      <= pick_kind;
      pick_saturated_reg <= |(grant & slot_saturated);
      pick_range_reg     <= |(grant & slot_range);
      pick_ecc_reg       <= |(grant & slot_ecc);
      pick_retained_reg  <= pick_is_result && pick_children;
      // The slot's sequence bit is inverted by this pick
      pick_seq_reg       <= !(|(grant & slot_seq));
      if (pick_first && (pick_kind == `KAY_WORK_PARTIAL)) begin
        pick_phase_reg <= `KAY_PHASE_WAITING;
      end else if (pick_is_result && pick_children) begin
        pick_phase_reg <= `KAY_PHASE_RETAINED;
      end else begin
        pick_phase_reg <= PHASE_NONE;
      end
    end
    if (pick_valid_reg) begin
      rep_slot_reg <= pick_slot_reg;
      rep_alloc_reg <= pick_alloc_reg;
      rep_kind_reg <= pick_kind_reg;
      rep_record_reg <= record_word;
      rep_phase_reg <= pick_phase_reg;
      rep_seq_reg <= pick_seq_reg;
      rep_timed_reg   <= (pick_kind_reg == `KAY_WORK_PARTIAL) ||
          (pick_kind_reg == `KAY_WORK_REPLAY) || pick_retained_reg;
      rep_flags_reg <= 8'd0;
      if ((pick_kind_reg == `KAY_WORK_RESULT) || (pick_kind_reg == `KAY_WORK_REPLAY)) begin
        rep_flags_reg[`KAY_FLAG_SATURATED] <= pick_saturated_reg;
        rep_flags_reg[`KAY_FLAG_ECC_ERROR] <= pick_ecc_reg;
      end
      if ((pick_kind_reg == `KAY_WORK_RESULT) || (pick_kind_reg == `KAY_WORK_REPLAY) ||
          (pick_kind_reg == `KAY_WORK_PARTIAL)) begin
        rep_flags_reg[`KAY_FLAG_RANGE] <= pick_range_reg;
      end
      rep_members_reg <= (pick_kind_reg == `KAY_WORK_REPLAY) ?
          slot_pending[pick_slot_reg[ADDR_W-1:0]*MM+:MM] : {MM{1'b0}};
    end
  end

  // ==========================================================================
  // Second tree
  // ==========================================================================

  // Rank bitmap of the slot's last abort, read with the record
  wire [MM-1:0] ranks_word;

  kay_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(MM)
  ) u_ranks_ram (
      .clk    (clk),
      .wr_en  (ranks_wr_en),
      .wr_addr(ranks_wr_index),
      .wr_data(ranks_wr_data),
      .rd_en  (pick),
      .rd_addr(pick_slot[ADDR_W-1:0]),
      .rd_data(ranks_word)
  );

  // A partial takes the group's uplink and generation as the request is made
  wire pick_dual = record_word[DUAL_LSB];
  wire [INDEX_W-1:0] pick_group = record_word[GROUP_LSB+:INDEX_W];
  wire pick_partial = (pick_kind_reg == `KAY_WORK_PARTIAL) && pick_dual;
  wire pick_link = link_current[pick_group];

  reg rep_link_reg;
  reg [GEN_W-1:0] rep_link_gen_reg;
  reg [MM-1:0] rep_ranks_reg;

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      rep_link_reg     <= pick_partial && pick_link;
      rep_link_gen_reg <= pick_partial ? link_gen[pick_group*GEN_W+:GEN_W] : {GEN_W{1'b0}};
      rep_ranks_reg    <= (pick_kind_reg == `KAY_WORK_ABORT) ? ranks_word : {MM{1'b0}};
    end
  end

  assign link_wr_valid = pick_valid_reg && pick_partial;
  assign link_wr_slot  = pick_slot_reg;
  assign link_wr_value = pick_link;

  // Time bound, (retries + 1) x parent timeout, in two adds after the first
  // partial's hand-off
  reg bound_a_valid_reg;
  reg [SLOT_W-1:0] bound_a_slot_reg;
  reg [TIMEOUT_W-1:0] bound_a_ptimeout_reg;
  reg [RETRY_W-1:0] bound_a_limit_reg;
  reg bound_b_valid_reg;
  reg [SLOT_W-1:0] bound_b_slot_reg;
  reg [TIMEOUT_W-1:0] bound_b_ptimeout_reg;
  reg [1:0] bound_b_limit_reg;
  reg [LENGTH_W-1:0] bound_b_sum_reg;
  reg bound_c_valid_reg;
  reg [SLOT_W-1:0] bound_c_slot_reg;
  reg [LENGTH_W-1:0] bound_c_length_reg;

  wire [LENGTH_W-1:0] bound_a_one = {{RETRY_W{1'b0}}, bound_a_ptimeout_reg};
  wire [LENGTH_W-1:0] bound_a_sum = bound_a_one +
      ({LENGTH_W{bound_a_limit_reg[0]}} & bound_a_one) +
      ({LENGTH_W{bound_a_limit_reg[1]}} & (bound_a_one << 1));
  wire [LENGTH_W-1:0] bound_b_one = {{RETRY_W{1'b0}}, bound_b_ptimeout_reg};
  wire [LENGTH_W-1:0] bound_b_length = bound_b_sum_reg +
      ({LENGTH_W{bound_b_limit_reg[0]}} & (bound_b_one << 2)) +
      ({LENGTH_W{bound_b_limit_reg[1]}} & (bound_b_one << 3));

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_a_valid_reg <= 1'b0;
      bound_b_valid_reg <= 1'b0;
      bound_c_valid_reg <= 1'b0;
    end else begin
      bound_a_valid_reg <= handoff && (rep_phase_reg == `KAY_PHASE_WAITING) &&
          rep_record_reg[DUAL_LSB];
      bound_b_valid_reg <= bound_a_valid_reg;
      bound_c_valid_reg <= bound_b_valid_reg;
    end
  end

  always @(posedge clk) begin
    bound_a_slot_reg     <= rep_slot_reg;
    bound_a_ptimeout_reg <= rep_record_reg[PTIMEOUT_LSB+:TIMEOUT_W];
    bound_a_limit_reg    <= rep_record_reg[LIMIT_LSB+:RETRY_W];
    bound_b_slot_reg     <= bound_a_slot_reg;
    bound_b_ptimeout_reg <= bound_a_ptimeout_reg;
    bound_b_limit_reg    <= bound_a_limit_reg[3:2];
    bound_b_sum_reg      <= bound_a_sum;
    bound_c_slot_reg     <= bound_b_slot_reg;
    bound_c_length_reg   <= bound_b_length;
  end

  assign bound_wr_en = bound_c_valid_reg;
  assign bound_wr_slot = bound_c_slot_reg;
  assign bound_wr_length = bound_c_length_reg;

  assign handoff = rep_valid_reg && rep_ready;
  assign handoff_slot = rep_slot_reg;
  assign handoff_timed = rep_timed_reg;
  assign handoff_timeout = (rep_kind_reg == `KAY_WORK_PARTIAL) ?
      rep_record_reg[PTIMEOUT_LSB+:TIMEOUT_W] : rep_record_reg[TIMEOUT_LSB+:TIMEOUT_W];

  assign rep_valid = rep_valid_reg;
  assign rep_slot = rep_slot_reg;
  assign rep_alloc = rep_alloc_reg;
  assign rep_kind = rep_kind_reg;
  assign rep_group = rep_record_reg[GROUP_LSB+:GROUP_W];
  assign rep_chunk = rep_record_reg[CHUNK_LSB+:CHUNK_W];
  assign rep_count = rep_record_reg[COUNT_LSB+:COUNT_W];
  assign rep_out_fmt = rep_record_reg[FMT_LSB+:`KAY_FMT_W];
  assign rep_out_scale = rep_record_reg[SCALE_LSB+:SCALE_W];
  assign rep_sat_policy = rep_record_reg[SAT_LSB];
  assign rep_flags = rep_flags_reg;
  assign rep_members = rep_members_reg;
  assign rep_owner = rep_record_reg[OWNER_LSB+:RANK_W];
  assign rep_link = rep_link_reg;
  assign rep_link_gen = rep_link_gen_reg;
  assign rep_ranks = rep_ranks_reg;
  assign rep_seq = rep_seq_reg;

  assign phase_valid = handoff && (rep_phase_reg != PHASE_NONE);
  assign phase_slot = rep_slot_reg;
  assign phase_alloc = rep_alloc_reg;
  assign phase_state = rep_phase_reg;

endmodule

`default_nettype wire
