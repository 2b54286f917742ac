// ============================================================================
// kay_bank_sched.v
// Port lanes and the rotation onto the accumulator banks
// ============================================================================

`default_nettype none
`include "kay_defs.vh"

module kay_bank_sched #(
    parameter PORTS  = 8,
    parameter LANES  = 128,
    parameter SLOTS  = 64,
    parameter RPB    = (`KAY_ROWS_MAX + PORTS - 1) / PORTS,
    parameter ADDR_W = $clog2(SLOTS * RPB)
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [      `KAY_PORT_W-1:0] phase,
    input wire [PORTS*`KAY_PORT_W-1:0] lane_phase,

    // Records from the ingress ports
    input wire [                                   PORTS-1:0] rec_valid,
    input wire [PORTS*`KAY_PB_PKT_BLOCKS*`KAY_PB_BLOCK_W-1:0] rec_blocks,
    input wire [                      PORTS*`KAY_COUNT_W-1:0] rec_count,
    input wire [                        PORTS*`KAY_FMT_W-1:0] rec_fmt,
    input wire [                      PORTS*`KAY_SCALE_W-1:0] rec_in_scale,
    input wire [                    PORTS*`KAY_MEMBERS_W-1:0] rec_member_count,
    input wire [                        PORTS*`KAY_FMT_W-1:0] rec_out_fmt,
    input wire [                      PORTS*`KAY_SCALE_W-1:0] rec_out_scale,
    input wire [                     PORTS*`KAY_REDUCE_W-1:0] rec_reduce,
    input wire [                                   PORTS-1:0] rec_kind,
    input wire [                                   PORTS-1:0] rec_range,

    // Tracker decisions
    input wire                     dec_valid,
    input wire [              3:0] dec_opcode,
    input wire [  `KAY_PORT_W-1:0] dec_port,
    input wire [`KAY_REASON_W-1:0] dec_outcome,
    input wire [  `KAY_SLOT_W-1:0] dec_slot,
    input wire [ `KAY_ALLOC_W-1:0] dec_alloc,
    input wire                     dec_fault,

    // Packet buffers
    output wire [                PORTS-1:0] pb_rd_en,
    output wire [PORTS*`KAY_PB_BLOCK_W-1:0] pb_rd_block,
    output wire [ PORTS*`KAY_PB_BEAT_W-1:0] pb_rd_beat,
    input  wire [      PORTS*4*LANES*8-1:0] pb_rd_data,
    input  wire [      PORTS*4*LANES/4-1:0] pb_rd_side,
    output wire [ PORTS*`KAY_PB_BLOCKS-1:0] pb_free_mask,

    // Ops at the bank inputs
    output wire [               PORTS-1:0] op_valid,
    output wire [               PORTS-1:0] op_kind,
    output wire [   PORTS*`KAY_SLOT_W-1:0] op_slot,
    output wire [  PORTS*`KAY_ALLOC_W-1:0] op_alloc,
    output wire [    PORTS*`KAY_ROW_W-1:0] op_row,
    output wire [        PORTS*ADDR_W-1:0] op_addr,
    output wire [PORTS*`KAY_MEMBERS_W-1:0] op_member_count,
    output wire [    PORTS*`KAY_FMT_W-1:0] op_out_fmt,
    output wire [  PORTS*`KAY_SCALE_W-1:0] op_out_scale,
    output wire [  PORTS*`KAY_SCALE_W-1:0] op_in_scale,
    output wire [ PORTS*`KAY_REDUCE_W-1:0] op_reduce,
    output wire [               PORTS-1:0] op_range,
    output wire [      PORTS*LANES*32-1:0] op_data,

    // Retired packets
    output wire [            PORTS-1:0] retire_valid,
    output wire [PORTS*`KAY_SLOT_W-1:0] retire_slot
);

  localparam DATA_W = LANES * 8;
  localparam SIDE_W = LANES / 4;
  localparam ROW_W = LANES * 32;
  localparam HISTORY = `KAY_BLOCK_CYCLES - 1;
  localparam INDEX_W = (RPB > 1) ? $clog2(RPB) : 1;
  localparam BLOCKS_W = `KAY_PB_PKT_BLOCKS * `KAY_PB_BLOCK_W;
  localparam OP_W = 1 + `KAY_SLOT_W + `KAY_ALLOC_W + `KAY_ROW_W + ADDR_W + `KAY_MEMBERS_W +
      `KAY_FMT_W + `KAY_SCALE_W + `KAY_SCALE_W + `KAY_REDUCE_W + 1 + ROW_W;

  localparam [31:0] PORTS_VALUE = PORTS;
  localparam [31:0] ROTATE_LEAD_VALUE = 2 % PORTS;
  localparam [31:0] FIRST_ROTATION_VALUE = 1 % PORTS;
  localparam [`KAY_PORT_W:0] PORT_COUNT = PORTS_VALUE[`KAY_PORT_W:0];
  localparam [`KAY_PORT_W:0] ROTATE_LEAD = ROTATE_LEAD_VALUE[`KAY_PORT_W:0];
  localparam [`KAY_PORT_W-1:0] FIRST_ROTATION = FIRST_ROTATION_VALUE[`KAY_PORT_W-1:0];

  // ==========================================================================
  // Rotation phase
  // ==========================================================================

  // The rotator registers the op one cycle before the bank input, so it
  // routes with the phase of the next cycle. Keep that in a local register.
  reg [`KAY_PORT_W-1:0] rotation_reg;
  wire [`KAY_PORT_W:0] rotation_sum = {1'b0, phase} + ROTATE_LEAD;
  wire [`KAY_PORT_W-1:0] rotation_next = (rotation_sum >= PORT_COUNT)
                                       ? rotation_sum[`KAY_PORT_W-1:0] - PORT_COUNT[`KAY_PORT_W-1:0]
                                       : rotation_sum[`KAY_PORT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      rotation_reg <= FIRST_ROTATION;
    end else begin
      rotation_reg <= rotation_next;
    end
  end

  // ==========================================================================
  // Record stage
  // ==========================================================================

  // Records are registered at the unit input, which cuts the path from one
  // ingress through the tracker's port arbiter and a second ingress into the
  // lane FIFOs. Decisions follow a taken descriptor by four or more cycles,
  // so a record still reaches its lane before its decision.
  localparam REC_W = PORTS * (1 + 1 + BLOCKS_W + `KAY_COUNT_W + `KAY_FMT_W + `KAY_SCALE_W +
                              `KAY_MEMBERS_W + `KAY_FMT_W + `KAY_SCALE_W + `KAY_REDUCE_W);

  reg [PORTS-1:0] rec_valid_reg;
  reg [REC_W-1:0] rec_data_reg;

  wire [PORTS*BLOCKS_W-1:0] rec_blocks_stage;
  wire [PORTS*`KAY_COUNT_W-1:0] rec_count_stage;
  wire [PORTS*`KAY_FMT_W-1:0] rec_fmt_stage;
  wire [PORTS*`KAY_SCALE_W-1:0] rec_in_scale_stage;
  wire [PORTS*`KAY_MEMBERS_W-1:0] rec_member_count_stage;
  wire [PORTS*`KAY_FMT_W-1:0] rec_out_fmt_stage;
  wire [PORTS*`KAY_SCALE_W-1:0] rec_out_scale_stage;
  wire [PORTS*`KAY_REDUCE_W-1:0] rec_reduce_stage;
  wire [PORTS-1:0] rec_kind_stage;
  wire [PORTS-1:0] rec_range_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= {PORTS{1'b0}};
    end else begin
      rec_valid_reg <= rec_valid;
    end
  end

  always @(posedge clk) begin
    rec_data_reg <= {
      rec_range,
      rec_kind,
      rec_reduce,
      rec_out_scale,
      rec_out_fmt,
      rec_member_count,
      rec_in_scale,
      rec_fmt,
      rec_count,
      rec_blocks
    };
  end

  assign {rec_range_stage, rec_kind_stage, rec_reduce_stage, rec_out_scale_stage, rec_out_fmt_stage,
          rec_member_count_stage, rec_in_scale_stage, rec_fmt_stage, rec_count_stage,
          rec_blocks_stage} = rec_data_reg;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  wire [            PORTS*HISTORY-1:0] ring_valid;
  wire [PORTS*HISTORY*`KAY_SLOT_W-1:0] ring_slot;
  wire [    PORTS*HISTORY*INDEX_W-1:0] ring_index;
  wire [                    PORTS-1:0] lane_op_valid;
  wire [               PORTS*OP_W-1:0] lane_op;
  wire [                    PORTS-1:0] bank_op_valid;
  wire [               PORTS*OP_W-1:0] bank_op;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_lane
      localparam NEXT = (port + 1) % PORTS;

      wire                      lane_kind;
      wire [   `KAY_SLOT_W-1:0] lane_slot;
      wire [  `KAY_ALLOC_W-1:0] lane_alloc;
      wire [    `KAY_ROW_W-1:0] lane_row;
      wire [        ADDR_W-1:0] lane_addr;
      wire [`KAY_MEMBERS_W-1:0] lane_member_count;
      wire [    `KAY_FMT_W-1:0] lane_out_fmt;
      wire [  `KAY_SCALE_W-1:0] lane_out_scale;
      wire [  `KAY_SCALE_W-1:0] lane_in_scale;
      wire [ `KAY_REDUCE_W-1:0] lane_reduce;
      wire                      lane_range;
      wire [         ROW_W-1:0] lane_data;

      kay_lane #(
          .PORTS     (PORTS),
          .LANES     (LANES),
          .SLOTS     (SLOTS),
          .PORT_INDEX(port),
          .RPB       (RPB),
          .INDEX_W   (INDEX_W),
          .ADDR_W    (ADDR_W)
      ) u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .phase           (lane_phase[port*`KAY_PORT_W+:`KAY_PORT_W]),
          .rec_valid       (rec_valid_reg[port]),
          .rec_blocks      (rec_blocks_stage[port*BLOCKS_W+:BLOCKS_W]),
          .rec_count       (rec_count_stage[port*`KAY_COUNT_W+:`KAY_COUNT_W]),
          .rec_fmt         (rec_fmt_stage[port*`KAY_FMT_W+:`KAY_FMT_W]),
          .rec_in_scale    (rec_in_scale_stage[port*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .rec_member_count(rec_member_count_stage[port*`KAY_MEMBERS_W+:`KAY_MEMBERS_W]),
          .rec_out_fmt     (rec_out_fmt_stage[port*`KAY_FMT_W+:`KAY_FMT_W]),
          .rec_out_scale   (rec_out_scale_stage[port*`KAY_SCALE_W+:`KAY_SCALE_W]),
          .rec_reduce      (rec_reduce_stage[port*`KAY_REDUCE_W+:`KAY_REDUCE_W]),
          .rec_kind        (rec_kind_stage[port]),
          .rec_range       (rec_range_stage[port]),
          .dec_valid       (dec_valid && (dec_port == port)),
          .dec_opcode      (dec_opcode),
          .dec_outcome     (dec_outcome),
          .dec_slot        (dec_slot),
          .dec_alloc       (dec_alloc),
          .dec_fault       (dec_fault),
          .near_valid      (ring_valid[NEXT*HISTORY+:HISTORY]),
          .near_slot       (ring_slot[NEXT*HISTORY*`KAY_SLOT_W+:HISTORY*`KAY_SLOT_W]),
          .near_index      (ring_index[NEXT*HISTORY*INDEX_W+:HISTORY*INDEX_W]),
          .ring_valid      (ring_valid[port*HISTORY+:HISTORY]),
          .ring_slot       (ring_slot[port*HISTORY*`KAY_SLOT_W+:HISTORY*`KAY_SLOT_W]),
          .ring_index      (ring_index[port*HISTORY*INDEX_W+:HISTORY*INDEX_W]),
          .pb_rd_en        (pb_rd_en[port]),
          .pb_rd_block     (pb_rd_block[port*`KAY_PB_BLOCK_W+:`KAY_PB_BLOCK_W]),
          .pb_rd_beat      (pb_rd_beat[port*`KAY_PB_BEAT_W+:`KAY_PB_BEAT_W]),
          .pb_rd_data      (pb_rd_data[port*4*DATA_W+:4*DATA_W]),
          .pb_rd_side      (pb_rd_side[port*4*SIDE_W+:4*SIDE_W]),
          .pb_free_mask    (pb_free_mask[port*`KAY_PB_BLOCKS+:`KAY_PB_BLOCKS]),
          .op_valid        (lane_op_valid[port]),
          .op_kind         (lane_kind),
          .op_slot         (lane_slot),
          .op_alloc        (lane_alloc),
          .op_row          (lane_row),
          .op_addr         (lane_addr),
          .op_member_count (lane_member_count),
          .op_out_fmt      (lane_out_fmt),
          .op_out_scale    (lane_out_scale),
          .op_in_scale     (lane_in_scale),
          .op_reduce       (lane_reduce),
          .op_range        (lane_range),
          .op_data         (lane_data),
          .retire_valid    (retire_valid[port]),
          .retire_slot     (retire_slot[port*`KAY_SLOT_W+:`KAY_SLOT_W])
      );

      assign lane_op[port*OP_W+:OP_W] = {
        lane_kind,
        lane_slot,
        lane_alloc,
        lane_row,
        lane_addr,
        lane_member_count,
        lane_out_fmt,
        lane_out_scale,
        lane_in_scale,
        lane_reduce,
        lane_range,
        lane_data
      };
    end
  endgenerate

  // ==========================================================================
  // Rotation onto the banks
  // ==========================================================================

  kay_rotator #(
      .PORTS(PORTS),
      .WIDTH(OP_W)
  ) u_rotator (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (rotation_reg),
      .in_valid (lane_op_valid),
      .in_data  (lane_op),
      .out_valid(bank_op_valid),
      .out_data (bank_op)
  );

  assign op_valid = bank_op_valid;

  genvar bank;
  generate
    for (bank = 0; bank < PORTS; bank = bank + 1) begin : g_bank
      assign {op_kind[bank],
              op_slot[bank*`KAY_SLOT_W+:`KAY_SLOT_W],
              op_alloc[bank*`KAY_ALLOC_W+:`KAY_ALLOC_W],
              op_row[bank*`KAY_ROW_W+:`KAY_ROW_W],
              op_addr[bank*ADDR_W+:ADDR_W],
              op_member_count[bank*`KAY_MEMBERS_W+:`KAY_MEMBERS_W],
              op_out_fmt[bank*`KAY_FMT_W+:`KAY_FMT_W],
              op_out_scale[bank*`KAY_SCALE_W+:`KAY_SCALE_W],
              op_in_scale[bank*`KAY_SCALE_W+:`KAY_SCALE_W],
              op_reduce[bank*`KAY_REDUCE_W+:`KAY_REDUCE_W],
              op_range[bank],
              op_data[bank*ROW_W+:ROW_W]} = bank_op[bank*OP_W+:OP_W];
    end
  endgenerate

endmodule

`default_nettype wire
