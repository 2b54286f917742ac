-- ============================================================================
-- kay_chunk_protocol.m
-- Chunk tracker, member and network message protocol
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Configuration
-- ----------------------------------------------------------------------------

const
  MEMBERS      : 2;    -- ranks of the one group
  PORTS        : 2;    -- rank r is attached to port r mod PORTS
  CHUNKS       : 2;    -- chunk sequence numbers used
  WINDOW       : 2;    -- completion window
  SLOTS        : 2;
  QUOTA        : 1;
  UP_CHANNEL   : 1;    -- contributions in flight
  DOWN_CHANNEL : 1;    -- replies in flight
  ABORT_WAITS  : true; -- abort waits for descriptors queued at the timeout
  ABORT_UNHITS : true; -- abort removes the slot from the CAM
  DUPLICATES   : 1;    -- copies the network may duplicate in one run
  TIMEOUTS     : 1;    -- timeouts that may fire in one run

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  rank_t   : 0..MEMBERS-1;
  port_t   : 0..PORTS-1;
  chunk_t  : 0..CHUNKS-1;
  base_t   : 0..CHUNKS;
  window_t : 0..WINDOW-1;
  slot_t   : 0..SLOTS-1;
  use_t    : 0..SLOTS;
  copies_t : 0..UP_CHANNEL + DOWN_CHANNEL;
  once_t   : 0..2;

  member_state_t : enum { M_FRESH, M_WAIT, M_RETRY, M_REFUSED, M_DONE };
  slot_state_t   : enum { S_FREE, S_ACCEPT, S_FULL, S_ABORTING, S_REPLICATE };
  group_state_t  : enum { G_ACTIVE, G_DRAINING, G_FREE };
  reply_t        : enum { R_BUSY, R_DRAIN, R_ABORT, R_RESULT };
  work_t         : enum { W_RESULT, W_ABORT };

  descriptor_t : record
    valid : boolean;
    rank  : rank_t;
    chunk : chunk_t;
  end;

  nack_t : record
    reserved : boolean;
    valid    : boolean;
    kind     : reply_t;
    rank     : rank_t;
    chunk    : chunk_t;
  end;

  copy_t : record
    valid   : boolean;
    kind    : work_t;
    chunk   : chunk_t;
    pending : array [rank_t] of boolean;
  end;

  slot_entry_t : record
    state      : slot_state_t;
    in_cam     : boolean;
    chunk      : chunk_t;
    ranks      : array [rank_t] of boolean;
    lanes      : array [rank_t] of 0..1;
    counted    : array [rank_t] of once_t;
    abort_req  : boolean;
    abort_wait : array [port_t] of boolean;
    work       : work_t;
    to_port    : array [port_t] of boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  member     : array [rank_t] of array [chunk_t] of member_state_t;
  up         : array [rank_t] of array [chunk_t] of copies_t;
  down       : array [reply_t] of array [rank_t] of array [chunk_t] of copies_t;
  queued     : array [port_t] of descriptor_t;
  nack       : array [port_t] of nack_t;
  copy       : array [port_t] of copy_t;
  slot       : array [slot_t] of slot_entry_t;
  status     : group_state_t;
  base       : base_t;
  done       : array [window_t] of boolean;
  in_use     : use_t;
  teardown   : boolean;
  duplicates : 0..DUPLICATES;
  timeouts   : 0..TIMEOUTS;
  completion : array [chunk_t] of once_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function port_of(r : rank_t) : port_t;
begin
  return r % PORTS;
end;

function up_count() : 0..MEMBERS*CHUNKS*(UP_CHANNEL+DOWN_CHANNEL);
var n : 0..MEMBERS*CHUNKS*(UP_CHANNEL+DOWN_CHANNEL);
begin
  n := 0;
  for r : rank_t do
    for c : chunk_t do
      n := n + up[r][c];
    end;
  end;
  return n;
end;

function down_count() : 0..4*MEMBERS*CHUNKS*(UP_CHANNEL+DOWN_CHANNEL);
var n : 0..4*MEMBERS*CHUNKS*(UP_CHANNEL+DOWN_CHANNEL);
begin
  n := 0;
  for k : reply_t do
    for r : rank_t do
      for c : chunk_t do
        n := n + down[k][r][c];
      end;
    end;
  end;
  return n;
