-- Record protocol of the multi-chip cascade, one rule firing per clock of every chip

const
  CHIPS : 3;
  BEAMS : 2;
  HOP : 1;
  SNAP_INTERVAL : 40;
  SNAP_MOD : 4;
  TIME_MOD : 160;
  APPLY_LEAD : 12;
  MERGE_TIMEOUT : 28;
  HOLD_TIMEOUT : 40;
  COUNT_MOD : 2;
  DEPTH : 2;
  CONTRIB_WORDS : 8;
  UPDATE_WORDS : 5;

  -- faults, at most one per run
  DROP_RUN : 8;
  SOFT_RESET : true;
  HARD_RESET : true;
  LOCAL_DROP : true;
  RESET_LEN : 12;
  FRAME_PERIOD : 20;
  FRAME_PHASE : 10;

  -- snapshots with passes that a disagreement between chips may outlive
  DIVERGE_MAX : 3;

  -- checks of fault-free operation, off only in a weakened copy that must
  -- reach a fault first
  FAULT_FREE_CHECKS : true;

  -- protocol rules, each taken out in one weakened copy
  BURST_RULE : true;
  REJOIN_TRIP : true;
  TRIP_CLEARS_COUNT : true;
  CHECK_SOUND : true;

  LAST : CHIPS - 1;
  LINKS : 2 * (CHIPS - 1);
  FAULT_SOFT : LINKS + 1;
  FAULT_HARD : LINKS + 1 + CHIPS;
  FAULT_LOCAL : LINKS + 1 + 2 * CHIPS;
  FAULT_LAST : LINKS + 3 * CHIPS;
  ENV_QUIET : 0;
  ENV_DROP : 1;
  ENV_THAW : 2;
  ENV_LAST : 2;

type
  chip_t : 0..CHIPS-1;
  hop_t : 0..CHIPS-2;
  beam_t : 0..BEAMS-1;
  snap_t : 0..SNAP_MOD-1;
  time_t : 0..TIME_MOD-1;
  seq_t : 0..7;
  count_t : 0..COUNT_MOD-1;
  slot_t : 0..DEPTH-1;
  fill_t : 0..DEPTH;
  link_t : 0..LINKS-1;
  stage_t : 1..HOP;

  kind_t : enum { PASS, FROZEN, DROPPED, TIMEOUT, TRIPREQ };
  decision_t : enum { APPLY, VOID, TRIP };
  reset_t : enum { RUNNING, SOFT, HARD };
  act_t : enum { NOTHING, APPLIED, APPLIED_GARBLED, CLEARED };
  acts_t : array [beam_t] of array [chip_t] of act_t;

  -- count is kept only by pass records, sound is a ghost: false when the
  -- numbers came from words of another contribution record
  contrib_t : record
    beam : beam_t;
    snap : snap_t;
    kind : kind_t;
    count : count_t;
    sound : boolean;
  end;

  update_t : record
    beam : beam_t;
    snap : snap_t;
    decision : decision_t;
    apply : time_t;
    sound : boolean;
  end;

  -- a word carries its whole record, pos is the sender's word number
  cword_t : record
    seq : seq_t;
    pos : 0..CONTRIB_WORDS-1;
    rec : contrib_t;
  end;

  uword_t : record
    seq : seq_t;
    pos : 0..UPDATE_WORDS-1;
    rec : update_t;
  end;

  cqueue_t : record
    fill : fill_t;
    item : array [slot_t] of contrib_t;
    age : array [slot_t] of 0..MERGE_TIMEOUT;
  end;

  csender_t : record
    fill : fill_t;
    item : array [slot_t] of contrib_t;
    sent : 0..CONTRIB_WORDS-1;
    seq : seq_t;
  end;

  usender_t : record
    fill : fill_t;
    item : array [slot_t] of update_t;
    sent : 0..UPDATE_WORDS-1;
    seq : seq_t;
  end;

  cbuild_t : record
    expect : seq_t;
    open : boolean;
    next : 1..CONTRIB_WORDS-1;
    rec : contrib_t;
    origin : contrib_t;
    garbled : boolean;
  end;

  ubuild_t : record
    expect : seq_t;
    open : boolean;
    next : 1..UPDATE_WORDS-1;
    rec : update_t;
    origin : update_t;
    garbled : boolean;
    intact : boolean;
  end;

  key_t : record
    snap : snap_t;
    beam : beam_t;
  end;

  events_t : record
    applied : boolean;
    guard_trip : boolean;
    thaw : boolean;
    common_drop : boolean;
    disagree_trip : boolean;
    merge_timeout : boolean;
    hold_timeout : boolean;
    busy : boolean;
    stale : boolean;
    seq_error : boolean;
    stray_word : boolean;
    gap : boolean;
    rejoin : boolean;
    rejoin_request : boolean;
  end;

  engine_t : record
    frozen : boolean;
    count : count_t;
    mark : boolean;
    held : boolean;
    held_snap : snap_t;
    held_age : 0..HOLD_TIMEOUT;
    pend : boolean;
    pend_decision : decision_t;
    pend_apply : time_t;
    pend_sound : boolean;
    pend_intact : boolean;
    pend_match : boolean;
  end;

