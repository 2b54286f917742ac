-- ============================================================================
-- kay_tree_protocol.m
-- Parent and child engine exchange of tree mode
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Configuration
-- ----------------------------------------------------------------------------

const
  CHUNKS        : 1;     -- chunk sequence numbers of a job
  QUOTA         : 1;     -- slot quota of every group
  SLOTS         : 2;     -- slots of every engine
  RETRIES       : 1;     -- PTIMEOUT.retries, also the root's replay limit
  CAPACITY      : 2;     -- messages in flight per child and direction
  LOSSES        : 2;     -- messages lost or errored in one run
  ROOT_ABORTS   : 1;     -- root timeouts that may fire in one run
  TEARDOWN      : false; -- the host tears the tree down and reloads it once
  EPOCH_CHECK   : true;  -- packets of another epoch are dropped
  ORPHAN_DROP   : true;  -- a child drops a result for an unfinished chunk it holds no waiting slot for
  RETAIN        : true;  -- the root keeps its result until every child acknowledges
  BASE_EXTRA    : true;  -- the base chunk may take a slot beyond the quota
  EARLY_TIMERS  : true;  -- timers may fire while packets of the chunk are in flight

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  child_t  : 0..1;
  chunk_t  : 0..CHUNKS-1;
  epoch_t  : 0..1;
  count_t  : 0..CAPACITY;
  retry_t  : 0..RETRIES;
  use_t    : 0..CHUNKS;

  group_state_t : enum { G_ACTIVE, G_DRAINING, G_FREE };
  leaf_state_t  : enum { L_NONE, L_ACCUM, L_WAIT, L_DELAY, L_DONE, L_REFUSED };
  root_state_t  : enum { R_FREE, R_ACCEPT, R_RETAINED };
  up_t          : enum { U_PARTIAL, U_ACK };
  down_t        : enum { D_RESULT, D_BUSY, D_ABORT, D_DRAIN };

  leaf_chunk_t : record
    state   : leaf_state_t;
    sent    : boolean;   -- a partial left in this epoch
    retries : retry_t;   -- defined while the slot waits
    partial : boolean;   -- partial queued at the parent port
    ack     : boolean;   -- acknowledgement queued at the parent port
  end;

  leaf_t : record
    status     : group_state_t;
    epoch      : epoch_t;
    torn       : boolean;
    chunk      : array [chunk_t] of leaf_chunk_t;
    tree_error : boolean;
  end;

  root_chunk_t : record
    state   : root_state_t;
    done    : boolean;
    formed  : boolean;                      -- a result was formed in this epoch
    got     : array [child_t] of boolean;   -- defined while accepting
    stale   : boolean;                      -- defined while accepting
    acked   : array [child_t] of boolean;   -- defined while retained
    retries : retry_t;                      -- defined while retained
  end;

  root_t : record
    status     : group_state_t;
    epoch      : epoch_t;
    torn       : boolean;
    chunk      : array [chunk_t] of root_chunk_t;
    reply      : array [child_t] of array [chunk_t] of array [down_t] of boolean;
    tree_error : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  leaf    : array [child_t] of leaf_t;
  root    : root_t;
  up      : array [child_t] of array [up_t] of array [chunk_t] of array [epoch_t] of count_t;
  down    : array [child_t] of array [down_t] of array [chunk_t] of array [epoch_t] of count_t;
  losses  : 0..LOSSES;
  aborts  : 0..ROOT_ABORTS;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function up_load(ch : child_t) : 0..2*CHUNKS*2*CAPACITY;
var n : 0..2*CHUNKS*2*CAPACITY;
begin
  n := 0;
  for k : up_t do
    for c : chunk_t do
      for e : epoch_t do
        n := n + up[ch][k][c][e];
      end;
    end;
  end;
  return n;
end;

function down_load(ch : child_t) : 0..4*CHUNKS*2*CAPACITY;
var n : 0..4*CHUNKS*2*CAPACITY;
begin
  n := 0;
  for k : down_t do
    for c : chunk_t do
      for e : epoch_t do
        n := n + down[ch][k][c][e];
      end;
    end;
  end;
  return n;
