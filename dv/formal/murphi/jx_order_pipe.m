-- ============================================================================
-- jx_order_pipe.m : stage-two pipeline and loss skip, one rule per SC
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
-- LOSSY_IN is the number of inputs that may lose a copy. With 2 the low
-- class has no copies, which keeps the run within five minutes.
const
  LOSSY_IN    : 1;
  NUM_IN      : 2;
  NUM_MB      : 2;
  NUM_CLASS   : 2;
  MB_CELLS    : 2;
  HIGH_0      : 3;
  TRICKLE     : 2;
  TOTAL_LOW   : (LOSSY_IN = 2 ? 0 : 1);
  SEQ_TOP     : 3;
  SHARED      : 1;
  CLASS_LIMIT : 1;
  OB_SLOTS    : 3;
  LOST_MAX    : 2;
  LOSS_SC     : 2;
  WAIT_BOUND  : (LOSSY_IN = 2 ? 11 : 10);
  IDLE_BOUND  : 3;
  STAMP_TOP   : NUM_MB * MB_CELLS + NUM_IN;
  NO_PICK     : NUM_MB;
  ENTRY_KEYS  : NUM_IN * SEQ_TOP * (STAMP_TOP + 1) * 4;
  VOQ_KEYS    : (MB_CELLS + 1) * 8 * ENTRY_KEYS * ENTRY_KEYS;
  CLASS_SIDE  : (MB_CELLS + 1) * (MB_CELLS + 1) * 4;
  SIDE_KEYS   : CLASS_SIDE * CLASS_SIDE * 256 * 4;

type
  in_t    : 0..NUM_IN-1;
  mb_t    : 0..NUM_MB-1;
  class_t : 0..NUM_CLASS-1;
  seq_t   : 0..SEQ_TOP-1;
  cnt_t   : 0..SEQ_TOP;
  pos_t   : 0..MB_CELLS-1;
  len_t   : 0..MB_CELLS;
  slot_t  : 0..OB_SLOTS-1;
  timer_t : 0..LOSS_SC;
  stamp_t : 0..STAMP_TOP;
  pick_t  : 0..NO_PICK;

  -- The stamp is the rank of the write SC among the stamps still held
  copy_t : record
    inp   : in_t;
    seq   : seq_t;
    stamp : stamp_t;
    kill  : boolean;
    anon  : boolean;
  end;

  -- Head flags: ok is in order, behind or anonymous, and fresh means that
  -- the flags were compared with the current expected number of the pair
  voq_t : record
    len   : len_t;
    entry : array [pos_t] of copy_t;
    ok    : boolean;
    ahead : boolean;
    fresh : boolean;
  end;

  tag_t : record
    valid : boolean;
    inp   : in_t;
    cls   : class_t;
    seq   : seq_t;
    token : boolean;
  end;

var
  -- Middle buffers
  voq          : array [mb_t] of array [class_t] of voq_t;

  -- Matcher
  count        : array [mb_t] of array [class_t] of len_t;
  diag         : mb_t;
  gnt_valid    : boolean;
  gnt_mb       : mb_t;
  gnt_class    : class_t;
  shared_used  : 0..SHARED;
  shared_class : array [class_t] of 0..SHARED;
  reserve_used : array [class_t] of boolean;
  reserve_ptr  : array [class_t] of mb_t;
  reserve_pick : array [class_t] of pick_t;

  -- Output
  expected     : array [in_t] of array [class_t] of cnt_t;
  held         : array [slot_t] of tag_t;
  released     : array [class_t] of 0..OB_SLOTS;
  lost         : array [in_t] of array [class_t] of 0..LOST_MAX;
  timer        : array [in_t] of array [class_t] of timer_t;
  snap         : array [class_t] of array [mb_t] of len_t;
  covered      : array [in_t] of array [class_t] of boolean;
  drained      : array [in_t] of array [class_t] of boolean;
  own_seen     : array [in_t] of array [class_t] of array [mb_t] of boolean;
  ev_valid     : array [in_t] of array [class_t] of boolean;
  ev_stamp     : array [in_t] of array [class_t] of stamp_t;
  newer        : array [in_t] of array [class_t] of array [mb_t] of boolean;

  -- Stimulus and checker
  created      : array [in_t] of array [class_t] of cnt_t;
  last_out     : array [in_t] of array [class_t] of cnt_t;
  killed       : array [in_t] of boolean;
  kill_live    : array [in_t] of boolean;
  kill_class   : array [in_t] of class_t;
  kill_seq     : array [in_t] of seq_t;
  kill_anon    : array [in_t] of boolean;
  wait_sc      : array [in_t] of 0..WAIT_BOUND+1;
  idle_sc      : 0..IDLE_BOUND+1;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function pair_total(i : in_t; c : class_t) : cnt_t;
