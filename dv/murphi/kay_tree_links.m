-- ============================================================================
-- kay_tree_links.m
-- Tree exchange over two links per edge
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Configuration
-- ----------------------------------------------------------------------------

const
  CHUNKS       : 1;     -- chunk sequence numbers of a job
  QUOTA        : 1;     -- slot quota of every group
  SLOTS        : 2;     -- slots of every engine
  RETRIES      : 2;     -- PTIMEOUT.retries of the leaves
  ROOT_RETRIES : 2;     -- replay limit of the root's retained results
  CAPACITY     : 1;     -- packets in flight per link and direction
  FAILURES     : 2;     -- link directions that may fail for good in one run
  ONE_WORKS    : true;  -- a failure leaves the other link of its edge whole
  EDGE0_ONLY   : false; -- only the first leaf's edge fails, by symmetry with one failure
  LOSSES       : 0;     -- single packets lost on working links in one run
  LINKS        : 0;     -- LINK commands the host may write in one run
  SLOW_MEMBERS : false; -- the root may time out before a child has sent
  NO_ABORT     : true;  -- check that no chunk ends by a local abort or tree error
  HELD         : true;  -- an abort NACK with the held flag set never toggles
  HOLD_OFF     : true;  -- no toggle within one parent timeout of the last
  GEN_CHECK    : true;  -- a partial one generation behind leaves the port bit
  REACK_BOTH   : true;  -- a second acknowledgement leaves on both parent ports
  REPLAY_BOTH  : true;  -- an acknowledgement timer replay leaves on both links
  COUNT_ALL    : false; -- busy NACKs and held aborts count against the retries
  WRAP_CHECK   : true;  -- check that every partial of the newest generation moves the port bit

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  child_t  : 0..1;
  link_t   : 0..1;
  gen_t    : 0..3;
  chunk_t  : 0..CHUNKS-1;
  count_t  : 0..CAPACITY;
  retry_t  : 0..RETRIES;
  rretry_t : 0..ROOT_RETRIES;
  use_t    : 0..CHUNKS;
  tally_t  : 0..7;

  leaf_state_t : enum { L_NONE, L_ACCUM, L_WAIT, L_DELAY, L_DONE };
  root_state_t : enum { R_FREE, R_ACCEPT, R_RETAINED };
  dir_t        : enum { UP, DOWN };
  down_t       : enum { D_RESULT, D_BUSY, D_ABORT, D_ABORT_HELD };
  reply_kind_t : enum { Q_RESULT, Q_ABORT, Q_ABORT_HELD };

  leaf_chunk_t : record
    state   : leaf_state_t;
    sent    : boolean;   -- a partial left
    retries : retry_t;   -- defined while the slot waits
    link    : link_t;    -- uplink of the last send, defined while the slot waits
    partial : boolean;   -- partial queued
    plink   : link_t;    -- its uplink, defined while queued
    pgen    : gen_t;     -- its generation, defined while queued
    ack     : array [link_t] of boolean;
    hit     : boolean;   -- a partial met the retained result since the last send
  end;

  leaf_t : record
    current    : link_t;
    gen        : gen_t;
    hold       : boolean;   -- hold-off after a toggle or LINK
    toggles    : tally_t;
    chunk      : array [chunk_t] of leaf_chunk_t;
    tree_error : boolean;
  end;

  reply_t : record
    queued : boolean;
    link   : link_t;    -- defined while queued
    both   : boolean;   -- a copy goes on the other link as well
  end;

  root_chunk_t : record
    state   : root_state_t;
    done    : boolean;
    formed  : boolean;
    got     : array [child_t] of boolean;   -- defined while accepting
    acked   : array [child_t] of boolean;   -- defined while retained
    retries : rretry_t;                     -- defined while retained
  end;

  root_t : record
    chunk      : array [chunk_t] of root_chunk_t;
    reply      : array [child_t] of array [chunk_t] of array [reply_kind_t] of reply_t;
    busy       : array [child_t] of array [chunk_t] of array [link_t] of boolean;
    port_bit   : array [child_t] of link_t;
    port_gen   : array [child_t] of gen_t;
    tree_error : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  leaf     : array [child_t] of leaf_t;
  root     : root_t;
  partials : array [child_t] of array [link_t] of array [chunk_t] of array [gen_t] of count_t;
  acks     : array [child_t] of array [link_t] of array [chunk_t] of count_t;
  down     : array [child_t] of array [link_t] of array [down_t] of array [chunk_t] of count_t;
  failed   : array [child_t] of array [link_t] of array [dir_t] of boolean;
  failures : 0..FAILURES;
  losses   : 0..LOSSES;
  links    : 0..LINKS;
  lost     : array [child_t] of tally_t;   -- packets of the edge lost on working links

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function up_load(l : child_t; k : link_t) : 0..2*CHUNKS*5*CAPACITY;
var n : 0..2*CHUNKS*5*CAPACITY;
begin
  n := 0;
  for c : chunk_t do
    n := n + acks[l][k][c];
    for g : gen_t do
      n := n + partials[l][k][c][g];
    end;
  end;
  return n;