var
  now : time_t;

  cas_line : array [hop_t] of array [stage_t] of cword_t;
  ret_line : array [hop_t] of array [stage_t] of uword_t;

  csend : array [hop_t] of csender_t;
  usend : usender_t;
  cbuild : array [hop_t] of cbuild_t;
  ubuild : array [hop_t] of ubuild_t;
  own : array [chip_t] of cqueue_t;
  upstream : array [chip_t] of cqueue_t;
  last_key : array [chip_t] of key_t;
  engine : array [chip_t] of array [beam_t] of engine_t;

  reset : array [chip_t] of reset_t;
  reset_left : 0..RESET_LEN;
  aligned : array [hop_t] of boolean;
  rejoined : array [chip_t] of boolean;

  drop_link : link_t;
  drop_left : 0..DROP_RUN;

  -- ghosts, seen is cleared at the end of every clock
  seen : events_t;
  faults_left : 0..1;
  faulted : boolean;
  empty : array [chip_t] of array [beam_t] of boolean;
  same : array [beam_t] of array [chip_t] of array [chip_t] of boolean;
  diverged : array [beam_t] of 0..DIVERGE_MAX;

-- Helpers

function snap_now() : snap_t;
begin
  return (now / SNAP_INTERVAL) % SNAP_MOD;
end;

function snap_tick() : boolean;
begin
  return now % SNAP_INTERVAL = 0;
end;

-- signed distance a - b of two snapshot numbers
function snap_diff(a : snap_t; b : snap_t) : -SNAP_MOD..SNAP_MOD;
var d : -SNAP_MOD..SNAP_MOD;
begin
  d := (a - b + SNAP_MOD) % SNAP_MOD;
  if d >= SNAP_MOD / 2 then
    d := d - SNAP_MOD;
  endif;
  assert d > -(SNAP_MOD / 2) "snapshot numbers too far apart for the model";
  return d;
end;

-- key of a before key of b
function older(a_snap : snap_t; a_beam : beam_t; b_snap : snap_t; b_beam : beam_t) : boolean;
var d : -SNAP_MOD..SNAP_MOD;
begin
  d := snap_diff(a_snap, b_snap);
  return d < 0 | (d = 0 & a_beam < b_beam);
end;

-- clocks from now to t, negative when t has passed
function until(t : time_t) : -TIME_MOD..TIME_MOD;
var d : -TIME_MOD..TIME_MOD;
begin
  d := (t - now + TIME_MOD) % TIME_MOD;
  if d >= TIME_MOD / 2 then
    d := d - TIME_MOD;
  endif;
  assert d > -(TIME_MOD / 4) & d < TIME_MOD / 4 "apply index too far from now for the model";
  return d;
end;

function fault_free() : boolean;
begin
  return FAULT_FREE_CHECKS & !faulted;
end;

function in_reset(c : chip_t) : boolean;
begin
  return reset[c] != RUNNING;
end;

function any_reset() : boolean;
begin
  return exists c : chip_t do in_reset(c) endexists;
end;

function ret_link(h : hop_t) : link_t;
begin
  return CHIPS - 1 + h;
end;

-- chips i and j hold the same state of beam b
function agree(b : beam_t; i : chip_t; j : chip_t) : boolean;
begin
  return engine[i][b].frozen = engine[j][b].frozen
       & engine[i][b].count = engine[j][b].count
       & (i = j | (i < j & same[b][i][j]) | (j < i & same[b][j][i]));
end;

function all_agree(b : beam_t) : boolean;
begin
  return forall i : chip_t do forall j : chip_t do agree(b, i, j) endforall endforall;
end;

procedure note_fault();
begin
  faulted := true;
  faults_left := 0;
end;

-- Queues

procedure cqueue_push(var q : cqueue_t; r : contrib_t);
begin
  if q.fill = DEPTH then
    error "merge FIFO overflow";
  endif;
  q.item[q.fill] := r;
  q.age[q.fill] := 0;
  q.fill := q.fill + 1;
end;

procedure cqueue_pop(var q : cqueue_t);
begin
  for i : 0..DEPTH-2 do
    if i + 1 < q.fill then
      q.item[i] := q.item[i + 1];
      q.age[i] := q.age[i + 1];
    endif;
  endfor;
  q.fill := q.fill - 1;
  undefine q.item[q.fill];
  undefine q.age[q.fill];
