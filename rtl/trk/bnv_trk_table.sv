// Pending-deallocate table

module bnv_trk_table
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned ENTRIES = ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned SCAN_W  = (ENTRY_W > 2) ? ENTRY_W - 2 : 1,
    localparam int unsigned HIGH_W  = GLBA_W - 4
) (
    input logic clk,
    input logic rst_n,

    // Compare stage 1
    // Each stage reads only the fields it compares
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_c1_adv,
    input pop_t i_c1_op,
    input logic [HIGH_W:0] i_c1_next,
    input logic i_ins_we,
    input logic [DEALLOC_SEQ_W-1:0] i_ins_seq,

    // Compare stage 2
    input logic i_c2_adv,
    input pop_t i_c2_op,

    // Table stage
    input  logic                    i_t_valid,
    input  pop_t                    i_t_op,
    input  logic                    i_t_commit,
    output logic  [UNIT_MASK_W-1:0] o_t_mask,
    output logic                    o_t_writes,
    output logic                    o_t_hold,
    output step_t                   o_t_step,
    /* verilator lint_on UNUSEDSIGNAL */

    // Insert numbers issued and accepted, and those whose deallocate is not accepted
    input logic [DEALLOC_SEQ_W-1:0] i_seq_issue,
    input logic [DEALLOC_SEQ_W-1:0] i_seq_accept,
    input logic [ DEALLOC_SEQS-1:0] i_seq_held,

    // Free entries as the cycle starts
    output logic [1:0] o_free,
    output logic o_empty,
    output logic [ENTRY_W:0] o_used,

    // Walker scan and target check
    input  logic [ SCAN_W-1:0]             i_scan_group,
    output logic [        3:0]             o_scan_valid,
    output logic [        3:0]             o_scan_held,
    output logic [        3:0][GLBA_W-1:0] o_scan_start,
    output logic [        3:0][ END_W-1:0] o_scan_end,
    input  logic [ENTRY_W-1:0]             i_probe_entry,
    output logic                           o_probe_valid,
    output logic                           o_probe_held,
    input  logic [ENTRY_W-1:0]             i_step_entry,
    output logic                           o_step_ready
);

  // Reject a size that the walker's four-entry scan cannot cover
  if ((ENTRIES < 4) || ((ENTRIES & (ENTRIES - 1)) != 0)) begin : g_entries_size
    $error("ENTRIES must be a power of two of at least 4");
  end

  localparam int unsigned GROUPS = (ENTRIES >= 64) ? 16 : 1;
  localparam int unsigned GROUP_SIZE = ENTRIES / GROUPS;
  localparam int unsigned INDEX_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned QUAD_W = (INDEX_W > 2) ? INDEX_W - 2 : 1;
  localparam int unsigned QUADS = (GROUPS + 3) / 4;
  localparam int unsigned MAX_COUNT_W = $clog2(MAX_STEPS);

  // Group of an entry, whose low bits are its index in the group
  function automatic logic [GROUP_W-1:0] group_of(input logic [ENTRY_W-1:0] entry);
    return (GROUPS > 1) ? GROUP_W'(entry >> INDEX_W) : '0;
  endfunction

  // Group ports
  logic [GROUPS-1:0] group_step;
  logic [GROUPS-1:0] group_alloc;
  logic [GROUPS-1:0] g_c1_valid;
  logic [GROUPS-1:0][GLBA_W-1:0] g_c1_start;
  logic [GROUPS-1:0][END_W-1:0] g_c1_end;
  logic [GROUPS-1:0][UNIT_MASK_W-1:0] g_c2_mask;
  logic [GROUPS-1:0] g_c2_overlap;
  logic [GROUPS-1:0] g_c2_contain;
  logic [GROUPS-1:0][INDEX_W-1:0] g_free_index;
  logic [GROUPS-1:0][END_W-1:0] g_max_end;
  logic [GROUPS-1:0][3:0] g_scan_valid;
  logic [GROUPS-1:0][3:0] g_scan_held;
  logic [GROUPS-1:0] g_cut_held;
  logic [GROUPS-1:0][3:0][GLBA_W-1:0] g_scan_start;
  logic [GROUPS-1:0][3:0][END_W-1:0] g_scan_end;

  // Entry and compare state of all groups, for the checks
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_held;
  // Insert numbers are read only by the order proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENTRIES-1:0][DEALLOC_SEQ_W-1:0] entry_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRIES-1:0][GLBA_W-1:0] entry_start;
  logic [ENTRIES-1:0][END_W-1:0] entry_end;
  logic [ENTRIES-1:0] c2_valid;
  logic [ENTRIES-1:0] c2_lt;
  logic [ENTRIES-1:0] c2_gt;
  logic [ENTRIES-1:0] c2_overlap;
  logic [ENTRIES-1:0] t_set_end;
  logic [ENTRIES-1:0] t_set_start;
  logic [ENTRIES-1:0] t_kill;
  logic [ENTRIES-1:0] t_contain;
  logic [ENTRIES-1:0] max_cand;

  // Table stage registers
  logic t_overlap_any_r;
  logic t_contain_any_r;
  logic [UNIT_MASK_W-1:0] t_mask_part_r[GROUPS];
  step_t t_step_r;

  // Compare stage 1 entry
  logic [ENTRY_W-1:0] c1_entry;
  logic [ENTRY_W-1:0] t_entry;

  assign c1_entry = i_c1_op.entry[ENTRY_W-1:0];
  assign t_entry  = i_t_op.entry[ENTRY_W-1:0];

  // Writes of the table stage, and the one write bus they share with inserts
  logic t_is_mark;
  logic t_is_step;
  logic mark_commit;
  logic step_commit;
  logic split;
  logic [GLBA_W-1:0] wr_start;
  logic [END_W-1:0] wr_end;
  logic [END_W-1:0] max_end_r;
  logic [DEALLOC_SEQ_W-1:0] wr_seq;
  logic split_held_r;

  assign t_is_mark = i_t_valid && (i_t_op.kind == POP_MARK);
  assign t_is_step = i_t_valid && (i_t_op.kind == POP_STEP);
  assign mark_commit = i_t_commit && t_is_mark && t_overlap_any_r;
  assign step_commit = i_t_commit && t_is_step && t_step_r.live;
  assign split = mark_commit && t_contain_any_r;
  assign o_t_writes = (t_is_mark && t_overlap_any_r) || (t_is_step && t_step_r.live);
  assign o_t_step = t_step_r;

  // An insert is held while a mark or a step is at the table stage, so the bus carries one write
  always_comb begin
    if (t_is_mark) begin
      wr_start = GLBA_W'(i_t_op.glba_end);
      wr_end   = max_end_r;
    end else if (t_is_step) begin
      wr_start = t_step_r.new_start;
      wr_end   = t_step_r.new_end;
    end else begin
      wr_start = i_c1_op.glba;
      wr_end   = i_c1_op.glba_end;
    end
  end

  // Insert number of an allocation
  // The right part of a split takes the newest number issued if any entry it cuts waits for its
  // deallocate, because that insert is accepted only after the ones the cut entries come from.
  // Otherwise it takes the number accepted last, which no waiting insert holds.
  always_comb begin
    if (t_is_mark) begin
      wr_seq = split_held_r ? i_seq_issue - 1'b1 : i_seq_accept - 1'b1;
    end else begin
      wr_seq = i_ins_seq;
    end
  end

  // Register whether a cut entry waits for its deallocate
  // A split commits only after the largest-end search, and the table does not change during that
  // search, so the flag is current at the commit. An accept since then only leaves it cautious.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_held_r <= 1'b0;
    end else begin
      split_held_r <= |g_cut_held;
    end
  end

  // Lowest free entry, in the lowest group that has one
  logic [GROUP_W-1:0] free_group;
  logic [ENTRY_W-1:0] free_idx;

  always_comb begin
    free_group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (entry_valid[g*GROUP_SIZE+:GROUP_SIZE] != '1) begin
        free_group = GROUP_W'(g);
      end
    end
    free_idx = (GROUPS > 1) ? ENTRY_W'({free_group, g_free_index[free_group]}) :
        ENTRY_W'(g_free_index[0]);
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_step[g]  = step_commit && (group_of(t_entry) == GROUP_W'(g));
      group_alloc[g] = (i_ins_we || split) && (free_group == GROUP_W'(g));
    end
  end

  // Largest end of the containing entries: each group searches its own, then two steps of
  // four-way maxima pick the largest, eleven cycles in all
  logic max_run_r;
  logic max_quad_r;
  logic max_final_r;
  logic max_done_r;
  logic [MAX_COUNT_W-1:0] max_count_r;
  logic [QUADS-1:0][END_W-1:0] quad_end_r;
  logic [QUADS-1:0][END_W-1:0] quad_best;
  logic [END_W-1:0] max_best;
  logic max_busy;
  logic max_load;

  assign max_busy = max_run_r || max_quad_r || max_final_r || max_done_r;
  assign max_load = t_is_mark && t_contain_any_r && !max_busy;

  // Scan port of each group and the quad it reads
  logic [ENTRY_W-1:0] scan_base;
  logic [ QUAD_W-1:0] scan_quad;

  assign scan_base = ENTRY_W'({i_scan_group, 2'b00});
  assign scan_quad = (INDEX_W > 2) ? QUAD_W'(scan_base[INDEX_W-1:0] >> 2) : '0;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    bnv_trk_group #(
        .SIZE(GROUP_SIZE)
    ) u_group (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_c1_adv     (i_c1_adv),
        .i_c1_glba    (i_c1_op.glba),
        .i_c1_nblocks (i_c1_op.nblocks),
        .i_c1_next    (i_c1_next),
        .i_c1_index   (c1_entry[INDEX_W-1:0]),
        .o_c1_valid   (g_c1_valid[g]),
        .o_c1_start   (g_c1_start[g]),
        .o_c1_end     (g_c1_end[g]),
        .i_c2_adv     (i_c2_adv),
        .i_c2_nblocks (i_c2_op.nblocks),
        .o_c2_mask    (g_c2_mask[g]),
        .o_c2_overlap (g_c2_overlap[g]),
        .o_c2_contain (g_c2_contain[g]),
        .i_mark       (mark_commit),
        .i_trim_end   (i_t_op.glba),
        .i_step       (group_step[g]),
        .i_step_index (t_entry[INDEX_W-1:0]),
        .i_retire     (t_step_r.retire),
        .i_alloc      (group_alloc[g]),
        .i_wr_start   (wr_start),
        .i_wr_end     (wr_end),
        .i_wr_seq     (wr_seq),
        .i_seq_held   (i_seq_held),
        .o_t_cut_held (g_cut_held[g]),
        .o_free_index (g_free_index[g]),
        .i_max_load   (max_load),
        .i_max_run    (max_run_r),
        .i_max_count  (max_count_r),
        .o_max_end    (g_max_end[g]),
        .i_scan_quad  (scan_quad),
        .o_scan_valid (g_scan_valid[g]),
        .o_scan_held  (g_scan_held[g]),
        .o_scan_start (g_scan_start[g]),
        .o_scan_end   (g_scan_end[g]),
        .o_valid      (entry_valid[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_held       (entry_held[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_seq        (entry_seq[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_start      (entry_start[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_end        (entry_end[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_c2_valid   (c2_valid[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_c2_lt      (c2_lt[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_c2_gt      (c2_gt[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_c2_found   (c2_overlap[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_t_set_end  (t_set_end[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_t_set_start(t_set_start[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_t_kill     (t_kill[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_t_contain  (t_contain[g*GROUP_SIZE+:GROUP_SIZE]),
        .o_max_cand   (max_cand[g*GROUP_SIZE+:GROUP_SIZE])
    );
  end

  // Free entries as the cycle starts
  // The count, at most three, is registered less an allocation of its own cycle, so it is a
  // lower bound on the free entries and keeps the valid flags off the issue choice. Only an
  // allocation takes an entry, and one a cycle at most.
  function automatic logic [1:0] add_capped(input logic [1:0] a, input logic [1:0] b);
    logic [2:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[2] ? 2'd3 : sum[1:0];
  endfunction

  logic [1:0] free_part[ENTRIES];
  logic [1:0] free_r;
  logic empty_r;
  logic allocate;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      free_part[k] = {1'b0, !entry_valid[k]};
    end
    for (int step = 1; step < ENTRIES; step = step * 2) begin
      for (int k = 0; k + step < ENTRIES; k = k + 2 * step) begin
        free_part[k] = add_capped(free_part[k], free_part[k+step]);
      end
    end
  end

  assign allocate = i_ins_we || split;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_r  <= 2'd3;
      empty_r <= 1'b1;
    end else begin
      free_r  <= free_part[0] - 2'(allocate && (free_part[0] != '0));
      empty_r <= (entry_valid == '0) && !allocate;
    end
  end

  assign o_free  = free_r;
  assign o_empty = empty_r;

  // Count entries in use over two cycles
  logic [INDEX_W:0] group_count_r[GROUPS];
  logic [ENTRY_W:0] used_r;
  logic [ENTRY_W:0] used_sum;

  always_comb begin
    used_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      used_sum = used_sum + (ENTRY_W + 1)'(group_count_r[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_count_r[g] <= '0;
      end
      used_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_count_r[g] <= (INDEX_W + 1)'($countones(entry_valid[g*GROUP_SIZE+:GROUP_SIZE]));
      end
      used_r <= used_sum;
    end
  end

  assign o_used = used_r;

  // Step entry read at compare stage 1
  logic c2_entry_valid_r;
  logic [GLBA_W-1:0] c2_entry_start_r;
  logic [END_W-1:0] c2_entry_end_r;
  logic [END_W-1:0] c2_entry_last_r;

  always_ff @(posedge clk) begin
    if (i_c1_adv) begin
      c2_entry_valid_r <= g_c1_valid[group_of(c1_entry)];
      c2_entry_start_r <= g_c1_start[group_of(c1_entry)];
      c2_entry_end_r   <= g_c1_end[group_of(c1_entry)];
      c2_entry_last_r  <= g_c1_end[group_of(c1_entry)] - 1'b1;
    end
  end

  // Walker line operation for the entry read at stage 1
  step_t c2_step;

  always_comb begin
    logic [GLBA_W-1:0] s;
    logic [END_W-1:0] e;
    logic [GLBA_W-1:0] s_up;
    logic [END_W-1:0] e_down;
    logic [1:0] level;
    logic from_end;
    logic same_line;
    int unsigned shift;
    s = c2_entry_start_r;
    e = c2_entry_end_r;

    // Pick the lowest level with an unaligned edge
    if (s[7:0] != '0) begin
      level = 2'd0;
      from_end = 1'b0;
    end else if (e[7:0] != '0) begin
      level = 2'd0;
      from_end = 1'b1;
    end else if (s[15:8] != '0) begin
      level = 2'd1;
      from_end = 1'b0;
    end else if (e[15:8] != '0) begin
      level = 2'd1;
      from_end = 1'b1;
    end else if (s[23:16] != '0) begin
      level = 2'd2;
      from_end = 1'b0;
    end else if (e[23:16] != '0) begin
      level = 2'd2;
      from_end = 1'b1;
    end else begin
      level = 2'd3;
      from_end = 1'b0;
    end
    shift = 32'(level) * 8;

    // Cut the piece that lies in one line of that level
    same_line = (c2_entry_last_r >> (shift + 8)) == END_W'(s >> (shift + 8));
    s_up = ((s >> (shift + 8)) + 1'b1) << (shift + 8);
    e_down = (e >> (shift + 8)) << (shift + 8);
    c2_step.level = level;
    c2_step.live = c2_entry_valid_r;
    if (same_line) begin
      c2_step.line = LINE_IDX_W'(s >> (shift + 8));
      c2_step.lo = BIT_W'(s >> shift);
      c2_step.hi = BIT_END_W'((c2_entry_last_r >> shift) & 37'hFF) + 1'b1;
      c2_step.new_start = s;
      c2_step.new_end = END_W'(s);
      c2_step.retire = 1'b1;
    end else if (!from_end) begin
      c2_step.line = LINE_IDX_W'(s >> (shift + 8));
      c2_step.lo = BIT_W'(s >> shift);
      c2_step.hi = 9'd256;
      c2_step.new_start = s_up;
      c2_step.new_end = e;
      c2_step.retire = 1'b0;
    end else begin
      c2_step.line = LINE_IDX_W'(e >> (shift + 8));
      c2_step.lo = '0;
      c2_step.hi = BIT_END_W'((e >> shift) & 37'hFF);
      c2_step.new_start = s;
      c2_step.new_end = e_down;
      c2_step.retire = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_overlap_any_r <= 1'b0;
      t_contain_any_r <= 1'b0;
      t_step_r <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        t_mask_part_r[g] <= '0;
      end
    end else if (i_c2_adv) begin
      t_overlap_any_r <= |g_c2_overlap;
      t_contain_any_r <= |g_c2_contain;
      t_step_r <= c2_step;
      for (int g = 0; g < GROUPS; g++) begin
        t_mask_part_r[g] <= g_c2_mask[g];
      end
    end
  end

  // Lookup mask
  always_comb begin
    o_t_mask = '0;
    for (int g = 0; g < GROUPS; g++) begin
      o_t_mask = o_t_mask | t_mask_part_r[g];
    end
  end

  // Largest end search
  function automatic logic [END_W-1:0] larger(input logic [END_W-1:0] a, input logic [END_W-1:0] b);
    return (b > a) ? b : a;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_run_r   <= 1'b0;
      max_quad_r  <= 1'b0;
      max_final_r <= 1'b0;
      max_done_r  <= 1'b0;
      max_count_r <= '0;
      max_end_r   <= '0;
    end else if (i_t_commit) begin
      max_run_r   <= 1'b0;
      max_quad_r  <= 1'b0;
      max_final_r <= 1'b0;
      max_done_r  <= 1'b0;
    end else if (max_load) begin
      max_run_r   <= 1'b1;
      max_count_r <= '0;
    end else if (max_run_r) begin
      max_count_r <= max_count_r + 1'b1;
      if (max_count_r == MAX_COUNT_W'(MAX_STEPS - 1)) begin
        max_run_r  <= 1'b0;
        max_quad_r <= 1'b1;
      end
    end else if (max_quad_r) begin
      max_quad_r  <= 1'b0;
      max_final_r <= 1'b1;
    end else if (max_final_r) begin
      max_final_r <= 1'b0;
      max_done_r  <= 1'b1;
      max_end_r   <= max_best;
    end
  end

  // Maxima of four groups each, then of the quads

  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      logic [END_W-1:0] pair_low;
      logic [END_W-1:0] pair_high;
      pair_low  = g_max_end[4*q];
      pair_high = '0;
      if (4 * q + 1 < GROUPS) begin
        pair_low = larger(pair_low, g_max_end[4*q+1]);
      end
      if (4 * q + 2 < GROUPS) begin
        pair_high = g_max_end[4*q+2];
      end
      if (4 * q + 3 < GROUPS) begin
        pair_high = larger(pair_high, g_max_end[4*q+3]);
      end
      quad_best[q] = larger(pair_low, pair_high);
    end
    max_best = '0;
    for (int q = 0; q < QUADS; q++) begin
      max_best = larger(max_best, quad_end_r[q]);
    end
  end

  always_ff @(posedge clk) begin
    if (max_quad_r) begin
      quad_end_r <= quad_best;
    end
  end

  assign o_t_hold = t_is_mark && t_contain_any_r && !max_done_r;

  // Walker scan port
  always_comb begin
    logic [GROUP_W-1:0] scan_group;
    scan_group   = group_of(scan_base);
    o_scan_valid = g_scan_valid[scan_group];
    o_scan_held  = g_scan_held[scan_group];
    o_scan_start = g_scan_start[scan_group];
    o_scan_end   = g_scan_end[scan_group];
  end

  assign o_probe_valid = entry_valid[i_probe_entry];
  assign o_probe_held  = entry_held[i_probe_entry];
  assign o_step_ready  = entry_valid[i_step_entry] && !entry_held[i_step_entry];

`ifndef SYNTHESIS
  // Insert and split never meet in one cycle
  a_one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(i_ins_we && mark_commit && t_contain_any_r));
  a_insert_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_ins_we |-> entry_valid != '1);
  a_split_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mark_commit && t_contain_any_r |-> entry_valid != '1);

  // The wait flag of a split was registered from the same write
  a_split_held_current :
  assert property (@(posedge clk) disable iff (!rst_n) split |-> $past(
      t_is_mark && t_contain_any_r && !i_t_commit
  ));

  // Registered free count and empty flag never overstate the table
  logic [ENTRY_W:0] free_now;

  assign free_now = (ENTRY_W + 1)'($countones(~entry_valid));

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (ENTRY_W + 1)'(free_r) <= free_now);
  a_empty_bound :
  assert property (@(posedge clk) disable iff (!rst_n) empty_r |-> entry_valid == '0);
  a_insert_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_ins_we |-> (END_W'(i_c1_op.glba) < i_c1_op.glba_end));
  a_commit_after_max :
  assert property (@(posedge clk) disable iff (!rst_n) i_t_commit |-> !o_t_hold);
  a_insert_alone :
  assert property (@(posedge clk) disable iff (!rst_n) i_ins_we |-> !t_is_mark && !t_is_step);

  // Block range of the walker clear at the table stage
  logic [63:0] clear_first;
  logic [63:0] clear_end;

  assign clear_first = 64'({t_step_r.line, t_step_r.lo}) << (8 * t_step_r.level);
  assign clear_end   = (64'({t_step_r.line, 8'b0}) + 64'(t_step_r.hi)) << (8 * t_step_r.level);

  // A clear stays inside its entry as the table holds it now, so it never covers a block that a
  // mark has trimmed out since the step read the entry.
  a_step_inside_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   step_commit |-> entry_valid[t_entry] && (clear_first < clear_end) &&
                   (clear_first >= 64'(entry_start[t_entry])) &&
                   (clear_end <= 64'(entry_end[t_entry])));

  // A live step at the table stage leaves a nonempty part of its entry, or retires it
  a_step_leaves_part :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t_is_step && t_step_r.live |-> entry_valid[t_entry] &&
                   (clear_first < clear_end) && (clear_first >= 64'(entry_start[t_entry])) &&
                   (clear_end <= 64'(entry_end[t_entry])) &&
                   (t_step_r.retire || ((t_step_r.new_start >= entry_start[t_entry]) &&
                                        (END_W'(t_step_r.new_start) < t_step_r.new_end) &&
                                        (t_step_r.new_end <= entry_end[t_entry]))));

  // Every entry is a nonempty range below the end of the block space
  logic [ENTRIES-1:0] entry_ok;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      entry_ok[k] = !entry_valid[k] ||
          ((END_W'(entry_start[k]) < entry_end[k]) && (entry_end[k] <= (END_W'(1) << GLBA_W)));
    end
  end

  a_entry_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ok == '1);

  // Largest end of the containing entries of each group over the bits searched so far
  logic [END_W-1:0] search_mask;
  logic [END_W-1:0] search_max;
  logic [ENTRIES-1:0] search_cand;
  logic [GROUPS-1:0][END_W-1:0] group_max;
  logic [QUADS-1:0][END_W-1:0] quad_max;

  always_comb begin
    logic [5:0] searched;
    searched = max_run_r ? 6'(max_count_r) * 6'(MAX_BITS) : 6'(END_W);
    search_mask = (searched >= 6'(END_W)) ? '1 : ~(END_W'('1) >> searched);
    group_max = '0;
    search_max = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (t_contain[k] && ((entry_end[k] & search_mask) > group_max[k/GROUP_SIZE])) begin
        group_max[k/GROUP_SIZE] = entry_end[k] & search_mask;
      end
      if (t_contain[k] && (entry_end[k] > search_max)) begin
        search_max = entry_end[k];
      end
    end
    for (int k = 0; k < ENTRIES; k++) begin
      search_cand[k] = t_contain[k] && ((entry_end[k] & search_mask) == group_max[k/GROUP_SIZE]);
    end
    quad_max = '0;
    for (int g = 0; g < GROUPS; g++) begin
      quad_max[g/4] = larger(quad_max[g/4], group_max[g]);
    end
  end

  a_max_under_split :
  assert property (@(posedge clk) disable iff (!rst_n)
                   max_busy |-> t_is_mark && t_contain_any_r &&
                   $onehot(
      {max_run_r, max_quad_r, max_final_r, max_done_r}
  ));
  a_max_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
                   max_busy |-> (g_max_end == group_max) && (max_cand == search_cand));
  a_max_quads :
  assert property (@(posedge clk) disable iff (!rst_n) max_final_r |-> quad_end_r == quad_max);
  a_max_found :
  assert property (@(posedge clk) disable iff (!rst_n)
                   max_done_r |-> (max_end_r == search_max) && (search_cand != '0));
`endif

endmodule
