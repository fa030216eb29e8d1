-- Allocation tracker pipeline, cycle by cycle: split table compare,
-- squash and replay, inserts at the compare stage, waits for a free entry,
-- walker gated per entry on the back end's acceptance of its deallocates

const
  NBLK: 3;
  NENT: 2;
  BUDGET: 5;
  RQLEN: 2;
  WQLEN: 3;
  MAX_WAIT: 8;

  -- Insert numbers repeat after SEQS inserts, fewer than the design's so that they do
  SEQS: 3;

  -- Rule of the design, which can be switched off to see the model fail
  WALK_AFTER_ACCEPT: true;

type
  blk_t: 0..NBLK-1;
  edge_t: 0..NBLK;
  ent_t: 0..NENT-1;
  budget_t: 0..BUDGET;
  ins_t: 0..BUDGET;
  rq_idx_t: 0..RQLEN-1;
  rq_cnt_t: 0..RQLEN;
  wq_idx_t: 0..WQLEN-1;
  wq_cnt_t: 0..WQLEN;
  seq_t: 0..SEQS-1;

  kind_t: enum { K_INS, K_MARK, K_LOOK, K_STEP };

  op_t: record
    kind: kind_t;
    lo: edge_t;
    hi: edge_t;
    ent: ent_t;
    live: boolean;
    hit: array [ent_t] of boolean;
  end;

  stage_t: record
    valid: boolean;
    op: op_t;
  end;

  ent_rec_t: record
    valid: boolean;
    lo: edge_t;
    hi: edge_t;
    committed: boolean;
    origin: ins_t;
    seq: seq_t;
  end;

var
  ent: array [ent_t] of ent_rec_t;
  bitmap: array [blk_t] of boolean;

  -- Compare stages c1 (entry 0) and c2 (entry 1), then the table stage
  c1: stage_t;
  c2: stage_t;
  ts: stage_t;

  -- Operations waiting outside the pipeline for a free entry, in order
  wq: array [wq_idx_t] of op_t;
  wqn: wq_cnt_t;

  -- Squashed operations, replayed in order ahead of new work
  rq: array [rq_idx_t] of op_t;
  rqn: rq_cnt_t;

  -- The walker has one step in flight at a time
  step_inflight: boolean;

  -- Inserts that have written their entry, passed the table stage (their
  -- deallocate queued), and had their deallocate accepted by the back end
  ins_written: ins_t;
  ins_queued: ins_t;
  ins_accepted: ins_t;

  -- Cycles the oldest waiting operation has waited with the walker free to step
  wait_age: 0..MAX_WAIT;

  -- Sequential reference in table-stage order
  ref_written: array [blk_t] of boolean;
  budget: budget_t;

function overlaps(e: ent_t; lo: edge_t; hi: edge_t): boolean;
begin
  return ent[e].valid & ent[e].lo < hi & lo < ent[e].hi;
end;

function free_entry_exists(): boolean;
begin
  return exists e: ent_t do !ent[e].valid endexists;
end;

-- A block is covered by an insert that has written its entry but not yet
-- reached the table stage
function uncommitted_cover(b: blk_t): boolean;
begin
  return exists e: ent_t do
    ent[e].valid & !ent[e].committed & ent[e].lo <= b & b < ent[e].hi
  endexists;
end;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.op;
end;

procedure push_replay(o: op_t);
begin
  assert rqn < RQLEN "replay queue overflow";
  rq[rqn] := o;
  rqn := rqn + 1;
end;

procedure push_wait(o: op_t);
begin
  assert wqn < WQLEN "wait queue overflow";
  wq[wqn] := o;
  wqn := wqn + 1;
end;

procedure pop_wait();
begin
  for i: wq_idx_t do
    if i < WQLEN - 1 then wq[i] := wq[i + 1]; endif;
  endfor;
  undefine wq[WQLEN - 1];
  wqn := wqn - 1;
end;

