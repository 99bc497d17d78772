-- Control pipeline of one port, cycle by cycle, against the protocol rules applied at the merge.

#ifndef PORT_IDS
#define PORT_IDS 1
#endif
#ifndef FRAMES
#define FRAMES 1
#endif
#ifndef IN_FLIGHT
#define IN_FLIGHT 3
#endif

const
  NONU: 1;              -- unicast contexts, the broadcast context comes after them
  NPID: PORT_IDS;       -- port ID p belongs to context p
  MAXF: FRAMES;         -- frame counts 0 to MAXF
  GRACE: 1;
  NIDX: 1;              -- block indices per frame, the carry into the next frame at NIDX
  CMD_WAIT: 8;
  SWEEP_ROWS: 2 * NONU;
  US_DROP: false;       -- US policy for classes 1 to 7
  BUDGET: IN_FLIGHT;    -- ops and commands between the lanes and the decide stage
#ifdef CLS_COMMANDS
  CLS_CHOICES: 4 * NPID;
#else
  CLS_CHOICES: 0;
#endif
#ifdef ZEROIZE
  ZEROIZE_CHOICES: 1;
#else
  ZEROIZE_CHOICES: 0;
#endif

type
  frame_t: 0..MAXF;
  last_t: 0..MAXF + GRACE;
  mark_frame_t: 0..MAXF + 1;
  index_t: 0..NIDX - 1;
  onu_t: 0..NONU - 1;
  ctx_t: 0..NONU;
  slot_t: 0..1;
  dir_t: 0..1;          -- 0 DS, 1 US
  pid_t: 0..NPID - 1;
  key_index_t: 0..3;
  key_t: 0..4 * NONU + 4;   -- 0 is no key, else 1 + 4 * context + 2 * slot + generation
  row_t: 0..SWEEP_ROWS - 1;
  wait_t: 0..CMD_WAIT;
  stage_t: 1..5;

  err_t: enum { ERR_NONE, ERR_FRAME, ERR_BURST, ERR_PORT_ID, ERR_KEY, ERR_REUSE };
  action_t: enum { ACT_CLEAR, ACT_CRYPT, ACT_DROP };
  kind_t: enum { OP_FRAG, OP_FRAME };
  cmd_op_t: enum { CMD_INSERT, CMD_DELETE, CMD_MODIFY, CMD_KEY_LOAD, CMD_ANNOUNCE, CMD_ZEROIZE };
  result_t: enum { RES_OK, RES_CLS_DUP, RES_CLS_MISSING, RES_KEY_IN_USE, RES_KEY_PENDING,
                   RES_KEY_GRACE, RES_SW_PAST, RES_SW_ACTIVE, RES_SW_EMPTY, RES_SW_STALE,
                   RES_SW_HALF, RES_SW_GRACE, RES_ZEROIZING };

  op_t: record
    kind: kind_t;
    fcnt: frame_t;
    confirmed: boolean;
    err: err_t;         -- first error found at intake
    pid: pid_t;
    key_index: key_index_t;
    index: index_t;
  end;

  cmd_t: record
    op: cmd_op_t;
    pid: pid_t;
    encrypt: boolean;
    ctx: ctx_t;
    slot: slot_t;
    key: key_t;
    frame: frame_t;
  end;

  entry_t: record
    valid: boolean;
    encrypt: boolean;
  end;

  context_t: record
    ds_active: slot_t;
    us_active: slot_t;
    switch_valid: boolean;
    target: slot_t;
    ds_taken: boolean;
    us_taken: boolean;
    first: frame_t;
    last: last_t;
  end;

  context_write_t: record
    en: boolean;
    ctx: ctx_t;
    data: context_t;
  end;

  mark_t: record
    valid: boolean;
    frame: mark_frame_t;
    index: index_t;
  end;

  mark_write_t: record
    en: boolean;
    ctx: ctx_t;
    slot: slot_t;
    data: mark_t;
  end;

  guard_t: record
    pend: mark_write_t;
    last: mark_write_t;
    pend_wipe: boolean;
    ctx: ctx_t;         -- row of the op in the decide stage
    slot: slot_t;
    read_bcast: boolean;
    ram_data: mark_t;
    bcast_data: mark_t;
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

  expect_t: record
    action: action_t;
    err: err_t;
    key_index: key_index_t;
    key: key_t;
    result: result_t;
  end;

  flow_t: record
    valid: boolean;
    cmd: boolean;
    dir: dir_t;
    op: op_t;
    hit: boolean;       -- classifier answer
    encrypt: boolean;
    result: result_t;
    err: err_t;         -- select register
    ctx: ctx_t;
    keyed: boolean;     -- key register
    key_err: err_t;
    key_index: key_index_t;
    load_ok: boolean;
  end;

  lane_t: record
    full: boolean;
    op: op_t;
  end;

  frame_state_t: record
    cur: frame_t;
    confirmed: boolean;
  end;