end;

function slots_taken() : use_t;
var n : use_t;
begin
  n := 0;
  for s : slot_t do
    if slot[s].state != S_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function all_ranks(s : slot_t) : boolean;
begin
  return forall r : rank_t do slot[s].ranks[r] end;
end;

function lanes_empty(s : slot_t) : boolean;
begin
  return forall r : rank_t do slot[s].lanes[r] = 0 end;
end;

function is_late(c : chunk_t) : boolean;
begin
  if c < base then
    return true;
  end;
  return c < base + WINDOW & done[c % WINDOW];
end;

procedure clear_slot(s : slot_t);
begin
  undefine slot[s];
  slot[s].state := S_FREE;
  slot[s].in_cam := false;
  slot[s].abort_req := false;
  for r : rank_t do
    slot[s].lanes[r] := 0;
  end;
end;

procedure send_nack(p : port_t; k : reply_t; r : rank_t; c : chunk_t);
begin
  assert nack[p].reserved & !nack[p].valid "NACK without a reserved entry";
  nack[p].valid := true;
  nack[p].kind := k;
  nack[p].rank := r;
  nack[p].chunk := c;
end;

procedure release_nack(p : port_t);
begin
  assert nack[p].reserved & !nack[p].valid "release of an unreserved NACK entry";
  undefine nack[p];
  nack[p].reserved := false;
  nack[p].valid := false;
end;

procedure start_replication(s : slot_t; w : work_t);
begin
  slot[s].state := S_REPLICATE;
  slot[s].work := w;
  for p : port_t do
    slot[s].to_port[p] := exists r : rank_t do port_of(r) = p end;
  end;
end;

procedure free_slot(s : slot_t);
var c : chunk_t;
begin
  c := slot[s].chunk;
  if slot[s].work = W_RESULT then
    assert c >= base & c < base + WINDOW "completed chunk outside the window";
    assert !done[c % WINDOW] "done bit already set";
    done[c % WINDOW] := true;
    while base < CHUNKS & done[base % WINDOW] do
      done[base % WINDOW] := false;
      base := base + 1;
    end;
  end;
  clear_slot(s);
  in_use := in_use - 1;
  if status = G_DRAINING & in_use = 0 then
    status := G_FREE;
  end;
end;

-- ----------------------------------------------------------------------------
-- Tracker decision for one descriptor
-- ----------------------------------------------------------------------------

procedure decide(p : port_t);
var r    : rank_t;
    c    : chunk_t;
    hit  : boolean;
    s    : slot_t;
    free : boolean;
    f    : slot_t;
begin
  r := queued[p].rank;
  c := queued[p].chunk;
  undefine queued[p];
  queued[p].valid := false;

  -- this descriptor no longer holds back a pending abort
  for t : slot_t do
    if slot[t].abort_req then
      slot[t].abort_wait[p] := false;
    end;
  end;

  -- CAM compare
  hit := false;
  for t : slot_t do
    if slot[t].in_cam & slot[t].chunk = c then
      assert !hit "chunk held by two slots";
      hit := true;
      s := t;
    end;
  end;
  free := false;
  for t : slot_t do
    if !free & slot[t].state = S_FREE then
      free := true;
      f := t;
    end;
  end;

  if status = G_FREE then
    release_nack(p);
  elsif is_late(c) then
    release_nack(p);
  elsif hit then
    if slot[s].state != S_ACCEPT then
      release_nack(p);
    elsif slot[s].ranks[r] then
      release_nack(p);
    else
      slot[s].ranks[r] := true;
      slot[s].lanes[r] := slot[s].lanes[r] + 1;
      if all_ranks(s) then
        slot[s].state := S_FULL;
        slot[s].abort_req := false;
        undefine slot[s].abort_wait;
      end;
      release_nack(p);
    end;
  elsif status = G_DRAINING then
    send_nack(p, R_DRAIN, r, c);
  elsif in_use >= QUOTA | !free | c >= base + WINDOW then
    send_nack(p, R_BUSY, r, c);
  else
    -- allocation clears the arrival counters of the slot
    assert lanes_empty(f) "allocation of a slot with ops in the lanes";
    slot[f].state := S_ACCEPT;
    slot[f].in_cam := true;
    slot[f].chunk := c;
    for q : rank_t do
      slot[f].ranks[q] := false;
      slot[f].counted[q] := 0;
    end;
    slot[f].ranks[r] := true;
    slot[f].lanes[r] := 1;
    slot[f].abort_req := false;
    in_use := in_use + 1;
    if all_ranks(f) then
      slot[f].state := S_FULL;
    end;
    release_nack(p);
  end;
