-- Allocation tracker messages: table, bitmap cache, DRAM, back-end stream, reset

const
  NBLK: 2;
  NENT: 2;
  NVAL: 2;
  TQLEN: 4;
  QLEN: 4;
  BUDGET: 5;

  -- Insert numbers repeat after SEQS inserts, fewer than the design's so that they do
  SEQS: 3;

  -- Rule of the design, which can be switched off to see the model fail
  WALK_AFTER_ACCEPT: true;

type
  blk_t: 0..NBLK-1;
  edge_t: 0..NBLK;
  ent_t: 0..NENT-1;
  val_t: 0..NVAL-1;
  tqidx_t: 0..TQLEN-1;
  tqcnt_t: 0..TQLEN;
  qidx_t: 0..QLEN-1;
  qcnt_t: 0..QLEN;
  budget_t: 0..BUDGET;
  seq_t: 0..SEQS-1;

  -- Back-end stream request
  req_kind_t: enum { RQ_WR, RQ_DEALLOC, RQ_RD };
  req_t: record
    kind: req_kind_t;
    blk: blk_t;
    val: val_t;
    lo: edge_t;
    hi: edge_t;
    seq: seq_t;
  end;

  -- What a block must read as
  exp_kind_t: enum { EX_VAL, EX_FILL, EX_ANY };
  exp_t: record
    kind: exp_kind_t;
    val: val_t;
  end;

  ent_rec_t: record
    valid: boolean;
    lo: edge_t;
    hi: edge_t;
    seq: seq_t;
  end;

  cache_st_t: enum { C_INV, C_CLEAN, C_DIRTY };
  line_t: array [blk_t] of boolean;

  -- One DRAM write channel slot per bitmap level
  wr_st_t: enum { W_IDLE, W_SENT, W_ACKED };

  wop_st_t: enum { WO_IDLE, WO_WAIT, WO_MARKED, WO_CHILD_DONE };
  rop_st_t: enum { RO_IDLE, RO_LOOKUP, RO_BE };
  dop_st_t: enum { DO_IDLE, DO_WAIT };

var
  -- Pending-deallocate table, and the number the next insert takes
  ent: array [ent_t] of ent_rec_t;
  seq_next: seq_t;

  -- Top level in flops, written through
  l1: boolean;
  dram_l1: boolean;
  dram_l0: line_t;

  -- Level-0 line cache
  cst: cache_st_t;
  cbits: line_t;
  miss: boolean;
  rd_sent: boolean;
  fill_valid: boolean;
  fill_bits: line_t;

  -- DRAM writes in flight
  w0: wr_st_t;
  w0_bits: line_t;
  w0_owner_write: boolean;
  w1: wr_st_t;
  w1_bit: boolean;
  w1_owner_write: boolean;

  -- Host operations in flight
  wop: wop_st_t;
  wop_blk: blk_t;
  wop_val: val_t;
  wop_materialized: boolean;
  rop: rop_st_t;
  rop_blk: blk_t;
  dop: dop_st_t;
  dop_lo: edge_t;
  dop_hi: edge_t;

  -- Tracker request queue, lost at a hard reset
  tq: array [tqidx_t] of req_t;
  tqn: tqcnt_t;

  -- Requests the back end has accepted, and back-end contents
  q: array [qidx_t] of req_t;
  qn: qcnt_t;
  be_has: array [blk_t] of boolean;
  be_val: array [blk_t] of val_t;

  -- Ghost state
  expect: array [blk_t] of exp_t;
  old_expect: array [blk_t] of exp_t;
  budget: budget_t;
  resets: 0..1;

function contains(e: ent_t; b: blk_t): boolean;
begin
  return ent[e].valid & ent[e].lo <= b & b < ent[e].hi;
end;

function pending(b: blk_t): boolean;
begin
  for e: ent_t do
    if contains(e, b) then return true; endif;
  endfor;
  return false;
end;