end;

function down_load(l : child_t; k : link_t) : 0..4*CHUNKS*CAPACITY;
var n : 0..4*CHUNKS*CAPACITY;
begin
  n := 0;
  for d : down_t do
    for c : chunk_t do
      n := n + down[l][k][d][c];
    end;
  end;
  return n;
end;

function partial_in_flight(l : child_t; c : chunk_t) : boolean;
begin
  return leaf[l].chunk[c].partial |
         exists k : link_t do exists g : gen_t do partials[l][k][c][g] > 0 end end;
end;

-- Nothing of chunk c is in flight or queued between the root and child l
function quiet(l : child_t; c : chunk_t) : boolean;
begin
  return !partial_in_flight(l, c) &
         (forall k : link_t do acks[l][k][c] = 0 & !leaf[l].chunk[c].ack[k] end) &
         (forall k : link_t do forall d : down_t do down[l][k][d][c] = 0 end end) &
         (forall q : reply_kind_t do !root.reply[l][c][q].queued end) &
         (forall k : link_t do !root.busy[l][c][k] end);
end;

-- The scanner has resent every waiting slot last sent on the other link
function scanned(l : child_t) : boolean;
begin
  return forall c : chunk_t do
           leaf[l].chunk[c].state != L_WAIT | leaf[l].chunk[c].partial |
           leaf[l].chunk[c].link = leaf[l].current
         end;
end;

-- Nothing of child l is in flight, and the root holds no accepting slot
function group_quiet(l : child_t) : boolean;
begin
  return forall c : chunk_t do quiet(l, c) & root.chunk[c].state != R_ACCEPT end;
end;

-- No partial of child l of an older generation is queued or in flight
function fresh(l : child_t) : boolean;
begin
  return forall c : chunk_t do
           (!leaf[l].chunk[c].partial | leaf[l].chunk[c].pgen = leaf[l].gen) &
           forall k : link_t do
             forall g : gen_t do g = leaf[l].gen | partials[l][k][c][g] = 0 end
           end
         end;
end;

function leaf_holds(l : child_t; c : chunk_t) : boolean;
begin
  return leaf[l].chunk[c].state = L_ACCUM | leaf[l].chunk[c].state = L_WAIT |
         leaf[l].chunk[c].state = L_DELAY;
end;

function leaf_waits(l : child_t; c : chunk_t) : boolean;
begin
  return leaf[l].chunk[c].state = L_WAIT | leaf[l].chunk[c].state = L_DELAY;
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

function may_allocate(in_use : use_t; c : chunk_t; base : use_t) : boolean;
begin
  if in_use >= SLOTS then
    return false;
  end;
  return in_use < QUOTA | c = base;
end;

function edge_whole(l : child_t) : boolean;
begin
  return forall k : link_t do forall d : dir_t do !failed[l][k][d] end end;
