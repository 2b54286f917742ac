// ============================================================================
// kay_tb_packet.svh
// Stream packets, faults and send requests
// ============================================================================

// ----------------------------------------------------------------------------
// Faults a member can put into a packet
// ----------------------------------------------------------------------------

typedef enum int {
  FAULT_NONE,
  FAULT_ERRORED,
  FAULT_LENGTH_EXTRA,
  FAULT_LENGTH_SHORT,
  FAULT_LENGTH_ZERO,
  FAULT_LENGTH_BIG,
  FAULT_KEEP_HEADER,
  FAULT_KEEP_MIDDLE,
  FAULT_KEEP_LAST,
  FAULT_PROTOCOL,
  FAULT_UNKNOWN,
  FAULT_RANK_RANGE,
  FAULT_RANK_BITMAP,
  FAULT_RANK_PORT,
  FAULT_FORMAT,
  FAULT_DUPLICATE,
  FAULT_LATE,
  FAULT_COUNT,
  FAULT_LOST_TLAST,
  FAULT_REDUCE,
  FAULT_KEEP_SCALE,
  FAULT_COLL,
  FAULT_NOT_OWNER,
  FAULT_KINDS
} kay_fault_e;

// Result flags field of a busy NACK that answers every open chunk
localparam int FLAG_ALL_CHUNKS = 4;

// Faults judged at ingress alone, as a mask over the kinds
localparam int INGRESS_FAULTS = (1 << (FAULT_FORMAT + 1)) - (1 << FAULT_ERRORED);

// A contribution with another operator than its group's, also judged at
// ingress; kept out of INGRESS_FAULTS so that random corruption draws it only
// when a test asks
localparam int REDUCE_FAULTS = 1 << FAULT_REDUCE;

// An MX header beat without tkeep on one of its scale bytes; drawn only where
// a test asks, like the operator faults
localparam int SCALE_FAULTS = 1 << FAULT_KEEP_SCALE;

// Another collective than the group's, and an all-gather contribution from a
// member that does not own the chunk; drawn only where a test asks
localparam int COLL_FAULTS = 1 << FAULT_COLL;
localparam int OWNER_FAULTS = 1 << FAULT_NOT_OWNER;

// Ingress reason a fault must land in, or -1 when the tracker decides
function automatic int fault_reason(kay_fault_e fault);
  case (fault)
    FAULT_ERRORED: return `KAY_RSN_ERRORED;
    FAULT_LENGTH_EXTRA, FAULT_LENGTH_SHORT, FAULT_LENGTH_ZERO, FAULT_LENGTH_BIG, FAULT_LOST_TLAST:
    return `KAY_RSN_LENGTH;
    FAULT_KEEP_HEADER, FAULT_KEEP_MIDDLE, FAULT_KEEP_LAST, FAULT_KEEP_SCALE: return `KAY_RSN_KEEP;
    FAULT_PROTOCOL: return `KAY_RSN_PROTOCOL;
    FAULT_UNKNOWN: return `KAY_RSN_UNKNOWN;
    FAULT_RANK_RANGE, FAULT_RANK_BITMAP, FAULT_RANK_PORT, FAULT_NOT_OWNER: return `KAY_RSN_RANK;
    FAULT_FORMAT, FAULT_REDUCE, FAULT_COLL: return `KAY_RSN_FORMAT;
    default: return -1;
  endcase
endfunction

function automatic bit [MAX_LANES-1:0] low_mask(int bits);
  bit [MAX_LANES-1:0] mask = '0;
  for (int index = 0; index < bits && index < MAX_LANES; index++) mask[index] = 1'b1;
  return mask;
endfunction

function automatic bit [MAX_DATA_W-1:0] random_beat();
  bit [MAX_DATA_W-1:0] beat;
  for (int word = 0; word < MAX_DATA_W / 32; word++) beat[word*32+:32] = $urandom();
  return beat;
endfunction

function automatic bit [127:0] make_header(int opcode, int format, int group, int chunk, int rank, int count,
                                           int flags, int reduce = 0, int coll = 0);
  bit [127:0] header = '0;
  header[3:0]   = opcode;
  header[7:4]   = format;
  header[15:8]  = group;
  header[31:16] = chunk;
  header[39:32] = rank;
  header[55:40] = count;
  header[63:56] = flags;
  header[74:72] = reduce;
  header[79:78] = coll;
  return header;
endfunction

// ----------------------------------------------------------------------------
// Packet as sent or received on one port
// ----------------------------------------------------------------------------

class kay_packet;
  int                  port;
  bit [MAX_DATA_W-1:0] beats[$];
  bit [ MAX_LANES-1:0] keeps[$];
  bit                  users[$];
  bit                  drop_last;
  kay_fault_e          fault = FAULT_NONE;
  int                  fault_beat = -1;
  kay_member           member;
  int                  chunk;
  longint              first_time;
  longint              last_time;

  function int opcode();
    return beats[0][3:0];
  endfunction
  function int format();
    return beats[0][7:4];
  endfunction
  function int group();
    return beats[0][15:8];
  endfunction
  function int chunk_field();
    return beats[0][31:16];
  endfunction
  function int rank();
    return beats[0][39:32];
  endfunction
  function int count();
    return beats[0][55:40];
  endfunction
  function bit [7:0] flags();
    return beats[0][63:56];
  endfunction
  function int epoch();
    return beats[0][71:64];
  endfunction
  function int reduce();
    return beats[0][74:72];
  endfunction
  function int out_format();
    return beats[0][77:75];
  endfunction
  function int coll();
    return beats[0][79:78];
  endfunction

  function void set_header(bit [127:0] header);
    beats[0][127:0] = header;
  endfunction

  function string describe();
    return $sformatf(
        "op %0d fmt %0d reduce %0d out %0d coll %0d group %0d chunk %0d rank %0d count %0d flags %0h, %0d beats on port %0d",
        opcode(), format(), reduce(), out_format(), coll(), group(), chunk_field(), rank(), count(), flags(),
        beats.size(), port);
  endfunction
endclass

// ----------------------------------------------------------------------------
// One packet a member wants to send
// ----------------------------------------------------------------------------

class kay_request;
  kay_member  member;
  kay_packet  raw;
  int         chunk;
  kay_fault_e fault = FAULT_NONE;
  int         fault_beat = -1;
  longint     ready_time;
  bit         resend;
  bit         extra;
  bit         cancelled;
endclass
