-- ============================================================================
-- kay_acc_pipeline.m
-- Accumulator bank pipeline, forwarding and row blocking
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Configuration
-- ----------------------------------------------------------------------------

const
  MEMBERS      : 3;     -- contributions per accumulator row
  ROWS         : 2;     -- accumulator rows of the bank
  LANES        : 2;     -- lanes, also the rotation period
  BANK_LANE    : 0;     -- lane connected to the bank at phase 0
  WRITE_STAGE  : 6;     -- cycles from issue to the write stage
  BLOCK_WINDOW : 2;     -- cycles a row stays blocked after an issue
  SELECT_LATE  : false; -- operand mux inside adder stage 1, not before it
  HISTORY      : 2;     -- write history entries
  BUBBLES      : true;  -- a lane may skip its turn
  STALL_LIMIT  : 1;     -- turns a lane may lose to blocking in a row

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  member_t : 0..MEMBERS-1;
  row_t    : 0..ROWS-1;
  lane_t   : 0..LANES-1;
  count_t  : 0..MEMBERS;
  stage_t  : 1..WRITE_STAGE;
  hist_t   : 1..HISTORY;
  position_t : 0..MEMBERS-1;
  stall_t  : 0..STALL_LIMIT+1;

  -- A row value is the set of contributions it holds. Junk stands for
  -- whatever the SRAM held before the first write.
  value_t : record
    holds : array [member_t] of boolean;
    junk  : boolean;
  end;

  op_t : record
    valid  : boolean;
    row    : row_t;
    member : member_t;
    first  : boolean;
    final  : boolean;
    summed : boolean;
    data   : value_t;
  end;

  write_t : record
    valid : boolean;
    row   : row_t;
    data  : value_t;
  end;

  lane_state_t : record
    order : array [position_t] of member_t;
    count : 0..MEMBERS;
    stall : stall_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  phase    : lane_t;
  arrived  : array [member_t] of boolean;
  issued   : array [member_t] of array [row_t] of boolean;
  lane     : array [lane_t] of lane_state_t;
  counter  : array [row_t] of count_t;
  pipe     : array [stage_t] of op_t;
  history  : array [hist_t] of write_t;
  sram     : array [row_t] of value_t;
  result   : array [row_t] of value_t;
  finished : array [row_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function lane_of(m : member_t) : lane_t;
begin
  return m % LANES;
end;

function connected_lane(p : lane_t) : lane_t;
begin
  -- lane l reaches bank (l + t) mod LANES, and this is bank 0
  return (LANES - p + BANK_LANE) % LANES;
end;

function blocked(r : row_t) : boolean;
begin
  for k : stage_t do
    if k <= BLOCK_WINDOW & pipe[k].valid then
      if pipe[k].row = r then
        return true;
      end;
    end;
  end;
  return false;
end;

function empty_value() : value_t;
var v : value_t;
begin
  for m : member_t do
    v.holds[m] := false;
  end;
  v.junk := false;
  return v;
end;

function add(a : value_t; m : member_t) : value_t;
var v : value_t;
begin
  v := a;
  assert !v.holds[m] "contribution added twice";
  v.holds[m] := true;
  return v;
end;

function complete(v : value_t) : boolean;
begin
  return !v.junk & forall m : member_t do v.holds[m] end;
end;

-- Youngest older write to the row that the op's SRAM read missed, from the
-- sources the operand mux can reach in its cycle.
procedure select_operand(k : stage_t);
var found : boolean;
    v     : value_t;
begin
  alias op : pipe[k] do
    if op.first then
      v := empty_value();
    else
      found := false;
      if !SELECT_LATE then
        if pipe[5].valid & !pipe[5].final & pipe[5].row = op.row then
          v := pipe[5].data;
          found := true;
        end;
      end;
      if !found & pipe[6].valid & !pipe[6].final & pipe[6].row = op.row then
        v := pipe[6].data;
        found := true;
      end;
      for j : hist_t do
        if !found & history[j].valid & history[j].row = op.row then
          v := history[j].data;
          found := true;
        end;
      end;
      if !found then
        v := op.data;
      end;
    end;
    op.data := add(v, op.member);
    op.summed := true;
  end;
end;

function issued_count(r : row_t) : count_t;
var n : count_t;
begin
  n := 0;
  for m : member_t do
    if issued[m][r] then
      n := n + 1;
    end;
  end;
  return n;
end;

function eligible(m : member_t; r : row_t) : boolean;
begin
  return arrived[m] & !issued[m][r] & !blocked(r);
end;

function lane_has_work(l : lane_t) : boolean;
begin
  return exists s : position_t do
    s < lane[l].count & exists r : row_t do !issued[lane[l].order[s]][r] end
  end;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle of the bank
-- ----------------------------------------------------------------------------

procedure clock(skip : boolean);
var l      : lane_t;
    chosen : boolean;
    m      : member_t;
    r      : row_t;
    issue  : op_t;
    write  : write_t;
begin
  l := connected_lane(phase);

  -- operand select
  if SELECT_LATE then
    if pipe[3].valid then
      select_operand(3);
    end;
  else
    if pipe[2].valid then
      select_operand(2);
    end;
  end;

  -- lane choice, oldest packet first, then lowest row
  chosen := false;
  if !skip then
    for s : position_t do
      if !chosen & s < lane[l].count then
        for rr : row_t do
          if !chosen & eligible(lane[l].order[s], rr) then
            m := lane[l].order[s];
            r := rr;
            chosen := true;
          end;
        end;
      end;
    end;
  end;

  -- progress measure
  if chosen | skip then
    lane[l].stall := 0;
  elsif lane_has_work(l) then
    lane[l].stall := lane[l].stall + 1;
    assert lane[l].stall <= STALL_LIMIT "lane starved by row blocking";
  end;

  -- issue: counter read and increment, SRAM read of the old word
  undefine issue;
  issue.valid := false;
  if chosen then
    issue.valid := true;
    issue.row := r;
    issue.member := m;
    issue.first := counter[r] = 0;
    counter[r] := counter[r] + 1;
    issue.final := counter[r] = MEMBERS;
    issue.summed := false;
    issue.data := sram[r];
    issued[m][r] := true;
  end;

  -- write stage
  undefine write;
  write.valid := false;
  if pipe[WRITE_STAGE].valid then
    alias op : pipe[WRITE_STAGE] do
      assert op.summed "op reached the write stage without an operand";
      if op.final then
        assert complete(op.data) "final row misses a contribution";
        result[op.row] := op.data;
        finished[op.row] := true;
      else
        sram[op.row] := op.data;
        write.valid := true;
        write.row := op.row;
        write.data := op.data;
      end;
    end;
  end;

  -- shift history and pipeline
  for j := HISTORY to 2 by -1 do
    history[j] := history[j - 1];
  end;
  history[1] := write;
  for k := WRITE_STAGE to 2 by -1 do
    pipe[k] := pipe[k - 1];
  end;
  pipe[1] := issue;

  phase := (phase + 1) % LANES;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------

startstate
begin
  phase := 0;
  undefine lane;
  for l : lane_t do
    lane[l].count := 0;
    lane[l].stall := 0;
  end;
  for m : member_t do
    arrived[m] := false;
    for r : row_t do
      issued[m][r] := false;
    end;
  end;
  for r : row_t do
    counter[r] := 0;
    sram[r] := empty_value();
    sram[r].junk := true;
    finished[r] := false;
  end;
  undefine result;
  undefine pipe;
  for k : stage_t do
    pipe[k].valid := false;
  end;
  undefine history;
  for j : hist_t do
    history[j].valid := false;
  end;
end;

ruleset m : member_t do
  rule "packet arrives"
    !arrived[m]
  ==>
  begin
    alias ln : lane[lane_of(m)] do
      ln.order[ln.count] := m;
      ln.count := ln.count + 1;
    end;
    arrived[m] := true;
  end;
end;

rule "cycle"
  true
==>
begin
  clock(false);
end;

rule "cycle with a bubble"
  BUBBLES
==>
begin
  clock(true);
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "finished row holds every contribution once"
  forall r : row_t do
    finished[r] -> complete(result[r])
  end;

invariant "arrival counter counts issued ops"
  forall r : row_t do
    counter[r] = issued_count(r)
  end;

liveness "every row finishes"
  forall r : row_t do finished[r] end;