var
  -- merge
  lane: array [dir_t] of lane_t;
  cmd_valid: boolean;
  cmd_in: cmd_t;
  wait: wait_t;
  bubble: boolean;
  cmd_busy: boolean;
  cmd_q: cmd_t;

  -- classifier
  cls: array [pid_t] of entry_t;
  cls_write: boolean;

  -- pipeline
  flow: array [stage_t] of flow_t;
  count: array [dir_t] of count_t;
  sweep: boolean;
  sweep_row: row_t;

  -- switch scheduler
  ctx_ram: array [onu_t] of context_t;
  bcast_ctx: context_t;
  ctx_pend: context_write_t;
  ctx_last: context_write_t;
  ctx_pend_wipe: boolean;
  ctx_read_bcast: boolean;
  ctx_ram_data: context_t;
  ctx_bcast_data: context_t;

  -- key store
  slot_valid: array [ctx_t] of array [slot_t] of boolean;
  slot_fresh: array [ctx_t] of array [slot_t] of boolean;
  key_ram: array [row_t] of key_t;
  bcast_key: array [slot_t] of key_t;
  key_write: boolean;
  key_write_ctx: ctx_t;
  key_write_slot: slot_t;
  key_read_bcast: boolean;
  key_ram_data: key_t;
  key_bcast_data: key_t;

  -- reuse guards
  mark_ram: array [dir_t] of array [row_t] of mark_t;
  bcast_mark: array [dir_t] of array [slot_t] of mark_t;
  guard: array [dir_t] of guard_t;

  -- intake frame state
  frame: array [dir_t] of frame_state_t;

  -- reference, applied in merge order
  ref_cls: array [pid_t] of entry_t;
  ref_count: array [dir_t] of count_t;
  ref_ctx: array [ctx_t] of context_t;
  ref_slot: array [ctx_t] of array [slot_t] of slot_state_t;
  ref_mark: array [ctx_t] of array [slot_t] of array [dir_t] of mark_t;
  generation: array [ctx_t] of array [slot_t] of 0..1;
  retired: array [key_t] of boolean;

-- HELPERS

function bcast(c: ctx_t): boolean;
begin
  return c = NONU;
end;

function row(c: ctx_t; s: slot_t): row_t;
begin
  return 2 * c + s;
end;

function key_name(c: ctx_t; s: slot_t; g: 0..1): key_t;
begin
  return 1 + 4 * c + 2 * s + g;
end;

procedure clear_context(var x: context_t);
begin
  undefine x;
  x.ds_active := 0;
  x.us_active := 0;
  x.switch_valid := false;
end;

procedure clear_mark(var m: mark_t);
begin
  undefine m;
  m.valid := false;
end;

procedure idle_context_write(var w: context_write_t);
begin
  undefine w;
  w.en := false;
end;

procedure idle_mark_write(var w: mark_write_t);
begin
  undefine w;
  w.en := false;
end;

function below(m: mark_t; f: frame_t; i: index_t): boolean;
begin
  if !m.valid then
    return false;
  endif;
  return f < m.frame | (f = m.frame & i < m.index);
end;

procedure advance(var m: mark_t; f: frame_t; i: index_t);
begin
  m.valid := true;
  if i + 1 = NIDX then
    m.frame := f + 1;
    m.index := 0;
  else
    m.frame := f;
    m.index := i + 1;
  endif;
end;

function in_window(x: context_t; f: frame_t): boolean;
begin
  if !x.switch_valid then
    return false;
  endif;
  return x.us_taken & x.first <= f & f <= x.last;
end;

function count_due(x: context_t; n: count_t): boolean;
begin
  if !x.switch_valid | !n.valid then
    return false;
  endif;
  return n.f >= x.first;
end;

function grace_open(x: context_t; n: count_t): boolean;
begin
  if !x.switch_valid | !n.valid then
    return false;
  endif;
  return x.us_taken & x.first <= n.f & n.f <= x.last;
end;

function us_action(e: err_t): action_t;
begin
  if e = ERR_NONE then
    return ACT_CLEAR;
  elsif US_DROP then
    return ACT_DROP;
  else
    return ACT_CLEAR;
  endif;
end;

-- REFERENCE

procedure ref_take(c: ctx_t; d: dir_t);
var old: slot_t;
begin
  if d = 0 then
    old := ref_ctx[c].ds_active;
    ref_ctx[c].ds_active := ref_ctx[c].target;
    ref_ctx[c].ds_taken := true;
    ref_slot[c][old].fresh := false;
    if old != ref_ctx[c].target & ref_slot[c][old].key != 0 then
      retired[ref_slot[c][old].key] := true;
    endif;
  else
    ref_ctx[c].us_active := ref_ctx[c].target;
    ref_ctx[c].us_taken := true;
  endif;
end;

procedure ref_lazy_take(c: ctx_t);
begin
  if count_due(ref_ctx[c], ref_count[0]) & !ref_ctx[c].ds_taken then
    ref_take(c, 0);
  endif;
  if count_due(ref_ctx[c], ref_count[1]) & !ref_ctx[c].us_taken then
    ref_take(c, 1);
  endif;
end;

