-- Allocation tracker bitmap cache pipeline, cycle by cycle

const
  NLINE: 3;
  NWAY: 2;
  NPARK: 3;
  NID: 2;
  BUDGET: 3;
  -- DRAM contents older than a dirty line that the model starts with
  STALE: BUDGET+1;

  -- Rules of the design, each of which can be switched off to see the model fail
  HOLD_WRITE: true;
  HOLD_WRITE_STAGE: true;
  HOLD_REPLAY: true;
  WAIT_PARKED: true;
  CHAIN_PRED: true;
  SKIP_TAKEN: true;
  SKIP_TAKING: true;
  RECHOOSE_HELD: true;
  REPLAY_FIRST: true;
  FIX_ALLOC: true;
  FIX_EVICT: true;
  VICTIM_FILL: true;
  VICTIM_PARKED: true;
  VICTIM_BUSY: true;
  VICTIM_REPLAY: true;
  VICTIM_SPARE: true;
  DROP_SAME_FILL: true;
  INTAKE_ROOM: true;
  WAKE_AT_WRITE: true;
  READ_AFTER_WB: true;
  HOLD_WRITEBACK: true;

type
  line_t: 0..NLINE-1;
  way_t: 0..NWAY-1;
  park_t: 0..NPARK-1;
  id_t: 0..NID-1;
  ver_t: 0..BUDGET+1;

  op_t: record
    writer: boolean;
    use: array [line_t] of boolean;
    hit: array [line_t] of boolean;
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
    fill_wait: array [line_t] of boolean;
    pred_valid: array [line_t] of boolean;
    pred: array [line_t] of park_t;
  end;

  miss_rec_t: record
    valid: boolean;
    way: way_t;
    issued: boolean;
    data: ver_t;
  end;

  -- A write-back reads its line, then issues its DRAM write, which lands later
  wb_rec_t: record
    valid: boolean;
    way: way_t;
    line: line_t;
    read: boolean;
    issued: boolean;
    data: ver_t;
  end;

  victim_rec_t: record
    found: boolean;
    way: way_t;
    dirty: boolean;
  end;

var
  ways: array [way_t] of way_rec_t;
  park: array [park_t] of park_rec_t;
  miss: array [id_t] of miss_rec_t;
  wb: wb_rec_t;
  dram: array [line_t] of ver_t;

  -- Compare stage (head of the operation queue), decide stage and replay stage
  cs: stage_t;
  ds: stage_t;
  rp: stage_t;
  rp_slot: park_t;

  -- Victim ways for the decide stage's missing lines, chosen in the cycle before
  victim: array [line_t] of victim_rec_t;
  victim_ptr: way_t;

  -- Read stage and the two intake entries in front of it, then the update and write stages
  rs: stage_t;
  n0: stage_t;
  n1: stage_t;
  us: stage_t;
  ws: stage_t;
  ws_wrote: boolean;

  -- Fill register between the DRAM read data and the line banks
  fr_valid: boolean;
  fr_way: way_t;
  fr_data: ver_t;

  -- Reference: writes of each line in arrival order
  refv: array [line_t] of ver_t;
  budget: 0..BUDGET;
  done: 0..BUDGET;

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

function on_way(s: stage_t; w: way_t): boolean;
begin
  return s.valid & exists l: line_t do s.op.use[l] & s.op.way[l] = w endexists;
end;

-- An operation in flight writes this way, until the write stage has written it
function writes_way(w: way_t): boolean;
begin
  return (rs.valid & rs.op.writer & on_way(rs, w))
       | (n0.valid & n0.op.writer & on_way(n0, w))
       | (n1.valid & n1.op.writer & on_way(n1, w))
       | (us.valid & us.op.writer & on_way(us, w))
       | (HOLD_WRITE_STAGE & ws.valid & ws.op.writer & !ws_wrote & on_way(ws, w));
end;

-- A write-back has not yet issued the DRAM write of this way, so a write to it now would be
-- left out of DRAM and then lose its dirty flag
function written_back(w: way_t): boolean;
begin
  return HOLD_WRITEBACK & wb.valid & !wb.issued & wb.way = w;
end;

-- Ways held by the stages and the replay stage, as registered at the start of the cycle
function busy_way(w: way_t): boolean;
begin
  return on_way(rs, w) | on_way(n0, w) | on_way(n1, w) | on_way(us, w)
       | (ws.valid & ws.op.writer & !ws_wrote & on_way(ws, w))
       | (VICTIM_REPLAY & on_way(rp, w));
