// ============================================================================
// kay_tracker_links_props.sv
// Tracker port bit properties against a reference of the decisions
// ============================================================================

`include "kay_defs.vh"

`ifndef KAY_PROPS_GROUPS
`define KAY_PROPS_GROUPS `KAY_GROUPS
`endif

module kay_tracker_links_props #(
    parameter int PORTS = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    // Events taken
    input logic [                PORTS-1:0] desc_ready,
    input logic [              PORTS*4-1:0] desc_opcode,
    input logic [   PORTS*`KAY_GROUP_W-1:0] desc_group,
    input logic [                PORTS-1:0] desc_child,
    input logic [  PORTS*`KAY_REASON_W-1:0] desc_fault,
    input logic [                PORTS-1:0] desc_link,
    input logic [    PORTS*`KAY_PORT_W-1:0] desc_link_port,
    input logic [PORTS*`KAY_LINK_GEN_W-1:0] desc_link_gen,
    input logic                             ctl_ready,
    input logic                             ctl_op,
    input logic [         `KAY_GROUP_W-1:0] ctl_group,
    // Decision stage
    input logic                             s3_known,
    // Port bit writes
    input logic                             pbit_wr_valid,
    input logic [         `KAY_GROUP_W-1:0] pbit_wr_group,
    input logic [                PORTS-1:0] pbit_wr_bits,
    input logic [PORTS*`KAY_LINK_GEN_W-1:0] pbit_wr_gens
);

  localparam int GROUPS = `KAY_PROPS_GROUPS;
  localparam int LATENCY = 4;
  localparam int GROUP_W = `KAY_GROUP_W;
  localparam int PORT_W = `KAY_PORT_W;
  localparam int GEN_W = `KAY_LINK_GEN_W;
  localparam int GENS_W = PORTS * GEN_W;

  // ==========================================================================
  // Events on their way to the write
  // ==========================================================================
  // A child engine's contribution or a LOAD, with the fields that its port
  // bit write depends on. The write comes four cycles after the event is
  // taken, in the cycle of its decision.

  logic taken_child;
  logic taken_link;
  logic [PORT_W-1:0] taken_port;
  logic [GEN_W-1:0] taken_gen;
  logic [GROUP_W-1:0] taken_group;

  always_comb begin
    taken_child = 1'b0;
    taken_link  = 1'b0;
    taken_port  = '0;
    taken_gen   = '0;
    taken_group = ctl_group;
    for (int p = 0; p < PORTS; p++) begin
      if (desc_ready[p]) begin
        taken_child = desc_child[p] && (desc_opcode[p*4+:4] == `KAY_OP_CONTRIB) &&
                      (desc_fault[p*`KAY_REASON_W+:`KAY_REASON_W] == `KAY_RSN_ACCEPTED);
        taken_link  = desc_link[p];
        taken_port  = desc_link_port[p*PORT_W+:PORT_W];
        taken_gen   = desc_link_gen[p*GEN_W+:GEN_W];
        taken_group = desc_group[p*GROUP_W+:GROUP_W];
      end
    end
  end

  wire taken_load = ctl_ready && (ctl_op == `KAY_CTL_LOAD);

  logic [LATENCY-1:0] child_line;
  logic [LATENCY-1:0] load_line;
  logic [LATENCY-1:0] link_line;
  logic [LATENCY*PORT_W-1:0] port_line;
  logic [LATENCY*GEN_W-1:0] gen_line;
  logic [LATENCY*GROUP_W-1:0] group_line;
  logic known_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      child_line <= '0;
      load_line  <= '0;
    end else begin
      child_line <= {child_line[LATENCY-2:0], taken_child};
      load_line  <= {load_line[LATENCY-2:0], taken_load};
    end
    link_line  <= {link_line[LATENCY-2:0], taken_link};
    port_line  <= {port_line[(LATENCY-1)*PORT_W-1:0], taken_port};
    gen_line   <= {gen_line[(LATENCY-1)*GEN_W-1:0], taken_gen};
    group_line <= {group_line[(LATENCY-1)*GROUP_W-1:0], taken_group};
    known_reg  <= s3_known;
  end

  wire rec_child = child_line[LATENCY-1];
  wire rec_load = load_line[LATENCY-1];
  wire rec_link = link_line[LATENCY-1];
  wire [PORT_W-1:0] rec_port = port_line[(LATENCY-1)*PORT_W+:PORT_W];
  wire [GEN_W-1:0] rec_gen = gen_line[(LATENCY-1)*GEN_W+:GEN_W];
  wire [GROUP_W-1:0] rec_group = group_line[(LATENCY-1)*GROUP_W+:GROUP_W];

  // ==========================================================================
  // Reference port bits
  // ==========================================================================
  // Kept from the events alone: a LOAD clears a group's word, and a child's
  // contribution to a loaded group moves its port unless its generation is
  // exactly one behind the stored one.

  logic [GROUPS*PORTS-1:0] model_bits;
  logic [GROUPS*GENS_W-1:0] model_gens;
  logic [GROUPS-1:0] model_loaded;

  // Words are read and written through comparisons, so that no select
  // reaches past the groups or ports that exist
  logic [PORTS-1:0] cur_bits;
  logic [GENS_W-1:0] cur_gens;
  logic [GEN_W-1:0] stored_gen;
  logic stored_bit;
  logic loaded;

  always_comb begin
    cur_bits = '0;
    cur_gens = '0;
    loaded = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (rec_group == GROUP_W'(g)) begin
        cur_bits = model_bits[g*PORTS+:PORTS];
        cur_gens = model_gens[g*GENS_W+:GENS_W];
        loaded = model_loaded[g];
      end
    end
    stored_gen = '0;
    stored_bit = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (rec_port == PORT_W'(p)) begin
        stored_gen = cur_gens[p*GEN_W+:GEN_W];
        stored_bit = cur_bits[p];
      end
    end
  end

  wire stale = ((stored_gen - rec_gen) == GEN_W'(1));

  logic [PORTS-1:0] want_bits;
  logic [GENS_W-1:0] want_gens;

  always_comb begin
    want_bits = cur_bits;
    want_gens = cur_gens;
    for (int p = 0; p < PORTS; p++) begin
      if (rec_load) begin
        want_bits[p] = 1'b0;
        want_gens[p*GEN_W+:GEN_W] = '0;
      end else if (!stale && (rec_port == PORT_W'(p))) begin
        want_bits[p] = rec_link;
        want_gens[p*GEN_W+:GEN_W] = rec_gen;
      end
    end
  end

  wire want_write = rec_load || (rec_child && known_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_loaded <= '0;
    end else if (want_write) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (rec_group == GROUP_W'(g)) begin
          model_bits[g*PORTS+:PORTS]    <= want_bits;
          model_gens[g*GENS_W+:GENS_W] <= want_gens;
          if (rec_load) model_loaded[g] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The word changes only at a LOAD or a child's contribution to a group
  // that the tracker knows, and every such event writes it
  a_port_bit_write :
  assert property (@(posedge clk) disable iff (!rst_n) (pbit_wr_valid == want_write))
  else $error("%m: port bit write %0d, expected %0d", $sampled(pbit_wr_valid),
              $sampled(want_write));

  a_port_bit_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pbit_wr_valid || (pbit_wr_group == rec_group))
  else $error("%m: port bits of group %0d written for group %0d", $sampled(pbit_wr_group),
              $sampled(rec_group));

  // A group that the tracker knows has been loaded since the reset, so its
  // word is the one that LOAD cleared
  a_port_bit_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) !(pbit_wr_valid && rec_child) || loaded)
  else $error("%m: port bits of group %0d written before its LOAD", $sampled(rec_group));

  a_port_bit_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pbit_wr_valid && (loaded || rec_load)) ||
      ((pbit_wr_bits == want_bits) && (pbit_wr_gens == want_gens)))
  else $error("%m: port bits %b gens %b of group %0d, expected %b %b", $sampled(pbit_wr_bits),
              $sampled(pbit_wr_gens), $sampled(rec_group), $sampled(want_bits),
              $sampled(want_gens));

  // A partial one generation behind leaves the word as it was
  a_port_bit_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pbit_wr_valid && rec_child && loaded && stale) ||
      ((pbit_wr_bits == cur_bits) && (pbit_wr_gens == cur_gens)))
  else $error("%m: stale partial moved the port bits of group %0d", $sampled(rec_group));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  wire child_write = pbit_wr_valid && rec_child && loaded;
  logic last_child_reg;
  logic [GROUP_W-1:0] last_group_reg;

  always_ff @(posedge clk) begin
    last_child_reg <= child_write;
    last_group_reg <= rec_group;
  end

  c_port_bit_to_second :
  cover property (@(posedge clk) rst_n && child_write && !stale && rec_link && !stored_bit);

  c_port_bit_to_first :
  cover property (@(posedge clk) rst_n && child_write && !stale && !rec_link && stored_bit);

  c_port_bit_stale_kept :
  cover property (@(posedge clk) rst_n && child_write && stale);

  c_port_bit_gen_wrap :
  cover property (@(posedge clk) rst_n && child_write && !stale && stored_gen == 2'd3 &&
                  rec_gen == 2'd0);

  c_port_bit_back_to_back :
  cover property (@(posedge clk) rst_n && child_write && last_child_reg &&
                  last_group_reg == rec_group);

endmodule

bind kay_chunk_tracker kay_tracker_links_props #(.PORTS(PORTS)) u_tracker_links_props (.*);