end;

-- Nothing of chunk c is in flight or waiting between the root and child l
function quiet(l : child_t; c : chunk_t) : boolean;
begin
  return (forall k : up_t do forall e : epoch_t do up[l][k][c][e] = 0 end end) &
         (forall k : down_t do forall e : epoch_t do down[l][k][c][e] = 0 end end) &
         (forall k : down_t do !root.reply[l][c][k] end) &
         !leaf[l].chunk[c].partial & !leaf[l].chunk[c].ack;
end;

function leaf_holds(l : child_t; c : chunk_t) : boolean;
begin
  return leaf[l].chunk[c].state = L_ACCUM | leaf[l].chunk[c].state = L_WAIT |
         leaf[l].chunk[c].state = L_DELAY;
end;

function leaf_in_use(l : child_t) : use_t;
var n : use_t;
begin
  n := 0;
  for c : chunk_t do
    if leaf_holds(l, c) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Oldest chunk that is not done, CHUNKS when every chunk is
function leaf_base(l : child_t) : use_t;
begin
  for c : chunk_t do
    if leaf[l].chunk[c].state != L_DONE then
      return c;
    end;
  end;
  return CHUNKS;
end;

function root_in_use() : use_t;
var n : use_t;
begin
  n := 0;
  for c : chunk_t do
    if root.chunk[c].state != R_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function root_base() : use_t;
begin
  for c : chunk_t do
    if !root.chunk[c].done then
      return c;
    end;
  end;
  return CHUNKS;
end;

-- Quota, with the base chunk of a tree group allowed one slot beyond it
function may_allocate(in_use : use_t; c : chunk_t; base : use_t) : boolean;
begin
  if in_use >= SLOTS then
    return false;
  end;
  return in_use < QUOTA | (BASE_EXTRA & c = base);
end;

function leaf_busy(l : child_t) : boolean;
begin
  return exists c : chunk_t do
    leaf_holds(l, c) | leaf[l].chunk[c].partial | leaf[l].chunk[c].ack
  end;
end;

function root_busy() : boolean;
begin
  return exists c : chunk_t do
    root.chunk[c].state != R_FREE |
    exists ch : child_t do
      exists k : down_t do root.reply[ch][c][k] end
    end
  end;
end;

procedure clear_leaf_chunk(l : child_t; c : chunk_t);
begin
  undefine leaf[l].chunk[c].retries;
  leaf[l].chunk[c].partial := false;
end;

procedure clear_root_chunk(c : chunk_t);
begin
  undefine root.chunk[c].got;
  undefine root.chunk[c].stale;
  undefine root.chunk[c].acked;
  undefine root.chunk[c].retries;
  root.chunk[c].state := R_FREE;
end;

procedure load_leaf(l : child_t; e : epoch_t);
begin
  leaf[l].status := G_ACTIVE;
  leaf[l].epoch := e;
  leaf[l].tree_error := false;
  for c : chunk_t do
    leaf[l].chunk[c].state := L_NONE;
    leaf[l].chunk[c].sent := false;
    leaf[l].chunk[c].ack := false;
    clear_leaf_chunk(l, c);
  end;
end;

procedure load_root(e : epoch_t);
begin
  root.status := G_ACTIVE;
  root.epoch := e;
  root.tree_error := false;
  for c : chunk_t do
    clear_root_chunk(c);
    root.chunk[c].done := false;
    root.chunk[c].formed := false;
    for ch : child_t do
      for k : down_t do
        root.reply[ch][c][k] := false;
      end;
    end;
  end;
end;

-- A resend at a waiting slot, or a local abort past the retry limit
procedure leaf_resend(l : child_t; c : chunk_t; state : leaf_state_t);
begin
  if leaf[l].chunk[c].retries = RETRIES then
    leaf[l].chunk[c].state := L_NONE;
    leaf[l].tree_error := true;
    clear_leaf_chunk(l, c);
  else
    leaf[l].chunk[c].retries := leaf[l].chunk[c].retries + 1;
    leaf[l].chunk[c].state := state;
    leaf[l].chunk[c].partial := state = L_WAIT;
  end;