end;

procedure cqueue_age(var q : cqueue_t);
begin
  for i : slot_t do
    if i < q.fill & q.age[i] < MERGE_TIMEOUT then
      q.age[i] := q.age[i] + 1;
    endif;
  endfor;
end;

procedure csend_push(c : hop_t; r : contrib_t);
begin
  if csend[c].fill = DEPTH then
    error "contribution send FIFO overflow";
  endif;
  csend[c].item[csend[c].fill] := r;
  csend[c].fill := csend[c].fill + 1;
end;

procedure usend_push(r : update_t);
begin
  if usend.fill = DEPTH then
    error "update send FIFO overflow";
  endif;
  usend.item[usend.fill] := r;
  usend.fill := usend.fill + 1;
end;

-- Ghost history of wa

procedure history(act : array [chip_t] of act_t; b : beam_t);
begin
  for c : chip_t do
    if act[c] = CLEARED then
      empty[c][b] := true;
    elsif act[c] = APPLIED | act[c] = APPLIED_GARBLED then
      empty[c][b] := false;
    endif;
  endfor;
  for i : chip_t do
    for j : chip_t do
      if i < j then
        if empty[i][b] & empty[j][b] then
          same[b][i][j] := true;
        elsif !(act[i] = act[j] & (act[i] = NOTHING | act[i] = APPLIED)) then
          same[b][i][j] := false;
        endif;
      endif;
    endfor;
  endfor;
end;

-- Engine

procedure release(c : chip_t; b : beam_t);
begin
  engine[c][b].held := false;
  undefine engine[c][b].held_snap;
  undefine engine[c][b].held_age;
end;

procedure clear_pending(c : chip_t; b : beam_t);
begin
  engine[c][b].pend := false;
  undefine engine[c][b].pend_decision;
  undefine engine[c][b].pend_apply;
  undefine engine[c][b].pend_sound;
  undefine engine[c][b].pend_intact;
  undefine engine[c][b].pend_match;
end;

procedure trip(c : chip_t; b : beam_t; var act : acts_t);
begin
  if TRIP_CLEARS_COUNT then
    engine[c][b].count := 0;
  else
    engine[c][b].count := (engine[c][b].count + 1) % COUNT_MOD;
  endif;
  engine[c][b].frozen := true;
  engine[c][b].mark := false;
  if engine[c][b].held then
    release(c, b);
  endif;
  act[b][c] := CLEARED;
end;

procedure take_update(c : chip_t; u : update_t; intact : boolean; var act : acts_t);
var b : beam_t; lead : -TIME_MOD..TIME_MOD; match : boolean;
begin
  b := u.beam;
  lead := until(u.apply);
  match := engine[c][b].held;
  if match then
    match := engine[c][b].held_snap = u.snap;
  endif;

  if u.decision = TRIP then
    if lead > 0 then
      if engine[c][b].pend then
        error "second update of a beam before the first was applied";
      endif;
      engine[c][b].pend := true;
      engine[c][b].pend_decision := TRIP;
      engine[c][b].pend_apply := u.apply;
      engine[c][b].pend_sound := u.sound;
      engine[c][b].pend_intact := intact;
      engine[c][b].pend_match := match;
    else
      -- a late trip still trips, at once
      if fault_free() then
        error "trip record after its apply index without a fault";
      endif;
      trip(c, b, act);
    endif;
  elsif match then
    if lead > 0 then
      if engine[c][b].pend then
        error "second update of a beam before the first was applied";
      endif;
      engine[c][b].pend := true;
      engine[c][b].pend_decision := u.decision;
      engine[c][b].pend_apply := u.apply;
      engine[c][b].pend_sound := u.sound;
      engine[c][b].pend_intact := intact;
      engine[c][b].pend_match := true;
    else
      if fault_free() then
        error "update record after its apply index without a fault";
      endif;
      release(c, b);
    endif;
  elsif u.decision = APPLY then
    -- the pass was given up or never made here
    if fault_free() then
      error "update record for no held pass without a fault";
    endif;
  endif;
end;

procedure engine_clock(c : chip_t; b : beam_t; var act : acts_t);
begin
  if engine[c][b].pend then
    if engine[c][b].pend_apply = now then
      switch engine[c][b].pend_decision
      case APPLY:
        assert engine[c][b].pend_match & engine[c][b].held "apply without a held pass";
        if CHECK_SOUND & !engine[c][b].pend_sound then
          error "update formed from the numbers of two contribution records";
        endif;
        engine[c][b].count := (engine[c][b].count + 1) % COUNT_MOD;
        seen.applied := true;
        if engine[c][b].pend_intact then
          act[b][c] := APPLIED;
        else
          act[b][c] := APPLIED_GARBLED;
        endif;
        release(c, b);
      case VOID:
        if engine[c][b].pend_match then
          release(c, b);
        endif;
      case TRIP:
        trip(c, b, act);
      endswitch;
      clear_pending(c, b);
    endif;
  endif;

  if engine[c][b].held & !engine[c][b].pend then
    if engine[c][b].held_age = HOLD_TIMEOUT then
      if fault_free() then
        error "held pass timed out without a fault";
      endif;
      seen.hold_timeout := true;
      release(c, b);
    else
      engine[c][b].held_age := engine[c][b].held_age + 1;
    endif;
  endif;
