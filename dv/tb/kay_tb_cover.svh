// ============================================================================
// kay_tb_cover.svh
// Cover points of the test plan
// ============================================================================

typedef enum int {
  COVER_SAME_CYCLE,
  COVER_RACE_COMPLETED,
  COVER_RACE_ABORTED,
  COVER_COPY_LATE,
  COVER_COPY_DUPLICATE,
  COVER_HELD_ALL_CHUNKS,
  COVER_HELD_PROGRESS,
  COVER_LOST_TLAST,
  COVER_TEARDOWN_INFLIGHT,
  COVER_GROUP_FREED,
  COVER_ABORT_RESEND,
  COVER_BUSY_WINDOW,
  COVER_BUSY_QUOTA
} kay_cover_e;

typedef enum int {
  COVER_RESET_IN_TRAFFIC,
  COVER_RESET_SLAVE_STREAM,
  COVER_RESET_MASTER_STREAM,
  COVER_RESET_AXI_LITE
} kay_cover_reset_e;

// ----------------------------------------------------------------------------
// Scenarios seen by the tests
// ----------------------------------------------------------------------------

covergroup kay_cover_events with function sample (kay_cover_e point);
  event_point: coverpoint point {
    bins same_cycle = {COVER_SAME_CYCLE};
    bins race_completed = {COVER_RACE_COMPLETED};
    bins race_aborted = {COVER_RACE_ABORTED};
    bins copy_late = {COVER_COPY_LATE};
    bins copy_duplicate = {COVER_COPY_DUPLICATE};
    bins held_all_chunks = {COVER_HELD_ALL_CHUNKS};
    bins held_progress = {COVER_HELD_PROGRESS};
    bins lost_tlast = {COVER_LOST_TLAST};
    bins teardown_inflight = {COVER_TEARDOWN_INFLIGHT};
    bins group_freed = {COVER_GROUP_FREED};
    bins abort_resend = {COVER_ABORT_RESEND};
    bins busy_window = {COVER_BUSY_WINDOW};
    bins busy_quota = {COVER_BUSY_QUOTA};
  }
endgroup

// ----------------------------------------------------------------------------
// Results and NACKs
// ----------------------------------------------------------------------------

covergroup kay_cover_results with function sample (int in_fmt, int out_fmt, int policy, int saturated);
  in_format: coverpoint in_fmt {bins e4m3 = {0}; bins e5m2 = {1};}
  out_format: coverpoint out_fmt {bins e4m3 = {0}; bins e5m2 = {1}; bins fp32 = {2}; bins bf16 = {3}; bins fp16 = {4};}
  sat_policy: coverpoint policy {bins clamp = {0}; bins overflow = {1};}
  flag: coverpoint saturated {bins clear = {0}; bins set = {1};}
  formats: cross in_format, out_format;
  formats_policy: cross in_format, out_format, sat_policy;
  saturation: cross out_format, sat_policy, flag;
endgroup

// Results of the 16-bit and MX input formats
covergroup kay_cover_formats with function sample (int in_fmt, int out_fmt, int policy);
  wide_input: coverpoint in_fmt {bins bf16 = {3}; bins fp16 = {4}; bins mx_e4m3 = {5}; bins mx_e5m2 = {6};}
  any_output: coverpoint out_fmt {bins e4m3 = {0}; bins e5m2 = {1}; bins fp32 = {2}; bins bf16 = {3}; bins fp16 = {4};}
  sat_policy: coverpoint policy {bins clamp = {0}; bins overflow = {1};}
  formats_policy: cross wide_input, any_output, sat_policy;
endgroup

// Results with the range flag, by the input formats that can set it and operator
covergroup kay_cover_range with function sample (int in_fmt, int reduce);
  range_input: coverpoint in_fmt {bins bf16 = {3}; bins mx_e4m3 = {5}; bins mx_e5m2 = {6};}
  range_operator: coverpoint reduce {bins sum = {0}; bins minimum = {1}; bins maximum = {2};}
  input_operator: cross range_input, range_operator;
endgroup

typedef enum int {
  COVER_NACK_BUSY,
  COVER_NACK_ALL_CHUNKS,
  COVER_NACK_ABORT,
  COVER_NACK_DRAINING
} kay_cover_nack_e;

covergroup kay_cover_nacks with function sample (kay_cover_nack_e kind);
  nack_kind: coverpoint kind {
    bins busy = {COVER_NACK_BUSY};
    bins all_chunks = {COVER_NACK_ALL_CHUNKS};
    bins abort = {COVER_NACK_ABORT};
    bins draining = {COVER_NACK_DRAINING};
  }
endgroup

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------

// Counters seen above zero at the end of a test. ecc_flagged needs an
// injected memory error.
covergroup kay_cover_counters with function sample (int index);
  counter: coverpoint index {bins counters[] = {[0:15]};}
endgroup