function free_entries(): 0..NENT;
var n: 0..NENT;
begin
  n := 0;
  for e: ent_t do
    if !ent[e].valid then n := n + 1; endif;
  endfor;
  return n;
end;

procedure push(r: req_t);
begin
  assert tqn < TQLEN "tracker request queue overflow";
  tq[tqn] := r;
  tqn := tqn + 1;
end;

procedure pop_tracker();
begin
  for i: tqidx_t do
    if i < TQLEN - 1 then
      tq[i] := tq[i + 1];
    endif;
  endfor;
  undefine tq[TQLEN - 1];
  tqn := tqn - 1;
end;

-- A deallocate of the block still waits in the tracker's queue
function dealloc_queued(b: blk_t): boolean;
begin
  for i: tqidx_t do
    if i < tqn then
      if tq[i].kind = RQ_DEALLOC & tq[i].lo <= b & b < tq[i].hi then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function write_queued(): boolean;
begin
  return exists i: tqidx_t do
    i < tqn & tq[i].kind = RQ_WR
  endexists;
end;

-- The latest accepted write or deallocate of the block is a deallocate
function accepted_dealloc(b: blk_t): boolean;
var dealloc: boolean;
begin
  dealloc := !be_has[b];
  for i: qidx_t do
    if i < qn then
      if q[i].kind = RQ_WR & q[i].blk = b then
        dealloc := false;
      elsif q[i].kind = RQ_DEALLOC & q[i].lo <= b & b < q[i].hi then
        dealloc := true;
      endif;
    endif;
  endfor;
  return dealloc;
end;

function deallocs_queued(): 0..TQLEN;
var n: 0..TQLEN;
begin
  n := 0;
  for i: tqidx_t do
    if i < tqn then
      if tq[i].kind = RQ_DEALLOC then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- An entry waits while its number is among those of the deallocates in the
-- tracker's queue, which are the last ones issued, and every entry waits when
-- those are SEQS or more. A number that comes round again only adds waits.
function held(e: ent_t): boolean;
var waiting: 0..TQLEN;
begin
  waiting := deallocs_queued();
  return waiting >= SEQS | (seq_next + SEQS - 1 - ent[e].seq) % SEQS < waiting;
end;

-- A walker step may start only on an entry that does not wait
function walker_may_step(e: ent_t): boolean;
begin
  return !WALK_AFTER_ACCEPT | !held(e);
end;

procedure check_walker_clear(e: ent_t);
begin
  for b: blk_t do
    if ent[e].lo <= b & b < ent[e].hi then
      assert accepted_dealloc(b)
        "walker clears a block whose deallocate the back end has not accepted";
    endif;
  endfor;
end;

procedure pop();
begin
  for i: qidx_t do
    if i < QLEN - 1 then
      q[i] := q[i + 1];
    endif;
  endfor;
  undefine q[QLEN - 1];
  qn := qn - 1;
end;

-- A back-end reset answers no read it holds; accepted writes and
-- deallocates survive it
procedure drop_reads();
var k: qcnt_t;
var nq: array [qidx_t] of req_t;
begin
  k := 0;
  for i: qidx_t do undefine nq[i]; endfor;
  for i: qidx_t do
    if i < qn then
      if q[i].kind != RQ_RD then
        nq[k] := q[i];
        k := k + 1;
      endif;
    endif;
  endfor;
  q := nq;
  qn := k;
end;

procedure add_entry(lo: edge_t; hi: edge_t; seq: seq_t);
var done: boolean;
begin
  done := false;
  for e: ent_t do
    if !done & !ent[e].valid then
      ent[e].valid := true;
      ent[e].lo := lo;
      ent[e].hi := hi;
      ent[e].seq := seq;
      done := true;
    endif;
  endfor;
  assert done "insert found no free entry";
end;