end;

-- Replay to every child that has not acknowledged; replays of a slot merge
procedure root_replay(c : chunk_t);
begin
  if exists ch : child_t do
       !root.chunk[c].acked[ch] & root.reply[ch][c][D_RESULT]
     end then
    return;
  end;
  if root.chunk[c].retries = RETRIES then
    root.chunk[c].done := true;
    root.tree_error := true;
    clear_root_chunk(c);
  else
    root.chunk[c].retries := root.chunk[c].retries + 1;
    for ch : child_t do
      if !root.chunk[c].acked[ch] then
        root.reply[ch][c][D_RESULT] := true;
      end;
    end;
  end;
end;

procedure root_complete(c : chunk_t);
begin
  assert !root.chunk[c].stale "partial of another epoch in the sum";
  root.chunk[c].formed := true;
  for ch : child_t do
    root.reply[ch][c][D_RESULT] := true;
  end;
  if RETAIN then
    undefine root.chunk[c].got;
    undefine root.chunk[c].stale;
    root.chunk[c].state := R_RETAINED;
    root.chunk[c].retries := 0;
    for ch : child_t do
      root.chunk[c].acked[ch] := false;
    end;
  else
    root.chunk[c].done := true;
    clear_root_chunk(c);
  end;
end;

-- ----------------------------------------------------------------------------
-- Leaf members
-- ----------------------------------------------------------------------------

ruleset l : child_t; c : chunk_t do
  rule "first member of a leaf chunk allocates"
    leaf[l].status = G_ACTIVE & leaf[l].chunk[c].state = L_NONE &
    may_allocate(leaf_in_use(l), c, leaf_base(l))
  ==>
  begin
    leaf[l].chunk[c].state := L_ACCUM;
  end;

  rule "member misses a draining leaf"
    leaf[l].status != G_ACTIVE & leaf[l].chunk[c].state = L_NONE
  ==>
  begin
    leaf[l].chunk[c].state := L_REFUSED;
  end;

  rule "last member added, partial sent"
    leaf[l].chunk[c].state = L_ACCUM
  ==>
  begin
    leaf[l].chunk[c].state := L_WAIT;
    leaf[l].chunk[c].sent := true;
    leaf[l].chunk[c].retries := 0;
    leaf[l].chunk[c].partial := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Leaf parent port
-- ----------------------------------------------------------------------------

ruleset l : child_t; c : chunk_t do
  rule "leaf sends its partial"
    leaf[l].chunk[c].partial & up_load(l) < CAPACITY
  ==>
  begin
    leaf[l].chunk[c].partial := false;
    up[l][U_PARTIAL][c][leaf[l].epoch] := up[l][U_PARTIAL][c][leaf[l].epoch] + 1;
  end;

  rule "leaf sends an acknowledgement"
    leaf[l].chunk[c].ack & up_load(l) < CAPACITY
  ==>
  begin
    leaf[l].chunk[c].ack := false;
    up[l][U_ACK][c][leaf[l].epoch] := up[l][U_ACK][c][leaf[l].epoch] + 1;
  end;

  rule "parent timeout"
    leaf[l].chunk[c].state = L_WAIT & !leaf[l].chunk[c].partial & (EARLY_TIMERS | quiet(l, c))
  ==>
  begin
    leaf_resend(l, c, L_WAIT);
  end;

  rule "busy delay ends"
    leaf[l].chunk[c].state = L_DELAY
  ==>
  begin
    leaf[l].chunk[c].state := L_WAIT;
    leaf[l].chunk[c].partial := true;
  end;
end;