end;

procedure clear_leaf_chunk(l : child_t; c : chunk_t);
begin
  undefine leaf[l].chunk[c].retries;
  undefine leaf[l].chunk[c].link;
  undefine leaf[l].chunk[c].plink;
  undefine leaf[l].chunk[c].pgen;
  leaf[l].chunk[c].partial := false;
end;

procedure clear_root_chunk(c : chunk_t);
begin
  undefine root.chunk[c].got;
  undefine root.chunk[c].acked;
  undefine root.chunk[c].retries;
  root.chunk[c].state := R_FREE;
end;

-- A queued reply keeps the link it was queued for
procedure queue_reply(l : child_t; c : chunk_t; q : reply_kind_t; k : link_t; both : boolean);
begin
  if !root.reply[l][c][q].queued then
    root.reply[l][c][q].queued := true;
    root.reply[l][c][q].link := k;
    root.reply[l][c][q].both := both;
  end;
end;

-- ----------------------------------------------------------------------------
-- Leaf uplink
-- ----------------------------------------------------------------------------

-- Every send takes the current uplink and generation at its request
procedure request_partial(l : child_t; c : chunk_t);
begin
  leaf[l].chunk[c].partial := true;
  leaf[l].chunk[c].plink := leaf[l].current;
  leaf[l].chunk[c].pgen := leaf[l].gen;
  leaf[l].chunk[c].link := leaf[l].current;
  leaf[l].chunk[c].hit := false;
end;

procedure switch_uplink(l : child_t; k : link_t);
begin
  leaf[l].current := k;
  leaf[l].gen := (leaf[l].gen + 1) % 4;
  leaf[l].hold := HOLD_OFF;
end;

procedure toggle(l : child_t);
begin
  switch_uplink(l, 1 - leaf[l].current);
  if leaf[l].toggles < 7 then
    leaf[l].toggles := leaf[l].toggles + 1;
  end;
end;

procedure local_abort(l : child_t; c : chunk_t);
begin
  leaf[l].chunk[c].state := L_NONE;
  leaf[l].tree_error := true;
  clear_leaf_chunk(l, c);
end;

-- Timeouts and aborts without the held flag may toggle and are counted. The
-- event that ends the chunk locally leaves the uplink alone.
procedure leaf_event(l : child_t; c : chunk_t; evidence : boolean; counted : boolean;
                     state : leaf_state_t);
begin
  if counted | COUNT_ALL then
    if leaf[l].chunk[c].retries = RETRIES then
      local_abort(l, c);
      return;
    end;
    leaf[l].chunk[c].retries := leaf[l].chunk[c].retries + 1;
  end;
  if evidence & leaf[l].chunk[c].link = leaf[l].current & !leaf[l].hold then
    toggle(l);
  end;
  leaf[l].chunk[c].state := state;
  if state = L_WAIT then
    request_partial(l, c);
  end;
end;

