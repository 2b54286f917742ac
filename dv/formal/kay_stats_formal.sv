// ============================================================================
// kay_stats_formal.sv
// Proof harness for the per-group counters
// ============================================================================

`include "kay_defs.vh"

module kay_stats_formal #(
    parameter int PORTS = 2
) (
    input logic                           clk,
    input logic                           reset_again,
    input logic                           clear,
    input logic [              PORTS-1:0] drop_valid,
    input logic [ PORTS*`KAY_GROUP_W-1:0] drop_group,
    input logic                           dec_valid,
    input logic [      `KAY_REASON_W-1:0] dec_outcome,
    input logic [       `KAY_GROUP_W-1:0] dec_group,
    input logic                           gev_valid,
    input logic [       `KAY_GROUP_W-1:0] gev_group,
    input logic                           gev_completed,
    input logic                           gev_aborted,
    input logic                           gev_saturated,
    input logic                           gev_tree_error,
    input logic                           group_rd_en,
    input logic [       `KAY_GROUP_W-1:0] group_rd_group,
    input logic [                    2:0] group_rd_index
);

  localparam int GROUP_W = `KAY_GROUP_W;
  localparam int GROUPS = `KAY_GROUPS;

  logic                       rst_n = 1'b0;
  logic [          PORTS-1:0] drop_ready;
  logic [               31:0] group_rd_data;

  always_ff @(posedge clk) begin
    rst_n <= !reset_again;
  end

  kay_stats #(
      .PORTS(PORTS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .drop_valid       (drop_valid),
      .drop_ready       (drop_ready),
      .drop_reason      ('0),
      .drop_group       (drop_group),
      .drop_chunk       ('0),
      .drop_rank        ('0),
      .dec_valid        (dec_valid),
      .dec_port         ('0),
      .dec_outcome      (dec_outcome),
      .dec_opcode       ('0),
      .dec_group        (dec_group),
      .dec_wire_group   (dec_group),
      .dec_chunk        ('0),
      .dec_rank         ('0),
      .dec_ecc_flag     (1'b0),
      .gev_valid        (gev_valid),
      .gev_group        (gev_group),
      .gev_chunk        ('0),
      .gev_completed    (gev_completed),
      .gev_aborted      (gev_aborted),
      .gev_saturated    (gev_saturated),
      .gev_range        (1'b0),
      .gev_ecc          (1'b0),
      .gev_tree_error   (gev_tree_error),
      .tog_valid        (1'b0),
      .tog_group        ('0),
      .tog_port         ('0),
      .ev_abort_sent    ('0),
      .ev_result_sent   ('0),
      .ev_nack_sent     ('0),
      .ev_ecc_flagged   ('0),
      .ev_partial_sent  ('0),
      .ev_ack_sent      ('0),
      .ev_status_sent   ('0),
      .ev_replay_sent   ('0),
      .ecc_corr         ('0),
      .ecc_uncorr       ('0),
      .load_valid       (1'b0),
      .load_group       ('0),
      .freed_valid      (1'b0),
      .freed_group      ('0),
      .status_valid     (),
      .status_group     (),
      .status_flags     (),
      .status_pending   ('0),
      .check_group      ('0),
      .check_status_busy(),
      .clear            (clear),
      .err_clear        (1'b0),
      .rd_set           (1'b0),
      .rd_port          ('0),
      .rd_index         ('0),
      .rd_data          (),
      .group_rd_en      (group_rd_en),
      .group_rd_group   (group_rd_group),
      .group_rd_index   (group_rd_index),
      .group_rd_data    (group_rd_data),
      .sel_group        ('0),
      .sel_flags        (),
      .sel_done         (),
      .sel_aborted      (),
      .sel_toggles      (),
      .err_info         (),
      .err_chunk        (),
      .ecc_corr_count   (),
      .ecc_uncorr_count (),
      .ecc_corr_seen    (),
      .ecc_uncorr_seen  (),
      .first_error_seen (),
      .tree_error_seen  (),
      .toggle_seen      ()
  );

  // ==========================================================================
  // Assumptions
  // ==========================================================================
  // Groups stay inside the cut group memory, and decisions carry only the
  // outcomes the tracker gives.

  wire dec_outcome_legal = (dec_outcome == `KAY_RSN_ACCEPTED) ||
      (dec_outcome == `KAY_RSN_ERRORED) || (dec_outcome == `KAY_RSN_LENGTH) ||
      (dec_outcome == `KAY_RSN_KEEP) || (dec_outcome == `KAY_RSN_PROTOCOL) ||
      (dec_outcome == `KAY_RSN_UNKNOWN) || (dec_outcome == `KAY_RSN_DUPLICATE) ||
      (dec_outcome == `KAY_RSN_LATE) || (dec_outcome == `KAY_RSN_BUSY) ||
      (dec_outcome == `KAY_RSN_DRAINING) || (dec_outcome == `KAY_RSN_REPLAY) ||
      (dec_outcome == `KAY_RSN_REACK) || (dec_outcome == `KAY_RSN_PARENT_NACK);

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      assume (drop_group[port*GROUP_W+:GROUP_W] < GROUPS);
    end
    assume (dec_group < GROUPS);
    assume (gev_group < GROUPS);
    assume (group_rd_group < GROUPS);
    assume (dec_outcome_legal);
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // Each counter pipeline keeps a shadow of the tracked group's counts, taken
  // from its own inputs, and the shadows are tied here to the reference
  // counts, one cycle late for the registered decisions and group events.

  localparam int COUNT_W = 32;

  wire  [  GROUP_W-1:0] tracked = u_dut.u_stats_props.tracked_reg;
  wire  [8*COUNT_W-1:0] count = u_dut.u_stats_props.count_reg;
  logic [8*COUNT_W-1:0] count_prev_reg;
  logic                 settled_reg = 1'b0;
  logic [          2:0] start_reg = '0;

  always_ff @(posedge clk) begin
    count_prev_reg <= count;
    settled_reg    <= rst_n;
    if (start_reg != 3'd7) begin
      start_reg <= start_reg + 1'b1;
    end
  end

  // Group fields that are loaded every cycle hold legal groups once the
  // first values have passed.
  wire warm = (start_reg >= 3'd5);

  wire [  COUNT_W-1:0] drop_shadow;
  wire [4*COUNT_W-1:0] dec_shadow;
  wire [4*COUNT_W-1:0] gev_shadow;

  kay_stats_rmw_shadow #(
      .COUNTERS(1)
  ) u_drop_shadow (
      .clk         (clk),
      .rst_n       (u_dut.u_group.u_drop_counts.rst_n),
      .clear_all   (u_dut.u_group.u_drop_counts.clear_all),
      .ev_valid    (u_dut.u_group.u_drop_counts.ev_valid),
      .ev_group    (u_dut.u_group.u_drop_counts.ev_group),
      .ev_inc      (u_dut.u_group.u_drop_counts.ev_inc),
      .present_reg (u_dut.u_group.u_drop_counts.present_reg),
      .s2_valid_reg(u_dut.u_group.u_drop_counts.s2_valid_reg),
      .s1_group_reg(u_dut.u_group.u_drop_counts.s1_group_reg),
      .s2_group_reg(u_dut.u_group.u_drop_counts.s2_group_reg),
      .s3_group_reg(u_dut.u_group.u_drop_counts.s3_group_reg),
      .warm        (warm),
      .s2_value_reg(u_dut.u_group.u_drop_counts.s2_value_reg),
      .tracked     (tracked),
      .event_word  (u_dut.u_group.u_drop_counts.u_event_copy.g_flops.mem[tracked]),
      .host_word   (u_dut.u_group.u_drop_counts.u_host_copy.g_flops.mem[tracked]),
      .shadow      (drop_shadow)
  );

  kay_stats_rmw_shadow #(
      .COUNTERS(4)
  ) u_dec_shadow (
      .clk         (clk),
      .rst_n       (u_dut.u_group.u_dec_counts.rst_n),
      .clear_all   (u_dut.u_group.u_dec_counts.clear_all),
      .ev_valid    (u_dut.u_group.u_dec_counts.ev_valid),
      .ev_group    (u_dut.u_group.u_dec_counts.ev_group),
      .ev_inc      (u_dut.u_group.u_dec_counts.ev_inc),
      .present_reg (u_dut.u_group.u_dec_counts.present_reg),
      .s2_valid_reg(u_dut.u_group.u_dec_counts.s2_valid_reg),
      .s1_group_reg(u_dut.u_group.u_dec_counts.s1_group_reg),
      .s2_group_reg(u_dut.u_group.u_dec_counts.s2_group_reg),
      .s3_group_reg(u_dut.u_group.u_dec_counts.s3_group_reg),
      .warm        (warm),
      .s2_value_reg(u_dut.u_group.u_dec_counts.s2_value_reg),
      .tracked     (tracked),
      .event_word  (u_dut.u_group.u_dec_counts.u_event_copy.g_flops.mem[tracked]),
      .host_word   (u_dut.u_group.u_dec_counts.u_host_copy.g_flops.mem[tracked]),
      .shadow      (dec_shadow)
  );

  kay_stats_rmw_shadow #(
      .COUNTERS(4)
  ) u_gev_shadow (
      .clk         (clk),
      .rst_n       (u_dut.u_group.u_gev_counts.rst_n),
      .clear_all   (u_dut.u_group.u_gev_counts.clear_all),
      .ev_valid    (u_dut.u_group.u_gev_counts.ev_valid),
      .ev_group    (u_dut.u_group.u_gev_counts.ev_group),
      .ev_inc      (u_dut.u_group.u_gev_counts.ev_inc),
      .present_reg (u_dut.u_group.u_gev_counts.present_reg),
      .s2_valid_reg(u_dut.u_group.u_gev_counts.s2_valid_reg),
      .s1_group_reg(u_dut.u_group.u_gev_counts.s1_group_reg),
      .s2_group_reg(u_dut.u_group.u_gev_counts.s2_group_reg),
      .s3_group_reg(u_dut.u_group.u_gev_counts.s3_group_reg),
      .warm        (warm),
      .s2_value_reg(u_dut.u_group.u_gev_counts.s2_value_reg),
      .tracked     (tracked),
      .event_word  (u_dut.u_group.u_gev_counts.u_event_copy.g_flops.mem[tracked]),
      .host_word   (u_dut.u_group.u_gev_counts.u_host_copy.g_flops.mem[tracked]),
      .shadow      (gev_shadow)
  );

  // Drops of the tracked group held in the queues and not stale, and the one
  // on its way to the counter
  localparam int HOLD_COUNT_W = 3;

  logic [PORTS*3-1:0] port_held;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [2:0] count = u_dut.u_group.g_hold[port].u_hold.count_reg;
      wire [1:0] read_pointer = u_dut.u_group.g_hold[port].u_hold.rd_ptr_reg;
      wire [1:0] write_pointer = u_dut.u_group.g_hold[port].u_hold.wr_ptr_reg;
      wire head_valid = u_dut.u_group.g_hold[port].u_hold.out_valid_reg;
      wire [2:0] stale = u_dut.u_group.stale_reg[port*HOLD_COUNT_W+:HOLD_COUNT_W];
      wire [GROUP_W-1:0] store_0 = u_dut.u_group.g_hold[port].u_hold.store_reg[0];
      wire [GROUP_W-1:0] store_1 = u_dut.u_group.g_hold[port].u_hold.store_reg[1];
      wire [GROUP_W-1:0] store_2 = u_dut.u_group.g_hold[port].u_hold.store_reg[2];
      wire [3*GROUP_W-1:0] store = {store_2, store_1, store_0};

      logic [4*GROUP_W-1:0] in_order;
      logic [2:0] held;

      always_comb begin
        in_order[0+:GROUP_W] = u_dut.u_group.g_hold[port].u_hold.out_data_reg;
        for (int place = 1; place < 4; place++) begin
          in_order[place*GROUP_W+:GROUP_W] = store[((read_pointer + place - 1) % 3)*GROUP_W+:GROUP_W];
        end
        held = '0;
        for (int place = 0; place < 4; place++) begin
          if ((place >= stale) && (place < count) &&
              (in_order[place*GROUP_W+:GROUP_W] == tracked)) begin
            held = held + 1'b1;
          end
        end
      end

      assign port_held[port*3+:3] = held;

      always_comb begin
        if (rst_n) begin
          assert (count <= 4);
          assert (read_pointer <= 2);
          assert (write_pointer <= 2);
          assert (head_valid == (count != 0));
          assert (stale <= count);
          for (int place = 0; place < 4; place++) begin
            assert ((place >= count) || (in_order[place*GROUP_W+:GROUP_W] < GROUPS));
          end
          assert (write_pointer == (read_pointer + ((count == 0) ? 0 : count - 1)) % 3);
        end
      end
    end
  endgenerate

  logic [7:0] held_drops;

  always_comb begin
    held_drops = '0;
    for (int index = 0; index < PORTS; index++) begin
      held_drops = held_drops + port_held[index*3+:3];
    end
    if (u_dut.u_group.drop_ev_valid_reg && (u_dut.u_group.drop_ev_group_reg == tracked)) begin
      held_drops = held_drops + 1'b1;
    end
  end

  wire [COUNT_W-1:0] drops_counted = u_dut.u_group.drop_clear_reg ? '0 : drop_shadow;
  wire [COUNT_W:0] drops_total = {1'b0, drops_counted} + (COUNT_W + 1)'(held_drops);
  wire [COUNT_W-1:0] drops_accounted = drops_total[COUNT_W] ? '1 : drops_total[COUNT_W-1:0];

  always_comb begin
    if (rst_n && settled_reg) begin
      assert (drops_accounted == u_dut.u_stats_props.drops_reg);
    end
    if (warm) begin
      assert (u_dut.u_group.drop_ev_group_reg < GROUPS);
    end
  end

  always_comb begin
    assume (tracked < GROUPS);
    if (rst_n && settled_reg) begin
      assert (dec_shadow == count_prev_reg[0+:4*COUNT_W]);
      assert (gev_shadow ==
              count_prev_reg[4*COUNT_W+:4*COUNT_W]);
    end
  end

endmodule

module kay_stats_rmw_shadow #(
    parameter int COUNTERS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear_all,
    input logic                    ev_valid,
    input logic [`KAY_GROUP_W-1:0] ev_group,
    input logic [    COUNTERS-1:0] ev_inc,
    input logic [  `KAY_GROUPS-1:0] present_reg,
    input logic                    s2_valid_reg,
    input logic [`KAY_GROUP_W-1:0] s2_group_reg,
    input logic [COUNTERS*32-1:0]  s2_value_reg,
    input logic [`KAY_GROUP_W-1:0] s1_group_reg,
    input logic [`KAY_GROUP_W-1:0] s3_group_reg,
    input logic                    warm,
    input logic [`KAY_GROUP_W-1:0] tracked,
    input logic [COUNTERS*32-1:0]  event_word,
    input logic [COUNTERS*32-1:0]  host_word,
    output logic [COUNTERS*32-1:0] shadow
);

  localparam int COUNT_W = 32;
  localparam int WORD_W = COUNTERS * COUNT_W;

  function automatic logic [COUNT_W-1:0] add_sat(input logic [COUNT_W-1:0] value,
                                                input logic amount);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + (COUNT_W + 1)'(amount);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  logic [      WORD_W-1:0] shadow_reg;
  logic [      WORD_W-1:0] stored_reg;

  wire here = ev_valid && (ev_group == tracked);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= '0;
      stored_reg <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        shadow_reg[index*COUNT_W+:COUNT_W] <= clear_all ? COUNT_W'(here && ev_inc[index]) :
            add_sat(shadow_reg[index*COUNT_W+:COUNT_W], here && ev_inc[index]);
      end
      stored_reg <= clear_all ? '0 : shadow_reg;
    end
  end

  assign shadow = shadow_reg;

  // Value of the tracked group once the word in S2 is written
  wire present = present_reg[tracked];
  wire s2_here = s2_valid_reg && (s2_group_reg == tracked);
  wire [WORD_W-1:0] latest = s2_here ? s2_value_reg : present ? event_word : '0;

  always_comb begin
    if (rst_n) begin
      assert (!present || (event_word == host_word));
      assert (latest == stored_reg);
    end
    if (warm) begin
      assert (s1_group_reg < `KAY_GROUPS);
      assert (s2_group_reg < `KAY_GROUPS);
      assert (s3_group_reg < `KAY_GROUPS);
    end
  end

endmodule