begin
  if c = 1 then return TOTAL_LOW; endif;
  if i = 0 then return HIGH_0; endif;
  return TRICKLE;
end;

function mb_cells(m : mb_t) : 0..MB_CELLS * NUM_CLASS;
begin
  return voq[m][0].len + voq[m][1].len;
end;

function granted(m : mb_t; c : class_t) : boolean;
begin
  return gnt_valid & gnt_mb = m & gnt_class = c;
end;

-- Copies of class c written into m and not yet filed. Between SCs a granted
-- copy is still the head of its VOQ.
function occ(m : mb_t; c : class_t) : len_t;
begin
  return voq[m][c].len;
end;

function held_tags() : 0..OB_SLOTS;
var n : 0..OB_SLOTS;
begin
  n := 0;
  for s : slot_t do
    if held[s].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function occupied() : 0..OB_SLOTS * 3;
begin
  return held_tags() + released[0] + released[1];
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

function shared_free(c : class_t) : boolean;
begin
  return shared_used < SHARED & shared_class[c] < CLASS_LIMIT;
end;

function reserve_ok(m : mb_t; c : class_t) : boolean;
begin
  return voq[m][c].len > 0 & !granted(m, c) & voq[m][c].ok;
end;

function is_destroyed(i : in_t; c : class_t; q : cnt_t) : boolean;
begin
  return kill_live[i] & kill_class[i] = c & kill_seq[i] = q;
end;

-- New head after a link into an empty VOQ or an unlink
procedure new_head(m : mb_t; c : class_t);
begin
  voq[m][c].ok    := false;
  voq[m][c].ahead := false;
  voq[m][c].fresh := false;
  if voq[m][c].len > 0 then
    if voq[m][c].entry[0].anon then
      voq[m][c].ok    := true;
      voq[m][c].fresh := true;
    endif;
  endif;
end;

procedure unlink(m : mb_t; c : class_t);
begin
  for k := 0 to MB_CELLS-2 do
    voq[m][c].entry[k] := voq[m][c].entry[k+1];
  endfor;
  undefine voq[m][c].entry[MB_CELLS-1];
  voq[m][c].len := voq[m][c].len - 1;
  new_head(m, c);
end;

-- Broadcast of one pair's expected number. Heads of the pair answer with
-- their flags, and every head with a good descriptor, granted or not, with
-- its stamp. A VOQ in delivery answers with its next head, as a compare
-- after the unlink would.
procedure compare_pair(i : in_t; c : class_t; e : cnt_t);
var h : copy_t;
begin
  for m : mb_t do
    if voq[m][c].len > 0 & !granted(m, c) then
      h := voq[m][c].entry[0];
      if !h.anon & h.inp = i then
        voq[m][c].ok    := h.seq <= e;
        voq[m][c].ahead := h.seq > e;
        voq[m][c].fresh := true;
        if h.seq > e then
          own_seen[i][c][m] := true;
          if !ev_valid[i][c] | h.stamp < ev_stamp[i][c] then
            ev_valid[i][c] := true;
            ev_stamp[i][c] := h.stamp;
          endif;
        endif;
      endif;
    endif;
  endfor;

  -- Heads written no earlier than the oldest later copy
  if ev_valid[i][c] then
    for m : mb_t do
      if voq[m][c].len > 0 then
        h := voq[m][c].entry[0];
        if !h.anon & ev_stamp[i][c] <= h.stamp then
          newer[i][c][m] := true;
        endif;
      endif;
    endfor;
  endif;
end;

procedure return_credit(c : class_t);
begin
  if reserve_used[c] then
    reserve_used[c] := false;
  else
    assert shared_class[c] > 0 "credit returned that was never taken";
    shared_class[c] := shared_class[c] - 1;
    shared_used := shared_used - 1;
  endif;
end;

-- Every consumed number is the next one of its pair
procedure consume(i : in_t; c : class_t; q : cnt_t);
begin
  assert q = last_out[i][c] "copy consumed twice or out of order";
  last_out[i][c] := q + 1;
end;

procedure clear_tag(t : slot_t);
begin
  held[t].valid := false;
  undefine held[t].inp;
  undefine held[t].cls;
  undefine held[t].seq;
  undefine held[t].token;
end;