end;

-- Snapshot: one record per beam on every running chip, beams in order
procedure snapshot(c : chip_t; common_drop : boolean; local_drop : boolean);
var r : contrib_t;
begin
  for b : beam_t do
    r.beam := b;
    r.snap := snap_now();
    r.count := 0;
    r.sound := true;
    if engine[c][b].frozen then
      r.kind := FROZEN;
    elsif common_drop | local_drop then
      r.kind := DROPPED;
    elsif engine[c][b].held then
      -- the model has no snapshot buffers, a busy beam drops the snapshot
      if fault_free() then
        error "beam still busy at the next snapshot without a fault";
      endif;
      seen.busy := true;
      r.kind := DROPPED;
    else
      if engine[c][b].mark & REJOIN_TRIP then
        r.kind := TRIPREQ;
        seen.rejoin_request := true;
      else
        r.kind := PASS;
        r.count := engine[c][b].count;
      endif;
      engine[c][b].held := true;
      engine[c][b].held_snap := r.snap;
      engine[c][b].held_age := 0;
    endif;

    if c = 0 then
      if rejoined[0] then
        csend_push(0, r);
      endif;
    else
      cqueue_push(own[c], r);
    endif;
  endfor;
end;

-- Merge of a middle or last chip

function combine(a : contrib_t; u : contrib_t) : contrib_t;
var m : contrib_t;
begin
  m := a;
  if a.kind = TRIPREQ | u.kind = TRIPREQ then
    m.kind := TRIPREQ;
  elsif a.kind = TIMEOUT | u.kind = TIMEOUT then
    m.kind := TIMEOUT;
  elsif a.kind != u.kind then
    m.kind := TRIPREQ;
  elsif a.kind = PASS & a.count != u.count then
    m.kind := TRIPREQ;
  endif;
  if m.kind = PASS then
    m.sound := a.sound & u.sound;
  else
    m.count := 0;
    m.sound := true;
  endif;
  return m;
end;

function stale(c : chip_t; r : contrib_t) : boolean;
begin
  if isundefined(last_key[c].snap) then
    return false;
  endif;
  return !older(last_key[c].snap, last_key[c].beam, r.snap, r.beam);
end;

procedure decide(m : contrib_t; guard : boolean; var act : acts_t);
var u : update_t;
begin
  u.beam := m.beam;
  u.snap := m.snap;
  u.apply := (now + APPLY_LEAD) % TIME_MOD;
  u.sound := true;
  switch m.kind
  case PASS:
    u.sound := m.sound;
    if guard then
      u.decision := TRIP;
      seen.guard_trip := true;
    else
      u.decision := APPLY;
    endif;
  case TRIPREQ:
    if fault_free() then
      error "disagreement trip without a fault";
    endif;
    seen.disagree_trip := true;
    u.decision := TRIP;
  case TIMEOUT, FROZEN, DROPPED:
    u.decision := VOID;
  endswitch;
  take_update(LAST, u, true, act);
  if rejoined[LAST] & aligned[LAST - 1] then
    usend_push(u);
  endif;
end;

