// ============================================================================
// kay_defs.vh
// Shared codes, field positions and fixed widths
// ============================================================================
`ifndef KAY_DEFS_VH
`define KAY_DEFS_VH

// ----------------------------------------------------------------------------
// Fixed geometry
// ----------------------------------------------------------------------------
`define KAY_GROUPS          256
`define KAY_GROUP_W         8
`define KAY_CHUNK_W         16
`define KAY_RANK_W          6
`define KAY_PORT_W          3
`define KAY_SLOT_W          6
`define KAY_ALLOC_W         4
`define KAY_COUNT_W         12
`define KAY_ROW_W           4
`define KAY_ROWS_MAX        16
`define KAY_MEMBERS_W       7
`define KAY_GEN_W           8
`define KAY_SCALE_W         7
`define KAY_QUOTA_W         7
`define KAY_TIMEOUT_W       24
`define KAY_WINDOW          64
`define KAY_REASON_W        4
`define KAY_ECC_W           39
`define KAY_EPOCH_W         8
`define KAY_RETRY_W         4
`define KAY_DELAY_W         16
`define KAY_LINK_GEN_W      2
`define KAY_ALT_W           4

// ----------------------------------------------------------------------------
// Packet buffer
// ----------------------------------------------------------------------------
`define KAY_PB_BLOCKS       8
`define KAY_PB_BLOCK_W      3
`define KAY_PB_BLOCK_BEATS  16
`define KAY_PB_BEAT_W       4
`define KAY_PB_PKT_BLOCKS   4
`define KAY_PB_WAYS         4

// ----------------------------------------------------------------------------
// Header beat fields
// ----------------------------------------------------------------------------
`define KAY_HDR_OPCODE      3:0
`define KAY_HDR_FORMAT      7:4
`define KAY_HDR_GROUP       15:8
`define KAY_HDR_CHUNK       31:16
`define KAY_HDR_RANK        39:32
`define KAY_HDR_COUNT       55:40
`define KAY_HDR_FLAGS       63:56
`define KAY_HDR_FLAGS_LSB   56
`define KAY_HDR_EPOCH       71:64
`define KAY_HDR_REDUCE      74:72
`define KAY_HDR_OUT_FMT     77:75
`define KAY_HDR_COLL        79:78
`define KAY_HDR_HELD        80
`define KAY_HDR_LINK_GEN    82:81
`define KAY_HDR_BITS        128
`define KAY_HDR_BYTES       16

// MX scale byte k of a packet follows the header at bit 128 + 8k of its beat
`define KAY_HDR_SCALES_LSB  128

`define KAY_FLAG_SATURATED  0
`define KAY_FLAG_ECC_ERROR  1
`define KAY_FLAG_ALL_CHUNKS 2
`define KAY_FLAG_ABORTED    3
`define KAY_FLAG_TREE_ERROR 4
`define KAY_FLAG_RANGE      5

// ----------------------------------------------------------------------------
// Opcodes
// ----------------------------------------------------------------------------
`define KAY_OP_CONTRIB      4'd0
`define KAY_OP_RESULT       4'd1
`define KAY_OP_NACK_BUSY    4'd2
`define KAY_OP_NACK_ABORT   4'd3
`define KAY_OP_NACK_DRAIN   4'd4
`define KAY_OP_ACK          4'd5
`define KAY_OP_STATUS       4'd6

// ----------------------------------------------------------------------------
// Element formats
// ----------------------------------------------------------------------------
`define KAY_FMT_W           3
`define KAY_FMT_E4M3        3'd0
`define KAY_FMT_E5M2        3'd1
`define KAY_FMT_FP32        3'd2
`define KAY_FMT_BF16        3'd3
`define KAY_FMT_FP16        3'd4
`define KAY_FMT_MX_E4M3     3'd5
`define KAY_FMT_MX_E5M2     3'd6

// Elements that share one E8M0 scale byte in the MX formats
`define KAY_MX_BLOCK        32

`define KAY_SAT_CLAMP       1'b0
`define KAY_SAT_NONE        1'b1

// ----------------------------------------------------------------------------
// Reduction operators
// ----------------------------------------------------------------------------
// Bit 2 is the exact flag of an E5M2 sum group, carried with the operator
`define KAY_REDUCE_W        3
`define KAY_REDUCE_SUM      3'd0
`define KAY_REDUCE_MIN      3'd1
`define KAY_REDUCE_MAX      3'd2
`define KAY_REDUCE_EXACT    3'd4
`define KAY_REDUCE_EXACT_BIT 2