-- Expected step and chain release of the held tags that follow. A step
-- makes every earlier answer of the pair's heads stale.
procedure step_expected(i : in_t; c : class_t);
var more : boolean;
begin
  more := true;
  while more do
    expected[i][c] := expected[i][c] + 1;
    for m : mb_t do
      own_seen[i][c][m] := false;
      newer[i][c][m]    := false;
    endfor;
    ev_valid[i][c] := false;
    undefine ev_stamp[i][c];
    for m : mb_t do
      if voq[m][c].len > 0 then
        if !voq[m][c].entry[0].anon & voq[m][c].entry[0].inp = i then
          voq[m][c].fresh := false;
        endif;
      endif;
    endfor;
    more := false;
    for t : slot_t do
      if !more & held[t].valid then
        if held[t].inp = i & held[t].cls = c & held[t].seq = expected[i][c] then
          consume(i, c, held[t].seq);
          if held[t].token then
            return_credit(c);
          else
            released[c] := released[c] + 1;
          endif;
          clear_tag(t);
          more := true;
        endif;
      endif;
    endfor;
  endwhile;
end;

-- Arrival at the end of the delivery SC
procedure file_copy(cp : copy_t; c : class_t);
var i : in_t;
var placed : boolean;
begin
  i := cp.inp;
  if cp.anon then
    assert lost[i][c] < LOST_MAX "lost-copy count overflow";
    lost[i][c] := lost[i][c] + 1;
    return_credit(c);
  elsif cp.seq = expected[i][c] then
    consume(i, c, cp.seq);
    if cp.kill then
      return_credit(c);
    else
      released[c] := released[c] + 1;
    endif;
    step_expected(i, c);
  elsif cp.seq > expected[i][c] then
    placed := false;
    for t : slot_t do
      if !placed & !held[t].valid then
        held[t].valid := true;
        held[t].inp   := i;
        held[t].cls   := c;
        held[t].seq   := cp.seq;
        held[t].token := cp.kill;
        placed := true;
      endif;
    endfor;
    assert placed "held-tag array overflow";
  else
    error "good copy discarded as late";
  endif;
end;

-- A skipped number must have no copy queued, in delivery or still to be
-- written
procedure check_skip(i : in_t; c : class_t; q : cnt_t; rd_valid : boolean;
                     rd : copy_t; rd_cls : class_t);
begin
  assert is_destroyed(i, c, q) & kill_anon[i]
    "loss skip of a number whose copy can still arrive";
  assert q < created[i][c] "loss skip of a copy not yet written";
  for m : mb_t do
    for k : pos_t do
      if k < voq[m][c].len then
        assert !(voq[m][c].entry[k].inp = i & voq[m][c].entry[k].seq = q)
          "loss skip of a queued copy";
      endif;
    endfor;
  endfor;
  if rd_valid then
    assert !(rd_cls = c & rd.inp = i & rd.seq = q)
      "loss skip of a copy in delivery";
  endif;
end;

-- ----------------------------------------------------------------------------
-- Loss skip
-- ----------------------------------------------------------------------------
-- Evidence of a later copy: a held tag, or a head reported ahead since the
-- last step. The chain release ends within its SC, so every pair is settled
-- between SCs.
function waiting(i : in_t; c : class_t) : boolean;
begin
  for t : slot_t do
    if held[t].valid then
      if held[t].inp = i & held[t].cls = c then
        return true;
      endif;
    endif;
  endfor;
  for m : mb_t do
    if own_seen[i][c][m] then return true; endif;
  endfor;
  return false;
end;

-- Buffer m cannot hold the expected copy of the pair: snapshot filed, an
-- own copy seen ahead at its head, a head written no earlier than the
-- oldest later copy, or its head ahead for a settled pair without a loss
function clear_for(i : in_t; c : class_t; m : mb_t) : boolean;
var j : in_t;
begin
  if snap[c][m] = 0 | own_seen[i][c][m] | newer[i][c][m] then
    return true;
  endif;
  if voq[m][c].len > 0 & !granted(m, c) then
    j := voq[m][c].entry[0].inp;
    if !voq[m][c].entry[0].anon & j != i & lost[j][c] = 0 &
       voq[m][c].fresh & voq[m][c].ahead then
      return true;
    endif;
  endif;
  return false;
end;

function all_clear(i : in_t; c : class_t) : boolean;
begin
  for m : mb_t do
    if !clear_for(i, c, m) then return false; endif;
  endfor;
  return true;
end;

-- Decided on the state at the start of the SC, so ahead of its filing
function drain_skip(i : in_t; c : class_t) : boolean;
begin
  return lost[i][c] > 0 & waiting(i, c) & timer[i][c] = LOSS_SC &
         drained[i][c];
end;

