// ============================================================================
// kay_tracker_links.v
// Tracker port bits of the second tree and acknowledgement routing
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_tracker_links #(
    parameter PORTS = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Read stage, with the port bit word read from the group state memory
    input  wire [             `KAY_GROUP_W-1:0] s2_group,
    input  wire [PORTS*(1+`KAY_LINK_GEN_W)-1:0] s2_bits,
    // Decision stage
    input  wire                                 ev_valid,
    input  wire [                          1:0] ev_kind,
    input  wire [                          3:0] ev_opcode,
    input  wire [             `KAY_GROUP_W-1:0] ev_group,
    input  wire [              `KAY_PORT_W-1:0] ev_port,
    input  wire                                 ev_ctl_op,
    input  wire                                 ev_child,
    input  wire [            `KAY_REASON_W-1:0] ev_fault,
    input  wire                                 ev_known,
    input  wire [            `KAY_REASON_W-1:0] ev_outcome,
    input  wire                                 ev_link,
    input  wire [              `KAY_PORT_W-1:0] ev_link_port,
    input  wire [          `KAY_LINK_GEN_W-1:0] ev_link_gen,
    input  wire [              `KAY_PORT_W-1:0] ev_parent_port,
    input  wire [              `KAY_PORT_W-1:0] ev_parent2_port,
    input  wire                                 ev_parent2_en,
    // Current uplink of every group, from completion
    input  wire [              `KAY_GROUPS-1:0] link_current,
    // Acknowledgement routing of the decision
    output wire                                 dec_ack_mirror,
    output wire                                 dec_ack_moved,
    output wire [              `KAY_PORT_W-1:0] dec_ack_port,
    // Port bit word of the decision's group, written with every commit
    output wire                                 bits_wr_en,
    output wire [PORTS*(1+`KAY_LINK_GEN_W)-1:0] bits_wr_data,
    // Port bit writes
    output wire                                 pbit_wr_valid,
    output wire [             `KAY_GROUP_W-1:0] pbit_wr_group,
    output wire [                    PORTS-1:0] pbit_wr_bits,
    output wire [    PORTS*`KAY_LINK_GEN_W-1:0] pbit_wr_gens
);

  localparam GROUPS = `KAY_GROUPS;
  localparam GROUP_W = `KAY_GROUP_W;
  localparam SELECT_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam PORT_W = `KAY_PORT_W;
  localparam LINK_GEN_W = `KAY_LINK_GEN_W;
  localparam GENS_W = PORTS * LINK_GEN_W;
  localparam WORD_W = PORTS + GENS_W;

  localparam [1:0] EV_DESC = 2'd0;
  localparam [1:0] EV_CTL = 2'd1;
  localparam [LINK_GEN_W-1:0] GEN_ONE = 1;

  integer p;

  wire is_desc = ev_valid && (ev_kind == EV_DESC);
  wire is_load = ev_valid && (ev_kind == EV_CTL) && (ev_ctl_op == `KAY_CTL_LOAD);

  // ==========================================================================
  // Port bit view
  // ==========================================================================
  // One word per group in the spare columns of the group state memory, port
  // bits low and the generation of port p at PORTS + 2p. A LOAD writes the
  // word before any descriptor of the group is known, so the memory needs
  // no clear.

  reg last_write_reg;
  reg [GROUP_W-1:0] last_group_reg;
  reg [WORD_W-1:0] last_word_reg;

  // Write that the read missed
  wire read_take_last = last_write_reg && (last_group_reg == s2_group);

  reg [WORD_W-1:0] s3_word_reg;

  always @(posedge clk) begin
    s3_word_reg <= read_take_last ? last_word_reg : s2_bits;
  end

  // Write of the decision just ahead
  wire take_last = last_write_reg && (last_group_reg == ev_group);
  wire [WORD_W-1:0] cur_word = take_last ? last_word_reg : s3_word_reg;
  wire [PORTS-1:0] cur_bits = cur_word[PORTS-1:0];
  wire [GENS_W-1:0] cur_gens = cur_word[PORTS+:GENS_W];

  // ==========================================================================
  // Update
  // ==========================================================================
  // Every contribution of a child engine of a loaded group moves the bit of
  // its port to the link it came by, unless its generation is exactly one
  // behind the stored one. Such a partial left on the old link before the
  // child toggled, and must not move the bit back.

  wire update = is_desc && (ev_opcode == `KAY_OP_CONTRIB) && ev_child && ev_known &&
                (ev_fault == `KAY_RSN_ACCEPTED);

  reg [PORTS-1:0] port_hit;
  reg [PORTS-1:0] port_stale;
  reg [PORTS-1:0] next_bits;
  reg [GENS_W-1:0] next_gens;

  always @* begin
    for (p = 0; p < PORTS; p = p + 1) begin
      port_hit[p]   = (ev_link_port == p[PORT_W-1:0]);
      port_stale[p] = ((cur_gens[p*LINK_GEN_W+:LINK_GEN_W] - ev_link_gen) == GEN_ONE);
      if (is_load) begin
        next_bits[p] = 1'b0;
        next_gens[p*LINK_GEN_W+:LINK_GEN_W] = {LINK_GEN_W{1'b0}};
      end else if (update && port_hit[p] && !port_stale[p]) begin
        next_bits[p] = ev_link;
        next_gens[p*LINK_GEN_W+:LINK_GEN_W] = ev_link_gen;
      end else begin
        next_bits[p] = cur_bits[p];
        next_gens[p*LINK_GEN_W+:LINK_GEN_W] = cur_gens[p*LINK_GEN_W+:LINK_GEN_W];
      end
    end
  end

  // A commit of the group's other state writes the word unchanged
  wire write = update || is_load;
  wire [WORD_W-1:0] new_word = {next_gens, next_bits};

  assign bits_wr_en   = write;
  assign bits_wr_data = new_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_write_reg <= 1'b0;
    end else begin
      last_write_reg <= write;
    end
  end

  always @(posedge clk) begin
    last_group_reg <= ev_group;
    last_word_reg  <= new_word;
  end

  assign pbit_wr_valid = last_write_reg;
  assign pbit_wr_group = last_group_reg;
  assign pbit_wr_bits  = last_word_reg[PORTS-1:0];
  assign pbit_wr_gens  = last_word_reg[PORTS+:GENS_W];

  // ==========================================================================
  // Acknowledgement routing
  // ==========================================================================
  // Only groups with an enabled second parent port. An accepted result that
  // came by the uplink that is not current is acknowledged on the current
  // one alone. An acknowledgement sent again goes out on both parent ports,
  // because the child may have nothing else in flight to learn that its up
  // link failed.

  // The select is cut to the groups that exist, which a proof build narrows
  wire uplink = link_current[ev_group[SELECT_W-1:0]];
  wire [PORT_W-1:0] uplink_port = uplink ? ev_parent2_port : ev_parent_port;
  wire [PORT_W-1:0] other_parent = (ev_port == ev_parent_port) ? ev_parent2_port : ev_parent_port;

  wire result_taken = (ev_outcome == `KAY_RSN_ACCEPTED) && (ev_opcode == `KAY_OP_RESULT);
  wire result_moved = is_desc && ev_parent2_en && result_taken && (ev_port != uplink_port);
  wire reack_both = is_desc && ev_parent2_en && (ev_outcome == `KAY_RSN_REACK);

  reg ack_mirror_reg;
  reg ack_moved_reg;
  reg [PORT_W-1:0] ack_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_mirror_reg <= 1'b0;
      ack_moved_reg  <= 1'b0;
    end else begin
      ack_mirror_reg <= result_moved || reack_both;
      ack_moved_reg  <= result_moved;
    end
  end

  always @(posedge clk) begin
    ack_port_reg <= reack_both ? other_parent : uplink_port;
  end

  assign dec_ack_mirror = ack_mirror_reg;
  assign dec_ack_moved  = ack_moved_reg;
  assign dec_ack_port   = ack_port_reg;

endmodule

`default_nettype wire