ruleset l : child_t; k : down_t; c : chunk_t; e : epoch_t do
  rule "leaf takes a packet from the parent"
    down[l][k][c][e] > 0
  ==>
  var state : leaf_state_t;
  begin
    down[l][k][c][e] := down[l][k][c][e] - 1;
    state := leaf[l].chunk[c].state;

    -- unknown group
    if leaf[l].status = G_FREE | (EPOCH_CHECK & e != leaf[l].epoch) then
      return;
    end;

    -- abort NACKs go to every child, so one may answer nothing
    assert leaf[l].chunk[c].sent | k = D_ABORT | e != leaf[l].epoch
           "parent answers a chunk the leaf never sent";
    switch k
    case D_RESULT:
      if state = L_WAIT | state = L_DELAY then
        assert e = leaf[l].epoch "result of another epoch taken";
        leaf[l].chunk[c].state := L_DONE;
        leaf[l].chunk[c].ack := true;
        clear_leaf_chunk(l, c);
      elsif state = L_DONE | (!ORPHAN_DROP & state != L_ACCUM) then
        -- done or held: acknowledge again
        leaf[l].chunk[c].ack := true;
      end;
      -- Any other result is a protocol drop without a reply. The root keeps
      -- its retained slot and replays it after the leaf's next partial.
    case D_BUSY:
      if state = L_WAIT then
        leaf_resend(l, c, L_DELAY);
      end;
    case D_ABORT:
      if state = L_WAIT | state = L_DELAY then
        leaf_resend(l, c, L_WAIT);
      end;
    case D_DRAIN:
      if state = L_WAIT | state = L_DELAY then
        leaf[l].chunk[c].state := L_NONE;
        leaf[l].tree_error := true;
        clear_leaf_chunk(l, c);
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Root
-- ----------------------------------------------------------------------------

ruleset ch : child_t; k : up_t; c : chunk_t; e : epoch_t do
  rule "root takes a packet from a child"
    up[ch][k][c][e] > 0
  ==>
  begin
    up[ch][k][c][e] := up[ch][k][c][e] - 1;

    -- unknown group
    if root.status = G_FREE | (EPOCH_CHECK & e != root.epoch) then
      return;
    end;

    switch k
    case U_ACK:
      if root.chunk[c].state = R_RETAINED then
        root.chunk[c].acked[ch] := true;
        if forall other : child_t do root.chunk[c].acked[other] end then
          root.chunk[c].done := true;
          clear_root_chunk(c);
        end;
      else
        assert root.chunk[c].formed | e != root.epoch "acknowledgement of a result never sent";
      end;
    case U_PARTIAL:
      if root.chunk[c].state = R_RETAINED then
        root_replay(c);
      elsif root.chunk[c].done then
        -- late
      elsif root.chunk[c].state = R_ACCEPT then
        if !root.chunk[c].got[ch] then
          root.chunk[c].got[ch] := true;
          root.chunk[c].stale := root.chunk[c].stale | e != root.epoch;
          if forall other : child_t do root.chunk[c].got[other] end then
            root_complete(c);
          end;
        end;
      elsif root.status = G_DRAINING then
        root.reply[ch][c][D_DRAIN] := true;
      elsif !may_allocate(root_in_use(), c, root_base()) then
        root.reply[ch][c][D_BUSY] := true;
      else
        root.chunk[c].state := R_ACCEPT;
        root.chunk[c].stale := e != root.epoch;
        for other : child_t do
          root.chunk[c].got[other] := other = ch;
        end;
      end;
    end;
  end;
end;

ruleset c : chunk_t do
  -- A draining root's timeout is not limited, because only it frees a slot
  -- whose missing child was torn down
  rule "root timeout aborts the chunk"
    root.chunk[c].state = R_ACCEPT & (aborts > 0 | root.status = G_DRAINING)
  ==>
  begin
    if aborts > 0 then
      aborts := aborts - 1;
    end;
    for ch : child_t do
      root.reply[ch][c][D_ABORT] := true;
    end;
    clear_root_chunk(c);
  end;

  rule "acknowledgement timer expires"
    root.chunk[c].state = R_RETAINED &
    (EARLY_TIMERS | forall l : child_t do quiet(l, c) end)
  ==>
  begin
    root_replay(c);
  end;