-- Nothing left that the stage could move
function quiescent() : boolean;
begin
  if gnt_valid | occupied() != 0 then return false; endif;
  for m : mb_t do
    for c : class_t do
      if voq[m][c].len > 0 then return false; endif;
    endfor;
  endfor;
  return true;
end;

-- ----------------------------------------------------------------------------
-- Choices of one SC
-- ----------------------------------------------------------------------------
-- Write code w: 0 none, else class (w-1)/2 into buffer (w-1)%2
function write_ok(i : in_t; w : 0..4) : boolean;
var c : class_t;
var m : mb_t;
begin
  if w = 0 then return true; endif;
  c := (w - 1) / 2;
  m := (w - 1) % 2;
  return created[i][c] < pair_total(i, c) & mb_cells(m) < MB_CELLS;
end;

-- ----------------------------------------------------------------------------
-- Canonical forms
-- ----------------------------------------------------------------------------
function tag_key(t : tag_t) : 0..255;
begin
  if !t.valid then return 255; endif;
  return t.cls * 64 + t.inp * 16 + t.seq * 4 + (t.token ? 1 : 0);
end;

-- The two buffers are interchangeable when the diagonal, the reserve
-- pointers, the picks and the grant are mirrored with them. The mirror
-- image whose buffer 0 has the smaller key is kept, which needs keys that
-- tell every buffer state apart. Written for NUM_MB = 2.
function entry_key(e : copy_t) : 0..ENTRY_KEYS-1;
begin
  return ((e.inp * SEQ_TOP + e.seq) * (STAMP_TOP + 1) + e.stamp) * 4 +
         (e.kill ? 2 : 0) + (e.anon ? 1 : 0);
end;

function voq_key(m : mb_t; c : class_t) : 0..VOQ_KEYS-1;
var n : 0..VOQ_KEYS-1;
begin
  n := voq[m][c].len * 8 + (voq[m][c].ok ? 4 : 0) +
       (voq[m][c].ahead ? 2 : 0) + (voq[m][c].fresh ? 1 : 0);
  for k : pos_t do
    n := n * ENTRY_KEYS;
    if k < voq[m][c].len then
      n := n + entry_key(voq[m][c].entry[k]);
    endif;
  endfor;
  return n;
end;

function side_key(m : mb_t) : 0..SIDE_KEYS-1;
var n : 0..SIDE_KEYS-1;
begin
  n := 0;
  for c : class_t do
    n := n * (MB_CELLS + 1) + count[m][c];
    n := n * (MB_CELLS + 1) + snap[c][m];
    n := n * 2 + (reserve_ptr[c] = m ? 1 : 0);
    n := n * 2 + (reserve_pick[c] = m ? 1 : 0);
  endfor;
  for i : in_t do
    for c : class_t do
      n := n * 4 + (own_seen[i][c][m] ? 2 : 0) + (newer[i][c][m] ? 1 : 0);
    endfor;
  endfor;
  n := n * 2 + (diag = m ? 1 : 0);
  n := n * 2 + (gnt_valid ? (gnt_mb = m ? 1 : 0) : 0);
  return n;
end;

function mirror_smaller() : boolean;
begin
  for c : class_t do
    if voq_key(0, c) != voq_key(1, c) then
      return voq_key(1, c) < voq_key(0, c);
    endif;
  endfor;
  return side_key(1) < side_key(0);
end;

procedure mirror();
var v : voq_t;
var n : len_t;
var b : boolean;
begin
  for c : class_t do
    v := voq[0][c]; voq[0][c] := voq[1][c]; voq[1][c] := v;
    n := count[0][c]; count[0][c] := count[1][c]; count[1][c] := n;
    n := snap[c][0]; snap[c][0] := snap[c][1]; snap[c][1] := n;
    reserve_ptr[c] := NUM_MB - 1 - reserve_ptr[c];
    if reserve_pick[c] != NO_PICK then
      reserve_pick[c] := NUM_MB - 1 - reserve_pick[c];
    endif;
  endfor;
  for i : in_t do
    for c : class_t do
      b := own_seen[i][c][0];
      own_seen[i][c][0] := own_seen[i][c][1];
      own_seen[i][c][1] := b;
      b := newer[i][c][0];
      newer[i][c][0] := newer[i][c][1];
      newer[i][c][1] := b;
    endfor;
  endfor;
  diag := NUM_MB - 1 - diag;
  if gnt_valid then
    gnt_mb := NUM_MB - 1 - gnt_mb;
  endif;
end;

procedure canon();
var t : tag_t;
begin
  for pass : slot_t do
    for k := 0 to OB_SLOTS-2 do
      if tag_key(held[k]) > tag_key(held[k+1]) then
        t := held[k]; held[k] := held[k+1]; held[k+1] := t;
      endif;
    endfor;
  endfor;
  if mirror_smaller() then
    mirror();
  endif;