end;

-- ----------------------------------------------------------------------------
-- Members
-- ----------------------------------------------------------------------------

ruleset r : rank_t; c : chunk_t do
  rule "member sends"
    (member[r][c] = M_FRESH | member[r][c] = M_RETRY) & up_count() < UP_CHANNEL
  ==>
  begin
    up[r][c] := up[r][c] + 1;
    member[r][c] := M_WAIT;
  end;
end;

ruleset k : reply_t; r : rank_t; c : chunk_t do
  rule "member receives"
    down[k][r][c] > 0
  ==>
  begin
    down[k][r][c] := down[k][r][c] - 1;
    switch member[r][c]
    case M_FRESH:
      -- abort NACKs go to every member, including those that have not sent
      if k != R_ABORT then
        error "reply for a chunk the member never sent";
      end;
    case M_WAIT, M_RETRY:
      switch k
      case R_RESULT:
        member[r][c] := M_DONE;
      case R_DRAIN:
        member[r][c] := M_REFUSED;
      else
        member[r][c] := M_RETRY;
      end;
    case M_REFUSED:
      if k = R_RESULT then
        error "result after a draining NACK";
      end;
    case M_DONE:
      -- late copies of replies are dropped
    end;
    if k = R_RESULT then
      assert completion[c] = 1 "result for a chunk that did not complete";
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Network
-- ----------------------------------------------------------------------------

ruleset r : rank_t; c : chunk_t do
  rule "network duplicates a contribution"
    up[r][c] > 0 & up_count() < UP_CHANNEL & duplicates > 0
  ==>
  begin
    up[r][c] := up[r][c] + 1;
    duplicates := duplicates - 1;
  end;

  -- A descriptor needs a NACK entry of its own port. Without one the
  -- packet stays in the network, as tready is low.
  rule "ingress passes a descriptor"
    up[r][c] > 0 & !queued[port_of(r)].valid & !nack[port_of(r)].reserved
  ==>
  begin
    up[r][c] := up[r][c] - 1;
    queued[port_of(r)].valid := true;
    queued[port_of(r)].rank := r;
    queued[port_of(r)].chunk := c;
    nack[port_of(r)].reserved := true;
  end;
end;

ruleset k : reply_t; r : rank_t; c : chunk_t do
  rule "network duplicates a reply"
    down[k][r][c] > 0 & down_count() < DOWN_CHANNEL & duplicates > 0
  ==>
  begin
    down[k][r][c] := down[k][r][c] + 1;
    duplicates := duplicates - 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Ingress, tracker and completion
-- ----------------------------------------------------------------------------

ruleset p : port_t do
  rule "tracker takes a descriptor"
    queued[p].valid
  ==>
  begin
    decide(p);
  end;
end;

ruleset s : slot_t do
  rule "timeout"
    slot[s].state = S_ACCEPT & !slot[s].abort_req & timeouts > 0
  ==>
  begin
    timeouts := timeouts - 1;
    slot[s].abort_req := true;
    for p : port_t do
      slot[s].abort_wait[p] := ABORT_WAITS & queued[p].valid;
    end;
  end;

  rule "tracker applies an abort"
    slot[s].abort_req & forall p : port_t do !slot[s].abort_wait[p] end
  ==>
  begin
    assert slot[s].state = S_ACCEPT "abort of a slot that is not accepting";
    slot[s].state := S_ABORTING;
    slot[s].in_cam := !ABORT_UNHITS;
    slot[s].abort_req := false;
    undefine slot[s].abort_wait;
    undefine slot[s].ranks;
  end;

  rule "lanes drained, chunk complete"
    slot[s].state = S_FULL & lanes_empty(s)
  ==>
  begin
    for r : rank_t do
      assert slot[s].counted[r] = 1 "member not counted exactly once";
    end;
    completion[slot[s].chunk] := completion[slot[s].chunk] + 1;
    assert completion[slot[s].chunk] = 1 "chunk completed twice";
    undefine slot[s].ranks;
    start_replication(s, W_RESULT);
  end;

  rule "lanes drained, abort"
    slot[s].state = S_ABORTING & lanes_empty(s)
  ==>
  begin
    start_replication(s, W_ABORT);
  end;