end;

ruleset ch : child_t; c : chunk_t; k : down_t do
  rule "root sends to a child"
    root.reply[ch][c][k] & down_load(ch) < CAPACITY
  ==>
  begin
    root.reply[ch][c][k] := false;
    down[ch][k][c][root.epoch] := down[ch][k][c][root.epoch] + 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Network faults
-- ----------------------------------------------------------------------------

ruleset ch : child_t; k : up_t; c : chunk_t; e : epoch_t do
  rule "packet to the root lost or errored"
    up[ch][k][c][e] > 0 & losses > 0
  ==>
  begin
    losses := losses - 1;
    up[ch][k][c][e] := up[ch][k][c][e] - 1;
  end;
end;

ruleset ch : child_t; k : down_t; c : chunk_t; e : epoch_t do
  rule "packet to a child lost or errored"
    down[ch][k][c][e] > 0 & losses > 0
  ==>
  begin
    losses := losses - 1;
    down[ch][k][c][e] := down[ch][k][c][e] - 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

-- Every group of the tree is torn down, and each is loaded again with the
-- next epoch once it is free and every teardown has been written.
ruleset l : child_t do
  rule "teardown of a leaf group"
    TEARDOWN & !leaf[l].torn
  ==>
  begin
    leaf[l].torn := true;
    leaf[l].status := G_DRAINING;
  end;

  rule "leaf group becomes free"
    leaf[l].status = G_DRAINING & !leaf_busy(l)
  ==>
  begin
    leaf[l].status := G_FREE;
  end;

  rule "leaf group loaded with the next epoch"
    leaf[l].status = G_FREE & leaf[l].epoch = 0 & root.torn &
    forall other : child_t do leaf[other].torn end
  ==>
  begin
    load_leaf(l, 1);
  end;
end;

rule "teardown of the root group"
  TEARDOWN & !root.torn
==>
begin
  root.torn := true;
  root.status := G_DRAINING;
end;

rule "root group becomes free"
  root.status = G_DRAINING & !root_busy()
==>
begin
  root.status := G_FREE;
end;

rule "root group loaded with the next epoch"
  root.status = G_FREE & root.epoch = 0 & forall l : child_t do leaf[l].torn end
==>
begin
  load_root(1);
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate
begin
  for l : child_t do
    load_leaf(l, 0);
    leaf[l].torn := false;
    for k : up_t do
      for c : chunk_t do
        for e : epoch_t do
          up[l][k][c][e] := 0;
        end;
      end;
    end;
    for k : down_t do
      for c : chunk_t do
        for e : epoch_t do
          down[l][k][c][e] := 0;
        end;
      end;
    end;
  end;
  load_root(0);
  root.torn := false;
  losses := LOSSES;
  aborts := ROOT_ABORTS;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "quota respected at the leaves"
  forall l : child_t do
    leaf_in_use(l) <= QUOTA + (BASE_EXTRA ? 1 : 0)
  end;

invariant "quota respected at the root"
  root_in_use() <= QUOTA + (BASE_EXTRA ? 1 : 0);

invariant "leaf done only after the root formed its result"
  forall l : child_t do
    forall c : chunk_t do
      (leaf[l].chunk[c].state = L_DONE & leaf[l].epoch = root.epoch & root.status != G_FREE)
        -> root.chunk[c].formed
    end
  end;

invariant "retained result only for a chunk every child added"
  forall c : chunk_t do
    root.chunk[c].state = R_RETAINED -> root.chunk[c].formed
  end;

invariant "free group holds nothing"
  root.status = G_FREE -> !root_busy();

liveness "every chunk ends at every leaf"
  root.tree_error |
  forall l : child_t do
    forall c : chunk_t do
      leaf[l].chunk[c].state = L_DONE | leaf[l].chunk[c].state = L_REFUSED
    end
  end;