end;

-- The decide stage's own lines are never its victims. In the design the levels use disjoint
-- sets; here the ways are shared, so they are excluded by name.
function own_hit(o: op_t; w: way_t): boolean;
begin
  return exists l: line_t do o.use[l] & o.hit[l] & o.way[l] = w endexists;
end;

function park_ready(p: park_t): boolean;
begin
  return park[p].valid & !park[p].taken & forall l: line_t do
    !park[p].op.use[l] | (!park[p].fill_wait[l] & !park[p].pred_valid[l])
  endforall;
end;

function park_full(): boolean;
begin
  return forall p: park_t do park[p].valid endforall;
end;

procedure clear_writeback();
begin
  wb.valid := false;
  undefine wb.way;
  undefine wb.line;
  wb.read := false;
  wb.issued := false;
  undefine wb.data;
end;

-- One clock edge. Every decision of the decide and replay stages uses the registers as the cycle
-- starts, so a way or line released in this cycle is usable in the next.
procedure clock(fill_id: id_t; do_fill: boolean; wb_step: boolean; r_stall: boolean;
                w_hold: boolean);
var w_write, w_move, u_move, r_issue, r_ready: boolean;
var rp_hazard, rp_go, d_go, d_park, d_alloc, d_wb, c_load, d_stays, take: boolean;
var d_hazard, d_wait, d_need, d_victims, d_ids, dirty_found, f, spare, rechoose: boolean;
var fill_now, capture: boolean;
var fill_way: way_t;
var picked, ok: array [way_t] of boolean;
var dv, w: way_t;
var need_ids, free_ids: 0..NLINE;
var issued: boolean;
var ready_found: boolean;
var ready_slot: park_t;
var slot: park_t;
var o, c, t: op_t;
var vn: array [line_t] of victim_rec_t;
var tail_valid0: array [line_t] of boolean;
var tail0: array [line_t] of park_t;
var pred0: array [line_t] of boolean;
var fill_wait0: array [line_t] of boolean;
begin
  -- Write stage writes its lines, then answers
  w_write := ws.valid & ws.op.writer & !ws_wrote & !w_hold;
  w_move := ws.valid & !w_hold & (ws_wrote | !ws.op.writer);
  u_move := us.valid & (!ws.valid | w_move);

  -- Read stage, stalled by any bank conflict
  r_issue := rs.valid & !r_stall & (!us.valid | u_move);

  -- Room in the read intake, from its registers
  r_ready := !INTAKE_ROOM | !n1.valid;

  -- Replay stage waits for writes of its lines in flight
  rp_hazard := rp.valid &
               exists l: line_t do rp.op.use[l] & ((HOLD_REPLAY & writes_way(rp.op.way[l])) |
                                                  (rp.op.writer & written_back(rp.op.way[l])))
               endexists;
  rp_go := rp.valid & !rp_hazard & r_ready;

  -- The fill register writes its bank unless the write stage writes one, and takes the next
  -- DRAM fill when it is free or writes
  fill_now := fr_valid & !w_write;
  fill_way := 0;
  if fr_valid then fill_way := fr_way; endif;
  capture := do_fill & miss[fill_id].valid & miss[fill_id].issued & (!fr_valid | fill_now);

  -- Decide stage works on the compare results it holds
  d_hazard := false;
  d_wait := false;
  d_need := false;
  need_ids := 0;
  if ds.valid then
    for l: line_t do
      if ds.op.use[l] then
        if ds.op.hit[l] then
          assert ways[ds.op.way[l]].valid & ways[ds.op.way[l]].line = l
            "decide stage holds a stale compare result";
          if HOLD_WRITE & writes_way(ds.op.way[l]) then d_hazard := true; endif;
          if ds.op.writer & written_back(ds.op.way[l]) then d_hazard := true; endif;
          if ways[ds.op.way[l]].filling | (WAIT_PARKED & ways[ds.op.way[l]].tail_valid) then
            d_wait := true;
          endif;
        else
          d_need := true;
          need_ids := need_ids + 1;
        endif;
      endif;
    endfor;
  endif;

  -- Victims chosen in the cycle before: every missing line needs a clean one, and a dirty one is
  -- written back first
  d_victims := true;
  dirty_found := false;
  dv := 0;
  if ds.valid then
    for l: line_t do
      if ds.op.use[l] & !ds.op.hit[l] then
        if victim[l].found then
          w := victim[l].way;
          assert !ways[w].filling & !ways[w].tail_valid & !busy_way(w) & !on_way(rp, w)
                 & !own_hit(ds.op, w)
            "victim chosen a cycle ahead is no longer free";
          assert victim[l].dirty | !ways[w].valid | !ways[w].dirty
            "victim chosen a cycle ahead became dirty";
          if victim[l].dirty then
            d_victims := false;
            if !dirty_found then dirty_found := true; dv := w; endif;
          endif;
        else
          d_victims := false;
        endif;
      endif;
    endfor;
  endif;
  free_ids := 0;
  for i: id_t do
    if !miss[i].valid then free_ids := free_ids + 1; endif;
  endfor;
  d_ids := free_ids >= need_ids;

  d_park := ds.valid & !d_hazard & !park_full() & (d_need ? (d_victims & d_ids) : d_wait);
  d_alloc := d_park & d_need;
  d_wb := ds.valid & !d_hazard & d_need & dirty_found & !wb.valid;
  if REPLAY_FIRST then
    d_go := ds.valid & !d_hazard & !d_need & !d_wait & r_ready & !rp_go;
  else
    d_go := ds.valid & !d_hazard & !d_need & !d_wait & r_ready;
    rp_go := rp_go & !d_go;
  endif;
  d_stays := ds.valid & !d_park & !d_go;
  c_load := cs.valid & (!ds.valid | d_park | d_go);

  -- Compare results for the decide stage, corrected at the load edge for the lines that the
  -- decide stage allocates in this cycle
  undefine c;
  if c_load then
    c := cs.op;
    for l: line_t do
      if c.use[l] then
        c.hit[l] := hit(l);
        if c.hit[l] then c.way[l] := hit_way(l); endif;
        if FIX_ALLOC & d_alloc & ds.op.use[l] & !ds.op.hit[l] then
          c.hit[l] := true;
          c.way[l] := victim[l].way;
        elsif FIX_EVICT & c.hit[l] & d_alloc & exists m: line_t do
                ds.op.use[m] & !ds.op.hit[m] & victim[m].way = c.way[l] endexists then
          c.hit[l] := false;
        endif;
        if !c.hit[l] then undefine c.way[l]; endif;
      endif;
    endfor;
  endif;

  -- Victims for the operation that the decide stage holds next, from the registers of this
  -- cycle. An operation loaded now also spares the lines and victims of the one leaving.
  undefine t;
  if c_load then
    t := c;
  elsif d_stays then
    t := ds.op;
  endif;
  rechoose := c_load | (d_stays & RECHOOSE_HELD);
  spare := VICTIM_SPARE & c_load & ds.valid;
  for i: way_t do picked[i] := false; endfor;
  for l: line_t do
    undefine vn[l];
    if !rechoose & d_stays then
      vn[l] := victim[l];
    elsif rechoose & t.use[l] & !t.hit[l] then
      for i: way_t do
        ok[i] := !(VICTIM_FILL & ways[i].filling) & !(VICTIM_PARKED & ways[i].tail_valid)
                 & !(VICTIM_BUSY & busy_way(i)) & !own_hit(t, i) & !picked[i]
                 & !(spare & (own_hit(ds.op, i) |
                              exists m: line_t do ds.op.use[m] & !ds.op.hit[m] & victim[m].found
                                                  & victim[m].way = i endexists));
      endfor;
      -- An empty way, then a clean one, then a dirty one to write back
      f := false;
      for i: way_t do
        if !f & ok[i] & !ways[i].valid then f := true; vn[l].way := i; endif;
      endfor;
      for i: way_t do
        w := (victim_ptr + i) % NWAY;
        if !f & ok[w] & !ways[w].dirty then f := true; vn[l].way := w; endif;
      endfor;
      for i: way_t do
        w := (victim_ptr + i) % NWAY;
        if !f & ok[w] then f := true; vn[l].way := w; endif;
      endfor;
      vn[l].found := f;
      if f then
        vn[l].dirty := ways[vn[l].way].valid & ways[vn[l].way].dirty;
        picked[vn[l].way] := true;
      else
        vn[l].dirty := false;
      endif;
    endif;
  endfor;

  -- Tails as the cycle starts, for a park in this cycle
  for l: line_t do
    tail_valid0[l] := false;
    undefine tail0[l];
    if ds.valid & ds.op.use[l] & ds.op.hit[l] then
      tail_valid0[l] := ways[ds.op.way[l]].tail_valid;
      if tail_valid0[l] then tail0[l] := ways[ds.op.way[l]].tail; endif;
    endif;
  endfor;

  ready_found := false;
  ready_slot := 0;
  for p: park_t do
    if !ready_found & park_ready(p) then ready_found := true; ready_slot := p; endif;
  endfor;
  take := ready_found & (!rp.valid | rp_go);

  -- Lowest free park entry as the cycle starts
  slot := 0;
  f := false;
  for p: park_t do
    if !f & !park[p].valid then f := true; slot := p; endif;
  endfor;

  -- A park waits for a predecessor not yet taken and a fill not written in this cycle
  for l: line_t do
    pred0[l] := false;
    fill_wait0[l] := false;
    if ds.valid & ds.op.use[l] & ds.op.hit[l] then
      pred0[l] := CHAIN_PRED & tail_valid0[l];
      if SKIP_TAKEN then
        pred0[l] := pred0[l] & !park[tail0[l]].taken;
      endif;
      if SKIP_TAKING then
        pred0[l] := pred0[l] & !(take & tail0[l] = ready_slot);
      endif;
      fill_wait0[l] := ways[ds.op.way[l]].filling;
      if DROP_SAME_FILL & WAKE_AT_WRITE then
        fill_wait0[l] := fill_wait0[l] & !(fill_now & fill_way = ds.op.way[l]);
      endif;
    endif;
  endfor;

  -- Progress: something moves unless a fill, a write-back, a bank or the write stage is awaited
  if (cs.valid | ds.valid | rp.valid | rs.valid | n0.valid | n1.valid | us.valid | ws.valid |
      exists p: park_t do park[p].valid endexists)
     & !(w_write | w_move | u_move | r_issue | rp_go | d_go | d_park | d_wb | c_load | take |
         fill_now)
     & !r_stall & !w_hold & !fr_valid & !(exists i: id_t do miss[i].valid endexists)
     & !wb.valid then
    assert stuck < 2 "the cache pipeline stops with work and nothing to wait for";
    stuck := stuck + 1;
  else
    stuck := 0;
  endif;

  -- Write stage
  if w_write then
    for l: line_t do
      if ws.op.use[l] then
        ways[ws.op.way[l]].data := ws.op.exp[l] + 1;
        ways[ws.op.way[l]].dirty := true;
      endif;
    endfor;
    ws_wrote := true;
  endif;
  if w_move then
    clear_stage(ws);
    ws_wrote := false;
    done := done + 1;
  endif;

  -- Update stage checks what the read stage saw against the reference
  if u_move then
    for l: line_t do
      if us.op.use[l] then
        assert us.op.got[l] = us.op.exp[l] "operation saw a line out of order";
      endif;
    endfor;
    ws := us;
    ws_wrote := false;
    clear_stage(us);
  endif;

  -- Read stage, then the intake moves up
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
    rs := n0;
    n0 := n1;
    clear_stage(n1);
  endif;

  -- Replay or decide stage enters the read intake
  undefine o;
  if rp_go then
    o := rp.op;
    for l: line_t do
      if rp.op.use[l] & ways[rp.op.way[l]].tail_valid & ways[rp.op.way[l]].tail = rp_slot then
        ways[rp.op.way[l]].tail_valid := false;
        undefine ways[rp.op.way[l]].tail;
      endif;
    endfor;
    park[rp_slot].valid := false;
    park[rp_slot].taken := false;
    undefine park[rp_slot].op;
    for l: line_t do
      park[rp_slot].fill_wait[l] := false;
      park[rp_slot].pred_valid[l] := false;
      undefine park[rp_slot].pred[l];
    endfor;
    clear_stage(rp);
    undefine rp_slot;
  elsif d_go then
    o := ds.op;
    clear_stage(ds);
  endif;
  if rp_go | d_go then
    if !rs.valid then
      rs.valid := true;
      rs.op := o;
    elsif !n0.valid then
      n0.valid := true;
      n0.op := o;
    else
      assert !n1.valid "read intake overflow";
      n1.valid := true;
      n1.op := o;
    endif;
  endif;

  -- Take a ready parked operation into the replay stage and release its successors parked
  -- before this cycle
  if take then
    rp.valid := true;
    rp.op := park[ready_slot].op;
    rp_slot := ready_slot;
    park[ready_slot].taken := true;
    for p: park_t do
      for l: line_t do
        if park[p].valid & park[p].pred_valid[l] & park[p].pred[l] = ready_slot then
          park[p].pred_valid[l] := false;
          undefine park[p].pred[l];
        endif;
      endfor;
    endfor;
  endif;

  -- The fill register writes its line and wakes the operations parked on it
  -- before this cycle
  if fill_now then
    ways[fill_way].data := fr_data;
    if WAKE_AT_WRITE then
      ways[fill_way].filling := false;
      for p: park_t do
        for l: line_t do
          if park[p].valid & park[p].op.use[l] & park[p].op.way[l] = fill_way then
            park[p].fill_wait[l] := false;
          endif;
        endfor;
      endfor;
    endif;
    fr_valid := false;
    undefine fr_way;
    undefine fr_data;
  endif;

  -- Allocate every missing line and take a miss identifier for each
  if d_alloc then
    for l: line_t do
      if ds.op.use[l] & !ds.op.hit[l] then
        w := victim[l].way;
        ways[w].valid := true;
        ways[w].line := l;
        ways[w].dirty := false;
        ways[w].filling := true;
        undefine ways[w].data;
        f := false;
        for i: id_t do
          if !f & !miss[i].valid then
            f := true;
            miss[i].valid := true;
            miss[i].way := w;
            miss[i].issued := false;
            undefine miss[i].data;
          endif;
        endfor;
        victim_ptr := (w + 1) % NWAY;
      endif;
    endfor;
  endif;

  -- Park behind the youngest operation on each line
  if d_park then
    o := ds.op;
    park[slot].valid := true;
    park[slot].taken := false;
    for l: line_t do
      if o.use[l] then
        if o.hit[l] then
          park[slot].fill_wait[l] := fill_wait0[l];
          park[slot].pred_valid[l] := pred0[l];
        else
          o.way[l] := victim[l].way;
          park[slot].fill_wait[l] := true;
          park[slot].pred_valid[l] := false;
        endif;
        if park[slot].pred_valid[l] then
          park[slot].pred[l] := tail0[l];
        else
          undefine park[slot].pred[l];
        endif;
        ways[o.way[l]].tail_valid := true;
        ways[o.way[l]].tail := slot;
      else
        park[slot].fill_wait[l] := false;
        park[slot].pred_valid[l] := false;
        undefine park[slot].pred[l];
      endif;
    endfor;
    park[slot].op := o;
    clear_stage(ds);
  endif;

  -- Write back a dirty victim
  if d_wb then
    wb.valid := true;
    wb.way := dv;
    wb.line := ways[dv].line;
    wb.read := false;
    wb.issued := false;
  endif;

  -- Issue one line read a cycle, but none while a write-back of its line is in flight
  issued := false;
  for i: id_t do
    if !issued & miss[i].valid & !miss[i].issued
       & !(READ_AFTER_WB & wb.valid & wb.line = ways[miss[i].way].line) then
      issued := true;
      miss[i].issued := true;
      miss[i].data := dram[ways[miss[i].way].line];
    endif;
  endfor;

  -- A DRAM fill enters the fill register and frees its miss identifier
  if capture then
    fr_valid := true;
    fr_way := miss[fill_id].way;
    fr_data := miss[fill_id].data;
    if !WAKE_AT_WRITE then
      ways[fr_way].filling := false;
      for p: park_t do
        for l: line_t do
          if park[p].valid & park[p].op.use[l] & park[p].op.way[l] = fr_way then
            park[p].fill_wait[l] := false;
          endif;
        endfor;
      endfor;
    endif;
    miss[fill_id].valid := false;
    miss[fill_id].issued := false;
    undefine miss[fill_id].way;
    undefine miss[fill_id].data;
  endif;

  -- The write-back reads its line, issues its write and clears the dirty flag, then lands
  if wb_step & wb.valid & !d_wb then
    if !wb.read then
      wb.read := true;
      wb.data := ways[wb.way].data;
    elsif !wb.issued then
      wb.issued := true;
      ways[wb.way].dirty := false;
    else
      dram[wb.line] := wb.data;
      clear_writeback();
    endif;
  endif;

  -- Compare stage moves on, and the victims chosen above are registered
  if c_load then
    ds.valid := true;
    ds.op := c;
    clear_stage(cs);
  endif;
  victim := vn;