-- Trim every entry holding the block to its left part, then add one entry for
-- the union of the right parts, so one free entry always suffices. The new
-- entry takes the newest number if a cut entry waits, else the number of the
-- deallocate accepted last, which no waiting one has.
procedure trim_for_write(b: blk_t);
var right_hi: edge_t;
var any_right: boolean;
var right_held: boolean;
begin
  any_right := false;
  right_held := false;
  right_hi := 0;
  for e: ent_t do
    if contains(e, b) then
      if ent[e].hi > b + 1 then
        any_right := true;
        if ent[e].hi > right_hi then right_hi := ent[e].hi; endif;
        if held(e) then right_held := true; endif;
      endif;
      if ent[e].lo = b then
        ent[e].valid := false;
        undefine ent[e].lo;
        undefine ent[e].hi;
        undefine ent[e].seq;
      else
        ent[e].hi := b;
      endif;
    endif;
  endfor;
  if any_right then
    if right_held then
      add_entry(b + 1, right_hi, (seq_next + SEQS - 1) % SEQS);
    else
      add_entry(b + 1, right_hi, (seq_next + 2 * SEQS - 1 - deallocs_queued()) % SEQS);
    endif;
  endif;
end;

procedure set_expect(b: blk_t; k: exp_kind_t; v: val_t);
begin
  expect[b].kind := k;
  if k = EX_VAL then
    expect[b].val := v;
  else
    undefine expect[b].val;
  endif;
end;

procedure set_old_fill(b: blk_t);
begin
  old_expect[b].kind := EX_FILL;
  undefine old_expect[b].val;
end;

procedure check_read(b: blk_t; is_fill: boolean; v: val_t);
begin
  switch expect[b].kind
    case EX_FILL:
      assert is_fill "deallocated block read back data";
    case EX_VAL:
      assert !is_fill "written block read back as fill";
      assert v = expect[b].val "written block read back another value";
    case EX_ANY:
      -- The first read after an unacknowledged write fixes what later reads see
      if is_fill then
        set_expect(b, EX_FILL, 0);
      else
        set_expect(b, EX_VAL, v);
      endif;
  endswitch;
end;

-- Host issues a write
ruleset b: blk_t; v: val_t do
  rule "host write"
    budget > 0 & wop = WO_IDLE & !(rop != RO_IDLE & rop_blk = b) &
    !(dop != DO_IDLE & dop_lo <= b & b < dop_hi)
  ==>
  begin
    budget := budget - 1;
    wop := WO_WAIT;
    wop_blk := b;
    wop_val := v;
  end;
end;

-- Host issues a read
ruleset b: blk_t do
  rule "host read"
    budget > 0 & rop = RO_IDLE & !(wop != WO_IDLE & wop_blk = b) &
    !(dop != DO_IDLE & dop_lo <= b & b < dop_hi)
  ==>
  begin
    budget := budget - 1;
    rop := RO_LOOKUP;
    rop_blk := b;
  end;
end;

-- Host issues a one-range deallocate
ruleset lo: blk_t; hi: edge_t do
  rule "host deallocate"
    budget > 0 & dop = DO_IDLE & lo < hi &
    !(wop != WO_IDLE & lo <= wop_blk & wop_blk < hi) &
    !(rop != RO_IDLE & lo <= rop_blk & rop_blk < hi)
  ==>
  begin
    budget := budget - 1;
    dop := DO_WAIT;
    dop_lo := lo;
    dop_hi := hi;
  end;
end;

-- Insert writes a free entry and queues the deallocate; the CQE follows.
-- Until the back end accepts the deallocate, a hard reset returns the block
-- to what it held before.
rule "insert"
  dop = DO_WAIT & free_entries() > 0 & tqn < TQLEN
==>
var r: req_t;
begin
  add_entry(dop_lo, dop_hi, seq_next);
  for b: blk_t do
    if dop_lo <= b & b < dop_hi then
      if resets = 0 & !dealloc_queued(b) then old_expect[b] := expect[b]; endif;
      set_expect(b, EX_FILL, 0);
    endif;
  endfor;
  r.kind := RQ_DEALLOC;
  r.lo := dop_lo;
  r.hi := dop_hi;
  r.seq := seq_next;
  undefine r.blk;
  undefine r.val;
  push(r);
  seq_next := (seq_next + 1) % SEQS;
  dop := DO_IDLE;
  undefine dop_lo;
  undefine dop_hi;