procedure pop_replay();
begin
  for i: rq_idx_t do
    if i < RQLEN - 1 then rq[i] := rq[i + 1]; endif;
  endfor;
  undefine rq[RQLEN - 1];
  rqn := rqn - 1;
end;

-- An insert takes the next number as it writes its entry. An entry waits
-- while its number is among those of the last inserts written whose
-- deallocate the back end has not accepted, and every entry waits when those
-- are SEQS or more. A number that comes round again only adds waits.
function held(e: ent_t): boolean;
var waiting: 0..BUDGET;
begin
  waiting := ins_written - ins_accepted;
  return waiting >= SEQS |
    (ins_written + SEQS - 1 - ent[e].seq) % SEQS < waiting;
end;

function walker_may_step(e: ent_t): boolean;
begin
  return ent[e].valid & (!WALK_AFTER_ACCEPT | !held(e));
end;

function walker_can_step(): boolean;
begin
  return exists e: ent_t do walker_may_step(e) endexists;
end;

-- Trim every hit entry to its left part and add one entry for the right parts
procedure apply_mark(o: op_t);
var right_hi: edge_t;
var right_origin: ins_t;
var any_right: boolean;
var right_held: boolean;
var placed: boolean;
begin
  right_hi := 0;
  right_origin := 0;
  any_right := false;
  right_held := false;
  for e: ent_t do
    if o.hit[e] & overlaps(e, o.lo, o.hi) then
      if ent[e].hi > o.hi then
        any_right := true;
        if ent[e].hi > right_hi then right_hi := ent[e].hi; endif;
        if ent[e].origin > right_origin then right_origin := ent[e].origin; endif;
        if held(e) then right_held := true; endif;
      endif;
      if ent[e].lo >= o.lo then
        ent[e].valid := false;
        undefine ent[e].lo;
        undefine ent[e].hi;
        ent[e].committed := false;
        undefine ent[e].origin;
        undefine ent[e].seq;
      else
        ent[e].hi := o.lo;
      endif;
    endif;
  endfor;
  placed := false;
  if any_right then
    for e: ent_t do
      if !placed & !ent[e].valid then
        ent[e].valid := true;
        ent[e].lo := o.hi;
        ent[e].hi := right_hi;
        ent[e].committed := true;
        ent[e].origin := right_origin;
        -- The newest number if a cut entry waits, else the one accepted last
        if right_held then
          ent[e].seq := (ins_written + SEQS - 1) % SEQS;
        else
          ent[e].seq := (ins_accepted + SEQS - 1) % SEQS;
        endif;
        placed := true;
      endif;
    endfor;
    assert placed "split found no free entry";
  endif;
  for b: blk_t do
    if o.lo <= b & b < o.hi then
      bitmap[b] := true;
      ref_written[b] := true;
    endif;
  endfor;
end;

-- A mark needs a free entry only when it splits an entry
function mark_needs_entry(o: op_t): boolean;
begin
  return exists e: ent_t do
    o.hit[e] & overlaps(e, o.lo, o.hi) & ent[e].hi > o.hi
  endexists & !(exists e: ent_t do
    o.hit[e] & overlaps(e, o.lo, o.hi) & ent[e].lo >= o.lo
  endexists);
end;