procedure merge(c : chip_t; guard : boolean; var act : acts_t);
var m : contrib_t; merged : boolean;
begin
  while upstream[c].fill > 0 & stale(c, upstream[c].item[0]) do
    if fault_free() then
      error "stale upstream record without a fault";
    endif;
    seen.stale := true;
    cqueue_pop(upstream[c]);
  endwhile;
  if own[c].fill > 0 then
    assert !stale(c, own[c].item[0]) "own record behind the last merge";
  endif;

  merged := true;
  if own[c].fill > 0 & upstream[c].fill > 0 then
    if own[c].item[0].snap = upstream[c].item[0].snap & own[c].item[0].beam = upstream[c].item[0].beam then
      m := combine(own[c].item[0], upstream[c].item[0]);
      cqueue_pop(own[c]);
      cqueue_pop(upstream[c]);
    elsif older(own[c].item[0].snap, own[c].item[0].beam, upstream[c].item[0].snap, upstream[c].item[0].beam) then
      m := own[c].item[0];
      cqueue_pop(own[c]);
      m.kind := TRIPREQ;
    else
      m := upstream[c].item[0];
      cqueue_pop(upstream[c]);
      m.kind := TRIPREQ;
    endif;
  elsif own[c].fill > 0 & own[c].age[0] = MERGE_TIMEOUT then
    m := own[c].item[0];
    cqueue_pop(own[c]);
    if fault_free() then
      error "merge time-out without a fault";
    endif;
    seen.merge_timeout := true;
    if m.kind != TRIPREQ then
      m.kind := TIMEOUT;
    endif;
  elsif upstream[c].fill > 0 & upstream[c].age[0] = MERGE_TIMEOUT then
    m := upstream[c].item[0];
    cqueue_pop(upstream[c]);
    if fault_free() then
      error "merge time-out without a fault";
    endif;
    seen.merge_timeout := true;
    if m.kind != TRIPREQ then
      m.kind := TIMEOUT;
    endif;
  else
    merged := false;
  endif;

  if merged then
    if m.kind != PASS then
      m.count := 0;
      m.sound := true;
    endif;
    last_key[c].snap := m.snap;
    last_key[c].beam := m.beam;
    if c = LAST then
      decide(m, guard, act);
    elsif rejoined[c] then
      csend_push(c, m);
    endif;
  endif;

  cqueue_age(own[c]);
  cqueue_age(upstream[c]);
end;

-- Links

procedure close_cbuild(h : hop_t);
begin
  cbuild[h].open := false;
  undefine cbuild[h].next;
  undefine cbuild[h].rec;
  undefine cbuild[h].origin;
  undefine cbuild[h].garbled;
end;

procedure close_ubuild(h : hop_t);
begin
  ubuild[h].open := false;
  undefine ubuild[h].next;
  undefine ubuild[h].rec;
  undefine ubuild[h].origin;
  undefine ubuild[h].garbled;
  undefine ubuild[h].intact;
end;

-- sequence check of one word against the receiver's expectation
procedure check_seq(var expect : seq_t; seq : seq_t; var seq_ok : boolean);
begin
  seq_ok := isundefined(expect);
  if !seq_ok then
    seq_ok := expect = seq;
  endif;
  expect := (seq + 1) % 8;
  if !seq_ok then
    if fault_free() then
      error "sequence error without a fault";
    endif;
    seen.seq_error := true;
  endif;
end;

-- word w of the partial-sum link at chip h + 1
procedure take_cword(h : hop_t; w : cword_t);
var seq_ok : boolean;
begin
  check_seq(cbuild[h].expect, w.seq, seq_ok);

  if w.pos = 0 then
    if cbuild[h].open then
      if fault_free() then
        error "record cut short without a fault";
      endif;
    endif;
    cbuild[h].open := true;
    cbuild[h].next := 1;
    cbuild[h].rec := w.rec;
    cbuild[h].origin := w.rec;
    cbuild[h].garbled := false;
  elsif !cbuild[h].open then
    if fault_free() then
      error "word outside a record without a fault";
    endif;
    seen.stray_word := true;
  elsif !seq_ok then
    close_cbuild(h);
  else
    if cbuild[h].next = 1 then
      if w.pos = 1 then
        cbuild[h].rec.snap := w.rec.snap;
      else
        cbuild[h].garbled := true;
      endif;
    elsif w.pos != cbuild[h].next | w.rec != cbuild[h].origin then
      cbuild[h].rec.sound := false;
    endif;
    if cbuild[h].next = CONTRIB_WORDS - 1 then
      assert !cbuild[h].garbled "record completed with a word out of place in its header";
      cqueue_push(upstream[h + 1], cbuild[h].rec);
      close_cbuild(h);
    else
      cbuild[h].next := cbuild[h].next + 1;
    endif;
  endif;
end;

-- word w of the return link at chip h
procedure take_uword(h : hop_t; w : uword_t; var act : acts_t);
var seq_ok : boolean;
begin
  check_seq(ubuild[h].expect, w.seq, seq_ok);

  if w.pos = 0 then
    if ubuild[h].open then
      if fault_free() then
        error "record cut short without a fault";
      endif;
    endif;
    ubuild[h].open := true;
    ubuild[h].next := 1;
    ubuild[h].rec := w.rec;
    ubuild[h].origin := w.rec;
    ubuild[h].garbled := false;
    ubuild[h].intact := true;
  elsif !ubuild[h].open then
    if fault_free() then
      error "word outside a record without a fault";
    endif;
    seen.stray_word := true;
  elsif !seq_ok then
    close_ubuild(h);
  else
    if ubuild[h].next = 1 | ubuild[h].next = 2 then
      if w.pos != ubuild[h].next then
        ubuild[h].garbled := true;
      elsif ubuild[h].next = 1 then
        ubuild[h].rec.snap := w.rec.snap;
      else
        ubuild[h].rec.apply := w.rec.apply;
      endif;
    elsif w.pos != ubuild[h].next | w.rec != ubuild[h].origin then
      ubuild[h].intact := false;
    endif;
    if ubuild[h].next = UPDATE_WORDS - 1 then
      assert !ubuild[h].garbled "record completed with a word out of place in its header";
      take_update(h, ubuild[h].rec, ubuild[h].intact, act);
      close_ubuild(h);
    else
      ubuild[h].next := ubuild[h].next + 1;
    endif;
  endif;
