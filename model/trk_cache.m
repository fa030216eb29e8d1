-- Allocation tracker bitmap cache pipeline, cycle by cycle: tag stage, parked
-- operations chained per line, replay stage, read, update and write stages,
-- fills, write-backs of evicted lines and the read-after-write stall

const
  NLINE: 3;
  NWAY: 2;
  NPARK: 3;
  NID: 2;
  BUDGET: 3;

type
  line_t: 0..NLINE-1;
  way_t: 0..NWAY-1;
  park_t: 0..NPARK-1;
  id_t: 0..NID-1;
  ver_t: 0..BUDGET;

  op_t: record
    writer: boolean;
    use: array [line_t] of boolean;
    exp: array [line_t] of ver_t;
    way: array [line_t] of way_t;
    got: array [line_t] of ver_t;
  end;

  stage_t: record
    valid: boolean;
    op: op_t;
  end;

  way_rec_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    filling: boolean;
    data: ver_t;
    tail_valid: boolean;
    tail: park_t;
  end;

  park_rec_t: record
    valid: boolean;
    taken: boolean;
    op: op_t;
    pred_valid: array [line_t] of boolean;
    pred: array [line_t] of park_t;
  end;

  miss_rec_t: record
    valid: boolean;
    way: way_t;
  end;

  wb_rec_t: record
    valid: boolean;
    line: line_t;
    data: ver_t;
  end;

var
  ways: array [way_t] of way_rec_t;
  park: array [park_t] of park_rec_t;
  miss: array [id_t] of miss_rec_t;
  wb: wb_rec_t;
  dram: array [line_t] of ver_t;

  -- Tag stage (head of the input queue), replay stage and the line pipeline
  ts: stage_t;
  rp: stage_t;
  rp_slot: park_t;
  rs: stage_t;
  us: stage_t;
  ws: stage_t;
  victim_ptr: way_t;

  -- Reference: writes of each line in arrival order
  refv: array [line_t] of ver_t;
  budget: 0..BUDGET;

  -- Cycles in a row that held work, waited for nothing outside and moved nothing
  stuck: 0..3;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.op;
end;

function hit(l: line_t): boolean;
begin
  return exists w: way_t do ways[w].valid & ways[w].line = l endexists;
end;

function hit_way(l: line_t): way_t;
var r: way_t;
begin
  r := 0;
  for w: way_t do
    if ways[w].valid & ways[w].line = l then r := w; endif;
  endfor;
  return r;
end;

-- An operation in flight writes this way
function writes_way(w: way_t): boolean;
begin
  return (rs.valid & rs.op.writer & exists l: line_t do rs.op.use[l] & rs.op.way[l] = w endexists)
       | (us.valid & us.op.writer & exists l: line_t do us.op.use[l] & us.op.way[l] = w endexists)
       | (ws.valid & ws.op.writer & exists l: line_t do ws.op.use[l] & ws.op.way[l] = w endexists);
end;

-- An operation in flight or at the replay stage uses this way
function busy_way(w: way_t): boolean;
begin
  return (rs.valid & exists l: line_t do rs.op.use[l] & rs.op.way[l] = w endexists)
       | (us.valid & exists l: line_t do us.op.use[l] & us.op.way[l] = w endexists)
       | (ws.valid & exists l: line_t do ws.op.use[l] & ws.op.way[l] = w endexists)
       | (rp.valid & exists l: line_t do rp.op.use[l] & rp.op.way[l] = w endexists);
end;

function usable(w: way_t): boolean;
begin
  return !ways[w].filling & !ways[w].tail_valid & !busy_way(w)
       & !(ts.valid & exists l: line_t do ts.op.use[l] & hit(l) & hit_way(l) = w endexists);
end;

function park_ready(p: park_t): boolean;
begin
  return park[p].valid & !park[p].taken & forall l: line_t do
    !park[p].op.use[l] | (!ways[park[p].op.way[l]].filling & !park[p].pred_valid[l])
  endforall;