end;

-- Mark through a cleared parent materializes the line as zeros
rule "mark materialize"
  wop = WO_WAIT & !l1 & free_entries() > 0 & tqn < TQLEN & w0 = W_IDLE &
  !miss & cst != C_DIRTY
==>
var r: req_t;
begin
  trim_for_write(wop_blk);
  for b: blk_t do cbits[b] := false; endfor;
  cbits[wop_blk] := true;
  cst := C_CLEAN;
  w0 := W_SENT;
  w0_bits := cbits;
  w0_owner_write := true;
  l1 := true;
  wop_materialized := true;
  r.kind := RQ_WR;
  r.blk := wop_blk;
  r.val := wop_val;
  undefine r.lo;
  undefine r.hi;
  undefine r.seq;
  push(r);
  wop := WO_MARKED;
end;

-- Mark on a cached line writes it through
rule "mark hit"
  wop = WO_WAIT & l1 & cst != C_INV & free_entries() > 0 & tqn < TQLEN &
  w0 = W_IDLE
==>
var r: req_t;
begin
  trim_for_write(wop_blk);
  cbits[wop_blk] := true;
  cst := C_CLEAN;
  w0 := W_SENT;
  w0_bits := cbits;
  w0_owner_write := true;
  wop_materialized := false;
  r.kind := RQ_WR;
  r.blk := wop_blk;
  r.val := wop_val;
  undefine r.lo;
  undefine r.hi;
  undefine r.seq;
  push(r);
  wop := WO_MARKED;
end;

-- Child line acknowledged, then the parent bit goes out. A write completes
-- only once the back end has accepted its data.
rule "mark child acked"
  wop = WO_MARKED & w0 = W_ACKED & w0_owner_write &
  (wop_materialized | !write_queued())
==>
begin
  w0 := W_IDLE;
  undefine w0_bits;
  w0_owner_write := false;
  if wop_materialized then
    wop := WO_CHILD_DONE;
  else
    set_expect(wop_blk, EX_VAL, wop_val);
    wop := WO_IDLE;
    undefine wop_blk;
    undefine wop_val;
    wop_materialized := false;
  endif;
end;

rule "mark parent write"
  wop = WO_CHILD_DONE & w1 = W_IDLE
==>
begin
  w1 := W_SENT;
  w1_bit := l1;
  w1_owner_write := true;
  wop_materialized := false;
end;

rule "mark parent acked"
  wop = WO_CHILD_DONE & w1 = W_ACKED & w1_owner_write & !write_queued()
==>
begin
  w1 := W_IDLE;
  undefine w1_bit;
  w1_owner_write := false;
  set_expect(wop_blk, EX_VAL, wop_val);
  wop := WO_IDLE;
  undefine wop_blk;
  undefine wop_val;
end;

-- Lookup: table first, then the bitmap path
rule "lookup pending or parent clear"
  rop = RO_LOOKUP & (pending(rop_blk) | !l1)
==>
begin
  check_read(rop_blk, true, 0);
  rop := RO_IDLE;
  undefine rop_blk;
end;

rule "lookup hit"
  rop = RO_LOOKUP & !pending(rop_blk) & l1 & cst != C_INV & tqn < TQLEN
==>
var r: req_t;
begin
  if cbits[rop_blk] then
    r.kind := RQ_RD;
    r.blk := rop_blk;
    undefine r.val;
    undefine r.lo;
    undefine r.hi;
    undefine r.seq;
    push(r);
    rop := RO_BE;
  else
    check_read(rop_blk, true, 0);
    rop := RO_IDLE;
    undefine rop_blk;
  endif;