ruleset l : child_t; c : chunk_t do
  rule "first member of a leaf chunk allocates"
    leaf[l].chunk[c].state = L_NONE &
    may_allocate(leaf_in_use(l), c, leaf_base(l))
  ==>
  begin
    leaf[l].chunk[c].state := L_ACCUM;
  end;

  rule "last member added, partial sent"
    leaf[l].chunk[c].state = L_ACCUM
  ==>
  begin
    leaf[l].chunk[c].state := L_WAIT;
    leaf[l].chunk[c].sent := true;
    leaf[l].chunk[c].retries := 0;
    request_partial(l, c);
  end;

  rule "leaf sends its partial"
    leaf[l].chunk[c].partial &
    (failed[l][leaf[l].chunk[c].plink][UP] | up_load(l, leaf[l].chunk[c].plink) < CAPACITY)
  ==>
  var k : link_t;
      g : gen_t;
  begin
    k := leaf[l].chunk[c].plink;
    g := leaf[l].chunk[c].pgen;
    leaf[l].chunk[c].partial := false;
    undefine leaf[l].chunk[c].plink;
    undefine leaf[l].chunk[c].pgen;
    if !failed[l][k][UP] then
      partials[l][k][c][g] := partials[l][k][c][g] + 1;
    end;
  end;

  -- The parent's timeout comes first while it holds the partial, and its
  -- acknowledgement timer comes first once a resend met the retained
  -- result. Every waiting timer of the group restarts at or after the last
  -- toggle, so a parent timeout ends the hold-off. The scanner acts within
  -- cycles of a toggle, and a link's delay is far below the parent timeout,
  -- so the scanner is done and no older partial is on its way.
  rule "parent timeout"
    leaf[l].chunk[c].state = L_WAIT & quiet(l, c) & fresh(l) & scanned(l) &
    !(root.chunk[c].state = R_ACCEPT & root.chunk[c].got[l]) &
    !(root.chunk[c].state = R_RETAINED & !root.chunk[c].acked[l] & leaf[l].chunk[c].hit)
  ==>
  begin
    leaf[l].hold := false;
    leaf_event(l, c, true, true, L_WAIT);
  end;

  rule "busy delay ends"
    leaf[l].chunk[c].state = L_DELAY
  ==>
  begin
    leaf[l].chunk[c].state := L_WAIT;
    request_partial(l, c);
  end;

  rule "scanner resends a slot last sent on the other link"
    leaf[l].chunk[c].state = L_WAIT & !leaf[l].chunk[c].partial &
    leaf[l].chunk[c].link != leaf[l].current
  ==>
  begin
    request_partial(l, c);
  end;
end;

ruleset l : child_t; c : chunk_t; k : link_t do
  rule "leaf sends an acknowledgement"
    leaf[l].chunk[c].ack[k] & (failed[l][k][UP] | up_load(l, k) < CAPACITY)
  ==>
  begin
    leaf[l].chunk[c].ack[k] := false;
    if !failed[l][k][UP] then
      acks[l][k][c] := acks[l][k][c] + 1;
    end;
  end;
end;

ruleset l : child_t do
  -- A late abort that answers a send on the old link arrives inside the
  -- hold-off, because it lasts longer than the parent's timeout and the
  -- round trip
  rule "hold-off ends"
    leaf[l].hold & group_quiet(l) & scanned(l)
  ==>
  begin
    leaf[l].hold := false;
  end;
end;

ruleset l : child_t; k : link_t; d : down_t; c : chunk_t do
  rule "leaf takes a packet from the parent"
    down[l][k][d][c] > 0
  ==>
  var state : leaf_state_t;
  begin
    down[l][k][d][c] := down[l][k][d][c] - 1;
    state := leaf[l].chunk[c].state;

    assert leaf[l].chunk[c].sent | d = D_ABORT | d = D_ABORT_HELD
           "parent answers a chunk the leaf never sent";
    switch d
    case D_RESULT:
      if state = L_WAIT | state = L_DELAY then
        assert root.chunk[c].formed "result that the root never formed taken";
        leaf[l].chunk[c].state := L_DONE;
        leaf[l].chunk[c].ack[leaf[l].current] := true;
        clear_leaf_chunk(l, c);
      elsif state = L_DONE then
        if REACK_BOTH then
          leaf[l].chunk[c].ack[0] := true;
          leaf[l].chunk[c].ack[1] := true;
        else
          leaf[l].chunk[c].ack[leaf[l].current] := true;
        end;
      end;
    case D_BUSY:
      if state = L_WAIT then
        leaf_event(l, c, false, false, L_DELAY);
      end;
    case D_ABORT:
      if state = L_WAIT | state = L_DELAY then
        leaf_event(l, c, true, true, L_WAIT);
      end;
    case D_ABORT_HELD:
      if state = L_WAIT | state = L_DELAY then
        leaf_event(l, c, !HELD, !HELD, L_WAIT);
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Root
-- ----------------------------------------------------------------------------