end;

function park_full(): boolean;
begin
  return forall p: park_t do park[p].valid endforall;
end;

-- One clock edge. Decisions use the state at the start of the cycle.
procedure clock(fill_id: id_t; do_fill: boolean; wb_land: boolean; r_stall: boolean);
var w_move, u_move, r_issue, r_free, rp_go, t_go, t_park, t_alloc, t_wb: boolean;
var rp_hazard, t_hazard, t_wait, t_miss, found: boolean;
var ml: line_t;
var vw: way_t;
var free_id: id_t;
var id_found: boolean;
var ready_found: boolean;
var ready_slot: park_t;
var slot: park_t;
var rp_done_slot: park_t;
var o: op_t;
var tail_valid0: array [line_t] of boolean;
var tail0: array [line_t] of park_t;
begin
  -- Write stage takes one cycle, the update stage moves when it is free
  w_move := ws.valid;
  u_move := us.valid;
  r_issue := rs.valid & !r_stall;
  r_free := !rs.valid | r_issue;

  -- Replay stage waits for writes of its lines in flight
  rp_hazard := rp.valid & exists l: line_t do rp.op.use[l] & writes_way(rp.op.way[l]) endexists;
  rp_go := rp.valid & !rp_hazard & r_free;

  -- Tag stage
  t_hazard := false;
  t_wait := false;
  t_miss := false;
  ml := 0;
  if ts.valid then
    for l: line_t do
      if ts.op.use[l] then
        if hit(l) then
          if writes_way(hit_way(l)) then t_hazard := true; endif;
          if ways[hit_way(l)].filling | ways[hit_way(l)].tail_valid then t_wait := true; endif;
        else
          if !t_miss then ml := l; endif;
          t_miss := true;
        endif;
      endif;
    endfor;
  endif;

  -- Victim and miss identifier for the first missing line
  found := false;
  vw := 0;
  for i: way_t do
    if !found & usable(i) & !ways[i].valid then found := true; vw := i; endif;
  endfor;
  for i: way_t do
    if !found & usable((victim_ptr + i) % NWAY) & !ways[(victim_ptr + i) % NWAY].dirty then
      found := true; vw := (victim_ptr + i) % NWAY;
    endif;
  endfor;
  for i: way_t do
    if !found & usable((victim_ptr + i) % NWAY) then
      found := true; vw := (victim_ptr + i) % NWAY;
    endif;
  endfor;
  id_found := false;
  free_id := 0;
  for i: id_t do
    if !id_found & !miss[i].valid then id_found := true; free_id := i; endif;
  endfor;
  t_alloc := ts.valid & !t_hazard & t_miss & found & !(ways[vw].valid & ways[vw].dirty)
           & id_found & !(wb.valid & wb.line = ml);
  t_wb := ts.valid & !t_hazard & t_miss & found & ways[vw].valid & ways[vw].dirty & !wb.valid;
  t_park := ts.valid & !t_hazard & !t_miss & t_wait & !park_full();
  t_go := ts.valid & !t_hazard & !t_miss & !t_wait & r_free & !rp_go;

  -- Tails as the cycle starts, for a park in this cycle
  for l: line_t do
    tail_valid0[l] := false;
    undefine tail0[l];
    if ts.valid & ts.op.use[l] & hit(l) then
      tail_valid0[l] := ways[hit_way(l)].tail_valid;
      if tail_valid0[l] then tail0[l] := ways[hit_way(l)].tail; endif;
    endif;
  endfor;

  ready_found := false;
  ready_slot := 0;
  for p: park_t do
    if !ready_found & park_ready(p) then ready_found := true; ready_slot := p; endif;
  endfor;

  -- Progress: something moves unless a fill, a write-back or a bank is awaited
  if (ts.valid | rp.valid | rs.valid | us.valid | ws.valid |
      exists p: park_t do park[p].valid endexists)
     & !(w_move | u_move | r_issue | rp_go | t_go | t_park | t_alloc | t_wb |
          (ready_found & (!rp.valid | rp_go)))
     & !r_stall & !(exists i: id_t do miss[i].valid endexists) & !wb.valid then
    assert stuck < 2 "the cache pipeline stops with work and nothing to wait for";
    stuck := stuck + 1;
  else
    stuck := 0;
  endif;

  -- Write stage
  if w_move then
    if ws.op.writer then
      for l: line_t do
        if ws.op.use[l] then
          ways[ws.op.way[l]].data := ws.op.exp[l] + 1;
          ways[ws.op.way[l]].dirty := true;
        endif;
      endfor;
    endif;
    clear_stage(ws);
  endif;

  -- Update stage checks what the read stage saw against the reference
  if u_move then
    for l: line_t do
      if us.op.use[l] then
        assert us.op.got[l] = us.op.exp[l] "operation saw a line out of order";
      endif;
    endfor;
    ws := us;
    clear_stage(us);
  endif;

  -- Read stage
  if r_issue then
    o := rs.op;
    for l: line_t do
      if o.use[l] then
        assert ways[o.way[l]].valid & ways[o.way[l]].line = l & !ways[o.way[l]].filling
          "read of a line that is not present";
        o.got[l] := ways[o.way[l]].data;
      endif;
    endfor;
    us.valid := true;
    us.op := o;
    clear_stage(rs);
  endif;

  -- Replay or tag stage enters the read stage
  if rp_go then
    rp_done_slot := rp_slot;
    rs := rp;
    for l: line_t do
      if rp.op.use[l] & ways[rp.op.way[l]].tail_valid & ways[rp.op.way[l]].tail = rp_slot then
        ways[rp.op.way[l]].tail_valid := false;
        undefine ways[rp.op.way[l]].tail;
      endif;
    endfor;
    for p: park_t do
      for l: line_t do
        if park[p].valid & park[p].pred_valid[l] & park[p].pred[l] = rp_slot then
          park[p].pred_valid[l] := false;
          undefine park[p].pred[l];
        endif;
      endfor;
    endfor;
    park[rp_slot].valid := false;
    park[rp_slot].taken := false;
    undefine park[rp_slot].op;
    for l: line_t do
      park[rp_slot].pred_valid[l] := false;
      undefine park[rp_slot].pred[l];
    endfor;
    clear_stage(rp);
    undefine rp_slot;
  elsif t_go then
    o := ts.op;
    for l: line_t do
      if o.use[l] then o.way[l] := hit_way(l); endif;
    endfor;
    rs.valid := true;
    rs.op := o;
    clear_stage(ts);
  endif;

  -- Park behind the youngest operation on each line
  if t_park then
    slot := 0;
    found := false;
    for p: park_t do
      if !found & !park[p].valid then found := true; slot := p; endif;
    endfor;
    o := ts.op;
    park[slot].valid := true;
    park[slot].taken := false;
    for l: line_t do
      if o.use[l] then
        o.way[l] := hit_way(l);
        park[slot].pred_valid[l] := tail_valid0[l] & !(rp_go & tail0[l] = rp_done_slot);
        if park[slot].pred_valid[l] then
          park[slot].pred[l] := tail0[l];
        else
          undefine park[slot].pred[l];
        endif;
        ways[o.way[l]].tail_valid := true;
        ways[o.way[l]].tail := slot;
      else
        park[slot].pred_valid[l] := false;
        undefine park[slot].pred[l];
      endif;
    endfor;
    park[slot].op := o;
    clear_stage(ts);
  endif;

  -- Take a ready parked operation into the replay stage
  if ready_found & (!rp.valid | rp_go) then
    rp.valid := true;
    rp.op := park[ready_slot].op;
    rp_slot := ready_slot;
    park[ready_slot].taken := true;
  endif;

  -- Allocate a missing line and read it
  if t_alloc then
    ways[vw].valid := true;
    ways[vw].line := ml;
    ways[vw].dirty := false;
    ways[vw].filling := true;
    undefine ways[vw].data;
    miss[free_id].valid := true;
    miss[free_id].way := vw;
    victim_ptr := (vw + 1) % NWAY;
  endif;

  -- Write back a dirty victim
  if t_wb then
    wb.valid := true;
    wb.line := ways[vw].line;
    wb.data := ways[vw].data;
    ways[vw].dirty := false;
  endif;

  -- A fill takes the DRAM copy, which no write-back of the line can overtake
  if do_fill & miss[fill_id].valid then
    ways[miss[fill_id].way].filling := false;
    ways[miss[fill_id].way].data := dram[ways[miss[fill_id].way].line];
    miss[fill_id].valid := false;
    undefine miss[fill_id].way;
  endif;
  if wb_land & wb.valid & !t_wb then
    dram[wb.line] := wb.data;
    wb.valid := false;
    undefine wb.line;
    undefine wb.data;
  endif;
