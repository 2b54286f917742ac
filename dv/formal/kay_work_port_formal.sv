// ============================================================================
// kay_work_port_formal.sv
// Proof harness for one work port
// ============================================================================

`include "kay_defs.vh"

module kay_work_port_formal #(
    parameter int SLOTS       = 4,
    parameter int MAX_MEMBERS = 2,
    parameter int COMMON_W    = 3
) (
    input logic                   clk,
    input logic                   reset_again,
    input logic                   push_valid,
    input logic [`KAY_SLOT_W-1:0] push_slot,
    input logic [   COMMON_W-1:0] push_common,
    input logic [MAX_MEMBERS-1:0] push_members,
    input logic [MAX_MEMBERS-1:0] push_children,
    input logic                   push_held,
    input logic                   push_partial,
    input logic                   fetch_grant,
    input logic [   COMMON_W-1:0] table_noise,
    input logic                   group_load,
    input logic [   COMMON_W-1:0] group_common,
    input logic [MAX_MEMBERS-1:0] group_members,
    input logic                   work_ready
);

  localparam int SLOT_W = `KAY_SLOT_W;
  localparam int MM = MAX_MEMBERS;
  localparam int LEVEL_W = $clog2(SLOTS + 1);
  localparam int INDEX_W = $clog2(SLOTS);

  logic                rst_n = 1'b0;
  logic                fetch_request;
  logic [  SLOT_W-1:0] fetch_request_slot;
  logic [COMMON_W-1:0] table_data;
  logic                group_held;
  logic                work_valid;
  logic [  SLOT_W-1:0] work_slot;
  logic [COMMON_W-1:0] work_common;
  logic [      MM-1:0] work_members;
  logic [      MM-1:0] work_children;
  logic                work_held;
  logic                work_partial;
  logic [ LEVEL_W-1:0] queue_level;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_work_port #(
      .SLOTS      (SLOTS),
      .MAX_MEMBERS(MAX_MEMBERS),
      .COMMON_W   (COMMON_W)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_valid        (push_valid),
      .push_slot         (push_slot),
      .push_common       (push_common),
      .push_members      (push_members),
      .push_children     (push_children),
      .push_held         (push_held),
      .push_partial      (push_partial),
      .fetch_request     (fetch_request),
      .fetch_request_slot(fetch_request_slot),
      .fetch_grant       (fetch_grant),
      .table_data        (table_data),
      .group_load        (group_load),
      .group_common      (group_common),
      .group_members     (group_members),
      .group_held        (group_held),
      .work_valid        (work_valid),
      .work_ready        (work_ready),
      .work_slot         (work_slot),
      .work_common       (work_common),
      .work_members      (work_members),
      .work_children     (work_children),
      .work_held         (work_held),
      .work_partial      (work_partial),
      .queue_level       (queue_level)
  );

  // ==========================================================================
  // Slot table
  // ==========================================================================
  // Written at the push and read by a granted fetch, with the data in the
  // next cycle. Other cycles show any value.

  logic [COMMON_W-1:0] table_reg[SLOTS];
  logic [COMMON_W-1:0] table_read_reg;
  logic                table_fresh_reg;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      table_reg[push_slot[INDEX_W-1:0]] <= push_common;
    end
    table_read_reg  <= table_reg[fetch_request_slot[INDEX_W-1:0]];
    table_fresh_reg <= fetch_grant;
  end

  assign table_data = table_fresh_reg ? table_read_reg : table_noise;

  // ==========================================================================
  // Slots in flight
  // ==========================================================================
  // A slot is pushed again only after the egress took its item.

  logic [SLOTS-1:0] outstanding_reg;

  wire item_taken = work_valid && work_ready && !u_dut.u_work_port_props.from_group_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (push_valid && (push_slot == slot)) begin
          outstanding_reg[slot] <= 1'b1;
        end else if (item_taken && (work_slot == slot)) begin
          outstanding_reg[slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  always_comb begin
    assume (u_dut.u_work_port_props.slot_reg < SLOTS);
    if (push_valid) begin
      assume (push_slot < SLOTS);
      assume (!outstanding_reg[push_slot[INDEX_W-1:0]]);
    end
    if (fetch_grant) begin
      assume (fetch_request);
    end
    if (group_load) begin
      assume (!group_held);
    end
  end

`ifdef INDUCT
  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The queue's count and pointers, the place of the followed slot and the
  // items ahead of it, the fields kept for it, and for each group item its
  // fields and the takes that can still come before it.

  localparam int STORE = SLOTS - 1;

  wire                queue_head = u_dut.u_queue.out_valid_reg;
  wire [  SLOT_W-1:0] head_slot = u_dut.u_queue.out_data_reg;
  wire [ LEVEL_W-1:0] queue_count = u_dut.u_queue.count_reg;
  wire                late_valid = u_dut.late_valid_reg;
  wire                fetch_valid = u_dut.fetch_valid_reg;
  wire                from_group = u_dut.u_work_port_props.from_group_reg;
  wire [  SLOT_W-1:0] tracked = u_dut.u_work_port_props.slot_reg;
  wire                pending = u_dut.u_work_port_props.pending_reg;
  wire [2*MM+1:0]     tracked_masks = {
    u_dut.u_work_port_props.partial_reg,
    u_dut.u_work_port_props.held_reg,
    u_dut.u_work_port_props.members_reg,
    u_dut.u_work_port_props.children_reg
  };
  wire [COMMON_W-1:0] tracked_common = u_dut.u_work_port_props.common_reg;
  wire [         1:0] group_count = u_dut.u_work_port_props.group_count_reg;
  wire                group_out = work_valid && from_group;
  wire                slot_out = work_valid && !from_group;

  int   stored;
  int   places;
  int   held[SLOTS];
  logic held_range;
  int   ahead;
  int   position;
  int   group_wait;
  logic queued_here;
  logic at_fetch;
  logic at_out;

  always_comb begin
    stored = int'(queue_count) - int'(queue_head);
    places = 0;
    ahead = 0;
    queued_here = 1'b0;
    at_fetch = fetch_valid && (u_dut.fetch_slot_reg == tracked);
    at_out = slot_out && (work_slot == tracked);
    if (late_valid && (u_dut.late_slot_reg == tracked)) begin
      places++;
      ahead = int'(slot_out) + int'(fetch_valid) + int'(queue_count);
    end
    if (queue_head && (head_slot == tracked)) begin
      places++;
      queued_here = 1'b1;
      ahead = int'(slot_out) + int'(fetch_valid);
    end
    for (int entry = 0; entry < STORE; entry++) begin
      position = (entry - int'(u_dut.u_queue.rd_ptr_reg) + STORE) % STORE;
      if ((position < stored) && (u_dut.u_queue.store_reg[entry] == tracked)) begin
        places++;
        queued_here = 1'b1;
        ahead = int'(slot_out) + int'(fetch_valid) + 1 + position;
      end
    end
    if (at_fetch) begin
      places++;
      ahead = int'(slot_out);
    end
    if (at_out) begin
      places++;
      ahead = 0;
    end
    group_wait = int'(work_valid) + (u_dut.prefer_group_reg ? 0 : 1);

    // Every held slot item, by slot
    held_range = !(late_valid && (u_dut.late_slot_reg >= SLOTS)) &&
        !(queue_head && (head_slot >= SLOTS)) &&
        !(fetch_valid && (u_dut.fetch_slot_reg >= SLOTS)) && !(slot_out && (work_slot >= SLOTS));
    for (int slot = 0; slot < SLOTS; slot++) begin
      held[slot] = int'(late_valid && (u_dut.late_slot_reg == slot)) +
          int'(queue_head && (head_slot == slot)) +
          int'(fetch_valid && (u_dut.fetch_slot_reg == slot)) +
          int'(slot_out && (work_slot == slot));
      for (int entry = 0; entry < STORE; entry++) begin
        position = (entry - int'(u_dut.u_queue.rd_ptr_reg) + STORE) % STORE;
        if (position < stored) begin
          held_range &= (u_dut.u_queue.store_reg[entry] < SLOTS);
          held[slot] += int'(u_dut.u_queue.store_reg[entry] == slot);
        end
      end
    end

    if (rst_n) begin
      // Queue
      assert (queue_count <= SLOTS);
      assert (queue_head == (queue_count != '0));
      assert ((u_dut.u_queue.rd_ptr_reg < STORE) && (u_dut.u_queue.wr_ptr_reg < STORE));
      assert (int'(u_dut.u_queue.wr_ptr_reg) == (int'(u_dut.u_queue.rd_ptr_reg) + stored) % STORE);
      assert (!u_dut.fetch_fresh_reg || table_fresh_reg);

      // Slot items
      assert (int'(u_dut.u_work_port_props.in_flight_reg) ==
          int'(late_valid) + int'(queue_count) + int'(fetch_valid) + int'(slot_out));
      assert (int'(u_dut.u_work_port_props.in_flight_reg) == $countones(outstanding_reg));
      assert (pending == outstanding_reg[tracked[INDEX_W-1:0]]);
      assert (held_range);
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (held[slot] == int'(outstanding_reg[slot]));
      end
      assert (places == int'(pending));
      assert (u_dut.u_work_port_props.queued_reg == queued_here);
      if (pending) begin
        assert (int'(u_dut.u_work_port_props.ahead_reg) == ahead);
        assert (table_reg[tracked[INDEX_W-1:0]] == tracked_common);
        assert (u_dut.u_masks.g_flops.mem[tracked[INDEX_W-1:0]] == tracked_masks);
      end
      if (at_fetch) begin
        assert (u_dut.fetch_masks == tracked_masks);
        if (u_dut.fetch_fresh_reg) begin
          assert (table_read_reg == tracked_common);
        end else begin
          assert (u_dut.fetch_common_reg == tracked_common);
        end
      end
      if (at_out) begin
        assert ((work_common == tracked_common) &&
            ({work_partial, work_held, work_members, work_children} == tracked_masks));
      end

      // Group items
      assert (int'(group_count) == int'(group_held) + int'(group_out));
      if (group_out) begin
        assert ((work_common == u_dut.u_work_port_props.first_common_reg) &&
            (work_members == u_dut.u_work_port_props.first_members_reg) &&
            (work_children == '0) && !work_held && !work_partial);
      end
      if (group_held && group_out) begin
        assert (u_dut.group_common_reg == u_dut.u_work_port_props.second_common_reg);
        assert (u_dut.group_members_reg == u_dut.u_work_port_props.second_members_reg);
        assert (int'(u_dut.u_work_port_props.second_takes_reg) + group_wait <= 2);
      end
      if (group_held && !group_out) begin
        assert (u_dut.group_common_reg == u_dut.u_work_port_props.first_common_reg);
        assert (u_dut.group_members_reg == u_dut.u_work_port_props.first_members_reg);
        assert (int'(u_dut.u_work_port_props.first_takes_reg) + group_wait <= 2);
      end
    end
  end
`endif

`ifdef LEVEL
  // ==========================================================================
  // Queue level
  // ==========================================================================
  // The slot table grants a waiting fetch within GRANT_WAIT cycles, and the
  // egress may hold its item for as long as it likes. The fetch register then
  // takes the head before a slot can be taken and pushed again, so the queue
  // never holds every slot.

  localparam int GRANT_WAIT = 2;

  logic [3:0] fetch_wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_wait_reg <= '0;
    end else begin
      fetch_wait_reg <= (fetch_request && !fetch_grant) ? fetch_wait_reg + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (fetch_wait_reg < GRANT_WAIT);
      assert (queue_level < SLOTS);
      cover (queue_level == SLOTS - 1);
    end
  end
`endif

`ifdef LIVE
  // ==========================================================================
  // Service
  // ==========================================================================
  // The egress takes a waiting item and the slot table grants a waiting
  // fetch within SERVICE_WAIT cycles. Every slot in flight and every group
  // item is then taken within ITEM_WAIT cycles of the last take.

  localparam int SERVICE_WAIT = 2;
  localparam int ITEM_WAIT = 6;

  logic [3:0] ready_wait_reg;
  logic [3:0] grant_wait_reg;
  logic [3:0] item_wait_reg;

  wire work_pending = (|outstanding_reg) || group_held ||
      (work_valid && u_dut.u_work_port_props.from_group_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_wait_reg <= '0;
      grant_wait_reg <= '0;
      item_wait_reg  <= '0;
    end else begin
      ready_wait_reg <= (work_valid && !work_ready) ? ready_wait_reg + 1'b1 : '0;
      grant_wait_reg <= (fetch_request && !fetch_grant) ? grant_wait_reg + 1'b1 : '0;
      item_wait_reg  <= (work_pending && !(work_valid && work_ready)) ?
          item_wait_reg + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (ready_wait_reg < SERVICE_WAIT);
      assume (grant_wait_reg < SERVICE_WAIT);
      assert (item_wait_reg < ITEM_WAIT);
    end
  end
`endif

endmodule