procedure root_replay(c : chunk_t; timer : boolean);
begin
  if exists ch : child_t do
       !root.chunk[c].acked[ch] & root.reply[ch][c][Q_RESULT].queued
     end then
    return;
  end;
  if root.chunk[c].retries = ROOT_RETRIES then
    root.chunk[c].done := true;
    root.tree_error := true;
    clear_root_chunk(c);
  else
    root.chunk[c].retries := root.chunk[c].retries + 1;
    for ch : child_t do
      if !root.chunk[c].acked[ch] then
        queue_reply(ch, c, Q_RESULT, root.port_bit[ch], timer & REPLAY_BOTH);
      end;
    end;
  end;
end;

procedure root_complete(c : chunk_t);
begin
  assert !root.chunk[c].formed "chunk completed twice";
  root.chunk[c].formed := true;
  for ch : child_t do
    queue_reply(ch, c, Q_RESULT, root.port_bit[ch], false);
  end;
  undefine root.chunk[c].got;
  root.chunk[c].state := R_RETAINED;
  root.chunk[c].retries := 0;
  for ch : child_t do
    root.chunk[c].acked[ch] := false;
  end;
end;

-- Every partial that passes ingress moves the port bit, unless it is one
-- generation behind the stored one
procedure port_bit_update(ch : child_t; k : link_t; g : gen_t);
var behind : 0..3;
begin
  behind := (leaf[ch].gen + 4 - root.port_gen[ch]) % 4;
  if !GEN_CHECK | (root.port_gen[ch] + 4 - g) % 4 != 1 then
    root.port_bit[ch] := k;
    root.port_gen[ch] := g;
  end;
  assert (leaf[ch].gen + 4 - root.port_gen[ch]) % 4 <= behind | LINKS > 0
         "port bit moved back to an older generation";
  assert root.port_gen[ch] = leaf[ch].gen | g != leaf[ch].gen | !WRAP_CHECK
         "partial of the current generation left the port bit behind";
end;

ruleset ch : child_t; k : link_t; c : chunk_t; g : gen_t do
  rule "root takes a partial"
    partials[ch][k][c][g] > 0
  ==>
  begin
    partials[ch][k][c][g] := partials[ch][k][c][g] - 1;
    port_bit_update(ch, k, g);

    if root.chunk[c].state = R_RETAINED then
      leaf[ch].chunk[c].hit := true;
      root_replay(c, false);
    elsif root.chunk[c].done then
      -- late
    elsif root.chunk[c].state = R_ACCEPT then
      if !root.chunk[c].got[ch] then
        root.chunk[c].got[ch] := true;
        if forall other : child_t do root.chunk[c].got[other] end then
          root_complete(c);
        end;
      end;
    elsif !may_allocate(root_in_use(), c, root_base()) then
      -- busy NACKs leave on the arrival port
      root.busy[ch][c][k] := true;
    else
      root.chunk[c].state := R_ACCEPT;
      for other : child_t do
        root.chunk[c].got[other] := other = ch;
      end;
    end;
  end;
end;

ruleset ch : child_t; k : link_t; c : chunk_t do
  rule "root takes an acknowledgement"
    acks[ch][k][c] > 0
  ==>
  begin
    acks[ch][k][c] := acks[ch][k][c] - 1;
    if root.chunk[c].state = R_RETAINED then
      root.chunk[c].acked[ch] := true;
      if forall other : child_t do root.chunk[c].acked[other] end then
        root.chunk[c].done := true;
        clear_root_chunk(c);
      end;
    else
      assert root.chunk[c].formed "acknowledgement of a result never sent";
    end;
  end;
end;