end;

-- Events of a cycle that change nothing are left out, to keep the rules fired down
function events_ok(f: id_t; df: boolean; wl: boolean; rst: boolean; wh: boolean): boolean;
begin
  return (!df | (miss[f].valid & miss[f].issued)) & (df | f = 0)
       & (!wl | wb.valid) & (!rst | rs.valid) & (!wh | ws.valid);
end;

-- New operation of one or two lines at the compare stage, with the cycle's events
ruleset a: line_t; b: line_t; wr: boolean; f: id_t; df: boolean; wl: boolean; rst: boolean;
        wh: boolean do
  rule "clock with a new operation"
    budget > 0 & !cs.valid & a <= b & events_ok(f, df, wl, rst, wh)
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
    clock(f, df, wl, rst, wh);
    if !cs.valid then
      cs.valid := true;
      cs.op := n;
    endif;
  end;
end;

ruleset f: id_t; df: boolean; wl: boolean; rst: boolean; wh: boolean do
  rule "clock"
    events_ok(f, df, wl, rst, wh)
  ==>
  begin
    clock(f, df, wl, rst, wh);
  end;
end;

-- Start cold, or with lines 0 and 1 cached, each clean or dirty
ruleset warm: 0..NWAY; dirty0: boolean; dirty1: boolean do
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
  for l: line_t do
    dram[l] := 0;
    refv[l] := 0;
    undefine victim[l];
  endfor;
  for w: way_t do
    if w < warm then
      ways[w].valid := true;
      ways[w].line := w;
      ways[w].data := 0;
      ways[w].dirty := (w = 0 & dirty0) | (w = 1 & dirty1);
      if ways[w].dirty then dram[w] := STALE; endif;
    endif;
  endfor;
  for p: park_t do
    park[p].valid := false;
    park[p].taken := false;
    undefine park[p].op;
    for l: line_t do
      park[p].fill_wait[l] := false;
      park[p].pred_valid[l] := false;
      undefine park[p].pred[l];
    endfor;
  endfor;
  for i: id_t do
    miss[i].valid := false;
    miss[i].issued := false;
    undefine miss[i].way;
    undefine miss[i].data;
  endfor;
  clear_writeback();
  clear_stage(cs);
  clear_stage(ds);
  clear_stage(rp);
  undefine rp_slot;
  clear_stage(rs);
  clear_stage(n0);
  clear_stage(n1);
  clear_stage(us);
  clear_stage(ws);
  ws_wrote := false;
  fr_valid := false;
  undefine fr_way;
  undefine fr_data;
  victim_ptr := 0;
  budget := BUDGET;
  done := 0;
  stuck := 0;
