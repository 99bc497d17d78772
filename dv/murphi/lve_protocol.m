-- Key switching, frame confirmation and counter reuse of one context.

const
#ifdef SMALL_FRAMES
  MAXF: 2;              -- frame counts 0 to MAXF
#else
  MAXF: 3;
#endif
  GRACE: 1;             -- US grace window in frames
  NIDX: 1;              -- block indices per frame, one block per fragment
#ifdef NO_US_TRAFFIC
  US_TRAFFIC: false;    -- broadcast context: US never carries its fragments
#else
  US_TRAFFIC: true;
#endif
#ifdef NO_ZEROIZE
  ZEROIZE: false;
#else
  ZEROIZE: true;
#endif

type
  frame_t: 0..MAXF;
  wide_t: 0..MAXF + GRACE + 2;
  index_t: 0..NIDX - 1;
  next_t: 0..NIDX;
  slot_t: 0..1;
  dir_t: 0..1;          -- 0 DS, 1 US
  -- A key is named by its slot and a generation bit that flips at every load
  -- of the slot. The name of a key two loads old is reused, and its ghost
  -- history is cleared then, because that key is held nowhere any more.
  key_t: 0..4;          -- 0 is no key, else 1 + 2 * slot + generation

  tracker_t: record
    open: boolean;
    cur: frame_t;
    seq: wide_t;
    conf: boolean;
    next: next_t;       -- end of the previous fragment in the frame
  end;

  count_t: record
    valid: boolean;
    f: frame_t;
  end;

  slot_state_t: record
    valid: boolean;
    fresh: boolean;
    key: key_t;
  end;

  mark_t: record
    valid: boolean;
    f: wide_t;
    i: next_t;
  end;

  switch_t: record
    valid: boolean;
    target: slot_t;
    f: frame_t;
    e: wide_t;
    taken: array [dir_t] of boolean;
  end;

var
  trk: array [dir_t] of tracker_t;
  confirmed: array [dir_t] of count_t;
  slots: array [slot_t] of slot_state_t;
  marks: array [slot_t] of array [dir_t] of mark_t;
  active: array [dir_t] of slot_t;
  sw: switch_t;
  generation: array [slot_t] of 0..1;

  -- ghosts
  used: array [key_t] of array [dir_t] of array [frame_t] of array [index_t] of boolean;
  retired: array [key_t] of boolean;
  loaded: boolean;      -- the last step was an accepted key load

-- HELPERS

procedure take(d: dir_t);
var old: slot_t;
begin
  old := active[d];
  sw.taken[d] := true;
  active[d] := sw.target;
  if d = 0 & old != sw.target then
    slots[old].fresh := false;
    if slots[old].key != 0 then
      retired[slots[old].key] := true;
    endif;
  endif;
end;

procedure lazy_take();
begin
  for d: dir_t do
    if sw.valid & !sw.taken[d] & confirmed[d].valid & confirmed[d].f >= sw.f then
      take(d);
    endif;
  endfor;
end;

function grace_open(): boolean;
begin
  return sw.valid & sw.taken[1] & confirmed[1].valid
         & sw.f <= confirmed[1].f & confirmed[1].f <= sw.e;
end;

function below_mark(m: mark_t; f: frame_t; i: index_t): boolean;
begin
  return m.valid & (f < m.f | (f = m.f & i < m.i));
end;

procedure advance_mark(s: slot_t; d: dir_t; f: frame_t; i: index_t);
begin
  marks[s][d].valid := true;
  if i + 1 = NIDX then
    marks[s][d].f := f + 1;
    marks[s][d].i := 0;
  else
    marks[s][d].f := f;
    marks[s][d].i := i + 1;
  endif;
end;

procedure clear_marks(s: slot_t);
begin
  for d: dir_t do
    undefine marks[s][d];
    marks[s][d].valid := false;
  endfor;
end;

procedure use_block(k: key_t; d: dir_t; f: frame_t; i: index_t);
begin
  assert k != 0 "a fragment is encrypted with no key";
  assert !used[k][d][f][i] "a counter block is used twice under one key";
  used[k][d][f][i] := true;
end;

-- FRAMER

ruleset d: dir_t; c: frame_t do
  rule "frame mark"
    var ok: boolean;
  begin
    loaded := false;
    if !trk[d].open then
      trk[d].open := true;
      trk[d].conf := false;
      trk[d].seq := (c + 1 > MAXF + GRACE + 2) ? MAXF + GRACE + 2 : c + 1;
    else
      ok := (c = trk[d].cur + 1) | (c = trk[d].seq);
      trk[d].conf := ok;
      if ok then
        trk[d].seq := c + 1;
      elsif trk[d].seq < MAXF + GRACE + 2 then
        trk[d].seq := trk[d].seq + 1;
      endif;
    endif;
    trk[d].cur := c;
    trk[d].next := 0;
    if trk[d].conf then
      confirmed[d].valid := true;
      confirmed[d].f := c;
    endif;
  end;
endruleset;

-- FRAGMENTS