end;

-- A miss waits until no write of the line is in flight
rule "miss issue"
  cst = C_INV & !miss & w0 = W_IDLE &
  ((rop = RO_LOOKUP & l1) | (wop = WO_WAIT & l1) |
   (exists e: ent_t do ent[e].valid & ent[e].hi - ent[e].lo < NBLK endexists & l1))
==>
begin
  miss := true;
  rd_sent := true;
end;

rule "dram serves read"
  rd_sent
==>
begin
  rd_sent := false;
  fill_valid := true;
  fill_bits := dram_l0;
end;

rule "fill arrives"
  fill_valid
==>
begin
  if !miss | cst != C_INV then
    error "fill without a miss";
  endif;
  cst := C_CLEAN;
  cbits := fill_bits;
  miss := false;
  fill_valid := false;
  undefine fill_bits;
end;

-- Walker step: a whole-line entry clears the parent, a partial one the line
ruleset e: ent_t do
  rule "walker parent"
    ent[e].valid & ent[e].lo = 0 & ent[e].hi = NBLK & w1 = W_IDLE &
    walker_may_step(e)
  ==>
  begin
    check_walker_clear(e);
    l1 := false;
    w1 := W_SENT;
    w1_bit := false;
    w1_owner_write := false;
    ent[e].valid := false;
    undefine ent[e].lo;
    undefine ent[e].hi;
    undefine ent[e].seq;
  end;

  rule "walker parent already clear"
    ent[e].valid & !l1 & walker_may_step(e)
  ==>
  begin
    ent[e].valid := false;
    undefine ent[e].lo;
    undefine ent[e].hi;
    undefine ent[e].seq;
  end;

  rule "walker line"
    ent[e].valid & !(ent[e].lo = 0 & ent[e].hi = NBLK) & l1 & cst != C_INV &
    walker_may_step(e)
  ==>
  begin
    check_walker_clear(e);
    for b: blk_t do
      if ent[e].lo <= b & b < ent[e].hi then cbits[b] := false; endif;
    endfor;
    cst := C_DIRTY;
    ent[e].valid := false;
    undefine ent[e].lo;
    undefine ent[e].hi;
    undefine ent[e].seq;
  end;
end;

rule "walker parent acked"
  w1 = W_ACKED & !w1_owner_write
==>
begin
  w1 := W_IDLE;
  undefine w1_bit;
end;

rule "writeback issue"
  cst = C_DIRTY & w0 = W_IDLE
==>
begin
  w0 := W_SENT;
  w0_bits := cbits;
  w0_owner_write := false;
  cst := C_CLEAN;
end;

rule "writeback acked"
  w0 = W_ACKED & !w0_owner_write
==>
begin
  w0 := W_IDLE;
  undefine w0_bits;
end;

rule "clean eviction"
  cst = C_CLEAN & !miss & w0 = W_IDLE
==>
begin
  cst := C_INV;
  undefine cbits;
end;

rule "dram applies line write"
  w0 = W_SENT
==>
begin
  dram_l0 := w0_bits;
  w0 := W_ACKED;
end;

rule "dram applies parent write"
  w1 = W_SENT
==>
begin
  dram_l1 := w1_bit;
  w1 := W_ACKED;
end;

-- The back end accepts the head of the tracker's queue whenever it is ready
rule "back end accepts"
  tqn > 0 & qn < QLEN
==>
var r: req_t;
begin
  r := tq[0];
  pop_tracker();
  q[qn] := r;
  qn := qn + 1;
  if r.kind = RQ_DEALLOC & resets = 0 then
    for b: blk_t do
      if r.lo <= b & b < r.hi then
        if dealloc_queued(b) then
          set_old_fill(b);
        else
          undefine old_expect[b];
        endif;
      endif;
    endfor;
  endif;
end;

-- The back end applies what it accepted in order
rule "back end applies"
  qn > 0