end;

-- A pair that has no loss and can lose no more copies never waits, so its
-- evidence is dropped to keep the state space small. Only a pair with more
-- than one copy can see a later copy, so stamps of a class without such a
-- pair are dropped too, as is the stamp of an anonymous copy, which no
-- compare can read.
function may_lose(i : in_t; c : class_t) : boolean;
begin
  if lost[i][c] > 0 then return true; endif;
  if kill_live[i] then
    return kill_anon[i] & kill_class[i] = c & kill_seq[i] >= expected[i][c];
  endif;
  return !killed[i] & i < LOSSY_IN & created[i][c] < pair_total(i, c);
end;

function class_stamped(c : class_t) : boolean;
begin
  for i : in_t do
    if may_lose(i, c) & pair_total(i, c) > 1 then return true; endif;
  endfor;
  return false;
end;

-- The pick is read only by the next match, and only while the reserved
-- slot is free, the shared pool is closed to its class and the picked head
-- can be requested. The pointer of a class whose copies are all filed is
-- never read again, and the high class carries the endless trickle.
function class_done(c : class_t) : boolean;
begin
  if c = 0 then return false; endif;
  for m : mb_t do
    if voq[m][c].len > 0 then return false; endif;
  endfor;
  for i : in_t do
    if created[i][c] < pair_total(i, c) then return false; endif;
  endfor;
  return true;
end;

procedure forget();
var stamped : array [class_t] of boolean;
var m       : mb_t;
begin
  for c : class_t do
    if reserve_pick[c] != NO_PICK then
      m := reserve_pick[c];
      if reserve_used[c] | shared_free(c) | count[m][c] = 0 |
         !reserve_ok(m, c) then
        reserve_pick[c] := NO_PICK;
      endif;
    endif;
    if class_done(c) then
      reserve_ptr[c] := 0;
    endif;
  endfor;
  for c : class_t do
    stamped[c] := class_stamped(c);
  endfor;
  for i : in_t do
    for c : class_t do
      if !may_lose(i, c) then
        for m : mb_t do
          own_seen[i][c][m] := false;
          newer[i][c][m]    := false;
        endfor;
        ev_valid[i][c] := false;
        undefine ev_stamp[i][c];
      endif;
    endfor;
  endfor;
  for m : mb_t do
    for c : class_t do
      for k : pos_t do
        if k < voq[m][c].len then
          if !stamped[c] | voq[m][c].entry[k].anon then
            voq[m][c].entry[k].stamp := 0;
          endif;
        endif;
      endfor;
    endfor;
  endfor;
end;

-- Stamps are kept as ranks, so only their order is stored. A new write
-- is later than every stamp held.
function next_stamp() : stamp_t;
var top : stamp_t;
var any : boolean;
begin
  any := false;
  top := 0;
  for m : mb_t do
    for c : class_t do
      for k : pos_t do
        if k < voq[m][c].len then
          if !any | voq[m][c].entry[k].stamp > top then
            top := voq[m][c].entry[k].stamp;
          endif;
          any := true;
        endif;
      endfor;
    endfor;
  endfor;
  for i : in_t do
    for c : class_t do
      if ev_valid[i][c] then
        if !any | ev_stamp[i][c] > top then
          top := ev_stamp[i][c];
        endif;
        any := true;
      endif;
    endfor;
  endfor;
  if !any then return 0; endif;
  assert top < STAMP_TOP "stamp range exceeded";
  return top + 1;
end;

-- Dropped stamps stay 0 and take no rank
procedure renumber();
var live    : array [class_t] of array [mb_t] of array [pos_t] of boolean;
var stamped : boolean;
var used    : array [stamp_t] of boolean;
var rank    : array [stamp_t] of stamp_t;
var n       : stamp_t;
begin
  for v : stamp_t do used[v] := false; endfor;
  for c : class_t do
    stamped := class_stamped(c);
    for m : mb_t do
      for k : pos_t do
        live[c][m][k] := false;
        if k < voq[m][c].len & stamped then
          live[c][m][k] := !voq[m][c].entry[k].anon;
        endif;
        if live[c][m][k] then
          used[voq[m][c].entry[k].stamp] := true;
        endif;
      endfor;
    endfor;
  endfor;
  for i : in_t do
    for c : class_t do
      if ev_valid[i][c] then used[ev_stamp[i][c]] := true; endif;
    endfor;
  endfor;
  n := 0;
  for v : stamp_t do
    rank[v] := n;
    if used[v] & n < STAMP_TOP then n := n + 1; endif;
  endfor;
  for c : class_t do
    for m : mb_t do
      for k : pos_t do
        if live[c][m][k] then
          voq[m][c].entry[k].stamp := rank[voq[m][c].entry[k].stamp];
        endif;
      endfor;
    endfor;
  endfor;
  for i : in_t do
    for c : class_t do
      if ev_valid[i][c] then
        ev_stamp[i][c] := rank[ev_stamp[i][c]];
      endif;
    endfor;
  endfor;