// ----------------------------------------------------------------------------
// Collectives
// ----------------------------------------------------------------------------
`define KAY_COLL_W          2
`define KAY_COLL_ALLREDUCE  2'd0
`define KAY_COLL_SCATTER    2'd1
`define KAY_COLL_GATHER     2'd2

// ----------------------------------------------------------------------------
// Exact accumulation
// ----------------------------------------------------------------------------
`define KAY_EXACT_W         64
`define KAY_EXACT_COUNT_W   62
`define KAY_EXACT_GRID_BIAS 16
`define KAY_XST_W           2
`define KAY_XST_FINITE      2'd0
`define KAY_XST_POS_INF     2'd1
`define KAY_XST_NEG_INF     2'd2
`define KAY_XST_NAN         2'd3

// ----------------------------------------------------------------------------
// Group roles and status
// ----------------------------------------------------------------------------
`define KAY_ROLE_ROOT       2'd0
`define KAY_ROLE_INTER      2'd1
`define KAY_ROLE_LEAF       2'd2

`define KAY_GSTAT_FREE      2'd0
`define KAY_GSTAT_ACTIVE    2'd1
`define KAY_GSTAT_DRAINING  2'd2

// ----------------------------------------------------------------------------
// Outcomes and per-port counter indices
// ----------------------------------------------------------------------------
`define KAY_RSN_ACCEPTED    4'd0
`define KAY_RSN_ERRORED     4'd1
`define KAY_RSN_LENGTH      4'd2
`define KAY_RSN_KEEP        4'd3
`define KAY_RSN_PROTOCOL    4'd4
`define KAY_RSN_UNKNOWN     4'd5
`define KAY_RSN_RANK        4'd6
`define KAY_RSN_FORMAT      4'd7
`define KAY_RSN_DUPLICATE   4'd8
`define KAY_RSN_LATE        4'd9
`define KAY_RSN_BUSY        4'd10
`define KAY_RSN_DRAINING    4'd11
`define KAY_RSN_REPLAY      4'd12
`define KAY_RSN_REACK       4'd13
`define KAY_RSN_PARENT_NACK 4'd14
`define KAY_CNT_ABORT_SENT  4'd12
`define KAY_CNT_RESULT_SENT 4'd13
`define KAY_CNT_NACK_SENT   4'd14
`define KAY_CNT_ECC_FLAGGED 4'd15
`define KAY_PORT_COUNTERS   16

// Second set of per-port counters
`define KAY_CNT2_PARTIAL_SENT 4'd0
`define KAY_CNT2_ACK_SENT     4'd1
`define KAY_CNT2_STATUS_SENT  4'd2
`define KAY_CNT2_REPLAY_SENT  4'd3
`define KAY_CNT2_PARENT_NACK  4'd4
`define KAY_CNT2_UPLINK_LEFT  4'd5
`define KAY_PORT_COUNTERS2    6

// Per-group counters
`define KAY_GCNT_ACCEPTED   3'd0
`define KAY_GCNT_FAULT      3'd1
`define KAY_GCNT_REDUNDANT  3'd2
`define KAY_GCNT_NACKED     3'd3
`define KAY_GCNT_COMPLETED  3'd4
`define KAY_GCNT_ABORTED    3'd5
`define KAY_GCNT_SATURATED  3'd6
`define KAY_GCNT_TREE_ERROR 3'd7
`define KAY_GROUP_COUNTERS  8

// Decisions answered on the port's own egress (NACK or acknowledgement).
// A fault decision is an all-gather contribution dropped after a clean
// header, which is answered with an abort NACK.
`define KAY_DEC_REPLIES(outcome, opcode, fault) \
  ((fault) || ((outcome) == `KAY_RSN_BUSY) || ((outcome) == `KAY_RSN_DRAINING) || \
   ((outcome) == `KAY_RSN_REACK) || \
   (((outcome) == `KAY_RSN_ACCEPTED) && ((opcode) == `KAY_OP_RESULT)))

// ----------------------------------------------------------------------------
// Accumulator ops and pipeline
// ----------------------------------------------------------------------------
`define KAY_OPK_ADD         1'b0
`define KAY_OPK_RESULT      1'b1