// Drop and refusal counters above zero on each port, sampled at every read
covergroup kay_cover_drops with function sample (int port, int reason);
  drop_port: coverpoint port {bins port[] = {[0:7]};}
  drop_reason: coverpoint reason {
    bins errored = {`KAY_RSN_ERRORED};
    bins length = {`KAY_RSN_LENGTH};
    bins keep = {`KAY_RSN_KEEP};
    bins protocol = {`KAY_RSN_PROTOCOL};
    bins unknown = {`KAY_RSN_UNKNOWN};
    bins rank = {`KAY_RSN_RANK};
    bins format = {`KAY_RSN_FORMAT};
    bins duplicate = {`KAY_RSN_DUPLICATE};
    bins late = {`KAY_RSN_LATE};
    bins busy = {`KAY_RSN_BUSY};
    bins draining = {`KAY_RSN_DRAINING};
  }
  port_reason: cross drop_port, drop_reason;
endgroup

// ----------------------------------------------------------------------------
// Operators
// ----------------------------------------------------------------------------

// Marks of a payload entry from the generator
localparam int MARK_PLUS_MINUS = 1;
localparam int MARK_MINUS_PLUS = 2;
localparam int MARK_NAN = 4;

typedef enum int {
  COVER_ZEROS_PLUS_MINUS,
  COVER_ZEROS_MINUS_PLUS
} kay_cover_zeros_e;

// Completed chunks by operator and input format
covergroup kay_cover_operators with function sample (int reduce, int in_fmt);
  operator: coverpoint reduce {bins sum = {0}; bins minimum = {1}; bins maximum = {2};}
  in_format: coverpoint in_fmt {bins e4m3 = {0}; bins e5m2 = {1};}
  operator_format: cross operator, in_format;
endgroup

// A held +0 meeting an arriving -0 and the reverse, in chunks whose arrival
// order the test sets
covergroup kay_cover_zeros with function sample (int reduce, kay_cover_zeros_e order);
  zero_operator: coverpoint reduce {bins minimum = {1}; bins maximum = {2};}
  zero_order: coverpoint order {
    bins plus_then_minus = {COVER_ZEROS_PLUS_MINUS};
    bins minus_then_plus = {COVER_ZEROS_MINUS_PLUS};
  }
  signed_zeros: cross zero_operator, zero_order;
endgroup

// A completed chunk with a NaN operand
covergroup kay_cover_nan with function sample (int reduce);
  nan_operator: coverpoint reduce {bins sum = {0}; bins minimum = {1}; bins maximum = {2};}
endgroup

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------

covergroup kay_cover_reset with function sample (kay_cover_reset_e point);
  reset_point: coverpoint point {
    bins in_traffic = {COVER_RESET_IN_TRAFFIC};
    bins slave_stream = {COVER_RESET_SLAVE_STREAM};
    bins master_stream = {COVER_RESET_MASTER_STREAM};
    bins axi_lite = {COVER_RESET_AXI_LITE};
  }
endgroup

// ----------------------------------------------------------------------------
// Reduce-scatter and all-gather
// ----------------------------------------------------------------------------

typedef enum int {
  COVER_COLL_RESULT,
  COVER_COLL_ABORT,
  COVER_COLL_BUSY,
  COVER_COLL_LATE,
  COVER_COLL_RANK_DROP,
  COVER_COLL_FAULT_ANSWER,
  COVER_COLL_NO_CREDIT
} kay_cover_coll_e;

// One point per collective and outcome that the collective can have. An
// all-gather chunk is never aborted, and only its faults are answered.
function automatic int collective_point(int coll, kay_cover_coll_e outcome);
  return 8 * coll + int'(outcome);
endfunction

covergroup kay_cover_collectives with function sample (int point);
  outcome: coverpoint point {
    bins scatter_result = {8 + COVER_COLL_RESULT};
    bins scatter_abort = {8 + COVER_COLL_ABORT};
    bins scatter_busy = {8 + COVER_COLL_BUSY};
    bins scatter_late = {8 + COVER_COLL_LATE};
    bins scatter_rank_drop = {8 + COVER_COLL_RANK_DROP};
    bins gather_result = {16 + COVER_COLL_RESULT};
    bins gather_busy = {16 + COVER_COLL_BUSY};
    bins gather_late = {16 + COVER_COLL_LATE};
    bins gather_rank_drop = {16 + COVER_COLL_RANK_DROP};
    bins gather_fault_answer = {16 + COVER_COLL_FAULT_ANSWER};
    bins gather_no_credit = {16 + COVER_COLL_NO_CREDIT};
  }
endgroup

// Completed chunks by collective and group size
covergroup kay_cover_owner with function sample (int coll, int members);
  owner_collective: coverpoint coll {bins scatter = {1}; bins gather = {2};}
  owner_members: coverpoint members {bins one = {1}; bins two = {2}; bins three = {3}; bins sixty_four = {64};}
  collective_members: cross owner_collective, owner_members;
endgroup

// Chunk 0 completed after chunk 65,535 of the same group
covergroup kay_cover_wrap with function sample (int coll, int members);
  wrap_collective: coverpoint coll {bins scatter = {1}; bins gather = {2};}
  wrap_members: coverpoint members {bins three = {3}; bins eight = {8};}
  collective_members: cross wrap_collective, wrap_members;
endgroup

// A reduce-scatter result on each port
covergroup kay_cover_scatter_ports with function sample (int port);
  scatter_port: coverpoint port {bins port[] = {[0:7]};}
endgroup

typedef enum int {
  COVER_REFUSE_COLL_3,
  COVER_REFUSE_TREE_ROLE,
  COVER_REFUSE_TREE_CHILDREN,
  COVER_REFUSE_RANKS,
  COVER_REFUSE_GATHER_OPERATOR,
  COVER_REFUSE_GATHER_EXACT
} kay_cover_refusal_e;

covergroup kay_cover_refusals with function sample (kay_cover_refusal_e refusal);
  refusal_point: coverpoint refusal {
    bins coll_3 = {COVER_REFUSE_COLL_3};
    bins tree_role = {COVER_REFUSE_TREE_ROLE};
    bins tree_children = {COVER_REFUSE_TREE_CHILDREN};
    bins ranks = {COVER_REFUSE_RANKS};
    bins gather_operator = {COVER_REFUSE_GATHER_OPERATOR};
    bins gather_exact = {COVER_REFUSE_GATHER_EXACT};
  }
endgroup

// A contribution dropped as format for its coll field, by its group's collective
covergroup kay_cover_mismatch with function sample (int coll);
  mismatch_collective: coverpoint coll {bins allreduce = {0}; bins scatter = {1}; bins gather = {2};}
endgroup