end;

-- a word enters link l, unless a fault drops it
function dropped(l : link_t; fault : 0..FAULT_LAST) : boolean;
begin
  if drop_left > 0 & drop_link = l then
    return true;
  endif;
  return fault = l + 1;
end;

procedure count_drop(l : link_t; fault : 0..FAULT_LAST);
begin
  if drop_left > 0 & drop_link = l then
    drop_left := drop_left - 1;
  elsif fault = l + 1 then
    note_fault();
    drop_link := l;
    drop_left := DROP_RUN - 1;
  endif;
  if drop_left = 0 then
    undefine drop_link;
  endif;
end;

procedure put_cword(h : hop_t; w : cword_t; fault : 0..FAULT_LAST);
begin
  if dropped(h, fault) then
    count_drop(h, fault);
  else
    cas_line[h][1] := w;
  endif;
end;

procedure put_uword(h : hop_t; w : uword_t; fault : 0..FAULT_LAST);
begin
  if dropped(ret_link(h), fault) then
    count_drop(ret_link(h), fault);
  else
    ret_line[h][1] := w;
  endif;
end;

-- Resets

procedure start_reset(c : chip_t; kind : reset_t; var act : acts_t);
begin
  note_fault();
  reset[c] := kind;
  reset_left := RESET_LEN;
  rejoined[c] := false;
  if c > 0 then
    aligned[c - 1] := false;
    close_cbuild(c - 1);
    undefine cbuild[c - 1].expect;
  endif;
  if c < LAST then
    close_ubuild(c);
    undefine ubuild[c].expect;
    if kind = HARD then
      aligned[c] := false;
    endif;
    csend[c].fill := 0;
    undefine csend[c].item;
    csend[c].sent := 0;
    csend[c].seq := 0;
  else
    usend.fill := 0;
    undefine usend.item;
    usend.sent := 0;
    usend.seq := 0;
  endif;
  own[c].fill := 0;
  undefine own[c].item;
  undefine own[c].age;
  upstream[c].fill := 0;
  undefine upstream[c].item;
  undefine upstream[c].age;
  undefine last_key[c];

  -- wa, its count and every held pass and update are lost
  for b : beam_t do
    engine[c][b].count := 0;
    engine[c][b].mark := true;
    if kind = HARD then
      engine[c][b].frozen := true;
    endif;
    if engine[c][b].held then
      release(c, b);
    endif;
    clear_pending(c, b);
    act[b][c] := CLEARED;
  endfor;
end;

-- The clock

procedure clear_seen();
begin
  seen.applied := false;
  seen.guard_trip := false;
  seen.thaw := false;
  seen.common_drop := false;
  seen.disagree_trip := false;
  seen.merge_timeout := false;
  seen.hold_timeout := false;
  seen.busy := false;
  seen.stale := false;
  seen.seq_error := false;
  seen.stray_word := false;
  seen.gap := false;
  seen.rejoin := false;
  seen.rejoin_request := false;
end;

function marker_due() : boolean;
begin
  return now % FRAME_PERIOD = FRAME_PHASE & !any_reset();
end;

function thawable(b : beam_t) : boolean;
begin
  return forall c : chip_t do engine[c][b].frozen endforall;
end;

function thaw_ok() : boolean;
begin
  return snap_tick() & !any_reset() & exists b : beam_t do thawable(b) endexists;
end;

function env_ok(env : 0..ENV_LAST) : boolean;
begin
  -- after the fault firmware thaws as soon as it can, and the beams see no
  -- other event
  if faulted & thaw_ok() then
    return env = ENV_THAW;
  elsif env = ENV_QUIET then
    return true;
  elsif env = ENV_DROP then
    return snap_tick() & !faulted;
  else
    return thaw_ok();
  endif;
end;

function fault_ok(fault : 0..FAULT_LAST) : boolean;
begin
  if fault = 0 then
    return true;
  elsif faults_left = 0 then
    return false;
  elsif fault <= LINKS then
    return DROP_RUN > 0;
  elsif fault < FAULT_HARD then
    return SOFT_RESET & !any_reset();
  elsif fault < FAULT_LOCAL then
    return HARD_RESET & !any_reset();
  else
    return LOCAL_DROP & snap_tick();
  endif;
