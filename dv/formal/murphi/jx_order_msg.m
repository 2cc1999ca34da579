-- ============================================================================
-- jx_order_msg.m : stage-two ordering and credit protocol, message level
-- ============================================================================
-- Two inputs, two middle buffers, one output, two classes, an output buffer of
-- one shared slot and one reserved slot per class, and at most one destroyed
-- copy. In the high class input 0 sends three copies and input 1 two; in the
-- low class input 1 sends one.
-- Every step is one message or one local action, taken in any order.

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NUM_IN      : 2;
  NUM_MB      : 2;
  NUM_CLASS   : 2;
  TOTAL       : 3;
  TOTAL_LOW   : 1;
  VOQ_DEPTH   : 2;
  SHARED      : 1;
  OB_SLOTS    : 3;
  KILL_BUDGET : 1;

type
  in_t    : 0..NUM_IN-1;
  mb_t    : 0..NUM_MB-1;
  class_t : 0..NUM_CLASS-1;
  seq_t   : 0..TOTAL-1;
  cnt_t   : 0..TOTAL;
  slot_t  : 0..OB_SLOTS-1;
  depth_t : 0..VOQ_DEPTH;
  fate_t  : enum { PENDING, DELIVERED, KILLED, LATE };

  copy_t : record
    inp  : in_t;
    seq  : seq_t;
    kill : boolean;
    anon : boolean;
  end;

  -- Head flags live with the head entry only
  voq_t : record
    count : depth_t;
    entry : array [0..VOQ_DEPTH-1] of copy_t;
    ok    : boolean;
    seen  : boolean;
  end;

  flight_t : record
    valid : boolean;
    cls   : class_t;
    cp    : copy_t;
  end;

  tag_t : record
    valid : boolean;
    inp   : in_t;
    cls   : class_t;
    seq   : seq_t;
    token : boolean;
  end;