-- One clock edge; the table stage acts before the compare stages see the table
procedure clock(has_new: boolean; n: op_t; accept: boolean);
var squash: boolean;
var o: op_t;
var pending: boolean;
var next_in_valid: boolean;
var next_in: op_t;
var placed: boolean;
var may_step: array [ent_t] of boolean;
var can_step: boolean;
begin
  squash := false;
  for e: ent_t do may_step[e] := walker_may_step(e); endfor;
  can_step := walker_can_step();

  -- Back end accepts the oldest queued deallocate
  if accept then
    assert ins_accepted < ins_queued "accept without a queued deallocate";
    ins_accepted := ins_accepted + 1;
  endif;

  -- Table stage
  if ts.valid then
    o := ts.op;
    switch o.kind
      case K_INS:
        for e: ent_t do
          if ent[e].valid & !ent[e].committed & ent[e].lo = o.lo & ent[e].hi = o.hi then
            ent[e].committed := true;
          endif;
        endfor;
        for b: blk_t do
          if o.lo <= b & b < o.hi then ref_written[b] := false; endif;
        endfor;
        ins_queued := ins_queued + 1;
      case K_MARK:
        if mark_needs_entry(o) & !free_entry_exists() then
          push_wait(o);
        else
          apply_mark(o);
          squash := true;
        endif;
      case K_LOOK:
        pending := false;
        for e: ent_t do
          if o.hit[e] & overlaps(e, o.lo, o.hi) then pending := true; endif;
        endfor;
        if !pending & !bitmap[o.lo] then pending := true; endif;
        assert pending = !ref_written[o.lo] "lookup disagrees with the reference";
      case K_STEP:
        step_inflight := false;
        if o.live then
          assert ent[o.ent].valid "a live step finds its entry gone";
          assert ent[o.ent].origin < ins_accepted
            "walker steps an entry whose deallocate the back end has not accepted";
          for b: blk_t do
            if ent[o.ent].lo <= b & b < ent[o.ent].hi then
              assert !ref_written[b] | uncommitted_cover(b)
                "walker clears a written block";
              bitmap[b] := false;
            endif;
          endfor;
          ent[o.ent].valid := false;
          undefine ent[o.ent].lo;
          undefine ent[o.ent].hi;
          ent[o.ent].committed := false;
          undefine ent[o.ent].origin;
          undefine ent[o.ent].seq;
          squash := true;
        endif;
    endswitch;
  endif;

  -- Squash younger compares, except inserts, which already wrote the table.
  -- A squashed step goes back to the walker, which issues it again through
  -- the gate, because a replayed step could pass an insert issued meanwhile.
  if squash then
    if c2.valid & c2.op.kind = K_STEP then
      step_inflight := false;
      clear_stage(c2);
    elsif c2.valid & c2.op.kind != K_INS then
      push_replay(c2.op);
      clear_stage(c2);
    endif;
    if c1.valid & c1.op.kind = K_STEP then
      step_inflight := false;
      clear_stage(c1);
    elsif c1.valid & c1.op.kind != K_INS then
      push_replay(c1.op);
      clear_stage(c1);
    endif;
  endif;

  -- Advance c2 to the table stage, comparing entry 1
  if c2.valid then
    ts := c2;
    if c2.op.kind != K_INS then
      ts.op.hit[1] := overlaps(1, c2.op.lo, c2.op.hi);
    endif;
  else
    clear_stage(ts);
  endif;

  -- Advance c1 to c2, comparing entry 0; an insert writes its entry here
  clear_stage(c2);
  if c1.valid then
    if c1.op.kind = K_INS then
      if free_entry_exists() then
        placed := false;
        for e: ent_t do
          if !placed & !ent[e].valid then
            ent[e].valid := true;
            ent[e].lo := c1.op.lo;
            ent[e].hi := c1.op.hi;
            ent[e].committed := false;
            ent[e].origin := ins_written;
            ent[e].seq := ins_written % SEQS;
            placed := true;
          endif;
        endfor;
        ins_written := ins_written + 1;
        c2 := c1;
      else
        push_wait(c1.op);
      endif;
    else
      c2 := c1;
      c2.op.hit[0] := overlaps(0, c1.op.lo, c1.op.hi);
      -- Read the step's entry here; a later table write squashes the step
      if c1.op.kind = K_STEP then c2.op.live := ent[c1.op.ent].valid; endif;
    endif;
  endif;

  -- Pick the next input: a waiting operation once an entry is free, else the
  -- walker while something waits, else replays, else new work, else the walker.
  -- No step is issued in a cycle in which the table stage writes the table,
  -- because the step would read an entry that changed after its choice.
  next_in_valid := false;
  undefine next_in;
  if wqn > 0 & free_entry_exists() then
    next_in := wq[0];
    next_in_valid := true;
    pop_wait();
    wait_age := 0;
  elsif wqn > 0 & !step_inflight & can_step & !squash then
    for e: ent_t do
      if !next_in_valid & may_step[e] then
        next_in.kind := K_STEP;
        next_in.ent := e;
        next_in.lo := 0;
        next_in.hi := 0;
        next_in_valid := true;
        step_inflight := true;
      endif;
    endfor;
    if !next_in_valid & rqn > 0 then
      next_in := rq[0];
      next_in_valid := true;
      pop_replay();
    endif;
  elsif wqn > 0 & rqn > 0 then
    next_in := rq[0];
    next_in_valid := true;
    pop_replay();
  elsif rqn > 0 then
    next_in := rq[0];
    next_in_valid := true;
    pop_replay();
  elsif has_new & !(squash & n.kind = K_STEP) then
    next_in := n;
    next_in_valid := true;
    if n.kind = K_STEP then step_inflight := true; endif;
  endif;
  if wqn > 0 & !can_step then
    wait_age := 0;
  elsif wqn > 0 then
    assert wait_age < MAX_WAIT "an operation waits for an entry without bound";
    wait_age := wait_age + 1;
  endif;

  clear_stage(c1);
  if next_in_valid then
    c1.valid := true;
    c1.op := next_in;
    c1.op.live := false;
    for e: ent_t do c1.op.hit[e] := false; endfor;
  endif;