end;

procedure clock(guard : boolean; env : 0..ENV_LAST; fault : 0..FAULT_LAST);
var
  act : acts_t;
  cw : array [hop_t] of cword_t;
  uw : array [hop_t] of uword_t;
  cword : cword_t;
  uword : uword_t;
  heard : boolean;
begin
  for b : beam_t do
    for c : chip_t do
      act[b][c] := NOTHING;
    endfor;
  endfor;

  -- faults that start in this clock
  if fault >= FAULT_SOFT & fault < FAULT_HARD then
    start_reset(fault - FAULT_SOFT, SOFT, act);
  elsif fault >= FAULT_HARD & fault < FAULT_LOCAL then
    start_reset(fault - FAULT_HARD, HARD, act);
  elsif fault >= FAULT_LOCAL then
    note_fault();
  endif;

  -- frame marker after a reset: both hops of the chip take records again
  if marker_due() then
    for c : chip_t do
      if !rejoined[c] then
        rejoined[c] := true;
        seen.rejoin := true;
        if c > 0 then
          aligned[c - 1] := true;
        endif;
        if c < LAST then
          aligned[c] := true;
        endif;
      endif;
    endfor;
  endif;

  -- links deliver
  for h : hop_t do
    cw[h] := cas_line[h][HOP];
    uw[h] := ret_line[h][HOP];
    for s : stage_t do
      if s > 1 then
        cas_line[h][HOP + 2 - s] := cas_line[h][HOP + 1 - s];
        ret_line[h][HOP + 2 - s] := ret_line[h][HOP + 1 - s];
      endif;
    endfor;
    undefine cas_line[h][1];
    undefine ret_line[h][1];
  endfor;

  for h : hop_t do
    heard := false;
    if !isundefined(cw[h].seq) & !in_reset(h + 1) & aligned[h] then
      take_cword(h, cw[h]);
      heard := true;
    endif;
    if BURST_RULE & cbuild[h].open & !heard then
      if fault_free() then
        error "record cut at a gap without a fault";
      endif;
      close_cbuild(h);
      seen.gap := true;
    endif;
  endfor;

  -- return link, nearest the last chip first so that a forwarded word moves on
  for k : hop_t do
    heard := false;
    if !isundefined(uw[LAST - 1 - k].seq) & !in_reset(LAST - 1 - k) & rejoined[LAST - 1 - k] then
      take_uword(LAST - 1 - k, uw[LAST - 1 - k], act);
      heard := true;
      if LAST - 1 - k > 0 then
        if aligned[LAST - 2 - k] then
          put_uword(LAST - 2 - k, uw[LAST - 1 - k], fault);
        endif;
      endif;
    endif;
    if BURST_RULE & ubuild[LAST - 1 - k].open & !heard then
      if fault_free() then
        error "record cut at a gap without a fault";
      endif;
      close_ubuild(LAST - 1 - k);
      seen.gap := true;
    endif;
  endfor;

  -- engines
  for c : chip_t do
    if !in_reset(c) then
      for b : beam_t do
        engine_clock(c, b, act);
      endfor;
    endif;
  endfor;

  if snap_tick() then
    if env = ENV_THAW then
      seen.thaw := true;
      for b : beam_t do
        if thawable(b) then
          for c : chip_t do
            engine[c][b].frozen := false;
          endfor;
        endif;
      endfor;
    endif;
    for c : chip_t do
      if !in_reset(c) then
        seen.common_drop := seen.common_drop | env = ENV_DROP;
        snapshot(c, env = ENV_DROP, fault = FAULT_LOCAL + c);
      endif;
    endfor;
  endif;

  -- merges
  for c : chip_t do
    if c > 0 & !in_reset(c) then
      if own[c].fill > 0 | upstream[c].fill > 0 then
        merge(c, guard, act);
      endif;
    endif;
  endfor;

  -- senders
  for c : hop_t do
    if !in_reset(c) & csend[c].fill > 0 then
      cword.seq := csend[c].seq;
      cword.pos := csend[c].sent;
      cword.rec := csend[c].item[0];
      put_cword(c, cword, fault);
      csend[c].seq := (csend[c].seq + 1) % 8;
      if csend[c].sent = CONTRIB_WORDS - 1 then
        csend[c].sent := 0;
        for i : 0..DEPTH-2 do
          if i + 1 < csend[c].fill then
            csend[c].item[i] := csend[c].item[i + 1];
          endif;
        endfor;
        csend[c].fill := csend[c].fill - 1;
        undefine csend[c].item[csend[c].fill];
      else
        csend[c].sent := csend[c].sent + 1;
      endif;
    endif;
  endfor;
  if !in_reset(LAST) & usend.fill > 0 then
    uword.seq := usend.seq;
    uword.pos := usend.sent;
    uword.rec := usend.item[0];
    put_uword(LAST - 1, uword, fault);
    usend.seq := (usend.seq + 1) % 8;
    if usend.sent = UPDATE_WORDS - 1 then
      usend.sent := 0;
      for i : 0..DEPTH-2 do
        if i + 1 < usend.fill then
          usend.item[i] := usend.item[i + 1];
        endif;
      endfor;
      usend.fill := usend.fill - 1;
      undefine usend.item[usend.fill];
    else
      usend.sent := usend.sent + 1;
    endif;
  endif;

  -- end of a reset
  if any_reset() then
    if reset_left = 1 then
      for c : chip_t do
        reset[c] := RUNNING;
      endfor;
      undefine reset_left;
    else
      reset_left := reset_left - 1;
    endif;
  endif;

  -- ghosts: history of wa and how long the chips have disagreed
  for b : beam_t do
    history(act[b], b);
    if fault_free() then
      assert all_agree(b) "chips disagree without a fault";
    endif;
    if any_reset() | all_agree(b) then
      diverged[b] := 0;
    elsif snap_tick() & env != ENV_DROP then
      if diverged[b] = DIVERGE_MAX then
        error "silent divergence: chips disagree and no trip resolves it";
      endif;
      diverged[b] := diverged[b] + 1;
    endif;
  endfor;

  -- events that every run must reach, where its faults allow them
  cover "update applied" seen.applied;
  cover "guard trip" seen.guard_trip;
  cover "common thaw" seen.thaw;
  cover "common snapshot drop" seen.common_drop;
  cover "disagreement trip" seen.disagree_trip;
  cover "merge time-out" seen.merge_timeout;
  cover "held pass timed out" seen.hold_timeout;
  cover "record cut at a gap" seen.gap | !(DROP_RUN > 0 & BURST_RULE);
  cover "sequence error" seen.seq_error | !(DROP_RUN % 8 != 0 | SOFT_RESET | HARD_RESET);
  cover "word outside a record" seen.stray_word | !(DROP_RUN > 0 | SOFT_RESET | HARD_RESET);
  cover "rejoin at a frame marker" seen.rejoin | !(SOFT_RESET | HARD_RESET);
  cover "trip request after a reset" seen.rejoin_request | !((SOFT_RESET | HARD_RESET) & REJOIN_TRIP);
  cover "stale record discarded" seen.stale | !(CHIPS > 2 & (SOFT_RESET | HARD_RESET));
  cover "beam busy at a snapshot" seen.busy | !(DROP_RUN > 0 | SOFT_RESET | HARD_RESET);
  clear_seen();

  now := (now + 1) % TIME_MOD;