procedure ref_op(d: dir_t; op: op_t; var x: expect_t);
var c: ctx_t;
var s: slot_t;
var keyed: boolean;
begin
  undefine x;
  if op.confirmed then
    ref_count[d].valid := true;
    ref_count[d].f := op.fcnt;
  endif;
  if op.kind = OP_FRAME then
    return;
  endif;

  -- classify
  c := op.pid;
  x.err := op.err;
  if x.err = ERR_NONE & !ref_cls[op.pid].valid then
    x.err := ERR_PORT_ID;
  elsif x.err = ERR_NONE & d = 1 & bcast(c) then
    x.err := ERR_BURST;
  endif;

  -- take
  if x.err = ERR_NONE & ref_ctx[c].switch_valid & op.fcnt >= ref_ctx[c].first then
    if d = 0 & !ref_ctx[c].ds_taken then
      ref_take(c, 0);
    elsif d = 1 & !ref_ctx[c].us_taken then
      ref_take(c, 1);
    endif;
  endif;

  -- select the key
  keyed := false;
  if d = 0 then
    x.key_index := 0;
    if ref_cls[op.pid].valid & ref_cls[op.pid].encrypt then
      s := ref_ctx[c].ds_active;
      x.key_index := s + 1;
      if x.err = ERR_NONE then
        if ref_slot[c][s].valid then
          keyed := true;
        else
          x.err := ERR_KEY;
        endif;
      endif;
    endif;
  else
    x.key_index := op.key_index;
    if x.err = ERR_NONE then
      if op.key_index = 0 then
        if ref_cls[op.pid].encrypt then
          x.err := ERR_KEY;
        endif;
      elsif op.key_index = 3 then
        x.err := ERR_KEY;
      else
        s := op.key_index - 1;
        if ref_slot[c][s].valid
           & (s = ref_ctx[c].us_active | in_window(ref_ctx[c], op.fcnt)) then
          keyed := true;
        else
          x.err := ERR_KEY;
        endif;
      endif;
    endif;
  endif;

  -- reuse
  if keyed & below(ref_mark[c][s][d], op.fcnt, op.index) then
    x.err := ERR_REUSE;
    keyed := false;
  endif;
  if keyed then
    advance(ref_mark[c][s][d], op.fcnt, op.index);
    x.key := ref_slot[c][s].key;
    assert x.key != 0 "the rules encrypt with no key";
    assert d = 1 | !retired[x.key] "DS uses a retired key";
    assert d = 0 | s = ref_ctx[c].us_active | in_window(ref_ctx[c], op.fcnt)
      "US old slot used outside the grace window";
  endif;

  if keyed then
    x.action := ACT_CRYPT;
  elsif d = 0 & x.err != ERR_NONE then
    x.action := ACT_DROP;
  elsif d = 0 then
    x.action := ACT_CLEAR;
  else
    x.action := us_action(x.err);
  endif;
end;

procedure ref_command(m: cmd_t; var x: expect_t);
var c: ctx_t;
var s: slot_t;
begin
  undefine x;
  x.result := RES_OK;
  if m.op = CMD_KEY_LOAD | m.op = CMD_ANNOUNCE then
    c := m.ctx;
    s := m.slot;
  endif;
  if m.op = CMD_INSERT then
    if ref_cls[m.pid].valid then
      x.result := RES_CLS_DUP;
    else
      ref_cls[m.pid].valid := true;
      ref_cls[m.pid].encrypt := m.encrypt;
    endif;
  elsif m.op = CMD_DELETE | m.op = CMD_MODIFY then
    if !ref_cls[m.pid].valid then
      x.result := RES_CLS_MISSING;
    elsif m.op = CMD_DELETE then
      undefine ref_cls[m.pid];
      ref_cls[m.pid].valid := false;
    else
      ref_cls[m.pid].encrypt := m.encrypt;
    endif;
  elsif m.op = CMD_KEY_LOAD then
    ref_lazy_take(c);
    if ref_slot[c][s].valid & (ref_ctx[c].ds_active = s | ref_ctx[c].us_active = s) then
      x.result := RES_KEY_IN_USE;
    elsif ref_ctx[c].switch_valid & ref_ctx[c].target = s
          & !(ref_ctx[c].ds_taken & ref_ctx[c].us_taken) then
      x.result := RES_KEY_PENDING;
    elsif grace_open(ref_ctx[c], ref_count[1]) & s != ref_ctx[c].us_active then
      x.result := RES_KEY_GRACE;
    else
      -- The name of a key two loads old is reused, and the key it replaces
      -- is held nowhere any more.
      generation[c][s] := 1 - generation[c][s];
      assert m.key = key_name(c, s, generation[c][s]) "key load carries an unexpected key";
      retired[m.key] := false;
      if ref_slot[c][s].key != 0 then
        retired[ref_slot[c][s].key] := false;
      endif;
      for d: dir_t do
        clear_mark(ref_mark[c][s][d]);
      endfor;
      ref_slot[c][s].valid := true;
      ref_slot[c][s].fresh := true;
      ref_slot[c][s].key := m.key;
    endif;
  elsif m.op = CMD_ANNOUNCE then
    ref_lazy_take(c);
    if (ref_count[0].valid & m.frame <= ref_count[0].f)
       | (ref_count[1].valid & m.frame <= ref_count[1].f) then
      x.result := RES_SW_PAST;
    elsif ref_ctx[c].switch_valid & ref_ctx[c].ds_taken != ref_ctx[c].us_taken then
      x.result := RES_SW_HALF;
    elsif grace_open(ref_ctx[c], ref_count[1]) then
      x.result := RES_SW_GRACE;
    elsif ref_ctx[c].ds_active = s | ref_ctx[c].us_active = s then
      x.result := RES_SW_ACTIVE;
    elsif !ref_slot[c][s].valid then
      x.result := RES_SW_EMPTY;
    elsif !ref_slot[c][s].fresh then
      x.result := RES_SW_STALE;
    else
      ref_ctx[c].switch_valid := true;
      ref_ctx[c].target := s;
      ref_ctx[c].first := m.frame;
      ref_ctx[c].last := m.frame + GRACE;
      ref_ctx[c].ds_taken := false;
      ref_ctx[c].us_taken := false;
    endif;
  else
    for k: key_t do
      retired[k] := false;
    endfor;
    for k: ctx_t do
      clear_context(ref_ctx[k]);
      for t: slot_t do
        ref_slot[k][t].valid := false;
        ref_slot[k][t].fresh := false;
        ref_slot[k][t].key := 0;
        for d: dir_t do
          clear_mark(ref_mark[k][t][d]);
        endfor;
      endfor;
    endfor;
  endif;