ruleset i: index_t do
  rule "DS fragment"
    trk[0].open
  ==>
    var f: frame_t;
    var s: slot_t;
  begin
    loaded := false;
    f := trk[0].cur;
    if i >= trk[0].next then
      trk[0].next := i + 1;
      if trk[0].conf then
        if sw.valid & !sw.taken[0] & f >= sw.f then
          take(0);
        endif;
        s := active[0];
        if slots[s].valid & !below_mark(marks[s][0], f, i) then
          assert !retired[slots[s].key] "DS uses a retired key";
          use_block(slots[s].key, 0, f, i);
          advance_mark(s, 0, f, i);
        endif;
      endif;
    endif;
  end;
endruleset;

ruleset i: index_t; s: slot_t do
  rule "US fragment"
    US_TRAFFIC & trk[1].open
  ==>
    var f: frame_t;
    var accept: boolean;
  begin
    loaded := false;
    f := trk[1].cur;
    if i >= trk[1].next then
      trk[1].next := i + 1;
      if trk[1].conf then
        if sw.valid & !sw.taken[1] & f >= sw.f then
          take(1);
        endif;
        accept := slots[s].valid
                  & (s = active[1] | (sw.valid & sw.taken[1] & sw.f <= f & f <= sw.e));
        if accept & !below_mark(marks[s][1], f, i) then
          assert s = active[1] | (sw.f <= f & f <= sw.e) "US old slot used outside the grace window";
          use_block(slots[s].key, 1, f, i);
          advance_mark(s, 1, f, i);
        endif;
      endif;
    endif;
  end;
endruleset;

-- COMMANDS

ruleset s: slot_t do
  rule "key load"
    var k: key_t;
  begin
    loaded := false;
    lazy_take();
    if slots[s].valid & (active[0] = s | active[1] = s) then
      -- refused: in use
    elsif sw.valid & sw.target = s & !(sw.taken[0] & sw.taken[1]) then
      -- refused: pending
    elsif sw.valid & sw.taken[1] & s != active[1] & grace_open() then
      -- refused: grace
    else
      generation[s] := 1 - generation[s];
      k := 1 + 2 * s + generation[s];
      retired[k] := false;
      for d: dir_t do
        for f: frame_t do
          for i: index_t do
            used[k][d][f][i] := false;
          endfor;
        endfor;
      endfor;
      slots[s].valid := true;
      slots[s].fresh := true;
      slots[s].key := k;
      clear_marks(s);
      loaded := true;
    endif;
  end;
endruleset;

-- A switch frame leaves room above the end of the window, so that rising
-- frame counts can close it within the bounded counts of the model.
ruleset t: slot_t; f: 0..MAXF - GRACE - 1 do
  rule "announce"
  begin
    loaded := false;
    lazy_take();
    if (confirmed[0].valid & f <= confirmed[0].f) | (confirmed[1].valid & f <= confirmed[1].f) then
      -- refused: past
    elsif sw.valid & sw.taken[0] != sw.taken[1] then
      -- refused: half taken
    elsif grace_open() then
      -- refused: grace
    elsif t = active[0] | t = active[1] then
      -- refused: active
    elsif !slots[t].valid | !slots[t].fresh then
      -- refused: empty or stale
    else
      sw.valid := true;
      sw.target := t;
      sw.f := f;
      sw.e := f + GRACE;
      sw.taken[0] := false;
      sw.taken[1] := false;
    endif;
  end;
endruleset;

rule "zeroize"
  ZEROIZE
==>
begin
  loaded := false;
  for s: slot_t do
    slots[s].valid := false;
    slots[s].fresh := false;
    slots[s].key := 0;
    clear_marks(s);
  endfor;
  active[0] := 0;
  active[1] := 0;
  undefine sw;
  sw.valid := false;
end;

-- START

startstate
begin
  for d: dir_t do
    undefine trk[d];
    trk[d].open := false;
    trk[d].conf := false;
    trk[d].next := 0;
    undefine confirmed[d];
    confirmed[d].valid := false;
    active[d] := 0;
  endfor;
  for s: slot_t do
    slots[s].valid := false;
    slots[s].fresh := false;
    slots[s].key := 0;
    clear_marks(s);
  endfor;
  undefine sw;
  sw.valid := false;
  generation[0] := 0;
  generation[1] := 0;
  for k: key_t do
    retired[k] := false;
    for d: dir_t do
      for f: frame_t do
        for i: index_t do
          used[k][d][f][i] := false;
        endfor;
      endfor;
    endfor;
  endfor;
  loaded := false;
end;

-- PROPERTIES

invariant "distinct slots never hold one key"
  slots[0].key = 0 | slots[0].key != slots[1].key;

invariant "DS active slot is never a retired key"
  slots[active[0]].key = 0 | !retired[slots[active[0]].key] | !slots[active[0]].valid;

-- A key that can never be replaced without a zeroize is a hang: every slot
-- of the context stays in use, pending or in its grace window.
#ifdef CHECK_LIVENESS
liveness "a new key can always be loaded"
  loaded;
#endif