end;

-- The trickle is numbered from its expected number, so its counters stay
-- small however long it runs
procedure rebase();
var shift : cnt_t;
begin
  shift := expected[1][0];
  if shift > 0 then
    assert last_out[1][0] = shift "trickle skipped a number";
    expected[1][0] := 0;
    last_out[1][0] := 0;
    created[1][0]  := created[1][0] - shift;
    for m : mb_t do
      for k : pos_t do
        if k < voq[m][0].len then
          if voq[m][0].entry[k].inp = 1 then
            voq[m][0].entry[k].seq := voq[m][0].entry[k].seq - shift;
          endif;
        endif;
      endfor;
    endfor;
    for t : slot_t do
      if held[t].valid then
        if held[t].inp = 1 & held[t].cls = 0 then
          held[t].seq := held[t].seq - shift;
        endif;
      endif;
    endfor;
    if kill_live[1] & kill_class[1] = 0 then
      if kill_seq[1] < shift then
        kill_live[1] := false;
        undefine kill_class[1];
        undefine kill_seq[1];
        undefine kill_anon[1];
      else
        kill_seq[1] := kill_seq[1] - shift;
      endif;
    endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- One scheduling cycle g
-- ----------------------------------------------------------------------------
-- w0, w1 : copy written by input 0 and 1
-- k0, k1 : 0 none, 1 the input's copy loses its data, 2 its descriptor
-- eg     : 0 egress stalls, else it reads a cell of class eg-1
ruleset w0 : 0..4; w1 : 0..4; k0 : 0..2; k1 : 0..2; eg : 0..2 do
  rule "scheduling cycle"
    (k1 = 0 | (LOSSY_IN = 2 & w1 != 0 & !killed[1])) &
    (k0 = 0 | (w0 != 0 & !killed[0])) &
    (eg = 0 | released[eg - 1] > 0) &
    (w0 = 0 | w1 = 0 | (w0 - 1) % 2 != (w1 - 1) % 2) &
    write_ok(0, w0) & write_ok(1, w1)
  ==>
  var skips    : array [in_t] of array [class_t] of boolean;
  var waits    : array [in_t] of array [class_t] of boolean;
  var old_exp  : array [in_t] of array [class_t] of cnt_t;
  var new_req  : boolean;
  var new_mb   : mb_t;
  var new_cls  : class_t;
  var new_rsv  : boolean;
  var pick     : array [class_t] of pick_t;
  var rd       : copy_t;
  var rd_cls   : class_t;
  var rd_mb    : mb_t;
  var rd_valid : boolean;
  var stalled  : boolean;
  var moved    : boolean;
  var start    : boolean;
  var c        : class_t;
  var m        : mb_t;
  var w        : 0..4;
  var kl       : 0..2;
  var q        : cnt_t;
  var st       : stamp_t;
  begin
    -- Decisions on the state at the start of the SC
    for i2 : in_t do
      for c2 : class_t do
        skips[i2][c2]   := drain_skip(i2, c2);
        waits[i2][c2]   := lost[i2][c2] > 0 & waiting(i2, c2);
        old_exp[i2][c2] := expected[i2][c2];
      endfor;
    endfor;
    stalled := eg = 0 & released[0] + released[1] > 0;

    -- Reserve pick for M_(g+1)
    for c2 : class_t do
      pick[c2] := NO_PICK;
      for d : mb_t do
        m := (reserve_ptr[c2] + d) % NUM_MB;
        if pick[c2] = NO_PICK & reserve_ok(m, c2) then
          pick[c2] := m;
        endif;
      endfor;
    endfor;

    -- Match M_g: high class over the diagonals from diag, then low class.
    -- The reserved slot goes only to the pick loaded in the last SC.
    new_req := false;
    for c2 : class_t do
      for d : mb_t do
        m := (diag + d) % NUM_MB;
        if !new_req & count[m][c2] > 0 &
           (shared_free(c2) |
            (!reserve_used[c2] & reserve_ok(m, c2) &
             reserve_pick[c2] = m)) then
          new_req := true;
          new_mb  := m;
          new_cls := c2;
        endif;
      endfor;
    endfor;
    new_rsv := false;
    if new_req then
      assert voq[new_mb][new_cls].len > (granted(new_mb, new_cls) ? 1 : 0)
        "VOQ granted for a cell that an earlier match already granted";
      if shared_free(new_cls) then
        shared_used := shared_used + 1;
        shared_class[new_cls] := shared_class[new_cls] + 1;
      else
        reserve_used[new_cls] := true;
        new_rsv := true;
      endif;
      count[new_mb][new_cls] := count[new_mb][new_cls] - 1;
    endif;

    -- Delivery of M_(g-1): read and unlink the head
    rd_valid := gnt_valid;
    if gnt_valid then
      assert voq[gnt_mb][gnt_class].len > 0 "grant of an empty VOQ";
      rd     := voq[gnt_mb][gnt_class].entry[0];
      rd_cls := gnt_class;
      rd_mb  := gnt_mb;
      unlink(gnt_mb, gnt_class);
    endif;

    -- Broadcast round during the SC, against the expected numbers of the SC
    for i2 : in_t do
      for c2 : class_t do
        compare_pair(i2, c2, old_exp[i2][c2]);
      endfor;
    endfor;

    -- Egress read of a released cell frees its slot
    if eg != 0 then
      released[eg - 1] := released[eg - 1] - 1;
      return_credit(eg - 1);
    endif;

    -- Loss skip in phases 0 to 3, ahead of the filing
    for i2 : in_t do
      for c2 : class_t do
        if skips[i2][c2] then
          q := expected[i2][c2];
          check_skip(i2, c2, q, rd_valid, rd, rd_cls);
          consume(i2, c2, q);
          lost[i2][c2] := lost[i2][c2] - 1;
          step_expected(i2, c2);
        endif;
      endfor;
    endfor;

    -- Filing at the end of the SC, which counts the snapshot down
    if rd_valid then
      file_copy(rd, rd_cls);
      if snap[rd_cls][rd_mb] > 0 then
        snap[rd_cls][rd_mb] := snap[rd_cls][rd_mb] - 1;
      endif;
    endif;

    -- Loss timers restart only on a step of their own pair
    for i2 : in_t do
      for c2 : class_t do
        if expected[i2][c2] != old_exp[i2][c2] then
          timer[i2][c2] := 0;
        elsif waits[i2][c2] & timer[i2][c2] < LOSS_SC then
          timer[i2][c2] := timer[i2][c2] + 1;
        endif;
        if lost[i2][c2] = 0 then
          timer[i2][c2] := 0;
        endif;
      endfor;
    endfor;

    -- Copy writes, linked by the end of the SC, with the stamp of the SC
    st := next_stamp();
    for i2 : in_t do
      w  := (i2 = 0 ? w0 : w1);
      kl := (i2 = 0 ? k0 : k1);
      if w != 0 then
        c := (w - 1) / 2;
        m := (w - 1) % 2;
        voq[m][c].entry[voq[m][c].len].inp     := i2;
        voq[m][c].entry[voq[m][c].len].seq     := created[i2][c];
        voq[m][c].entry[voq[m][c].len].kill    := kl != 0;
        voq[m][c].entry[voq[m][c].len].anon    := kl = 2;
        voq[m][c].entry[voq[m][c].len].stamp   := st;
        if kl != 0 then
          killed[i2]     := true;
          kill_live[i2]  := true;
          kill_class[i2] := c;
          kill_seq[i2]   := created[i2][c];
          kill_anon[i2]  := kl = 2;
        endif;
        voq[m][c].len := voq[m][c].len + 1;
        if voq[m][c].len = 1 then
          new_head(m, c);
        endif;
        created[i2][c] := created[i2][c] + 1;
        count[m][c] := count[m][c] + 1;
      endif;
    endfor;

    -- Grant of M_g is held in SC g+1 and clears the head flags
    gnt_valid := new_req;
    if new_req then
      gnt_mb    := new_mb;
      gnt_class := new_cls;
      voq[new_mb][new_cls].ok    := false;
      voq[new_mb][new_cls].ahead := false;
      voq[new_mb][new_cls].fresh := false;
    else
      undefine gnt_mb;
      undefine gnt_class;
    endif;
    diag := (diag + 1) % NUM_MB;
    for c2 : class_t do
      reserve_pick[c2] := pick[c2];
    endfor;

    -- The pointer is kept as it will be at the start of SC g+1, past the
    -- buffer that M_g granted the reserved slot
    if new_rsv then
      reserve_ptr[new_cls] := (new_mb + 1) % NUM_MB;
    endif;

    -- Drains: a step ends the pair's cover, a covered pair with every buffer
    -- clear is drained, and a new drain starts for any pair that waits with
    -- a loss and is neither drained nor covered. Earlier covers stay and take
    -- the new snapshot.
    for i2 : in_t do
      for c2 : class_t do
        if expected[i2][c2] != old_exp[i2][c2] then
          covered[i2][c2] := false;
          drained[i2][c2] := false;
        endif;
      endfor;
    endfor;
    for c2 : class_t do
      for i2 : in_t do
        if covered[i2][c2] & !drained[i2][c2] & all_clear(i2, c2) then
          drained[i2][c2] := true;
        endif;
      endfor;
      start := false;
      for i2 : in_t do
        if lost[i2][c2] > 0 & waiting(i2, c2) &
           !drained[i2][c2] & !covered[i2][c2] then
          covered[i2][c2] := true;
          start := true;
        endif;
      endfor;
      if start then
        for m2 : mb_t do
          snap[c2][m2] := occ(m2, c2);
        endfor;
      endif;
    endfor;

    -- Idle flags of empty VOQs
    for m2 : mb_t do
      for c2 : class_t do
        if voq[m2][c2].len = 0 then
          voq[m2][c2].ok    := false;
          voq[m2][c2].ahead := false;
          voq[m2][c2].fresh := false;
        endif;
      endfor;
    endfor;

    -- Snapshots of a class without a cover are idle
    for c2 : class_t do
      start := false;
      for i2 : in_t do
        if covered[i2][c2] then start := true; endif;
      endfor;
      if !start then
        for m2 : mb_t do
          snap[c2][m2] := 0;
        endfor;
      endif;
    endfor;

    -- SCs that a pair with a destroyed descriptor has waited since its
    -- last step. SCs in which the egress stalls are not counted.
    for i2 : in_t do
      if kill_live[i2] & kill_anon[i2] then
        c := kill_class[i2];
        if expected[i2][c] != old_exp[i2][c] | lost[i2][c] = 0 then
          wait_sc[i2] := 0;
        elsif waits[i2][c] & !stalled & wait_sc[i2] <= WAIT_BOUND then
          wait_sc[i2] := wait_sc[i2] + 1;
        endif;
      else
        wait_sc[i2] := 0;
      endif;
    endfor;

    -- SCs in which nothing moved although something is outstanding
    moved := new_req | rd_valid | eg != 0;
    for i2 : in_t do
      for c2 : class_t do
        if skips[i2][c2] then moved := true; endif;
      endfor;
    endfor;
    if moved | stalled | quiescent() then
      idle_sc := 0;
    elsif idle_sc <= IDLE_BOUND then
      idle_sc := idle_sc + 1;
    endif;

    rebase();
    forget();
    renumber();
    canon();
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for m : mb_t do
    for c : class_t do
      voq[m][c].len := 0;
      undefine voq[m][c].entry;
      voq[m][c].ok    := false;
      voq[m][c].ahead := false;
      voq[m][c].fresh := false;
      count[m][c] := 0;
      snap[c][m]  := 0;
    endfor;
  endfor;
  diag := 0;
  gnt_valid := false;
  undefine gnt_mb;
  undefine gnt_class;
  shared_used := 0;
  for c : class_t do
    shared_class[c] := 0;
    reserve_used[c] := false;
    reserve_ptr[c]  := 0;
    reserve_pick[c] := NO_PICK;
    released[c]     := 0;
  endfor;
  for i : in_t do
    for c : class_t do
      expected[i][c] := 0;
      lost[i][c]     := 0;
      timer[i][c]    := 0;
      covered[i][c]  := false;
      drained[i][c]  := false;
      created[i][c]  := 0;
      last_out[i][c] := 0;
      for m : mb_t do
        own_seen[i][c][m] := false;
        newer[i][c][m]    := false;
      endfor;
      ev_valid[i][c] := false;
      undefine ev_stamp[i][c];
    endfor;
    killed[i]    := false;
    kill_live[i] := false;
    undefine kill_class[i];
    undefine kill_seq[i];
    undefine kill_anon[i];
    wait_sc[i] := 0;
  endfor;
  for s : slot_t do
    clear_tag(s);
  endfor;
  idle_sc := 0;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "credits equal occupied slots plus copies in flight"
  held_credits() = occupied() + (gnt_valid ? 1 : 0);

invariant "output buffer never overflows"
  occupied() + (gnt_valid ? 1 : 0) <= OB_SLOTS;

invariant "loss skip within its bound of egress SCs"
  forall i : in_t do wait_sc[i] <= WAIT_BOUND endforall;

invariant "no SC run without progress while copies are outstanding"
  idle_sc <= IDLE_BOUND;