end;

ruleset s : slot_t; r : rank_t do
  rule "lane retires an op"
    slot[s].lanes[r] > 0
  ==>
  begin
    slot[s].lanes[r] := 0;
    slot[s].counted[r] := slot[s].counted[r] + 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Replicator and egress
-- ----------------------------------------------------------------------------

ruleset s : slot_t; p : port_t do
  rule "egress takes its copy"
    slot[s].state = S_REPLICATE & slot[s].to_port[p] & !copy[p].valid
  ==>
  begin
    copy[p].valid := true;
    copy[p].kind := slot[s].work;
    copy[p].chunk := slot[s].chunk;
    for r : rank_t do
      copy[p].pending[r] := port_of(r) = p;
    end;
    slot[s].to_port[p] := false;
    if forall q : port_t do !slot[s].to_port[q] end then
      free_slot(s);
    end;
  end;
end;

ruleset p : port_t do
  rule "egress sends a NACK"
    nack[p].valid & down_count() < DOWN_CHANNEL
  ==>
  begin
    down[nack[p].kind][nack[p].rank][nack[p].chunk] :=
      down[nack[p].kind][nack[p].rank][nack[p].chunk] + 1;
    undefine nack[p];
    nack[p].reserved := false;
    nack[p].valid := false;
  end;
end;

ruleset p : port_t; r : rank_t do
  rule "egress sends a copy packet"
    copy[p].valid & copy[p].pending[r] & down_count() < DOWN_CHANNEL
  ==>
  var k : reply_t;
  begin
    if copy[p].kind = W_RESULT then
      k := R_RESULT;
    else
      k := R_ABORT;
    end;
    down[k][r][copy[p].chunk] := down[k][r][copy[p].chunk] + 1;
    copy[p].pending[r] := false;
    if forall q : rank_t do !copy[p].pending[q] end then
      undefine copy[p];
      copy[p].valid := false;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

rule "teardown"
  teardown & status = G_ACTIVE
==>
begin
  if in_use = 0 then
    status := G_FREE;
  else
    status := G_DRAINING;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start states, with and without a teardown
-- ----------------------------------------------------------------------------

ruleset with_teardown : boolean do
  startstate
  begin
    for r : rank_t do
      for c : chunk_t do
        member[r][c] := M_FRESH;
        up[r][c] := 0;
      end;
    end;
    for k : reply_t do
      for r : rank_t do
        for c : chunk_t do
          down[k][r][c] := 0;
        end;
      end;
    end;
    undefine queued;
    undefine nack;
    undefine copy;
    for p : port_t do
      queued[p].valid := false;
      nack[p].reserved := false;
      nack[p].valid := false;
      copy[p].valid := false;
    end;
    for s : slot_t do
      clear_slot(s);
    end;
    status := G_ACTIVE;
    base := 0;
    for w : window_t do
      done[w] := false;
    end;
    in_use := 0;
    teardown := with_teardown;
    duplicates := DUPLICATES;
    timeouts := TIMEOUTS;
    for c : chunk_t do
      completion[c] := 0;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "slots in use equals occupied slots"
  in_use = slots_taken();

invariant "quota respected"
  in_use <= QUOTA;

invariant "free group holds no slot"
  status = G_FREE -> in_use = 0;

invariant "member done only after completion"
  forall r : rank_t do
    forall c : chunk_t do
      member[r][c] = M_DONE -> completion[c] = 1
    end
  end;

invariant "chunk below the base is complete"
  forall c : chunk_t do
    c < base -> completion[c] = 1
  end;

invariant "full slot holds every rank"
  forall s : slot_t do
    slot[s].state = S_FULL -> all_ranks(s)
  end;

invariant "draining NACK only while the group is torn down"
  forall r : rank_t do
    forall c : chunk_t do
      member[r][c] = M_REFUSED -> status != G_ACTIVE
    end
  end;

liveness "every chunk completes or the group is torn down"
  status = G_FREE |
  forall r : rank_t do
    forall c : chunk_t do
      member[r][c] = M_DONE
    end
  end;