`define KAY_ADD_LAT         3
`define KAY_CONV_LAT        3
`define KAY_UPCAST_LAT      1
`define KAY_DOWNCAST_LAT    2
`define KAY_SATCHK_LAT      1
`define KAY_BLOCK_CYCLES    3
`define KAY_LOOKUP_LAT      2

// ----------------------------------------------------------------------------
// Work items
// ----------------------------------------------------------------------------
`define KAY_WORK_W          3
`define KAY_WORK_RESULT     3'd0
`define KAY_WORK_ABORT      3'd1
`define KAY_WORK_GROUP_BUSY 3'd2
`define KAY_WORK_PARTIAL    3'd3
`define KAY_WORK_REPLAY     3'd4
`define KAY_WORK_STATUS     3'd5

// Slot phases reported by completion to the tracker
`define KAY_PHASE_WAITING   2'd1
`define KAY_PHASE_RETAINED  2'd2

// ----------------------------------------------------------------------------
// Control requests to the tracker
// ----------------------------------------------------------------------------
`define KAY_CTL_LOAD        1'b0
`define KAY_CTL_TEARDOWN    1'b1

// ----------------------------------------------------------------------------
// Register map (byte addresses)
// ----------------------------------------------------------------------------
`define KAY_ADDR_W          16
`define KAY_REG_ID          16'h0000
`define KAY_REG_BUILD       16'h0004
`define KAY_REG_STATUS      16'h0008
`define KAY_REG_VERSION     16'h000C
`define KAY_REG_INT_STATUS  16'h0010
`define KAY_REG_INT_ENABLE  16'h0014
`define KAY_REG_CMD         16'h0018
`define KAY_REG_CMD_STATUS  16'h001C
`define KAY_REG_GROUP_SEL   16'h0020
`define KAY_REG_GROUP_STATE 16'h0024
`define KAY_REG_COUNTER_CLR 16'h0028
`define KAY_REG_ECC_CORR    16'h0030
`define KAY_REG_ECC_UNCORR  16'h0034
`define KAY_REG_ERR_INFO    16'h0040
`define KAY_REG_ERR_CHUNK   16'h0044
`define KAY_REG_ERR_CLR     16'h0048
`define KAY_REG_GROUP_REC   16'h0050
`define KAY_REG_GROUP_DONE  16'h0054
`define KAY_REG_GROUP_ABRT  16'h0058
`define KAY_REG_GROUP_LINK  16'h005C
`define KAY_REG_GROUP_TOGGLES 16'h0060
`define KAY_REG_MEMBER_LO   16'h0100
`define KAY_REG_MEMBER_HI   16'h0104
`define KAY_REG_CHILD_LO    16'h0108
`define KAY_REG_CHILD_HI    16'h010C
`define KAY_REG_CFG0        16'h0110
`define KAY_REG_CFG1        16'h0114
`define KAY_REG_TIMEOUT     16'h0118
`define KAY_REG_PTIMEOUT    16'h011C
`define KAY_REG_BASE_CHUNK  16'h0120
`define KAY_REG_RETRY       16'h0124
`define KAY_REG_CFG2        16'h0128
`define KAY_REG_ALT_PORTS   16'h012C
`define KAY_REG_PORT_MASK   16'h0140
`define KAY_REG_PORT_CNT    16'h1000
`define KAY_REG_PORT_CNT2   16'h1200
`define KAY_REG_GROUP_CNT   16'h2000

`define KAY_ID_VALUE        32'h4B41_5931
`define KAY_VERSION_VALUE   32'h0000_0104

`define KAY_CMD_LOAD        4'd1
`define KAY_CMD_READ        4'd2
`define KAY_CMD_TEARDOWN    4'd3
`define KAY_CMD_LINK        4'd4

`define KAY_INT_GROUP_FREED 0
`define KAY_INT_CMD_REFUSED 1
`define KAY_INT_ECC_CORR    2
`define KAY_INT_ECC_UNCORR  3
`define KAY_INT_FIRST_ERROR 4
`define KAY_INT_TREE_ERROR  5
`define KAY_INT_LINK_TOGGLE 6

// ----------------------------------------------------------------------------
// Second tree context fields
// ----------------------------------------------------------------------------
// CFG1 holds the second parent port and its enable, ALT_PORTS the second
// port of each port p in bits 4p+2:4p with its enable in bit 4p+3.
`define KAY_CFG1_PARENT2     6:4
`define KAY_CFG1_PARENT2_EN  7
`define KAY_ALT_PORT(p)      (4 * (p))+:3
`define KAY_ALT_EN(p)        (4 * (p) + 3)
`define KAY_CMD_LINK_VALUE   8

`endif