var
  created      : array [in_t] of array [class_t] of cnt_t;
  voq          : array [mb_t] of array [class_t] of voq_t;
  flight       : array [slot_t] of flight_t;
  shared_used  : 0..SHARED;
  shared_class : array [class_t] of 0..SHARED;
  reserve_used : array [class_t] of boolean;
  credit_ret   : array [class_t] of 0..OB_SLOTS;
  expected     : array [in_t] of array [class_t] of cnt_t;
  held         : array [slot_t] of tag_t;
  released     : array [class_t] of 0..OB_SLOTS;
  lost         : array [in_t] of array [class_t] of 0..KILL_BUDGET;
  kills_left   : 0..KILL_BUDGET;
  fate         : array [in_t] of array [class_t] of array [seq_t] of fate_t;
  anon_killed  : array [in_t] of array [class_t] of array [seq_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function pair_total(i : in_t; c : class_t) : cnt_t;
begin
  if c = 1 then
    if i = 0 then return 0; endif;
    return TOTAL_LOW;
  endif;
  if i = 0 then return TOTAL; endif;
  return TOTAL - 1;
end;

function occupied() : 0..OB_SLOTS * 3;
var n : 0..OB_SLOTS * 3;
begin
  n := 0;
  for s : slot_t do
    if held[s].valid then n := n + 1; endif;
    if flight[s].valid then n := n + 1; endif;
  endfor;
  for c : class_t do
    n := n + released[c] + credit_ret[c];
  endfor;
  return n;
end;

function held_credits() : 0..OB_SLOTS;
var n : 0..OB_SLOTS;
begin
  n := shared_used;
  for c : class_t do
    if reserve_used[c] then n := n + 1; endif;
  endfor;
  return n;
end;

function free_flight() : 0..OB_SLOTS;
begin
  for s : slot_t do
    if !flight[s].valid then return s; endif;
  endfor;
  error "no free delivery slot although a credit was held";
  return 0;
end;

function free_tag() : 0..OB_SLOTS;
begin
  for s : slot_t do
    if !held[s].valid then return s; endif;
  endfor;
  error "held-tag array full although a credit was held";
  return 0;
end;

procedure clear_copy(var cp : copy_t);
begin
  undefine cp;
end;

procedure pop_head(m : mb_t; c : class_t);
begin
  for k := 0 to VOQ_DEPTH-2 do
    voq[m][c].entry[k] := voq[m][c].entry[k+1];
  endfor;
  undefine voq[m][c].entry[VOQ_DEPTH-1];
  voq[m][c].count := voq[m][c].count - 1;
  voq[m][c].ok    := false;
  voq[m][c].seen  := false;
  if voq[m][c].count > 0 then
    voq[m][c].ok := voq[m][c].entry[0].anon;
  endif;
end;

procedure free_slot(c : class_t);
begin
  credit_ret[c] := credit_ret[c] + 1;
end;

-- Head flags of every VOQ of the pair go stale when its expected number steps
procedure expected_step(i : in_t; c : class_t);
begin
  expected[i][c] := expected[i][c] + 1;
  for m : mb_t do
    if voq[m][c].count > 0 then
      if voq[m][c].entry[0].inp = i then
        voq[m][c].seen := false;
      endif;
    endif;
  endfor;
end;

procedure deliver(i : in_t; c : class_t; s : seq_t);
begin
  assert fate[i][c][s] = PENDING "copy delivered twice";
  for q : seq_t do
    if q < s then
      assert fate[i][c][q] != PENDING "copy delivered out of order";
    endif;
  endfor;
  fate[i][c][s] := DELIVERED;
end;

-- ----------------------------------------------------------------------------
-- Canonical order of the delivery and held-tag arrays, so that the same set
-- in another order is one state
-- ----------------------------------------------------------------------------
function flight_key(f : flight_t) : 0..255;
begin
  if !f.valid then return 255; endif;
  return f.cls * 64 + f.cp.inp * 16 + f.cp.seq * 4 + (f.cp.kill ? 2 : 0) + (f.cp.anon ? 1 : 0);
end;

function tag_key(t : tag_t) : 0..255;
begin
  if !t.valid then return 255; endif;
  return t.cls * 64 + t.inp * 16 + t.seq * 4 + (t.token ? 1 : 0);
end;

procedure canon();
var f : flight_t;
var t : tag_t;
begin
  for pass : slot_t do
    for k := 0 to OB_SLOTS-2 do
      if flight_key(flight[k]) > flight_key(flight[k+1]) then
        f := flight[k]; flight[k] := flight[k+1]; flight[k+1] := f;
      endif;
      if tag_key(held[k]) > tag_key(held[k+1]) then
        t := held[k]; held[k] := held[k+1]; held[k+1] := t;
      endif;
    endfor;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Copy stage: a copy enters any middle buffer in sequence order
-- ----------------------------------------------------------------------------
ruleset i : in_t; c : class_t; m : mb_t do
  rule "copy"
    created[i][c] < pair_total(i, c) & voq[m][c].count < VOQ_DEPTH
  ==>
  var k : depth_t;
  begin
    k := voq[m][c].count;
    voq[m][c].entry[k].inp  := i;
    voq[m][c].entry[k].seq  := created[i][c];
    voq[m][c].entry[k].kill := false;
    voq[m][c].entry[k].anon := false;
    if k = 0 then
      voq[m][c].ok   := false;
      voq[m][c].seen := false;
    endif;
    voq[m][c].count := k + 1;
    created[i][c] := created[i][c] + 1;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Errors: data destroyed (token keeps its number) or descriptor destroyed
-- ----------------------------------------------------------------------------
ruleset m : mb_t; c : class_t; k : 0..VOQ_DEPTH-1; anon : boolean do
  rule "kill"
    kills_left > 0 & k < voq[m][c].count
  ==>
  begin
    voq[m][c].entry[k].kill := true;
    if anon then
      voq[m][c].entry[k].anon := true;
      anon_killed[voq[m][c].entry[k].inp][c][voq[m][c].entry[k].seq] := true;
      if k = 0 then voq[m][c].ok := true; endif;
    endif;
    kills_left := kills_left - 1;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Expected-number broadcast to the heads
-- ----------------------------------------------------------------------------
ruleset i : in_t; c : class_t; m : mb_t do
  rule "broadcast"
    voq[m][c].count > 0 & voq[m][c].entry[0].inp = i & !voq[m][c].entry[0].anon
  ==>
  begin
    if voq[m][c].entry[0].seq <= expected[i][c] then
      voq[m][c].ok := true;
    endif;
    voq[m][c].seen := true;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Matcher grant with shared or reserved credit
-- ----------------------------------------------------------------------------
ruleset m : mb_t; c : class_t do
  rule "grant"
    voq[m][c].count > 0 &
    ((shared_used < SHARED) | (!reserve_used[c] & voq[m][c].ok))
  ==>
  var s : slot_t;
  begin
    if shared_used < SHARED then
      shared_used := shared_used + 1;
      shared_class[c] := shared_class[c] + 1;
    else
      reserve_used[c] := true;
    endif;
    s := free_flight();
    flight[s].valid := true;
    flight[s].cls   := c;
    flight[s].cp    := voq[m][c].entry[0];
    pop_head(m, c);
    canon();
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Arrival at the resequencer
-- ----------------------------------------------------------------------------
ruleset s : slot_t do
  rule "arrive"
    flight[s].valid
  ==>
  var i : in_t;
  var c : class_t;
  var q : seq_t;
  var t : slot_t;
  begin
    i := flight[s].cp.inp;
    c := flight[s].cls;
    q := flight[s].cp.seq;
    if flight[s].cp.anon then
      assert lost[i][c] < KILL_BUDGET "lost-copy count overflow";
      lost[i][c] := lost[i][c] + 1;
      free_slot(c);
    elsif q = expected[i][c] then
      if flight[s].cp.kill then
        fate[i][c][q] := KILLED;
        free_slot(c);
      else
        deliver(i, c, q);
        released[c] := released[c] + 1;
      endif;
      expected_step(i, c);
    elsif q > expected[i][c] then
      t := free_tag();
      held[t].valid := true;
      held[t].inp   := i;
      held[t].cls   := c;
      held[t].seq   := q;
      held[t].token := flight[s].cp.kill;
    else
      -- Behind the expected number: only after a skip
      assert fate[i][c][q] = PENDING "late copy already delivered";
      fate[i][c][q] := LATE;
      if lost[i][c] < KILL_BUDGET then lost[i][c] := lost[i][c] + 1; endif;
      free_slot(c);
    endif;
    flight[s].valid := false;
    undefine flight[s].cls;
    clear_copy(flight[s].cp);
    canon();
  end;
endruleset;

-- Held cell or token reached by the expected number, one per step
ruleset t : slot_t do
  rule "release held"
    held[t].valid & held[t].seq = expected[held[t].inp][held[t].cls]
  ==>
  var i : in_t;
  var c : class_t;
  begin
    i := held[t].inp;
    c := held[t].cls;
    if held[t].token then
      fate[i][c][held[t].seq] := KILLED;
      free_slot(c);
    else
      deliver(i, c, held[t].seq);
      released[c] := released[c] + 1;
    endif;
    expected_step(i, c);
    held[t].valid := false;
    undefine held[t].inp;
    undefine held[t].cls;
    undefine held[t].seq;
    undefine held[t].token;
    canon();
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Egress and credit return
-- ----------------------------------------------------------------------------
ruleset c : class_t do
  rule "egress"
    released[c] > 0
  ==>
  begin
    released[c] := released[c] - 1;
    free_slot(c);
  end;

  rule "credit return"
    credit_ret[c] > 0
  ==>
  begin
    credit_ret[c] := credit_ret[c] - 1;
    if reserve_used[c] then
      reserve_used[c] := false;
    else
      assert shared_class[c] > 0 "credit returned that was never taken";
      shared_class[c] := shared_class[c] - 1;
      shared_used := shared_used - 1;
    endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Loss timer: a loss of the pair is recorded, the pair waits, no head of the
-- class can move in order, nothing of the class is in flight, and every head
-- has seen the current expected number (the timeout spans two broadcast rounds).
-- A token whose sequence number was destroyed still names its input, which is
-- kept in a separate protected array.
-- ----------------------------------------------------------------------------
function pair_waiting(i : in_t; c : class_t) : boolean;
begin
  -- A release in progress is not a wait
  for t : slot_t do
    if held[t].valid then
      if held[t].inp = i & held[t].cls = c & held[t].seq = expected[i][c] then
        return false;
      endif;
    endif;
  endfor;
  for t : slot_t do
    if held[t].valid then
      if held[t].inp = i & held[t].cls = c then return true; endif;
    endif;
  endfor;
  for m : mb_t do
    if voq[m][c].count > 0 then
      if voq[m][c].entry[0].inp = i & voq[m][c].entry[0].seq > expected[i][c] then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function class_blocked(c : class_t) : boolean;
begin
  for m : mb_t do
    if voq[m][c].count > 0 then
      if voq[m][c].ok | !voq[m][c].seen then return true; endif;
    endif;
  endfor;
  for s : slot_t do
    if flight[s].valid then
      if flight[s].cls = c then return true; endif;
    endif;
  endfor;
  return false;
end;

ruleset i : in_t; c : class_t do
  rule "loss timeout"
    lost[i][c] > 0 & expected[i][c] < pair_total(i, c) & pair_waiting(i, c) & !class_blocked(c)
  ==>
  begin
    assert anon_killed[i][c][expected[i][c]] "loss timer skipped a good copy";
    fate[i][c][expected[i][c]] := KILLED;
    lost[i][c] := lost[i][c] - 1;
    expected_step(i, c);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Completion
-- ----------------------------------------------------------------------------
function all_done() : boolean;
begin
  for i : in_t do
    for c : class_t do
      if created[i][c] < pair_total(i, c) then return false; endif;
      for q : seq_t do
        -- A destroyed last copy stays recorded until a later copy needs it
        if q < pair_total(i, c) & fate[i][c][q] = PENDING &
           !(anon_killed[i][c][q] & lost[i][c] > 0) then
          return false;
        endif;
      endfor;
    endfor;
  endfor;
  return occupied() = 0;
end;

rule "idle"
  all_done()
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for i : in_t do
    for c : class_t do
      created[i][c]  := 0;
      expected[i][c] := 0;
      for q : seq_t do
        fate[i][c][q]        := PENDING;
        anon_killed[i][c][q] := false;
      endfor;
    endfor;
  endfor;
  for m : mb_t do
    for c : class_t do
      voq[m][c].count := 0;
      undefine voq[m][c].entry;
      voq[m][c].ok   := false;
      voq[m][c].seen := false;
    endfor;
  endfor;
  for s : slot_t do
    flight[s].valid := false;
    undefine flight[s].cls;
    undefine flight[s].cp;
    held[s].valid := false;
    undefine held[s].inp;
    undefine held[s].cls;
    undefine held[s].seq;
    undefine held[s].token;
  endfor;
  shared_used := 0;
  for c : class_t do
    shared_class[c] := 0;
    reserve_used[c] := false;
    credit_ret[c]   := 0;
    released[c]     := 0;
    for i : in_t do
      lost[i][c] := 0;
    endfor;
  endfor;
  kills_left := KILL_BUDGET;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "credits cover every occupied output slot"
  held_credits() = occupied();

invariant "output buffer never overflows"
  occupied() <= OB_SLOTS;

invariant "no good copy is discarded as late"
  forall i : in_t do forall c : class_t do forall q : seq_t do
    fate[i][c][q] != LATE
  endforall endforall endforall;

liveness "every copy is eventually delivered or accounted for"
  all_done();