end;

-- INPUTS
-- Lane choice 0 is idle, 1 the next frame, confirmed, and 2 a restart at
-- frame 0, unconfirmed. The fragments of every port ID follow, on US with key
-- index 1 or 2.

const
  MARK_CHOICES: 2;
  DS_CHOICES: 1 + MARK_CHOICES + NPID;
  US_CHOICES: 1 + MARK_CHOICES + 2 * NPID;
  SWITCH_CHOICES: MAXF;
  CMD_CHOICES: 1 + CLS_CHOICES + 2 * NPID + 2 * NPID * SWITCH_CHOICES + ZEROIZE_CHOICES;

function in_flight(): 0..8;
var n: 0..8;
begin
  n := 0;
  for d: dir_t do
    if lane[d].full then n := n + 1; endif;
  endfor;
  if cmd_valid then n := n + 1; endif;
  for s: stage_t do
    if flow[s].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function lane_ok(d: dir_t; n: 0..US_CHOICES - 1): boolean;
begin
  return n = 0 | (!lane[d].full & (n != 1 | frame[d].cur < MAXF));
end;

procedure lane_op(d: dir_t; n: 1..US_CHOICES - 1; var op: op_t);
var k: 0..US_CHOICES;
begin
  undefine op;
  if n <= MARK_CHOICES then
    op.kind := OP_FRAME;
    if n = 1 then
      op.fcnt := frame[d].cur + 1;
      op.confirmed := true;
    else
      op.fcnt := 0;
      op.confirmed := false;
    endif;
    frame[d].cur := op.fcnt;
    frame[d].confirmed := op.confirmed;
  else
    k := n - 1 - MARK_CHOICES;
    op.kind := OP_FRAG;
    op.fcnt := frame[d].cur;
    op.confirmed := frame[d].confirmed;
    op.err := frame[d].confirmed ? ERR_NONE : ERR_FRAME;
    op.index := 0;
    if d = 0 then
      op.pid := k;
    else
      op.pid := k / 2;
      op.key_index := 1 + k % 2;
    endif;
  endif;
end;

procedure command(n: 1..CMD_CHOICES - 1; var m: cmd_t);
var k: 0..CMD_CHOICES;
begin
  undefine m;
  k := n - 1;
  if k < CLS_CHOICES then
    m.pid := k % NPID;
    if k < NPID then
      m.op := CMD_INSERT;
      m.encrypt := true;
    elsif k < 2 * NPID then
      m.op := CMD_DELETE;
    else
      m.op := CMD_MODIFY;
      m.encrypt := k < 3 * NPID;
    endif;
    return;
  endif;
  k := k - CLS_CHOICES;
  if k < 2 * NPID then
    m.op := CMD_KEY_LOAD;
    m.ctx := k / 2;
    m.slot := k % 2;
    m.key := key_name(m.ctx, m.slot, 1 - generation[m.ctx][m.slot]);
    return;
  endif;
  k := k - 2 * NPID;
  if k < 2 * NPID * SWITCH_CHOICES then
    m.op := CMD_ANNOUNCE;
    m.ctx := k / (2 * SWITCH_CHOICES);
    m.slot := (k / SWITCH_CHOICES) % 2;
    m.frame := 1 + k % SWITCH_CHOICES;
    return;
  endif;
  m.op := CMD_ZEROIZE;
end;

-- CYCLE