ruleset c : chunk_t do
  -- The root's timeout exceeds the round trip and the busy delay, so it
  -- fires only once nothing of a missing child is on its way, and that
  -- child's partial is lost or, with slow members, not yet sent
  rule "root timeout aborts the chunk"
    root.chunk[c].state = R_ACCEPT &
    exists ch : child_t do
      !root.chunk[c].got[ch] & quiet(ch, c) &
      (SLOW_MEMBERS | leaf[ch].chunk[c].state = L_WAIT)
    end
  ==>
  begin
    for ch : child_t do
      if root.chunk[c].got[ch] then
        queue_reply(ch, c, Q_ABORT_HELD, root.port_bit[ch], false);
      else
        queue_reply(ch, c, Q_ABORT, root.port_bit[ch], false);
      end;
    end;
    clear_root_chunk(c);
  end;

  -- The retained life exceeds a child's parent timeout and two round trips.
  -- The timer therefore takes its last replay, or ends the chunk, only once
  -- every child still waiting has timed out and met the retained result.
  rule "acknowledgement timer expires"
    root.chunk[c].state = R_RETAINED &
    (forall l : child_t do quiet(l, c) end) &
    (root.chunk[c].retries + 1 < ROOT_RETRIES |
     forall l : child_t do
       root.chunk[c].acked[l] | !leaf_waits(l, c) | leaf[l].chunk[c].hit
     end)
  ==>
  begin
    for l : child_t do
      leaf[l].chunk[c].hit := false;
    end;
    root_replay(c, true);
  end;
end;

ruleset ch : child_t; c : chunk_t; q : reply_kind_t do
  rule "root sends to a child"
    root.reply[ch][c][q].queued &
    (failed[ch][root.reply[ch][c][q].link][DOWN] |
     down_load(ch, root.reply[ch][c][q].link) < CAPACITY)
  ==>
  var k : link_t;
      d : down_t;
  begin
    k := root.reply[ch][c][q].link;
    if root.reply[ch][c][q].both then
      root.reply[ch][c][q].link := 1 - k;
      root.reply[ch][c][q].both := false;
    else
      root.reply[ch][c][q].queued := false;
      undefine root.reply[ch][c][q].link;
      undefine root.reply[ch][c][q].both;
    end;
    switch q
    case Q_RESULT:
      d := D_RESULT;
    case Q_ABORT:
      d := D_ABORT;
    case Q_ABORT_HELD:
      d := D_ABORT_HELD;
    end;
    if !failed[ch][k][DOWN] then
      down[ch][k][d][c] := down[ch][k][d][c] + 1;
    end;
  end;
end;

ruleset ch : child_t; c : chunk_t; k : link_t do
  rule "root sends a busy NACK"
    root.busy[ch][c][k] & (failed[ch][k][DOWN] | down_load(ch, k) < CAPACITY)
  ==>
  begin
    root.busy[ch][c][k] := false;
    if !failed[ch][k][DOWN] then
      down[ch][k][D_BUSY][c] := down[ch][k][D_BUSY][c] + 1;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Links
-- ----------------------------------------------------------------------------

ruleset l : child_t; k : link_t; d : dir_t do
  rule "link fails for good"
    failures > 0 & !failed[l][k][d] & (!EDGE0_ONLY | l = 0) &
    (!ONE_WORKS | forall e : dir_t do !failed[l][1-k][e] end)
  ==>
  begin
    failures := failures - 1;
    failed[l][k][d] := true;
    for c : chunk_t do
      if d = UP then
        acks[l][k][c] := 0;
        for g : gen_t do
          partials[l][k][c][g] := 0;
        end;
      else
        for e : down_t do
          down[l][k][e][c] := 0;
        end;
      end;
    end;
  end;
end;

ruleset l : child_t; k : link_t; c : chunk_t; g : gen_t do
  rule "partial lost"
    losses > 0 & partials[l][k][c][g] > 0
  ==>
  begin
    losses := losses - 1;
    lost[l] := lost[l] + 1;
    partials[l][k][c][g] := partials[l][k][c][g] - 1;
  end;
end;

ruleset l : child_t; k : link_t; c : chunk_t do
  rule "acknowledgement lost"
    losses > 0 & acks[l][k][c] > 0
  ==>
  begin
    losses := losses - 1;
    lost[l] := lost[l] + 1;
    acks[l][k][c] := acks[l][k][c] - 1;
  end;