end;

ruleset lo: blk_t; hi: edge_t; k: kind_t; accept: boolean do
  rule "clock with new operation"
    budget > 0 & wqn = 0 & lo < hi & (k = K_INS | k = K_MARK | (k = K_LOOK & hi = lo + 1)) &
    (!accept | ins_accepted < ins_queued)
  ==>
  var n: op_t;
  begin
    n.kind := k;
    n.lo := lo;
    n.hi := hi;
    n.ent := 0;
    for e: ent_t do n.hit[e] := false; endfor;
    budget := budget - 1;
    clock(true, n, accept);
  end;
end;

ruleset accept: boolean do
  rule "clock idle"
    !accept | ins_accepted < ins_queued
  ==>
  var n: op_t;
  begin
    undefine n;
    clock(false, n, accept);
  end;
end;

ruleset e: ent_t; accept: boolean do
  rule "clock with walker step"
    walker_may_step(e) & wqn = 0 & rqn = 0 & !step_inflight &
    (!accept | ins_accepted < ins_queued)
  ==>
  var n: op_t;
  begin
    n.kind := K_STEP;
    n.ent := e;
    n.lo := 0;
    n.hi := 0;
    for x: ent_t do n.hit[x] := false; endfor;
    clock(true, n, accept);
  end;
end;

startstate
begin
  for e: ent_t do
    ent[e].valid := false;
    undefine ent[e].lo;
    undefine ent[e].hi;
    ent[e].committed := false;
    undefine ent[e].origin;
    undefine ent[e].seq;
  endfor;
  for b: blk_t do
    bitmap[b] := false;
    ref_written[b] := false;
  endfor;
  clear_stage(c1);
  clear_stage(c2);
  clear_stage(ts);
  for i: wq_idx_t do undefine wq[i]; endfor;
  wqn := 0;
  for i: rq_idx_t do undefine rq[i]; endfor;
  rqn := 0;
  step_inflight := false;
  ins_written := 0;
  ins_queued := 0;
  ins_accepted := 0;
  wait_age := 0;
  budget := BUDGET;
end;

-- With the pipeline empty, the table and bitmap agree with the reference
invariant "drained state matches the reference"
  (c1.valid | c2.valid | ts.valid | wqn > 0 | rqn > 0) |
  (forall b: blk_t do
     ref_written[b] = (bitmap[b] & !(exists e: ent_t do
       ent[e].valid & ent[e].lo <= b & b < ent[e].hi endexists))
   endforall);
