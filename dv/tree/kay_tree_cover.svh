// ============================================================================
// kay_tree_cover.svh
// Cover points of the links between engines
// ============================================================================

typedef enum int {
  TREE_MSG_PARTIAL,
  TREE_MSG_RESULT,
  TREE_MSG_REPLAY,
  TREE_MSG_ACK,
  TREE_MSG_PARENT_BUSY,
  TREE_MSG_PARENT_ABORT,
  TREE_MSG_PARENT_DRAIN
} tree_message_e;

typedef enum int {
  TREE_COVER_RESEND,
  TREE_COVER_RETRY_LIMIT,
  TREE_COVER_EPOCH_IN_FLIGHT
} tree_cover_e;

// Role of the engine that sent a message; the parent-engine model has none
covergroup kay_cover_tree_links with function sample (int role, tree_message_e message);
  sender_role: coverpoint role {
    bins root = {`KAY_ROLE_ROOT};
    bins intermediate = {`KAY_ROLE_INTER};
    bins leaf = {`KAY_ROLE_LEAF};
  }
  link_message: coverpoint message {
    bins partial = {TREE_MSG_PARTIAL};
    bins result = {TREE_MSG_RESULT};
    bins replay = {TREE_MSG_REPLAY};
    bins ack = {TREE_MSG_ACK};
    bins parent_busy = {TREE_MSG_PARENT_BUSY};
    bins parent_abort = {TREE_MSG_PARENT_ABORT};
    bins parent_drain = {TREE_MSG_PARENT_DRAIN};
  }
endgroup

covergroup kay_cover_tree_events with function sample (tree_cover_e point);
  tree_point: coverpoint point {
    bins resend = {TREE_COVER_RESEND};
    bins retry_limit = {TREE_COVER_RETRY_LIMIT};
    bins epoch_in_flight = {TREE_COVER_EPOCH_IN_FLIGHT};
  }
endgroup

// Messages between engines that carry the range flag
covergroup kay_cover_tree_range with function sample (tree_message_e message);
  range_message: coverpoint message {
    bins partial = {TREE_MSG_PARTIAL};
    bins result = {TREE_MSG_RESULT};
    bins replay = {TREE_MSG_REPLAY};
  }
endgroup