end;

-- New operation of one or two lines at the tag stage, with the cycle's events
ruleset a: line_t; b: line_t; wr: boolean; f: id_t; df: boolean; wl: boolean; rst: boolean do
  rule "clock with a new operation"
    budget > 0 & !ts.valid & a <= b
  ==>
  var n: op_t;
  begin
    undefine n;
    n.writer := wr;
    for l: line_t do
      n.use[l] := (l = a) | (l = b);
      if n.use[l] then n.exp[l] := refv[l]; endif;
    endfor;
    if wr then
      for l: line_t do
        if n.use[l] then refv[l] := refv[l] + 1; endif;
      endfor;
    endif;
    budget := budget - 1;
    clock(f, df, wl, rst);
    if !ts.valid then
      ts.valid := true;
      ts.op := n;
    endif;
  end;
end;

ruleset f: id_t; df: boolean; wl: boolean; rst: boolean do
  rule "clock"
    true
  ==>
  begin
    clock(f, df, wl, rst);
  end;
end;

startstate
begin
  for w: way_t do
    ways[w].valid := false;
    undefine ways[w].line;
    ways[w].dirty := false;
    ways[w].filling := false;
    undefine ways[w].data;
    ways[w].tail_valid := false;
    undefine ways[w].tail;
  endfor;
  for p: park_t do
    park[p].valid := false;
    park[p].taken := false;
    undefine park[p].op;
    for l: line_t do
      park[p].pred_valid[l] := false;
      undefine park[p].pred[l];
    endfor;
  endfor;
  for i: id_t do
    miss[i].valid := false;
    undefine miss[i].way;
  endfor;
  wb.valid := false;
  undefine wb.line;
  undefine wb.data;
  for l: line_t do
    dram[l] := 0;
    refv[l] := 0;
  endfor;
  clear_stage(ts);
  clear_stage(rp);
  undefine rp_slot;
  clear_stage(rs);
  clear_stage(us);
  clear_stage(ws);
  victim_ptr := 0;
  budget := BUDGET;
  stuck := 0;
end;

-- Once every operation has passed, each line's copy holds its last write
invariant "drained lines match the reference"
  (budget > 0 | ts.valid | rp.valid | rs.valid | us.valid | ws.valid |
   exists p: park_t do park[p].valid endexists |
   exists i: id_t do miss[i].valid endexists | wb.valid) |
  (forall l: line_t do
     (hit(l) & ways[hit_way(l)].data = refv[l]) | (!hit(l) & dram[l] = refv[l])
   endforall);

-- A parked operation always has a way to wake it: a fill, or an operation ahead
invariant "parked operations can make progress"
  forall p: park_t do
    !park[p].valid | park[p].taken |
    (forall l: line_t do
       !park[p].op.use[l] | !park[p].pred_valid[l] | park[park[p].pred[l]].valid
     endforall)
  endforall;
