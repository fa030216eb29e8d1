// Tracker operation pipeline

module bnv_trk_pipe
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned ENTRIES  = PT_ENTRIES,
    // Eight entries cover the four cycles that a unit operation holds its entry
    parameter  int unsigned IQ_DEPTH = 8,
    localparam int unsigned IQ_PTR_W = $clog2(IQ_DEPTH) + 1,
    localparam int unsigned ENTRY_W  = $clog2(ENTRIES),
    localparam int unsigned SCAN_W   = (ENTRY_W > 2) ? ENTRY_W - 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // Unit operations
    input  logic    i_op_valid,
    output logic    o_op_ready,
    input  trk_op_t i_op,

    // Inserts from the DSM engine
    input  logic i_ins_valid,
    output logic o_ins_ready,
    input  pop_t i_ins,

    // Firmware commands
    input logic i_run,
    input logic i_reload_req,
    input logic i_fwflush_req,

    // Back-end queue
    output logic  o_breq_valid,
    input  logic  i_breq_ready,
    output breq_t o_breq,
    input  logic  i_dealloc_accepted,

    // Bitmap stage
    output logic o_cop_valid,
    input  logic i_cop_ready,
    output cop_t o_cop,

    // Status
    output logic [ENTRY_W:0] o_used,
    output logic o_busy
);

  // Unit operation queue, replayed from its head after a squash
  trk_op_t iq_mem_r[IQ_DEPTH];
  logic [IQ_PTR_W-1:0] iq_head_r;
  logic [IQ_PTR_W-1:0] iq_issue_r;
  logic [IQ_PTR_W-1:0] iq_tail_r;
  logic iq_push;
  logic iq_avail;
  trk_op_t iq_op;
  pop_t iq_pop;

  assign o_op_ready = rst_n && ((iq_tail_r - iq_head_r) != IQ_PTR_W'(IQ_DEPTH));
  assign iq_push = i_op_valid && o_op_ready;
  assign iq_avail = (iq_issue_r != iq_tail_r);
  assign iq_op = iq_mem_r[iq_issue_r[IQ_PTR_W-2:0]];

  always_comb begin
    iq_pop = '0;
    case (iq_op.op)
      TRK_LOOKUP: iq_pop.kind = POP_LOOKUP;
      TRK_READ: iq_pop.kind = POP_READ;
      TRK_MARK: iq_pop.kind = POP_MARK;
      default: iq_pop.kind = POP_FLUSH;
    endcase
    iq_pop.uid = iq_op.uid;
    iq_pop.slot = iq_op.slot;
    iq_pop.gen = iq_op.gen;
    iq_pop.ns = iq_op.ns;
    iq_pop.glba = iq_op.glba;
    iq_pop.glba_end = END_W'(iq_op.glba) + END_W'(iq_op.nblocks);
    iq_pop.len = 32'(iq_op.nblocks);
    iq_pop.nblocks = iq_op.nblocks;
    iq_pop.lbads4k = iq_op.lbads4k;
    iq_pop.meta8 = iq_op.meta8;
    iq_pop.fua = iq_op.fua;
    iq_pop.deac = iq_op.deac;
    iq_pop.drain = iq_op.drain;
  end

  always_ff @(posedge clk) begin
    if (iq_push) begin
      iq_mem_r[iq_tail_r[IQ_PTR_W-2:0]] <= i_op;
    end
  end

  // Stage registers
  logic c1_valid_r;
  pop_t c1_op_r;
  logic [DEALLOC_SEQ_W-1:0] c1_seq_r;
  // Next 16-block step of the compare stage 1 operand, added at issue
  logic [GLBA_W-4:0] c1_next_r;
  logic c2_valid_r;
  pop_t c2_op_r;
  logic t_valid_r;
  pop_t t_op_r;

  // Table
  logic c1_move;
  logic c2_move;
  logic t_done;
  logic ins_we;
  logic [UNIT_MASK_W-1:0] t_mask;
  logic t_writes;
  logic t_hold;
  // The entry fields of a step are applied inside the table
  /* verilator lint_off UNUSEDSIGNAL */
  step_t t_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] table_free;
  logic table_empty;
  logic [SCAN_W-1:0] scan_group;
  logic [3:0] scan_valid;
  logic [3:0] scan_held;
  logic [3:0][GLBA_W-1:0] scan_start;
  logic [3:0][END_W-1:0] scan_end;
  logic [ENTRY_W-1:0] probe_entry;
  logic probe_valid;
  logic probe_held;
  logic [ENTRY_W-1:0] step_entry;
  logic step_ready;
  logic [DEALLOC_SEQ_W-1:0] seq_issue_r;
  logic [DEALLOC_SEQ_W-1:0] seq_accept_r;
  logic [DEALLOC_SEQS-1:0] seq_held_r;

  bnv_trk_table #(
      .ENTRIES(ENTRIES)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_c1_adv     (c1_move),
      .i_c1_op      (c1_op_r),
      .i_c1_next    (c1_next_r),
      .i_ins_we     (ins_we),
      .i_ins_seq    (c1_seq_r),
      .i_c2_adv     (c2_move),
      .i_c2_op      (c2_op_r),
      .i_t_valid    (t_valid_r),
      .i_t_op       (t_op_r),
      .i_t_commit   (t_done),
      .o_t_mask     (t_mask),
      .o_t_writes   (t_writes),
      .o_t_hold     (t_hold),
      .o_t_step     (t_step),
      .i_seq_issue  (seq_issue_r),
      .i_seq_accept (seq_accept_r),
      .i_seq_held   (seq_held_r),
      .o_free       (table_free),
      .o_empty      (table_empty),
      .o_used       (o_used),
      .i_scan_group (scan_group),
      .o_scan_valid (scan_valid),
      .o_scan_held  (scan_held),
      .o_scan_start (scan_start),
      .o_scan_end   (scan_end),
      .i_probe_entry(probe_entry),
      .o_probe_valid(probe_valid),
      .o_probe_held (probe_held),
      .i_step_entry (step_entry),
      .o_step_ready (step_ready)
  );

  // Walker
  logic walk_urgent;
  logic step_valid;
  logic step_go;
  logic step_issue;
  logic step_end;

  bnv_trk_walker #(
      .ENTRIES(ENTRIES)
  ) u_walker (
      .clk          (clk),
      .rst_n        (rst_n),
      .o_scan_group (scan_group),
      .i_scan_valid (scan_valid),
      .i_scan_held  (scan_held),
      .i_scan_start (scan_start),
      .i_scan_end   (scan_end),
      .o_probe_entry(probe_entry),
      .i_probe_valid(probe_valid),
      .i_probe_held (probe_held),
      .i_urgent     (walk_urgent),
      .i_run        (i_run),
      .o_step_valid (step_valid),
      .o_step_entry (step_entry),
      .i_step_issue (step_issue),
      .i_step_end   (step_end)
  );

  // Entry reservations of operations in flight
  logic [1:0] pending_allocs;
  logic entry_ok;
  logic steps_in_flight;
  logic drained;

  assign pending_allocs =
      2'(c1_valid_r && (c1_op_r.kind == POP_MARK || c1_op_r.kind == POP_INSERT)) +
      2'(c2_valid_r && (c2_op_r.kind == POP_MARK)) + 2'(t_valid_r && (t_op_r.kind == POP_MARK));
  assign entry_ok = (pending_allocs < 2'd2) && (table_free > pending_allocs);
  assign steps_in_flight = (c1_valid_r && c1_op_r.kind == POP_STEP) ||
      (c2_valid_r && c2_op_r.kind == POP_STEP) || (t_valid_r && t_op_r.kind == POP_STEP);
  assign drained = table_empty && !steps_in_flight;

  // Insert skid buffer
  // The insert ready comes from the buffer count alone, to keep the table valid flags and the
  // issue choice off the paths into the DSM and format engines.
  localparam int unsigned INS_DEPTH = 2;

  pop_t ins_buf_r[INS_DEPTH];
  logic ins_wr_ptr_r;
  logic ins_rd_ptr_r;
  logic [1:0] ins_count_r;
  logic ins_push;
  logic ins_avail;
  logic ins_take;
  pop_t ins_head;

  assign o_ins_ready = rst_n && (ins_count_r != 2'(INS_DEPTH));
  assign ins_push = i_ins_valid && o_ins_ready;
  assign ins_avail = (ins_count_r != '0);
  assign ins_head = ins_buf_r[ins_rd_ptr_r];

  always_ff @(posedge clk) begin
    if (ins_push) begin
      ins_buf_r[ins_wr_ptr_r] <= i_ins;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ins_wr_ptr_r <= 1'b0;
      ins_rd_ptr_r <= 1'b0;
      ins_count_r  <= '0;
    end else begin
      if (ins_push) begin
        ins_wr_ptr_r <= !ins_wr_ptr_r;
      end
      if (ins_take) begin
        ins_rd_ptr_r <= !ins_rd_ptr_r;
      end
      ins_count_r <= ins_count_r + 2'(ins_push) - 2'(ins_take);
    end
  end

  // Admission of each source
  logic iq_needs_entry;
  logic iq_needs_drain;
  logic iq_ok;
  logic ins_ok;
  logic fwflush_pending_r;
  logic reload_pending_r;
  logic fwflush_ok;

  assign iq_needs_entry = (iq_pop.kind == POP_MARK);
  assign iq_needs_drain = (iq_pop.kind == POP_FLUSH) && iq_pop.drain;
  assign iq_ok = iq_avail && (!iq_needs_entry || entry_ok) && (!iq_needs_drain || drained);
  assign ins_ok = ins_avail && entry_ok;
  assign fwflush_ok = fwflush_pending_r && drained;
  assign walk_urgent = (iq_avail && ((iq_needs_entry && (table_free == '0)) || iq_needs_drain)) ||
      (ins_avail && (table_free == '0)) || fwflush_pending_r;

  // Number inserts at issue and keep the numbers whose deallocate the back end has not accepted
  // The walker steps no entry that carries one of them, so that no clear reaches DRAM, by
  // write-through or write-back, before the back end has taken the deallocate of its blocks. The
  // back end takes deallocates in issue order, and the three stages and the four-entry back-end
  // queue hold at most seven, so the waiting numbers are the last ones issued and never repeat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_issue_r  <= '0;
      seq_accept_r <= '0;
      seq_held_r   <= '0;
    end else begin
      if (ins_take) begin
        seq_issue_r <= seq_issue_r + 1'b1;
        seq_held_r[seq_issue_r] <= 1'b1;
      end
      if (i_dealloc_accepted) begin
        seq_accept_r <= seq_accept_r + 1'b1;
        seq_held_r[seq_accept_r] <= 1'b0;
      end
    end
  end

  // The walker chooses such entries last, and the issue checks the step's own entry again. An
  // entry freed since the walker chose it is also refused, because an insert may fill it in the
  // cycle of the issue and the step would then read the new entry.
  assign step_go = step_valid && step_ready;

  // Stage movement
  logic t_needs_breq;
  logic t_needs_cop;
  logic squash;
  logic c2_drop;
  logic c1_drop;
  logic c1_hold_insert;
  logic issue_slot;

  assign t_needs_breq = (t_op_r.kind == POP_READ) || (t_op_r.kind == POP_MARK) ||
      (t_op_r.kind == POP_FLUSH) || (t_op_r.kind == POP_INSERT);
  assign t_needs_cop = (t_op_r.kind == POP_LOOKUP) || (t_op_r.kind == POP_MARK) ||
      (t_op_r.kind == POP_FLUSH) || (t_op_r.kind == POP_RELOAD) ||
      (t_op_r.kind == POP_FWFLUSH) || ((t_op_r.kind == POP_STEP) && t_step.live);
  assign t_done = t_valid_r && !(t_needs_breq && !i_breq_ready) && !(t_needs_cop && !i_cop_ready) &&
      !t_hold;

  // A table write invalidates the compare results of younger operations
  assign squash = t_done && t_writes;
  assign c2_drop = squash && c2_valid_r && (c2_op_r.kind != POP_INSERT);
  assign c2_move = c2_valid_r && !c2_drop && (!t_valid_r || t_done);
  assign c1_hold_insert = (c1_op_r.kind == POP_INSERT) && t_valid_r &&
      ((t_op_r.kind == POP_MARK) || (t_op_r.kind == POP_STEP));
  assign c1_drop = squash && c1_valid_r && (c1_op_r.kind != POP_INSERT);
  assign c1_move = c1_valid_r && !c1_drop && !c1_hold_insert && (!c2_valid_r || c2_move || c2_drop);
  assign ins_we = c1_move && (c1_op_r.kind == POP_INSERT);
  assign issue_slot = !squash && (!c1_valid_r || c1_move);

  // Pick firmware commands, then an urgent walker step, units, inserts and a background step
  logic issue;
  pop_t issue_op;
  logic iq_issue;
  logic [GLBA_W-4:0] iq_next;
  logic [GLBA_W-4:0] ins_next;
  logic [GLBA_W-4:0] issue_next;
  logic reload_issue;
  logic fwflush_issue;

  // Add the next 16-block step of each source ahead of the choice
  assign iq_next  = {1'b0, iq_pop.glba[GLBA_W-1:4]} + 1'b1;
  assign ins_next = {1'b0, ins_head.glba[GLBA_W-1:4]} + 1'b1;

  always_comb begin
    issue = 1'b0;
    issue_op = '0;
    issue_next = (GLBA_W - 3)'(1);
    iq_issue = 1'b0;
    ins_take = 1'b0;
    step_issue = 1'b0;
    reload_issue = 1'b0;
    fwflush_issue = 1'b0;
    if (issue_slot) begin
      if (reload_pending_r) begin
        issue = 1'b1;
        issue_op.kind = POP_RELOAD;
        reload_issue = 1'b1;
      end else if (fwflush_ok) begin
        issue = 1'b1;
        issue_op.kind = POP_FWFLUSH;
        fwflush_issue = 1'b1;
      end else if (walk_urgent && step_go) begin
        issue = 1'b1;
        issue_op.kind = POP_STEP;
        issue_op.entry = PT_IDX_W'(step_entry);
        step_issue = 1'b1;
      end else if (iq_ok) begin
        issue = 1'b1;
        issue_op = iq_pop;
        issue_next = iq_next;
        iq_issue = 1'b1;
      end else if (ins_ok) begin
        issue = 1'b1;
        issue_op = ins_head;
        issue_next = ins_next;
        ins_take = 1'b1;
      end else if (step_go) begin
        issue = 1'b1;
        issue_op.kind = POP_STEP;
        issue_op.entry = PT_IDX_W'(step_entry);
        step_issue = 1'b1;
      end
    end
  end

  // Squashed walker steps and firmware commands are issued again by their sources
  logic step_squashed;
  logic fw_squashed_reload;
  logic fw_squashed_flush;

  assign step_squashed = (c1_drop && c1_op_r.kind == POP_STEP) ||
      (c2_drop && c2_op_r.kind == POP_STEP);
  assign step_end = step_squashed || (t_done && t_op_r.kind == POP_STEP);
  assign fw_squashed_reload = (c1_drop && c1_op_r.kind == POP_RELOAD) ||
      (c2_drop && c2_op_r.kind == POP_RELOAD);
  assign fw_squashed_flush = (c1_drop && c1_op_r.kind == POP_FWFLUSH) ||
      (c2_drop && c2_op_r.kind == POP_FWFLUSH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reload_pending_r  <= 1'b0;
      fwflush_pending_r <= 1'b0;
    end else begin
      if (i_reload_req) begin
        reload_pending_r <= 1'b1;
      end else if (reload_issue) begin
        reload_pending_r <= 1'b0;
      end else if (fw_squashed_reload) begin
        reload_pending_r <= 1'b1;
      end
      if (i_fwflush_req) begin
        fwflush_pending_r <= 1'b1;
      end else if (fwflush_issue) begin
        fwflush_pending_r <= 1'b0;
      end else if (fw_squashed_flush) begin
        fwflush_pending_r <= 1'b1;
      end
    end
  end


  // Queue pointers
  logic t_from_iq;

  assign t_from_iq = (t_op_r.kind == POP_LOOKUP) || (t_op_r.kind == POP_READ) ||
      (t_op_r.kind == POP_MARK) || (t_op_r.kind == POP_FLUSH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iq_head_r  <= '0;
      iq_issue_r <= '0;
      iq_tail_r  <= '0;
    end else begin
      if (iq_push) begin
        iq_tail_r <= iq_tail_r + 1'b1;
      end
      if (t_done && t_from_iq) begin
        iq_head_r <= iq_head_r + 1'b1;
      end
      if (squash) begin
        iq_issue_r <= iq_head_r + IQ_PTR_W'(t_from_iq);
      end else if (iq_issue) begin
        iq_issue_r <= iq_issue_r + 1'b1;
      end
    end
  end

  // Advance the stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
      t_valid_r  <= 1'b0;
    end else begin
      if (issue) begin
        c1_valid_r <= 1'b1;
      end else if (c1_move || c1_drop) begin
        c1_valid_r <= 1'b0;
      end
      if (c1_move) begin
        c2_valid_r <= 1'b1;
      end else if (c2_move || c2_drop) begin
        c2_valid_r <= 1'b0;
      end
      if (c2_move) begin
        t_valid_r <= 1'b1;
      end else if (t_done) begin
        t_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      c1_op_r   <= issue_op;
      c1_next_r <= issue_next;
      c1_seq_r  <= seq_issue_r;
    end
    if (c1_move) begin
      c2_op_r <= c1_op_r;
    end
    if (c2_move) begin
      t_op_r <= c2_op_r;
    end
  end

  // Back-end request at the table stage
  always_comb begin
    o_breq = '0;
    o_breq.req.slot = t_op_r.slot;
    o_breq.req.gen = t_op_r.gen;
    o_breq.req.ns = t_op_r.ns;
    o_breq.req.glba = t_op_r.glba;
    o_breq.req.nblocks = t_op_r.len;
    o_breq.req.lbads4k = t_op_r.lbads4k;
    o_breq.req.meta8 = t_op_r.meta8;
    o_breq.req.fua = t_op_r.fua;
    o_breq.req.deac = t_op_r.deac;
    o_breq.uid = t_op_r.uid;
    case (t_op_r.kind)
      POP_READ: begin
        o_breq.req.op = BE_READ;
        o_breq.respond = 1'b1;
        o_breq.op = TRK_READ;
      end
      POP_MARK: begin
        o_breq.req.op = BE_WRITE;
        o_breq.op = TRK_MARK;
      end
      POP_FLUSH: begin
        o_breq.req.op = BE_FLUSH;
        o_breq.req.glba = '0;
        o_breq.req.nblocks = '0;
        o_breq.op = TRK_FLUSH;
      end
      default: begin
        o_breq.req.op   = BE_DEALLOC;
        o_breq.req.slot = '0;
        o_breq.req.gen  = '0;
        o_breq.dealloc  = 1'b1;
      end
    endcase
  end

  assign o_breq_valid = t_valid_r && t_needs_breq && !t_hold && !(t_needs_cop && !i_cop_ready);

  // Bitmap stage operation
  always_comb begin
    o_cop = '0;
    o_cop.kind = t_op_r.kind;
    o_cop.uid = t_op_r.uid;
    o_cop.slot = t_op_r.slot;
    o_cop.glba = t_op_r.glba;
    o_cop.nblocks = t_op_r.nblocks;
    o_cop.tmask = t_mask;
    o_cop.drain = t_op_r.drain;
    o_cop.respond = (t_op_r.kind == POP_LOOKUP) || (t_op_r.kind == POP_MARK) ||
        (t_op_r.kind == POP_FLUSH);
    o_cop.level = t_step.level;
    o_cop.line = t_step.line;
    o_cop.lo = t_step.lo;
    o_cop.hi = t_step.hi;
  end

  assign o_cop_valid = t_valid_r && t_needs_cop && !t_hold && !(t_needs_breq && !i_breq_ready);
  assign o_busy = c1_valid_r || c2_valid_r || t_valid_r || (iq_tail_r != iq_head_r) ||
      ins_avail || reload_pending_r || fwflush_pending_r;


`ifndef SYNTHESIS
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_op_valid && !o_op_ready |=> i_op_valid);
  a_ins_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_ins_valid && !o_ins_ready |=> i_ins_valid);
  a_ins_kind :
  assert property (@(posedge clk) disable iff (!rst_n) i_ins_valid |-> i_ins.kind == POP_INSERT);
  a_ins_count :
  assert property (@(posedge clk) disable iff (!rst_n) ins_count_r <= 2'(INS_DEPTH));
  a_ins_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) ins_take |-> ins_avail);
  a_iq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (iq_issue_r - iq_head_r) <= (iq_tail_r - iq_head_r));
  a_breq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_breq_valid && !i_breq_ready |=> o_breq_valid);
  a_unit_fits_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t_valid_r && (t_op_r.kind == POP_LOOKUP || t_op_r.kind == POP_MARK) |->
                   (t_op_r.glba[GLBA_W-1:LINE_SHIFT] == t_op_r.glba_end[GLBA_W-1:LINE_SHIFT]) ||
                   (t_op_r.glba_end[LINE_SHIFT-1:0] == '0));

  // Every issued queue operation is still in a stage
  function automatic logic from_queue(input pop_e kind);
    return (kind == POP_LOOKUP) || (kind == POP_READ) || (kind == POP_MARK) || (kind == POP_FLUSH);
  endfunction

  logic c1_queued;
  logic c2_queued;
  logic t_queued;
  logic [IQ_PTR_W-1:0] queue_in_flight;

  assign c1_queued = c1_valid_r && from_queue(c1_op_r.kind);
  assign c2_queued = c2_valid_r && from_queue(c2_op_r.kind);
  assign t_queued = t_valid_r && from_queue(t_op_r.kind);
  assign queue_in_flight = IQ_PTR_W'(c1_queued) + IQ_PTR_W'(c2_queued) + IQ_PTR_W'(t_queued);

  a_iq_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (iq_issue_r - iq_head_r) == queue_in_flight);

  // Every operation that may take an entry has a free one reserved
  logic [ENTRY_W:0] free_count;

  assign free_count = (ENTRY_W + 1)'($countones(~u_table.entry_valid));

  a_entries_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) free_count >= (ENTRY_W + 1)'(pending_allocs));

  // Writes cover one to eight blocks of one line and inserts a nonempty range
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_ok(input logic valid, input pop_t op);
    logic mark_ok;
    logic insert_ok;
    mark_ok = (op.nblocks != '0) && (op.nblocks <= UNIT_CNT_W'(UNIT_BLOCKS)) &&
        ((9'(op.glba[LINE_SHIFT-1:0]) + 9'(op.nblocks)) <= 9'(LINE_BITS)) &&
        (op.glba_end == END_W'(op.glba) + END_W'(op.nblocks)) && (op.len == 32'(op.nblocks));
    insert_ok = (END_W'(op.glba) < op.glba_end) && (op.glba_end <= (END_W'(1) << GLBA_W)) &&
        (64'(op.len) == 64'(op.glba_end) - 64'(op.glba));
    return !valid || (((op.kind != POP_MARK) || mark_ok) && ((op.kind != POP_INSERT) || insert_ok));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [2:0] stage_ok;

  assign stage_ok[0] = op_ok(c1_valid_r, c1_op_r);
  assign stage_ok[1] = op_ok(c2_valid_r, c2_op_r);
  assign stage_ok[2] = op_ok(t_valid_r, t_op_r);

  a_stage_ops_ok :
  assert property (@(posedge clk) disable iff (!rst_n) stage_ok == '1);

  // Buffered inserts are well formed
  logic [1:0] buffer_ok;

  assign buffer_ok[0] = !ins_avail || ((ins_head.kind == POP_INSERT) && op_ok(1'b1, ins_head));
  assign buffer_ok[1] = (ins_count_r != 2'(INS_DEPTH)) ||
      ((ins_buf_r[!ins_rd_ptr_r].kind == POP_INSERT) && op_ok(1'b1, ins_buf_r[!ins_rd_ptr_r]));

  a_ins_buffer_ok :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_ok == '1);

  // Entries written by inserts that have not reached the table stage
  logic [ENTRY_W-1:0] c2_ins_entry_r;
  logic [ENTRY_W-1:0] t_ins_entry_r;
  logic c2_insert;
  logic t_insert;
  logic [ENTRIES-1:0] young;

  always_ff @(posedge clk) begin
    if (ins_we) begin
      c2_ins_entry_r <= u_table.free_idx;
    end
    if (c2_move) begin
      t_ins_entry_r <= c2_ins_entry_r;
    end
  end

  assign c2_insert = c2_valid_r && (c2_op_r.kind == POP_INSERT);
  assign t_insert  = t_valid_r && (t_op_r.kind == POP_INSERT);

  always_comb begin
    young = '0;
    if (c2_insert) begin
      young[c2_ins_entry_r] = 1'b1;
    end
    if (t_insert) begin
      young[t_ins_entry_r] = 1'b1;
    end
  end

  a_insert_owns_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!c2_insert || (u_table.entry_valid[c2_ins_entry_r] &&
                                   (u_table.entry_start[c2_ins_entry_r] == c2_op_r.glba) &&
                                   (u_table.entry_end[c2_ins_entry_r] == c2_op_r.glba_end))) &&
                   (!t_insert || (u_table.entry_valid[t_ins_entry_r] &&
                                  (u_table.entry_start[t_ins_entry_r] == t_op_r.glba) &&
                                  (u_table.entry_end[t_ins_entry_r] == t_op_r.glba_end))) &&
                   (!(c2_insert && t_insert) || (c2_ins_entry_r != t_ins_entry_r)));

  // Overlap classes of the writes at compare stage 2 and the table stage, from the table
  logic [ENTRIES-1:0] c2_found;
  logic [ENTRIES-1:0] c2_below;
  logic [ENTRIES-1:0] c2_beyond;
  logic [ENTRIES-1:0] t_found;
  logic [ENTRIES-1:0] t_below;
  logic [ENTRIES-1:0] t_beyond;
  logic [ENTRIES-1:0] t_contain;
  logic [ENTRY_W-1:0] c2_entry;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      c2_found[k] = u_table.entry_valid[k] &&
          (END_W'(u_table.entry_start[k]) < c2_op_r.glba_end) &&
          (u_table.entry_end[k] > END_W'(c2_op_r.glba));
      c2_below[k] = u_table.entry_start[k] < c2_op_r.glba;
      c2_beyond[k] = u_table.entry_end[k] > c2_op_r.glba_end;
      t_found[k] = u_table.entry_valid[k] && !young[k] &&
          (END_W'(u_table.entry_start[k]) < t_op_r.glba_end) &&
          (u_table.entry_end[k] > END_W'(t_op_r.glba));
      t_below[k] = u_table.entry_start[k] < t_op_r.glba;
      t_beyond[k] = u_table.entry_end[k] > t_op_r.glba_end;
    end
  end

  assign t_contain = t_found & t_below & t_beyond;
  assign c2_entry  = c2_op_r.entry[ENTRY_W-1:0];

  // A write at compare stage 2 holds the compare of the table as it stands
  a_c2_mark_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_valid_r && (c2_op_r.kind == POP_MARK) |->
                   (u_table.c2_valid == u_table.entry_valid) &&
                   (u_table.c2_overlap == c2_found) &&
                   (((u_table.c2_lt ^ c2_below) & c2_found) == '0) &&
                   (((u_table.c2_gt ^ c2_beyond) & c2_found) == '0));

  // A step at compare stage 2 holds its entry as it stands
  a_c2_step_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_valid_r && (c2_op_r.kind == POP_STEP) |->
                   (u_table.c2_entry_valid_r == u_table.entry_valid[c2_entry]) &&
                   (!u_table.entry_valid[c2_entry] ||
                    ((u_table.c2_entry_start_r == u_table.entry_start[c2_entry]) &&
                     (u_table.c2_entry_end_r == u_table.entry_end[c2_entry]) &&
                     (u_table.c2_entry_last_r == u_table.entry_end[c2_entry] - 1'b1))));

  // A write at the table stage holds its classes against every entry but the young ones
  a_t_mark_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t_valid_r && (t_op_r.kind == POP_MARK) |->
                   (u_table.t_set_end == (t_found & t_below)) &&
                   (u_table.t_set_start == (t_found & ~t_below & t_beyond)) &&
                   (u_table.t_kill == (t_found & ~t_below & ~t_beyond)) &&
                   (u_table.t_contain == t_contain) &&
                   (u_table.t_overlap_any_r == (t_found != '0)) &&
                   (u_table.t_contain_any_r == (t_contain != '0)));

  // A live step at the table stage works on an entry older than every insert in flight
  a_step_entry_old :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t_valid_r && (t_op_r.kind == POP_STEP) && t_step.live |->
                   u_table.entry_valid[t_op_r.entry[ENTRY_W-1:0]] &&
                   !young[t_op_r.entry[ENTRY_W-1:0]]);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_op_ready);

  // At most seven inserts wait for the back end, and it takes only deallocates that were issued
  logic [DEALLOC_SEQ_W-1:0] dealloc_wait;
  logic [ DEALLOC_SEQS-1:0] seq_window;

  assign dealloc_wait = seq_issue_r - seq_accept_r;

  always_comb begin
    for (int v = 0; v < DEALLOC_SEQS; v++) begin
      seq_window[v] = (DEALLOC_SEQ_W'(v) - seq_accept_r) < dealloc_wait;
    end
  end

  a_dealloc_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (dealloc_wait <= 4'd7) && (!i_dealloc_accepted || (dealloc_wait != '0)));

  // The waiting numbers are the last ones issued
  a_seq_window :
  assert property (@(posedge clk) disable iff (!rst_n) seq_held_r == seq_window);

  // An insert at compare stage 1 carries the newest number, and a young entry waits
  a_insert_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c1_valid_r && (c1_op_r.kind == POP_INSERT) |->
                   seq_held_r[c1_seq_r] && (c1_seq_r == seq_issue_r - 1'b1));
  a_young_held :
  assert property (@(posedge clk) disable iff (!rst_n) (young & ~u_table.entry_held) == '0);

  // No step is issued on an entry whose deallocate waits for the back end
  a_step_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   step_issue |-> !u_table.entry_held[step_entry]);
`endif

endmodule