ruleset ds_choice: 0..DS_CHOICES - 1; us_choice: 0..US_CHOICES - 1; cmd_choice: 0..CMD_CHOICES - 1 do
  rule "cycle"
    lane_ok(0, ds_choice) & lane_ok(1, us_choice)
    & (cmd_choice = 0 | (!cmd_valid & !cmd_busy))
    & (BUDGET = 0 | in_flight() + (ds_choice = 0 ? 0 : 1) + (us_choice = 0 ? 0 : 1)
                    + (cmd_choice = 0 ? 0 : 1) <= BUDGET)
  ==>
    var push: array [dir_t] of boolean;
    var push_op: array [dir_t] of op_t;
    var open: boolean;
    var urgent: boolean;
    var cmd_ready: boolean;
    var pop: array [dir_t] of boolean;
    var merged: flow_t;
    var expect: expect_t;
    var f3: flow_t;
    var f4: flow_t;
    var f5: flow_t;
    var next_cls_write: boolean;
    -- decide stage
    var mark: mark_t;
    var err: err_t;
    var crypt: boolean;
    var action: action_t;
    var key_out: key_t;
    var mark_write: array [dir_t] of mark_write_t;
    var rsp_done: boolean;
    var sweep_last: boolean;
    -- switch and key stage
    var s4_frag: boolean;
    var s4_load: boolean;
    var s4_announce: boolean;
    var s4_zeroize: boolean;
    var c: ctx_t;
    var read: boolean;
    var current: context_t;
    var taken: context_t;
    var frag_take: boolean;
    var ds_take: boolean;
    var us_take: boolean;
    var us_window: boolean;
    var stale: boolean;
    var stale_slot: slot_t;
    var result: result_t;
    var slot_active: boolean;
    var fresh: boolean;
    var load_ok: boolean;
    var announce_ok: boolean;
    var ctx_write: context_write_t;
    var needs_key: boolean;
    var key_slot: slot_t;
    var key_err: boolean;
    var key_read: boolean;
    var key_index: key_index_t;
    var guard_slot: slot_t;
    -- select stage
    var rd_en: boolean;
  begin
    -- INPUTS
    for d: dir_t do
      push[d] := false;
      undefine push_op[d];
    endfor;
    if ds_choice != 0 then
      push[0] := true;
      lane_op(0, ds_choice, push_op[0]);
    endif;
    if us_choice != 0 then
      push[1] := true;
      lane_op(1, us_choice, push_op[1]);
    endif;
    if cmd_choice != 0 then
      cmd_valid := true;
      command(cmd_choice, cmd_in);
    endif;

    -- MERGE
    open := !cls_write & !bubble;
    urgent := wait = CMD_WAIT;
    cmd_ready := open & !cmd_busy & cmd_valid & (urgent | (!lane[0].full & !lane[1].full));
    pop[1] := open & lane[1].full & !cmd_ready;
    pop[0] := open & !lane[1].full & lane[0].full & !cmd_ready;
    assert !(urgent & cmd_valid & !cmd_ready) "an aged command is held back";

    undefine merged;
    merged.valid := cmd_ready | pop[0] | pop[1];
    if cmd_ready then
      merged.cmd := true;
    elsif merged.valid then
      merged.cmd := false;
      merged.dir := pop[1] ? 1 : 0;
      merged.op := lane[merged.dir].op;
    else
      undefine merged;
      merged.valid := false;
    endif;

    -- DECIDE STAGE
    f5 := flow[5];
    sweep_last := sweep & sweep_row = SWEEP_ROWS - 1;
    rsp_done := sweep_last;
    for d: dir_t do
      idle_mark_write(mark_write[d]);
    endfor;
    if f5.valid & !f5.cmd & f5.op.kind = OP_FRAG then
      err := f5.key_err;
      if err = ERR_NONE & f5.keyed then
        alias g: guard[f5.dir] do
          if g.pend.en & g.pend.ctx = g.ctx & g.pend.slot = g.slot then
            mark := g.pend.data;
          elsif g.last.en & g.last.ctx = g.ctx & g.last.slot = g.slot then
            mark := g.last.data;
          elsif g.read_bcast then
            mark := g.bcast_data;
          else
            mark := g.ram_data;
          endif;
          if below(mark, f5.op.fcnt, f5.op.index) then
            err := ERR_REUSE;
          endif;
        endalias;
      endif;
      crypt := f5.keyed & err = ERR_NONE;
      if err = ERR_NONE then
        action := crypt ? ACT_CRYPT : ACT_CLEAR;
      elsif f5.dir = 0 then
        action := ACT_DROP;
      else
        action := us_action(err);
      endif;

      if crypt then
        alias g: guard[f5.dir] do
          mark_write[f5.dir].en := true;
          mark_write[f5.dir].ctx := g.ctx;
          mark_write[f5.dir].slot := g.slot;
          advance(mark_write[f5.dir].data, f5.op.fcnt, f5.op.index);
        endalias;
        key_out := key_read_bcast ? key_bcast_data : key_ram_data;
      else
        key_out := 0;
      endif;

      -- decision against the rules
      -- The rules are applied here rather than at the merge. The pipeline keeps
      -- merge order, so the reference sees the same sequence of ops.
      if crypt then
        assert key_out != 0 "a fragment is encrypted with no key";
        assert !below(ref_mark[f5.op.pid][f5.key_index - 1][f5.dir], f5.op.fcnt, f5.op.index)
          "a counter block is used twice under one key";
      endif;
      ref_op(f5.dir, f5.op, expect);
      assert !(f5.dir = 0 & expect.action = ACT_CRYPT & action = ACT_CLEAR)
        "a DS fragment leaves in clear";
      assert action = expect.action "decision action differs from the rules";
      assert err = expect.err "decision class differs from the rules";
      assert action = ACT_DROP | f5.key_index = expect.key_index
        "decision key index differs from the rules";
      if crypt then
        assert key_out = expect.key "a fragment is encrypted with the wrong key";
      endif;
    elsif f5.valid & !f5.cmd then
      ref_op(f5.dir, f5.op, expect);
    elsif f5.valid & f5.cmd then
      ref_command(cmd_q, expect);
      if cmd_q.op != CMD_ZEROIZE then
        rsp_done := true;
        assert f5.result = expect.result "command result differs from the rules";
      endif;
      if f5.load_ok then
        for d: dir_t do
          mark_write[d].en := true;
          mark_write[d].ctx := guard[d].ctx;
          mark_write[d].slot := guard[d].slot;
          clear_mark(mark_write[d].data);
        endfor;
      endif;
    endif;
    if sweep then
      for d: dir_t do
        mark_write[d].en := true;
        mark_write[d].ctx := sweep_row / 2;
        mark_write[d].slot := sweep_row % 2;
        clear_mark(mark_write[d].data);
      endfor;
    endif;
    assert !rsp_done | cmd_busy "a response with no command";

    -- SWITCH AND KEY STAGE
    f4 := flow[4];
    s4_frag := f4.valid & !f4.cmd & f4.op.kind = OP_FRAG;
    s4_load := f4.valid & f4.cmd & cmd_q.op = CMD_KEY_LOAD;
    s4_announce := f4.valid & f4.cmd & cmd_q.op = CMD_ANNOUNCE;
    s4_zeroize := f4.valid & f4.cmd & cmd_q.op = CMD_ZEROIZE;
    read := (s4_frag & f4.hit) | s4_load | s4_announce;
    undefine f5;
    f5.valid := f4.valid;
    stale := false;
    load_ok := false;
    key_read := false;
    idle_context_write(ctx_write);

    if read then
      c := f4.ctx;

      -- context read with forwarding
      if sweep then
        clear_context(current);
      elsif ctx_pend.en & ctx_pend.ctx = c then
        current := ctx_pend.data;
      elsif ctx_last.en & ctx_last.ctx = c then
        current := ctx_last.data;
      elsif ctx_read_bcast then
        current := ctx_bcast_data;
      else
        current := ctx_ram_data;
      endif;

      -- takes
      frag_take := s4_frag & f4.err = ERR_NONE & f4.op.confirmed;
      ds_take := current.switch_valid & !current.ds_taken;
      us_take := current.switch_valid & !current.us_taken;
      if s4_load | s4_announce then
        ds_take := ds_take & count_due(current, count[0]);
        us_take := us_take & count_due(current, count[1]);
      elsif frag_take & current.switch_valid then
        ds_take := ds_take & f4.dir = 0 & f4.op.fcnt >= current.first;
        us_take := us_take & f4.dir = 1 & f4.op.fcnt >= current.first;
      else
        ds_take := false;
        us_take := false;
      endif;
      taken := current;
      if ds_take then
        taken.ds_active := current.target;
        taken.ds_taken := true;
      endif;
      if us_take then
        taken.us_active := current.target;
        taken.us_taken := true;
      endif;
      stale := ds_take & !sweep;
      stale_slot := current.ds_active;

      -- command checks
      result := RES_OK;
      announce_ok := false;
      if s4_load | s4_announce then
        slot_active := cmd_q.slot = taken.ds_active | cmd_q.slot = taken.us_active;
        fresh := slot_fresh[c][cmd_q.slot] & !(ds_take & cmd_q.slot = current.ds_active);
        if sweep then
          result := RES_ZEROIZING;
        elsif s4_load then
          if slot_valid[c][cmd_q.slot] & slot_active then
            result := RES_KEY_IN_USE;
          elsif taken.switch_valid & taken.target = cmd_q.slot
                & !(taken.ds_taken & taken.us_taken) then
            result := RES_KEY_PENDING;
          elsif grace_open(taken, count[1]) & cmd_q.slot != taken.us_active then
            result := RES_KEY_GRACE;
          endif;
        elsif (count[0].valid & cmd_q.frame <= count[0].f)
              | (count[1].valid & cmd_q.frame <= count[1].f) then
          result := RES_SW_PAST;
        elsif taken.switch_valid & taken.ds_taken != taken.us_taken then
          result := RES_SW_HALF;
        elsif grace_open(taken, count[1]) then
          result := RES_SW_GRACE;
        elsif slot_active then
          result := RES_SW_ACTIVE;
        elsif !slot_valid[c][cmd_q.slot] then
          result := RES_SW_EMPTY;
        elsif !fresh then
          result := RES_SW_STALE;
        endif;
        load_ok := s4_load & result = RES_OK;
        announce_ok := s4_announce & result = RES_OK;
        f5.result := result;
      endif;

      -- context write
      if !sweep & (ds_take | us_take | announce_ok) then
        ctx_write.en := true;
        ctx_write.ctx := c;
        ctx_write.data := taken;
        if announce_ok then
          ctx_write.data.switch_valid := true;
          ctx_write.data.target := cmd_q.slot;
          ctx_write.data.first := cmd_q.frame;
          ctx_write.data.last := cmd_q.frame + GRACE;
          ctx_write.data.ds_taken := false;
          ctx_write.data.us_taken := false;
        endif;
      endif;

      -- key selection
      if s4_frag then
        us_window := in_window(taken, f4.op.fcnt);
        if f4.dir = 0 then
          needs_key := f4.encrypt;
          key_slot := taken.ds_active;
          key_err := needs_key & (sweep | !slot_valid[c][key_slot]);
          key_index := f4.encrypt ? key_slot + 1 : 0;
        else
          key_index := f4.op.key_index;
          needs_key := key_index = 1 | key_index = 2;
          key_slot := key_index >= 2 ? 1 : 0;
          if key_index = 0 then
            key_err := f4.encrypt;
          elsif key_index = 3 then
            key_err := true;
          else
            key_err := sweep | !slot_valid[c][key_slot] | !(key_slot = taken.us_active | us_window);
          endif;
        endif;
        key_read := f4.err = ERR_NONE & needs_key & !key_err;
        f5.key_index := key_index;
        if f4.err != ERR_NONE then
          f5.key_err := f4.err;
        elsif key_err then
          f5.key_err := ERR_KEY;
        else
          f5.key_err := ERR_NONE;
        endif;
      endif;
    elsif s4_frag then
      f5.key_err := f4.err;
      f5.key_index := f4.dir = 1 ? f4.op.key_index : 0;
    elsif s4_zeroize then
      f5.result := RES_OK;
    elsif f4.valid & f4.cmd then
      f5.result := f4.result;
    endif;
    if f4.valid then
      f5.cmd := f4.cmd;
      if !f4.cmd then
        f5.dir := f4.dir;
        f5.op := f4.op;
      endif;
      f5.keyed := key_read;
      f5.load_ok := load_ok;
    else
      undefine f5;
      f5.valid := false;
    endif;

    -- REUSE GUARDS
    -- A RAM read returns the word from before the write landing in the same
    -- cycle, which the forwarding registers cover.
    if key_read then
      guard_slot := key_slot;
    elsif s4_load then
      guard_slot := cmd_q.slot;
    endif;
    for d: dir_t do
      alias g: guard[d] do
        undefine g.ctx;
        undefine g.slot;
        undefine g.read_bcast;
        undefine g.ram_data;
        undefine g.bcast_data;
        if key_read | s4_load then
          g.ctx := c;
          g.slot := guard_slot;
        endif;
        if key_read & f4.dir = d then
          g.read_bcast := bcast(c);
          if bcast(c) then
            g.bcast_data := bcast_mark[d][key_slot];
          else
            g.ram_data := mark_ram[d][row(c, key_slot)];
          endif;
        endif;

        if g.pend.en & !bcast(g.pend.ctx) then
          mark_ram[d][row(g.pend.ctx, g.pend.slot)] := g.pend.data;
        endif;
        if g.pend_wipe then
          clear_mark(bcast_mark[d][0]);
          clear_mark(bcast_mark[d][1]);
        elsif g.pend.en & bcast(g.pend.ctx) then
          bcast_mark[d][g.pend.slot] := g.pend.data;
        endif;
        g.last := g.pend;
        g.pend := mark_write[d];
        g.pend_wipe := sweep & sweep_row = 0;
      endalias;
    endfor;

    -- KEY STORE
    if key_read then
      assert !key_write & !sweep "a key read meets a key write";
    endif;
    if sweep then
      key_ram[sweep_row] := 0;
    elsif key_write & !bcast(key_write_ctx) then
      key_ram[row(key_write_ctx, key_write_slot)] := cmd_q.key;
    endif;
    undefine key_read_bcast;
    undefine key_ram_data;
    undefine key_bcast_data;
    if key_read then
      key_read_bcast := bcast(c);
      if bcast(c) then
        key_bcast_data := bcast_key[key_slot];
      else
        key_ram_data := key_ram[row(c, key_slot)];
      endif;
    endif;
    if sweep & sweep_row = 0 then
      bcast_key[0] := 0;
      bcast_key[1] := 0;
    elsif key_write & bcast(key_write_ctx) then
      bcast_key[key_write_slot] := cmd_q.key;
    endif;
    key_write := load_ok;
    undefine key_write_ctx;
    undefine key_write_slot;
    if load_ok then
      key_write_ctx := c;
      key_write_slot := cmd_q.slot;
    endif;

    if s4_zeroize then
      for k: ctx_t do
        for t: slot_t do
          slot_valid[k][t] := false;
          slot_fresh[k][t] := false;
        endfor;
      endfor;
    else
      if stale then
        slot_fresh[c][stale_slot] := false;
      endif;
      if load_ok then
        slot_valid[c][cmd_q.slot] := true;
        slot_fresh[c][cmd_q.slot] := true;
      endif;
    endif;

    -- FRAME COUNTS
    if f4.valid & !f4.cmd then
      if f4.op.confirmed then
        count[f4.dir].valid := true;
        count[f4.dir].f := f4.op.fcnt;
      endif;
    endif;

    -- SELECT STAGE
    f3 := flow[3];
    undefine f4;
    f4.valid := f3.valid;
    rd_en := false;
    if f3.valid & f3.cmd then
      f4.cmd := true;
      f4.result := f3.result;
      if cmd_q.op = CMD_KEY_LOAD | cmd_q.op = CMD_ANNOUNCE then
        f4.ctx := cmd_q.ctx;
        rd_en := true;
      endif;
    elsif f3.valid then
      f4.cmd := false;
      f4.dir := f3.dir;
      f4.op := f3.op;
      if f3.op.kind = OP_FRAG then
        f4.hit := f3.hit;
        f4.encrypt := f3.hit & f3.encrypt;
        if f3.op.err != ERR_NONE then
          f4.err := f3.op.err;
        elsif !f3.hit then
          f4.err := ERR_PORT_ID;
        elsif f3.dir = 1 & bcast(f3.op.pid) then
          f4.err := ERR_BURST;
        else
          f4.err := ERR_NONE;
        endif;
        if f3.hit then
          f4.ctx := f3.op.pid;
          rd_en := true;
        endif;
      endif;
    endif;

    -- context RAM read, then the write of the pending register
    undefine ctx_read_bcast;
    undefine ctx_ram_data;
    undefine ctx_bcast_data;
    if rd_en then
      ctx_read_bcast := bcast(f4.ctx);
      if bcast(f4.ctx) then
        ctx_bcast_data := bcast_ctx;
      else
        ctx_ram_data := ctx_ram[f4.ctx];
      endif;
    endif;
    if ctx_pend.en & !bcast(ctx_pend.ctx) then
      ctx_ram[ctx_pend.ctx] := ctx_pend.data;
    endif;
    if ctx_pend_wipe then
      clear_context(bcast_ctx);
    elsif ctx_pend.en & bcast(ctx_pend.ctx) then
      bcast_ctx := ctx_pend.data;
    endif;
    ctx_last := ctx_pend;
    ctx_pend := ctx_write;
    ctx_pend_wipe := false;
    if sweep & sweep_row < NONU then
      ctx_pend.en := true;
      ctx_pend.ctx := sweep_row;
      clear_context(ctx_pend.data);
      ctx_pend_wipe := sweep_row = 0;
    endif;

    -- CLASSIFIER
    -- Lookups and updates take effect in the order of the merge, since the
    -- classifier forwards its row write to the two requests behind it.
    undefine f3;
    f3 := flow[2];
    next_cls_write := false;
    if f3.valid & !f3.cmd & f3.op.kind = OP_FRAG then
      f3.hit := cls[f3.op.pid].valid;
      if f3.hit then
        f3.encrypt := cls[f3.op.pid].encrypt;
      endif;
    elsif f3.valid & f3.cmd then
      f3.result := RES_OK;
      if cmd_q.op = CMD_INSERT then
        if cls[cmd_q.pid].valid then
          f3.result := RES_CLS_DUP;
        else
          cls[cmd_q.pid].valid := true;
          cls[cmd_q.pid].encrypt := cmd_q.encrypt;
          next_cls_write := true;
        endif;
      elsif cmd_q.op = CMD_DELETE | cmd_q.op = CMD_MODIFY then
        if !cls[cmd_q.pid].valid then
          f3.result := RES_CLS_MISSING;
        elsif cmd_q.op = CMD_DELETE then
          undefine cls[cmd_q.pid];
          cls[cmd_q.pid].valid := false;
          next_cls_write := true;
        else
          cls[cmd_q.pid].encrypt := cmd_q.encrypt;
          next_cls_write := true;
        endif;
      endif;
    endif;
    cls_write := next_cls_write;

    -- SWEEP
    if s4_zeroize then
      sweep := true;
      sweep_row := 0;
    elsif sweep_last then
      sweep := false;
      undefine sweep_row;
    elsif sweep then
      sweep_row := sweep_row + 1;
    endif;

    -- MERGE REGISTERS AND QUEUES
    if !cmd_valid | cmd_ready then
      wait := 0;
    elsif !urgent then
      wait := wait + 1;
    endif;
    bubble := cmd_ready & cmd_in.op = CMD_KEY_LOAD;
    if cmd_ready then
      cmd_busy := true;
      cmd_q := cmd_in;
      cmd_valid := false;
      undefine cmd_in;
    elsif rsp_done then
      cmd_busy := false;
      undefine cmd_q;
    endif;
    for d: dir_t do
      if pop[d] then
        lane[d].full := false;
        undefine lane[d].op;
      endif;
      if push[d] then
        lane[d].full := true;
        lane[d].op := push_op[d];
      endif;
    endfor;

    -- PIPELINE
    flow[5] := f5;
    flow[4] := f4;
    flow[3] := f3;
    flow[2] := flow[1];
    flow[1] := merged;
  end;