end;

ruleset l : child_t; k : link_t; d : down_t; c : chunk_t do
  rule "packet to a child lost"
    losses > 0 & down[l][k][d][c] > 0
  ==>
  begin
    losses := losses - 1;
    lost[l] := lost[l] + 1;
    down[l][k][d][c] := down[l][k][d][c] - 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

ruleset l : child_t do
  rule "LINK command moves the uplink"
    links > 0
  ==>
  begin
    links := links - 1;
    switch_uplink(l, 1 - leaf[l].current);
  end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate
begin
  for l : child_t do
    leaf[l].current := 0;
    leaf[l].gen := 0;
    leaf[l].hold := false;
    leaf[l].toggles := 0;
    leaf[l].tree_error := false;
    lost[l] := 0;
    root.port_bit[l] := 0;
    root.port_gen[l] := 0;
    for c : chunk_t do
      leaf[l].chunk[c].state := L_NONE;
      leaf[l].chunk[c].sent := false;
      leaf[l].chunk[c].hit := false;
      clear_leaf_chunk(l, c);
      for k : link_t do
        leaf[l].chunk[c].ack[k] := false;
        acks[l][k][c] := 0;
        for g : gen_t do
          partials[l][k][c][g] := 0;
        end;
        for d : down_t do
          down[l][k][d][c] := 0;
        end;
      end;
      for q : reply_kind_t do
        root.reply[l][c][q].queued := false;
        undefine root.reply[l][c][q].link;
        undefine root.reply[l][c][q].both;
      end;
      for k : link_t do
        root.busy[l][c][k] := false;
      end;
    end;
    for k : link_t do
      for d : dir_t do
        failed[l][k][d] := false;
      end;
    end;
  end;
  for c : chunk_t do
    clear_root_chunk(c);
    root.chunk[c].done := false;
    root.chunk[c].formed := false;
  end;
  root.tree_error := false;
  failures := FAILURES;
  losses := LOSSES;
  links := LINKS;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "quota respected at the leaves"
  forall l : child_t do leaf_in_use(l) <= QUOTA + 1 end;

invariant "quota respected at the root"
  root_in_use() <= QUOTA + 1;

invariant "leaf done only after the root formed its result"
  forall l : child_t do
    forall c : chunk_t do
      leaf[l].chunk[c].state = L_DONE -> root.chunk[c].formed
    end
  end;

invariant "retained result only for a formed chunk"
  forall c : chunk_t do
    root.chunk[c].state = R_RETAINED -> root.chunk[c].formed
  end;

invariant "no local abort or tree error while one link of each edge works"
  NO_ABORT ->
  (!root.tree_error & forall l : child_t do !leaf[l].tree_error end);

-- Every uplink change flips the link and moves the generation by one
invariant "port bit names the link of its generation"
  forall l : child_t do
    root.port_bit[l] = root.port_gen[l] % 2 & leaf[l].current = leaf[l].gen % 2
  end;

invariant "partial more than one generation old on its way"
  LINKS = 0 ->
  forall l : child_t do
    forall c : chunk_t do
      (!leaf[l].chunk[c].partial | (leaf[l].gen + 4 - leaf[l].chunk[c].pgen) % 4 <= 1) &
      forall k : link_t do
        forall g : gen_t do
          partials[l][k][c][g] = 0 | (leaf[l].gen + 4 - g) % 4 <= 1
        end
      end
    end
  end;

invariant "toggle without a lost packet while both links work"
  forall l : child_t do
    edge_whole(l) & LINKS = 0 & !SLOW_MEMBERS -> leaf[l].toggles <= lost[l]
  end;

liveness "every chunk ends at every leaf"
  root.tree_error |
  forall l : child_t do
    forall c : chunk_t do leaf[l].chunk[c].state = L_DONE end
  end;
