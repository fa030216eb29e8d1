// Walker ordering proof harness

// Each task proves one group of properties and assumes the groups proved by the tasks before it,
// so the groups below a task's own must hold without it. Group 0 checks every property at once,
// and FV_ONLY checks one group with no assumption, for a bounded search on a faulty copy.
`ifndef FV_GROUP
`define FV_GROUP 0
`endif

`ifdef FV_ONLY
`define FV_CHECK(group, expr) \
  if (`FV_ONLY == group) assert (expr);
`else
`define FV_CHECK(group, expr) \
  if ((`FV_GROUP == 0) || (`FV_GROUP == group)) assert (expr); \
  else if (`FV_GROUP > group) assume (expr);
`endif

module bnv_trk_order_fv
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic    clk,
    input logic    i_rst_n,
    input logic    i_op_valid,
    input trk_op_t i_op,
    input logic    i_ins_valid,
    input pop_t    i_ins,
    input logic    i_run,
    input logic    i_reload_req,
    input logic    i_fwflush_req,
    input logic    i_breq_ready,
    input logic    i_dealloc_accepted,
    input logic    i_cop_ready,

    // Symbolic block, free in the first cycle and constant afterwards
    input logic [GLBA_W-1:0] i_block
);

  localparam int unsigned KEY_W = GLBA_W + 2;

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && i_rst_n;

  // Unit under proof
  logic                      op_ready;
  logic                      ins_ready;
  logic                      breq_valid;
  breq_t                     breq;
  logic                      cop_valid;
  cop_t                      cop;
  logic  [$clog2(ENTRIES):0] used;
  logic                      busy;

  // The unit queue at its product depth
  localparam int unsigned IQ_DEPTH = 8;
  localparam int unsigned IQ_PTR_W = $clog2(IQ_DEPTH) + 1;

  bnv_trk_pipe #(
      .ENTRIES (ENTRIES),
      .IQ_DEPTH(IQ_DEPTH)
  ) u_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_op_valid        (i_op_valid),
      .o_op_ready        (op_ready),
      .i_op              (i_op),
      .i_ins_valid       (i_ins_valid),
      .o_ins_ready       (ins_ready),
      .i_ins             (i_ins),
      .i_run             (i_run),
      .i_reload_req      (i_reload_req),
      .i_fwflush_req     (i_fwflush_req),
      .o_breq_valid      (breq_valid),
      .i_breq_ready      (i_breq_ready),
      .o_breq            (breq),
      .i_dealloc_accepted(i_dealloc_accepted),
      .o_cop_valid       (cop_valid),
      .i_cop_ready       (i_cop_ready),
      .o_cop             (cop),
      .o_used            (used),
      .o_busy            (busy)
  );

  // Keep units inside one line and inserts well formed
  always_comb begin
    assume (i_op.nblocks != '0);
    assume (i_op.nblocks <= UNIT_CNT_W'(UNIT_BLOCKS));
    assume ((9'(i_op.glba[LINE_SHIFT-1:0]) + 9'(i_op.nblocks)) <= 9'(LINE_BITS));
    assume (i_ins.kind == POP_INSERT);
    assume (END_W'(i_ins.glba) < i_ins.glba_end);
    assume (!i_ins.glba_end[END_W-1] || (i_ins.glba_end[END_W-2:0] == '0));
    assume (64'(i_ins.len) == 64'(i_ins.glba_end) - 64'(i_ins.glba));
    assume (i_op.uid == '0 && i_op.slot == '0 && i_op.gen == '0 && i_op.ns == '0);
    assume (!i_op.lbads4k && !i_op.meta8 && !i_op.fua && !i_op.deac);
    assume (i_ins.uid == '0 && i_ins.slot == '0 && i_ins.gen == '0 && i_ins.ns == '0);
    assume (!i_ins.lbads4k && !i_ins.meta8 && !i_ins.fua && !i_ins.deac && !i_ins.drain);
    assume (i_ins.nblocks == '0 && i_ins.entry == '0);
  end

  // Hold the symbolic block
  logic [GLBA_W-1:0] block_r;
  logic written_r = 1'b0;

  always_ff @(posedge clk) begin
    block_r <= i_block;
  end

  always_comb begin
    if (started_r) begin
      assume (i_block == block_r);
    end
  end

  // Classify what leaves the table stage
  logic mark_pass;
  logic insert_pass;
  logic step_pass;
  logic mark_covers;
  logic insert_covers;
  logic step_covers;
  logic [KEY_W-1:0] block_key;
  logic [KEY_W-1:0] clear_lo;
  logic [KEY_W-1:0] clear_hi;

  assign mark_pass = rst_n && breq_valid && i_breq_ready && !breq.dealloc && (breq.op == TRK_MARK);
  assign insert_pass = rst_n && breq_valid && i_breq_ready && breq.dealloc;
  assign step_pass = rst_n && cop_valid && i_cop_ready && (cop.kind == POP_STEP);

  assign mark_covers = (i_block >= breq.req.glba) &&
      (KEY_W'(i_block) < KEY_W'(breq.req.glba) + KEY_W'(breq.req.nblocks));
  assign insert_covers = mark_covers;

  // A level-k bit stands for 256^k blocks
  always_comb begin
    case (cop.level)
      2'd0: block_key = KEY_W'(i_block);
      2'd1: block_key = KEY_W'(i_block >> 8);
      2'd2: block_key = KEY_W'(i_block >> 16);
      default: block_key = KEY_W'(i_block >> 24);
    endcase
  end
  assign clear_lo = KEY_W'({cop.line, cop.lo});
  assign clear_hi = KEY_W'({cop.line, 8'b0}) + KEY_W'(cop.hi);
  assign step_covers = (block_key >= clear_lo) && (block_key < clear_hi);

  always_ff @(posedge clk) begin
    if (mark_pass && mark_covers) begin
      written_r <= 1'b1;
    end else if (insert_pass && insert_covers) begin
      written_r <= 1'b0;
    end
  end

  // Deallocates in the back-end queue and not yet accepted, which the queue's depth bounds
  localparam int unsigned QUEUE_DEPTH = 4;

  logic [2:0] unaccepted_r = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unaccepted_r <= '0;
    end else begin
      unaccepted_r <= unaccepted_r + 3'(insert_pass) - 3'(i_dealloc_accepted);
    end
  end

  always_comb begin
    assume (!i_dealloc_accepted || (unaccepted_r != '0));
    assume (!(breq_valid && breq.dealloc && i_breq_ready) || (unaccepted_r < 3'(QUEUE_DEPTH)));
  end

  // Entries written by inserts that have not reached the table stage
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  logic [ENTRY_W-1:0] c2_ins_entry_r;
  logic [ENTRY_W-1:0] t_ins_entry_r;
  logic c2_insert;
  logic t_insert;
  logic [ENTRIES-1:0] young;

  always_ff @(posedge clk) begin
    if (u_pipe.ins_we) begin
      c2_ins_entry_r <= u_pipe.u_table.free_idx;
    end
    if (u_pipe.c2_move) begin
      t_ins_entry_r <= c2_ins_entry_r;
    end
  end

  assign c2_insert = u_pipe.c2_valid_r && (u_pipe.c2_op_r.kind == POP_INSERT);
  assign t_insert  = u_pipe.t_valid_r && (u_pipe.t_op_r.kind == POP_INSERT);

  always_comb begin
    young = '0;
    if (c2_insert) begin
      young[c2_ins_entry_r] = 1'b1;
    end
    if (t_insert) begin
      young[t_ins_entry_r] = 1'b1;
    end
  end

  // Deallocates that each entry still waits for, counted down at every accept. An insert waits
  // for every unaccepted one issued before it and its own, and the right part of a split for the
  // most of those it cuts.
  localparam int unsigned NEED_W = 3;

  logic [ENTRIES-1:0][NEED_W-1:0] need_r;
  logic [NEED_W-1:0] insert_need;
  logic [NEED_W-1:0] split_need;
  logic split_commit;

  assign insert_need = NEED_W'(unaccepted_r) + NEED_W'(c2_insert) + NEED_W'(t_insert) + 1'b1 -
      NEED_W'(i_dealloc_accepted);
  assign split_commit = u_pipe.u_table.split;

  always_comb begin
    split_need = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (u_pipe.u_table.t_contain[k] && (need_r[k] > split_need)) begin
        split_need = need_r[k];
      end
    end
    if (i_dealloc_accepted && (split_need != '0)) begin
      split_need = split_need - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_r <= '0;
    end else begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (i_dealloc_accepted && (need_r[k] != '0)) begin
          need_r[k] <= need_r[k] - 1'b1;
        end
      end
      if (u_pipe.ins_we) begin
        need_r[u_pipe.u_table.free_idx] <= insert_need;
      end else if (split_commit) begin
        need_r[u_pipe.u_table.free_idx] <= split_need;
      end
    end
  end

  // Clear range of the step at the table stage against its entry as it stands
  logic [ENTRY_W-1:0] step_entry;
  logic [  KEY_W-1:0] entry_lo;
  logic [  KEY_W-1:0] entry_hi;
  logic [  KEY_W-1:0] clear_first;
  logic [  KEY_W-1:0] clear_end;

  assign step_entry = u_pipe.t_op_r.entry[ENTRY_W-1:0];
  assign entry_lo   = KEY_W'(u_pipe.u_table.entry_start[step_entry]);
  assign entry_hi   = KEY_W'(u_pipe.u_table.entry_end[step_entry]);

  always_comb begin
    case (cop.level)
      2'd0: begin
        clear_first = clear_lo;
        clear_end   = clear_hi;
      end
      2'd1: begin
        clear_first = clear_lo << 8;
        clear_end   = clear_hi << 8;
      end
      2'd2: begin
        clear_first = clear_lo << 16;
        clear_end   = clear_hi << 16;
      end
      default: begin
        clear_first = clear_lo << 24;
        clear_end   = clear_hi << 24;
      end
    endcase
  end

  // No written block lies in an entry older than the last mark
  logic [ENTRIES-1:0] entry_holds_block;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      entry_holds_block[k] = u_pipe.u_table.entry_valid[k] &&
          (i_block >= u_pipe.u_table.entry_start[k]) &&
          (KEY_W'(i_block) < KEY_W'(u_pipe.u_table.entry_end[k]));
    end
  end

  logic no_undo;
  logic step_inside;
  logic written_outside;

  assign no_undo = !(step_pass && written_r && step_covers);

  // A step reaches the cache only once the back end has taken the deallocates of its entry, and
  // a step in any stage works on such an entry
  logic c1_step;
  logic c2_step;
  logic [ENTRY_W-1:0] c1_step_entry;
  logic [ENTRY_W-1:0] c2_step_entry;
  logic step_accepted;
  logic step_stages_accepted;

  assign c1_step = u_pipe.c1_valid_r && (u_pipe.c1_op_r.kind == POP_STEP);
  assign c2_step = u_pipe.c2_valid_r && (u_pipe.c2_op_r.kind == POP_STEP);
  assign c1_step_entry = u_pipe.c1_op_r.entry[ENTRY_W-1:0];
  assign c2_step_entry = u_pipe.c2_op_r.entry[ENTRY_W-1:0];
  assign step_accepted = !step_pass || (need_r[step_entry] == '0);
  assign step_stages_accepted =
      (!c1_step || !u_pipe.u_table.entry_valid[c1_step_entry] || (need_r[c1_step_entry] == '0)) &&
      (!c2_step || !u_pipe.u_table.c2_entry_valid_r || (need_r[c2_step_entry] == '0)) &&
      (!(u_pipe.t_valid_r && (u_pipe.t_op_r.kind == POP_STEP) && u_pipe.u_table.t_step_r.live) ||
       (need_r[step_entry] == '0));

  // Every entry that waits carries the number of an unaccepted insert no older than the last one
  // it waits for, and a split under way has registered that a cut entry waits
  logic [DEALLOC_SEQ_W-1:0] seq_wait;
  logic [ENTRIES-1:0] entry_need_ok;
  logic cut_waits;
  logic split_flag_ok;

  assign seq_wait = u_pipe.seq_issue_r - u_pipe.seq_accept_r;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      logic [DEALLOC_SEQ_W-1:0] age;
      age = u_pipe.u_table.entry_seq[k] - u_pipe.seq_accept_r;
      entry_need_ok[k] = !u_pipe.u_table.entry_valid[k] || (need_r[k] == '0) ||
          (u_pipe.u_table.entry_held[k] && (age < seq_wait) &&
           (4'(need_r[k]) <= 4'(age) + 1'b1));
    end
  end

  always_comb begin
    cut_waits = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (u_pipe.u_table.t_contain[k] && (need_r[k] != '0)) begin
        cut_waits = 1'b1;
      end
    end
  end

  assign split_flag_ok = !u_pipe.u_table.max_busy || u_pipe.u_table.split_held_r || !cut_waits;
  assign step_inside = !step_pass || (u_pipe.u_table.entry_valid[step_entry] &&
                                      (clear_first >= entry_lo) && (clear_end <= entry_hi) &&
                                      (clear_first < clear_end));
  assign written_outside = !written_r || ((entry_holds_block & ~young) == '0);

  always_comb begin
    if (rst_n) begin
      // No walker clear undoes a mark
      `FV_CHECK(6, no_undo)

      // A clear lies inside its entry as the table holds it now
      `FV_CHECK(4, step_inside)

      // A written block lies in no entry older than the mark
      `FV_CHECK(5, written_outside)

      // A step leaves for the cache only after the back end took the deallocates of its entry
      `FV_CHECK(6, entry_need_ok == '1)
      `FV_CHECK(6, split_flag_ok)
      `FV_CHECK(6, step_stages_accepted)
      `FV_CHECK(6, step_accepted)
    end
  end

  // Invariants that make the proof inductive
  localparam logic [END_W-1:0] END_MAX = END_W'(1) << GLBA_W;

  pop_t c1_op;
  pop_t c2_op;
  pop_t t_op;
  logic c1_valid;
  logic c2_valid;
  logic t_valid;
  logic [ENTRIES-1:0] table_valid;
  logic [GLBA_W-1:0] table_start[ENTRIES];
  logic [END_W-1:0] table_end[ENTRIES];

  assign c1_op = u_pipe.c1_op_r;
  assign c2_op = u_pipe.c2_op_r;
  assign t_op = u_pipe.t_op_r;
  assign c1_valid = u_pipe.c1_valid_r;
  assign c2_valid = u_pipe.c2_valid_r;
  assign t_valid = u_pipe.t_valid_r;
  assign table_valid = u_pipe.u_table.entry_valid;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      table_start[k] = u_pipe.u_table.entry_start[k];
      table_end[k]   = u_pipe.u_table.entry_end[k];
    end
  end

  // A unit write covers one to eight blocks of one line
  function automatic logic mark_ok(input pop_t op);
    return (op.nblocks != '0) && (op.nblocks <= UNIT_CNT_W'(UNIT_BLOCKS)) &&
        ((9'(op.glba[LINE_SHIFT-1:0]) + 9'(op.nblocks)) <= 9'(LINE_BITS)) &&
        (op.glba_end == END_W'(op.glba) + END_W'(op.nblocks)) && (op.len == 32'(op.nblocks));
  endfunction

  // An insert is a nonempty range below the end of the block space
  function automatic logic insert_ok(input pop_t op);
    return (END_W'(op.glba) < op.glba_end) && (op.glba_end <= END_MAX) &&
        (64'(op.len) == 64'(op.glba_end) - 64'(op.glba));
  endfunction

  function automatic logic stage_ok(input logic valid, input pop_t op);
    return !valid ||
        ((op.kind != POP_MARK) || mark_ok(op)) && ((op.kind != POP_INSERT) || insert_ok(op));
  endfunction

  // Inserts in the skid buffer keep the input rules
  function automatic logic buffered_ok(input pop_t op);
    return (op.kind == POP_INSERT) && insert_ok(op) && (op.uid == '0) && (op.slot == '0) &&
        (op.gen == '0) && (op.ns == '0) && !op.lbads4k && !op.meta8 && !op.fua && !op.deac &&
        !op.drain && (op.nblocks == '0) && (op.entry == '0);
  endfunction

  // The registered free count and empty flag of the table never overstate it
  logic [1:0] free_capped;
  logic flow_free;

  assign free_capped = ($countones(~table_valid) >= 3) ? 2'd3 : 2'($countones(~table_valid));
  assign flow_free = (u_pipe.u_table.free_r <= free_capped) &&
      (!u_pipe.u_table.empty_r || (table_valid == '0));

  logic flow_buffer;

  assign flow_buffer = (u_pipe.ins_count_r <= 2'd2) &&
      ((u_pipe.ins_count_r == 2'd0) || buffered_ok(u_pipe.ins_buf_r[u_pipe.ins_rd_ptr_r])) &&
      ((u_pipe.ins_count_r != 2'd2) || buffered_ok(u_pipe.ins_buf_r[!u_pipe.ins_rd_ptr_r])) &&
      ((u_pipe.ins_count_r == 2'd1) == (u_pipe.ins_wr_ptr_r != u_pipe.ins_rd_ptr_r));

  // Queued unit operations
  function automatic logic from_queue(input pop_t op);
    return (op.kind == POP_LOOKUP) || (op.kind == POP_READ) || (op.kind == POP_MARK) ||
        (op.kind == POP_FLUSH);
  endfunction

  logic [IQ_PTR_W-1:0] iq_live;
  logic [IQ_PTR_W-1:0] iq_issued;
  logic [IQ_DEPTH-1:0] iq_slot_ok;

  logic c1_queued;
  logic c2_queued;
  logic t_queued;
  logic [IQ_PTR_W-1:0] iq_in_flight;

  assign iq_live = u_pipe.iq_tail_r - u_pipe.iq_head_r;
  assign iq_issued = u_pipe.iq_issue_r - u_pipe.iq_head_r;
  assign c1_queued = c1_valid && from_queue(c1_op);
  assign c2_queued = c2_valid && from_queue(c2_op);
  assign t_queued = t_valid && from_queue(t_op);
  assign iq_in_flight = IQ_PTR_W'(c1_queued) + IQ_PTR_W'(c2_queued) + IQ_PTR_W'(t_queued);

  // Slots outside the live part of the queue may hold anything
  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) begin
      trk_op_t op;
      logic [IQ_PTR_W-1:0] pos;
      op = u_pipe.iq_mem_r[i];
      pos = IQ_PTR_W'(i) - u_pipe.iq_head_r;
      iq_slot_ok[i] = ((pos[IQ_PTR_W-2:0] >= iq_live[IQ_PTR_W-2:0]) && !iq_live[IQ_PTR_W-1]) ||
          ((op.nblocks != '0) && (op.nblocks <= UNIT_CNT_W'(UNIT_BLOCKS)) &&
           ((9'(op.glba[LINE_SHIFT-1:0]) + 9'(op.nblocks)) <= 9'(LINE_BITS)));
    end
  end

  // Entries as a write at compare stage 2 or the table stage finds them
  function automatic logic [ENTRIES-1:0] overlap_of(input pop_t op, input logic [ENTRIES-1:0] valid,
                                                    input logic [GLBA_W-1:0] starts[ENTRIES],
                                                    input logic [END_W-1:0] ends[ENTRIES]);
    logic [ENTRIES-1:0] result;
    for (int k = 0; k < ENTRIES; k++) begin
      result[k] = valid[k] && (END_W'(starts[k]) < op.glba_end) && (ends[k] > END_W'(op.glba));
    end
    return result;
  endfunction

  function automatic logic [ENTRIES-1:0] below_of(input pop_t op,
                                                  input logic [GLBA_W-1:0] starts[ENTRIES]);
    logic [ENTRIES-1:0] result;
    for (int k = 0; k < ENTRIES; k++) begin
      result[k] = starts[k] < op.glba;
    end
    return result;
  endfunction

  function automatic logic [ENTRIES-1:0] beyond_of(input pop_t op,
                                                   input logic [END_W-1:0] ends[ENTRIES]);
    logic [ENTRIES-1:0] result;
    for (int k = 0; k < ENTRIES; k++) begin
      result[k] = ends[k] > op.glba_end;
    end
    return result;
  endfunction

  logic [ENTRIES-1:0] c2_found;
  logic [ENTRIES-1:0] c2_below;
  logic [ENTRIES-1:0] c2_beyond;
  logic [ENTRIES-1:0] t_found;
  logic [ENTRIES-1:0] t_below;
  logic [ENTRIES-1:0] t_beyond;
  logic [ENTRIES-1:0] t_contain;

  // Entries that are nonempty ranges, the only ones the compares are exact for
  logic [ENTRIES-1:0] table_ok;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      table_ok[k] = !table_valid[k] || ((END_W'(table_start[k]) < table_end[k]) &&
                                        (table_end[k] <= END_MAX));
    end
  end

  assign c2_found  = overlap_of(c2_op, table_valid, table_start, table_end);
  assign c2_below  = below_of(c2_op, table_start);
  assign c2_beyond = beyond_of(c2_op, table_end);
  assign t_found   = overlap_of(t_op, table_valid & ~young, table_start, table_end);
  assign t_below   = below_of(t_op, table_start);
  assign t_beyond  = beyond_of(t_op, table_end);
  assign t_contain = t_found & t_below & t_beyond;

  // Step at compare stage 2 and at the table stage
  logic [ENTRY_W-1:0] c2_entry;
  step_t t_step;
  logic [KEY_W-1:0] step_first;
  logic [KEY_W-1:0] step_end;

  assign c2_entry = c2_op.entry[ENTRY_W-1:0];
  assign t_step = u_pipe.u_table.t_step_r;
  assign step_first = KEY_W'({t_step.line, t_step.lo}) << (8 * t_step.level);
  assign step_end = (KEY_W'({t_step.line, 8'b0}) + KEY_W'(t_step.hi)) << (8 * t_step.level);

  // Largest end among the containing entries of each table group, over the bits searched so far
  localparam int unsigned GROUPS = (ENTRIES >= 64) ? 16 : 1;
  localparam int unsigned GROUP_SIZE = ENTRIES / GROUPS;
  localparam int unsigned QUADS = (GROUPS + 3) / 4;

  logic [END_W-1:0] max_mask;
  logic [GROUPS-1:0][END_W-1:0] max_part;
  logic [QUADS-1:0][END_W-1:0] max_quad;
  logic [END_W-1:0] max_all;
  logic [ENTRIES-1:0] max_cand;
  logic max_named;

  always_comb begin
    logic [5:0] searched;
    searched = u_pipe.u_table.max_run_r ? 6'(u_pipe.u_table.max_count_r) * 6'(MAX_BITS) : 6'(END_W);
    max_mask = (searched >= 6'(END_W)) ? '1 : ~(END_W'('1) >> searched);
    max_part = '0;
    max_all = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (t_contain[k] && ((table_end[k] & max_mask) > max_part[k/GROUP_SIZE])) begin
        max_part[k/GROUP_SIZE] = table_end[k] & max_mask;
      end
      if (t_contain[k] && (table_end[k] > max_all)) begin
        max_all = table_end[k];
      end
    end
    max_quad = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (max_part[g] > max_quad[g/4]) begin
        max_quad[g/4] = max_part[g];
      end
    end
    max_named = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      max_cand[k] = t_contain[k] && ((table_end[k] & max_mask) == max_part[k/GROUP_SIZE]);
      if (t_contain[k] && (table_end[k] == u_pipe.u_table.max_end_r)) begin
        max_named = 1'b1;
      end
    end
  end

  // Properties of each group
  logic max_busy;
  logic t_mark;
  logic t_live_step;
  logic c1_ok;
  logic c2_ok;
  logic t_ok;
  logic flow_stages;
  logic flow_queue;
  logic flow_reserved;
  logic flow_search;
  logic compare_mark;
  logic compare_step;
  logic stage_young;
  logic stage_mark;
  logic stage_step;
  logic ranges_search;
  logic ranges_found;
  logic ranges_step;

  assign max_busy = u_pipe.u_table.max_busy;
  assign t_mark = t_valid && (t_op.kind == POP_MARK);
  assign t_live_step = t_valid && (t_op.kind == POP_STEP) && t_step.live;

  // Operations in flight keep the input rules and the queue pointers agree with them
  assign c1_ok = stage_ok(c1_valid, c1_op);
  assign c2_ok = stage_ok(c2_valid, c2_op);
  assign t_ok = stage_ok(t_valid, t_op);
  assign flow_stages = c1_ok && c2_ok && t_ok;
  assign flow_queue = (iq_issued <= iq_live) && (iq_live <= IQ_PTR_W'(IQ_DEPTH)) &&
      (iq_issued == iq_in_flight) && (iq_slot_ok == '1);

  // The step after the compare stage 1 operand, added at issue, belongs to that operand
  logic flow_next;

  assign flow_next = !c1_valid ||
      (u_pipe.c1_next_r == (GLBA_W - 3)'(c1_op.glba[GLBA_W-1:4]) + 1'b1);

  // The pipe's insert numbers span the inserts in the stages and the unaccepted deallocates, its
  // mask holds exactly those numbers, and an insert at compare stage 1 has the newest
  logic flow_dealloc;
  logic [DEALLOC_SEQS-1:0] seq_window;

  always_comb begin
    for (int v = 0; v < DEALLOC_SEQS; v++) begin
      seq_window[v] = (DEALLOC_SEQ_W'(v) - u_pipe.seq_accept_r) < seq_wait;
    end
  end

  assign flow_dealloc = (unaccepted_r <= 3'(QUEUE_DEPTH)) &&
      (seq_wait == 4'(unaccepted_r) + 4'(c1_valid && (c1_op.kind == POP_INSERT)) +
       4'(c2_valid && (c2_op.kind == POP_INSERT)) + 4'(t_valid && (t_op.kind == POP_INSERT))) &&
      (u_pipe.seq_held_r == seq_window) &&
      (!(c1_valid && (c1_op.kind == POP_INSERT)) || (u_pipe.c1_seq_r == u_pipe.seq_issue_r - 1'b1));

  // Every operation that may take an entry has a free one reserved
  assign flow_reserved = ENTRY_W'(0) + $countones(~table_valid) >= u_pipe.pending_allocs;

  // The search for the largest end runs only under a splitting write, one phase at a time
  assign flow_search = ((3'(u_pipe.u_table.max_run_r) + 3'(u_pipe.u_table.max_quad_r) +
                         3'(u_pipe.u_table.max_final_r) + 3'(u_pipe.u_table.max_done_r)) <= 3'd1) &&
      (!max_busy || (t_mark && u_pipe.u_table.t_contain_any_r));

  // A write at compare stage 2 holds the compare of the table as it stands
  assign compare_mark = !(c2_valid && (c2_op.kind == POP_MARK)) ||
      ((u_pipe.u_table.c2_valid == table_valid) &&
       (((u_pipe.u_table.c2_overlap ^ c2_found) & table_ok) == '0) &&
       (((u_pipe.u_table.c2_lt ^ c2_below) & c2_found & table_ok) == '0) &&
       (((u_pipe.u_table.c2_gt ^ c2_beyond) & c2_found & table_ok) == '0));

  // A step at compare stage 2 holds its entry as it stands
  assign compare_step = !(c2_valid && (c2_op.kind == POP_STEP)) ||
      ((u_pipe.u_table.c2_entry_valid_r == table_valid[c2_entry]) &&
       (!table_valid[c2_entry] ||
        ((u_pipe.u_table.c2_entry_start_r == table_start[c2_entry]) &&
         (u_pipe.u_table.c2_entry_end_r == table_end[c2_entry]) &&
         (u_pipe.u_table.c2_entry_last_r == table_end[c2_entry] - 1'b1))));

  // Inserts not past the table stage own their entries unchanged
  assign stage_young = (!c2_insert || (table_valid[c2_ins_entry_r] &&
                                       (table_start[c2_ins_entry_r] == c2_op.glba) &&
                                       (table_end[c2_ins_entry_r] == c2_op.glba_end))) &&
      (!t_insert || (table_valid[t_ins_entry_r] && (table_start[t_ins_entry_r] == t_op.glba) &&
                     (table_end[t_ins_entry_r] == t_op.glba_end))) &&
      (!(c2_insert && t_insert) || (c2_ins_entry_r != t_ins_entry_r));

  // A write at the table stage holds its classes against every entry but the young ones
  assign stage_mark = !t_mark ||
      ((((u_pipe.u_table.t_set_end ^ (t_found & t_below)) & table_ok) == '0) &&
       (((u_pipe.u_table.t_set_start ^ (t_found & ~t_below & t_beyond)) & table_ok) == '0) &&
       (((u_pipe.u_table.t_kill ^ (t_found & ~t_below & ~t_beyond)) & table_ok) == '0) &&
       (((u_pipe.u_table.t_contain ^ t_contain) & table_ok) == '0) &&
       ((table_ok != '1) ||
        ((u_pipe.u_table.t_overlap_any_r == (t_found != '0)) &&
         (u_pipe.u_table.t_contain_any_r == (t_contain != '0)))));

  // A live step at the table stage works on an old entry
  assign stage_step = !t_live_step || (table_valid[step_entry] && !young[step_entry]);

  // Each group holds the largest end of its containing entries over the bits searched so far,
  // and a finished search holds the largest end of all, which a containing entry has
  assign ranges_search = !max_busy ||
      ((u_pipe.u_table.g_max_end == max_part) && (u_pipe.u_table.max_cand == max_cand) &&
       (!u_pipe.u_table.max_final_r || (u_pipe.u_table.quad_end_r == max_quad)));
  assign ranges_found = !u_pipe.u_table.max_done_r ||
      ((u_pipe.u_table.max_end_r == max_all) && max_named);

  // A live step at the table stage cuts a piece of its entry
  assign ranges_step = !t_live_step ||
      ((step_first < step_end) && (step_first >= entry_lo) && (step_end <= entry_hi) &&
       (t_step.retire || ((entry_lo <= KEY_W'(t_step.new_start)) &&
                          (t_step.new_start < t_step.new_end) &&
                          (KEY_W'(t_step.new_end) <= entry_hi))));

  always_comb begin
    if (rst_n) begin
      `FV_CHECK(1, flow_stages)
      `FV_CHECK(1, flow_queue)
      `FV_CHECK(1, flow_reserved)
      `FV_CHECK(1, flow_search)
      `FV_CHECK(1, flow_next)
      `FV_CHECK(1, flow_buffer)
      `FV_CHECK(1, flow_free)
      `FV_CHECK(1, flow_dealloc)
      `FV_CHECK(2, compare_mark)
      `FV_CHECK(2, compare_step)
      `FV_CHECK(3, stage_young)
      `FV_CHECK(3, stage_mark)
      `FV_CHECK(3, stage_step)
      `FV_CHECK(4, ranges_search)
      `FV_CHECK(4, ranges_found)
      `FV_CHECK(4, table_ok == '1)
      `FV_CHECK(4, ranges_step)
    end
  end

  // Reachability of the events the proof relies on
  always_comb begin
    if (rst_n) begin
      cover (mark_pass && mark_covers);
      cover (step_pass && written_r);
      cover (step_pass && step_covers && !written_r);
      cover (mark_pass && u_pipe.u_table.t_contain_any_r);
      cover (step_pass && (seq_wait != '0));
      cover (split_commit && u_pipe.u_table.split_held_r);
      cover (u_pipe.u_walker.target_valid_r && u_pipe.probe_valid && u_pipe.probe_held);
    end
  end

endmodule