end;

ruleset guard : boolean; env : 0..ENV_LAST; fault : 0..FAULT_LAST do
  rule "clock"
    env_ok(env) & fault_ok(fault) & !(guard & faulted)
  ==>
  begin
    clock(guard, env, fault);
  end;
end;

startstate "adapting"
begin
  now := 0;
  undefine cas_line;
  undefine ret_line;
  for h : hop_t do
    csend[h].fill := 0;
    undefine csend[h].item;
    csend[h].sent := 0;
    csend[h].seq := 0;
    undefine cbuild[h];
    cbuild[h].open := false;
    undefine ubuild[h];
    ubuild[h].open := false;
    aligned[h] := true;
  endfor;
  usend.fill := 0;
  undefine usend.item;
  usend.sent := 0;
  usend.seq := 0;
  for c : chip_t do
    own[c].fill := 0;
    undefine own[c].item;
    undefine own[c].age;
    upstream[c].fill := 0;
    undefine upstream[c].item;
    undefine upstream[c].age;
    undefine last_key[c];
    reset[c] := RUNNING;
    rejoined[c] := true;
    for b : beam_t do
      engine[c][b].frozen := false;
      engine[c][b].count := 0;
      engine[c][b].mark := false;
      engine[c][b].held := false;
      undefine engine[c][b].held_snap;
      undefine engine[c][b].held_age;
      clear_pending(c, b);
      empty[c][b] := true;
    endfor;
  endfor;
  undefine reset_left;
  undefine drop_link;
  drop_left := 0;
  clear_seen();
  faults_left := 1;
  faulted := false;
  for b : beam_t do
    for i : chip_t do
      for j : chip_t do
        same[b][i][j] := true;
      endfor;
    endfor;
    diverged[b] := 0;
  endfor;
end;

-- from every state the cascade can get back to adapting on every beam
liveness "adaptation resumes"
  !any_reset()
  & forall b : beam_t do all_agree(b) & forall c : chip_t do !engine[c][b].frozen endforall endforall;