==>
begin
  switch q[0].kind
    case RQ_WR:
      be_has[q[0].blk] := true;
      be_val[q[0].blk] := q[0].val;
    case RQ_DEALLOC:
      for b: blk_t do
        if q[0].lo <= b & b < q[0].hi then
          be_has[b] := false;
          undefine be_val[b];
        endif;
      endfor;
    case RQ_RD:
      if rop != RO_BE | rop_blk != q[0].blk then
        error "read response without a read";
      endif;
      if be_has[q[0].blk] then
        check_read(q[0].blk, false, be_val[q[0].blk]);
      else
        check_read(q[0].blk, true, 0);
      endif;
      rop := RO_IDLE;
      undefine rop_blk;
  endswitch;
  pop();
end;

-- Hard reset: table, cache, top level and the tracker's queue lost; DRAM
-- writes land or not; accepted back-end requests survive; firmware reloads
-- the top level
ruleset land0: boolean; land1: boolean do
  rule "hard reset"
    resets = 0
  ==>
  begin
    resets := 1;
    if w0 != W_IDLE & land0 then dram_l0 := w0_bits; endif;
    if w1 != W_IDLE & land1 then dram_l1 := w1_bit; endif;
    w0 := W_IDLE;
    undefine w0_bits;
    w0_owner_write := false;
    w1 := W_IDLE;
    undefine w1_bit;
    w1_owner_write := false;
    for e: ent_t do
      ent[e].valid := false;
      undefine ent[e].lo;
      undefine ent[e].hi;
      undefine ent[e].seq;
    endfor;
    cst := C_INV;
    undefine cbits;
    miss := false;
    rd_sent := false;
    fill_valid := false;
    undefine fill_bits;
    for b: blk_t do
      if dealloc_queued(b) then expect[b] := old_expect[b]; endif;
      undefine old_expect[b];
    endfor;
    if wop = WO_MARKED | wop = WO_CHILD_DONE then
      set_expect(wop_blk, EX_ANY, 0);
    endif;
    wop := WO_IDLE;
    undefine wop_blk;
    undefine wop_val;
    wop_materialized := false;
    rop := RO_IDLE;
    undefine rop_blk;
    dop := DO_IDLE;
    undefine dop_lo;
    undefine dop_hi;
    for i: tqidx_t do undefine tq[i]; endfor;
    tqn := 0;
    seq_next := 0;
    drop_reads();
    l1 := dram_l1;
  end;
end;

rule "quiescent"
  budget = 0 & wop = WO_IDLE & rop = RO_IDLE & dop = DO_IDLE & tqn = 0 &
  qn = 0
==>
begin
end;

startstate
begin
  for e: ent_t do
    ent[e].valid := false;
    undefine ent[e].lo;
    undefine ent[e].hi;
    undefine ent[e].seq;
  endfor;
  l1 := false;
  dram_l1 := false;
  for b: blk_t do
    dram_l0[b] := false;
    be_has[b] := false;
    undefine be_val[b];
    set_expect(b, EX_FILL, 0);
    undefine old_expect[b];
  endfor;
  cst := C_INV;
  undefine cbits;
  miss := false;
  rd_sent := false;
  fill_valid := false;
  undefine fill_bits;
  w0 := W_IDLE;
  undefine w0_bits;
  w0_owner_write := false;
  w1 := W_IDLE;
  undefine w1_bit;
  w1_owner_write := false;
  wop := WO_IDLE;
  undefine wop_blk;
  undefine wop_val;
  wop_materialized := false;
  rop := RO_IDLE;
  undefine rop_blk;
  dop := DO_IDLE;
  undefine dop_lo;
  undefine dop_hi;
  for i: tqidx_t do undefine tq[i]; endfor;
  tqn := 0;
  for i: qidx_t do undefine q[i]; endfor;
  qn := 0;
  budget := BUDGET;
  resets := 0;
  seq_next := 0;
end;

invariant "a fill is never in flight without a miss"
  fill_valid -> miss;