end;
end;

-- The intake fills in order behind the read stage
invariant "read intake is in order"
  (!n0.valid | rs.valid) & (!n1.valid | n0.valid);

-- Once every operation has passed, each has completed once and each line's copy holds its last
-- write
invariant "drained lines match the reference"
  (budget > 0 | cs.valid | ds.valid | rp.valid | rs.valid | n0.valid | n1.valid | us.valid |
   ws.valid | fr_valid | exists p: park_t do park[p].valid endexists |
   exists i: id_t do miss[i].valid endexists | wb.valid) |
  (done = BUDGET &
   forall l: line_t do
     (hit(l) & ways[hit_way(l)].data = refv[l]) | (!hit(l) & dram[l] = refv[l])
   endforall);

-- A clean line holds what DRAM holds, once no write-back of it is in flight
invariant "clean lines match DRAM"
  forall w: way_t do
    !ways[w].valid | ways[w].filling | ways[w].dirty | (wb.valid & wb.way = w) |
    ways[w].data = dram[ways[w].line]
  endforall;

-- A parked operation always has a way to wake it: a fill, or an operation ahead not yet taken
invariant "parked operations can make progress"
  forall p: park_t do
    !park[p].valid | park[p].taken |
    (forall l: line_t do
       !park[p].op.use[l] |
       ((!park[p].pred_valid[l] | (park[park[p].pred[l]].valid & !park[park[p].pred[l]].taken)) &
        (!park[p].fill_wait[l] | ways[park[p].op.way[l]].filling))
     endforall)
  endforall;