endruleset;

-- START

startstate
begin
  for d: dir_t do
    undefine lane[d];
    lane[d].full := false;
    frame[d].cur := 0;
    frame[d].confirmed := false;
    undefine count[d];
    count[d].valid := false;
    undefine ref_count[d];
    ref_count[d].valid := false;
    undefine guard[d];
    idle_mark_write(guard[d].pend);
    idle_mark_write(guard[d].last);
    guard[d].pend_wipe := false;
    for r: row_t do
      clear_mark(mark_ram[d][r]);
    endfor;
    for s: slot_t do
      clear_mark(bcast_mark[d][s]);
    endfor;
  endfor;
  cmd_valid := false;
  undefine cmd_in;
  wait := 0;
  bubble := false;
  cmd_busy := false;
  undefine cmd_q;
  for p: pid_t do
    cls[p].valid := true;
    cls[p].encrypt := true;
    ref_cls[p] := cls[p];
  endfor;
  cls_write := false;
  for s: stage_t do
    undefine flow[s];
    flow[s].valid := false;
  endfor;
  sweep := false;
  undefine sweep_row;

  for o: onu_t do
    clear_context(ctx_ram[o]);
  endfor;
  clear_context(bcast_ctx);
  idle_context_write(ctx_pend);
  idle_context_write(ctx_last);
  ctx_pend_wipe := false;
  undefine ctx_read_bcast;
  undefine ctx_ram_data;
  undefine ctx_bcast_data;

  for k: ctx_t do
    clear_context(ref_ctx[k]);
    for s: slot_t do
      slot_valid[k][s] := false;
      slot_fresh[k][s] := false;
      ref_slot[k][s].valid := false;
      ref_slot[k][s].fresh := false;
      ref_slot[k][s].key := 0;
      generation[k][s] := 0;
      for d: dir_t do
        clear_mark(ref_mark[k][s][d]);
      endfor;
    endfor;
  endfor;
  for r: row_t do
    key_ram[r] := 0;
  endfor;
  bcast_key[0] := 0;
  bcast_key[1] := 0;
  key_write := false;
  undefine key_write_ctx;
  undefine key_write_slot;
  undefine key_read_bcast;
  undefine key_ram_data;
  undefine key_bcast_data;

  for k: key_t do
    retired[k] := false;
  endfor;
end;

-- PROPERTIES

invariant "a command in flight is in the pipeline or its sweep"
  !cmd_busy | sweep | exists s: stage_t do flow[s].valid & flow[s].cmd endexists;
