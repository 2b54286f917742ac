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
  COVER_RESET_FIRST_PACKET,
  COVER_RESET_FIRST_ACCESS,
  COVER_LOST_TLAST,
  COVER_TEARDOWN_INFLIGHT,
  COVER_GROUP_FREED,
  COVER_ABORT_RESEND,
  COVER_BUSY_WINDOW,
  COVER_BUSY_QUOTA,
  COVER_NACK_BUSY,
  COVER_NACK_ALL_CHUNKS,
  COVER_NACK_ABORT,
  COVER_NACK_DRAINING
} kay_cover_e;

covergroup kay_cover_events with function sample (kay_cover_e point);
  event_point: coverpoint point;
endgroup

covergroup kay_cover_results with function sample (int in_fmt, int out_fmt, int policy, int saturated);
  in_format: coverpoint in_fmt {bins e4m3 = {0}; bins e5m2 = {1};}
  out_format: coverpoint out_fmt {bins e4m3 = {0}; bins e5m2 = {1}; bins fp32 = {2}; bins bf16 = {3};}
  sat_policy: coverpoint policy {bins clamp = {0}; bins overflow = {1};}
  flag: coverpoint saturated {bins clear = {0}; bins set = {1};}
  formats: cross in_format, out_format;
  saturation: cross out_format, sat_policy, flag;
endgroup

// Counters seen above zero at the end of a test; ecc_flagged needs an
// injected memory error and is left to the unit tests
covergroup kay_cover_counters with function sample (int index);
  counter: coverpoint index {bins counters[] = {[0:14]};}
endgroup
