// Pending-deallocate table

module bnv_trk_table
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned ENTRIES = ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned SCAN_W  = (ENTRY_W > 2) ? ENTRY_W - 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // Compare stage 1
    // Each stage reads only the fields it compares
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_c1_adv,
    input pop_t i_c1_op,
    input logic i_ins_we,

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

    // Free entries
    output logic o_any_free,
    output logic o_free_ge2,
    output logic o_empty,
    output logic [ENTRY_W:0] o_used,

    // Walker scan and target check
    input  logic [ SCAN_W-1:0]             i_scan_group,
    output logic [        3:0]             o_scan_valid,
    output logic [        3:0][GLBA_W-1:0] o_scan_start,
    output logic [        3:0][ END_W-1:0] o_scan_end,
    input  logic [ENTRY_W-1:0]             i_probe_entry,
    output logic                           o_probe_valid
);

  localparam int unsigned GROUPS = (ENTRIES >= 64) ? 16 : 1;
  localparam int unsigned GROUP_SIZE = ENTRIES / GROUPS;
  localparam int unsigned MAX_BITS_PER_CYCLE = 4;
  localparam int unsigned MAX_CYCLES = (END_W + MAX_BITS_PER_CYCLE - 1) / MAX_BITS_PER_CYCLE;
  localparam int unsigned MAX_CNT_W = $clog2(MAX_CYCLES + 1);

  // Entries, in packed vectors so that synthesis keeps them in flops for the parallel compare
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0][GLBA_W-1:0] start_r;
  logic [ENTRIES-1:0][END_W-1:0] end_r;

  // Compare stage 2 registers
  logic [ENTRIES-1:0] c2_valid_r;
  logic [ENTRIES-1:0] c2_lt_r;
  logic [ENTRIES-1:0] c2_gt_r;
  logic [3:0] c2_lo_r[ENTRIES];
  logic [3:0] c2_hi_r[ENTRIES];
  logic c2_entry_valid_r;
  logic [GLBA_W-1:0] c2_entry_start_r;
  logic [END_W-1:0] c2_entry_end_r;
  logic [END_W-1:0] c2_entry_last_r;

  // Table stage registers
  logic [ENTRIES-1:0] t_set_end_r;
  logic [ENTRIES-1:0] t_set_start_r;
  logic [ENTRIES-1:0] t_kill_r;
  logic [ENTRIES-1:0] t_contain_r;
  logic t_overlap_any_r;
  logic t_contain_any_r;
  logic [UNIT_MASK_W-1:0] t_mask_part_r[GROUPS];
  step_t t_step_r;

  // Free entry search
  logic [ENTRY_W-1:0] free_idx;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_ge2;

  always_comb begin
    free_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        free_idx = ENTRY_W'(i);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_SIZE-1:0] free_bits;
      free_bits = ~valid_r[g*GROUP_SIZE+:GROUP_SIZE];
      group_any[g] = |free_bits;
      group_ge2[g] = (free_bits & (free_bits - 1'b1)) != '0;
    end
  end

  assign o_any_free = |group_any;
  assign o_free_ge2 = (|group_ge2) || ((group_any & (group_any - 1'b1)) != '0);
  assign o_empty = (valid_r == '0);

  // Count entries in use over two cycles
  logic [4:0] group_count_r[GROUPS];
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
        group_count_r[g] <= 5'($countones(valid_r[g*GROUP_SIZE+:GROUP_SIZE]));
      end
      used_r <= used_sum;
    end
  end

  assign o_used = used_r;

  // Entry fields of the operations at compare stage 1 and the table stage
  logic [ENTRY_W-1:0] c1_entry;
  logic [ENTRY_W-1:0] t_entry;

  assign c1_entry = i_c1_op.entry[ENTRY_W-1:0];
  assign t_entry  = i_t_op.entry[ENTRY_W-1:0];

  // Offsets of every entry from the unit
  logic [ENTRIES-1:0] c1_lt;
  logic [ENTRIES-1:0] c1_gt;
  logic [3:0] c1_lo[ENTRIES];
  logic [3:0] c1_hi[ENTRIES];

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      logic [GLBA_W:0] start_diff;
      logic [ END_W:0] end_diff;
      start_diff = {1'b0, start_r[k]} - {1'b0, i_c1_op.glba};
      end_diff = {1'b0, end_r[k]} - {2'b0, i_c1_op.glba};
      c1_lt[k] = start_diff[GLBA_W];
      c1_lo[k] = start_diff[GLBA_W] ? 4'd0 :
          (start_diff[GLBA_W-1:3] == '0) ? {1'b0, start_diff[2:0]} : 4'd8;
      c1_hi[k] = end_diff[END_W] ? 4'd0 :
          (end_diff[END_W-1:3] == '0) ? {1'b0, end_diff[2:0]} : 4'd8;
      c1_gt[k] = !end_diff[END_W] &&
          ((end_diff[END_W-1:4] != '0) || (end_diff[3:0] > 4'(i_c1_op.nblocks)));
    end
  end

  always_ff @(posedge clk) begin
    if (i_c1_adv) begin
      c2_valid_r <= valid_r;
      c2_lt_r <= c1_lt;
      c2_gt_r <= c1_gt;
      for (int k = 0; k < ENTRIES; k++) begin
        c2_lo_r[k] <= c1_lo[k];
        c2_hi_r[k] <= c1_hi[k];
      end
      c2_entry_valid_r <= valid_r[c1_entry];
      c2_entry_start_r <= start_r[c1_entry];
      c2_entry_end_r   <= end_r[c1_entry];
      c2_entry_last_r  <= end_r[c1_entry] - 1'b1;
    end
  end

  // Classify entries and fold the lookup mask
  logic [ENTRIES-1:0] c2_overlap;
  logic [UNIT_MASK_W-1:0] c2_entry_mask[ENTRIES];
  logic [UNIT_MASK_W-1:0] c2_mask_part[GROUPS];

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      logic [3:0] lo_clip;
      logic [3:0] hi_clip;
      logic [UNIT_MASK_W-1:0] below_hi;
      logic [UNIT_MASK_W-1:0] below_lo;
      lo_clip = (c2_lo_r[k] > 4'(i_c2_op.nblocks)) ? 4'(i_c2_op.nblocks) : c2_lo_r[k];
      hi_clip = (c2_hi_r[k] > 4'(i_c2_op.nblocks)) ? 4'(i_c2_op.nblocks) : c2_hi_r[k];
      c2_overlap[k] = c2_valid_r[k] && (lo_clip < hi_clip);
      below_hi = UNIT_MASK_W'((9'd1 << hi_clip) - 9'd1);
      below_lo = UNIT_MASK_W'((9'd1 << lo_clip) - 9'd1);
      c2_entry_mask[k] = c2_overlap[k] ? (below_hi & ~below_lo) : '0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      c2_mask_part[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        c2_mask_part[g] = c2_mask_part[g] | c2_entry_mask[g*GROUP_SIZE+k];
      end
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
      t_set_end_r <= '0;
      t_set_start_r <= '0;
      t_kill_r <= '0;
      t_contain_r <= '0;
      t_overlap_any_r <= 1'b0;
      t_contain_any_r <= 1'b0;
      t_step_r <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        t_mask_part_r[g] <= '0;
      end
    end else if (i_c2_adv) begin
      t_set_end_r <= c2_overlap & c2_lt_r;
      t_set_start_r <= c2_overlap & ~c2_lt_r & c2_gt_r;
      t_kill_r <= c2_overlap & ~c2_lt_r & ~c2_gt_r;
      t_contain_r <= c2_overlap & c2_lt_r & c2_gt_r;
      t_overlap_any_r <= |c2_overlap;
      t_contain_any_r <= |(c2_overlap & c2_lt_r & c2_gt_r);
      t_step_r <= c2_step;
      for (int g = 0; g < GROUPS; g++) begin
        t_mask_part_r[g] <= c2_mask_part[g];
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

  logic t_is_mark;
  logic t_is_step;

  assign t_is_mark  = i_t_valid && (i_t_op.kind == POP_MARK);
  assign t_is_step  = i_t_valid && (i_t_op.kind == POP_STEP);
  assign o_t_writes = (t_is_mark && t_overlap_any_r) || (t_is_step && t_step_r.live);
  assign o_t_step   = t_step_r;

  // Largest end among the entries that contain the write, four bits a cycle
  logic max_active_r;
  logic max_done_r;
  logic [MAX_CNT_W-1:0] max_cnt_r;
  logic [ENTRIES-1:0] max_cand_r;
  logic [END_W-1:0] max_end_r;
  logic [ENTRIES-1:0] max_cand_nxt;
  logic [END_W-1:0] max_end_nxt;

  always_comb begin
    max_cand_nxt = max_cand_r;
    max_end_nxt  = max_end_r;
    for (int j = 0; j < MAX_BITS_PER_CYCLE; j++) begin
      int bit_pos;
      logic [ENTRIES-1:0] column;
      bit_pos = int'(END_W) - 1 - int'(max_cnt_r) * int'(MAX_BITS_PER_CYCLE) - j;
      column  = '0;
      if (bit_pos >= 0) begin
        for (int k = 0; k < ENTRIES; k++) begin
          column[k] = end_r[k][bit_pos];
        end
        if ((max_cand_nxt & column) != '0) begin
          max_cand_nxt = max_cand_nxt & column;
          max_end_nxt[bit_pos] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_active_r <= 1'b0;
      max_done_r <= 1'b0;
      max_cnt_r <= '0;
      max_cand_r <= '0;
      max_end_r <= '0;
    end else if (i_t_commit) begin
      max_active_r <= 1'b0;
      max_done_r   <= 1'b0;
    end else if (t_is_mark && t_contain_any_r && !max_active_r && !max_done_r) begin
      max_active_r <= 1'b1;
      max_cnt_r <= '0;
      max_cand_r <= t_contain_r;
      max_end_r <= '0;
    end else if (max_active_r) begin
      max_cand_r <= max_cand_nxt;
      max_end_r  <= max_end_nxt;
      max_cnt_r  <= max_cnt_r + 1'b1;
      if (max_cnt_r == MAX_CNT_W'(MAX_CYCLES - 1)) begin
        max_active_r <= 1'b0;
        max_done_r   <= 1'b1;
      end
    end
  end

  assign o_t_hold = t_is_mark && t_contain_any_r && !max_done_r;

  // Entry writes
  logic mark_commit;
  logic step_commit;

  assign mark_commit = i_t_commit && t_is_mark && t_overlap_any_r;
  assign step_commit = i_t_commit && t_is_step && t_step_r.live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      // Trim, split and retire under a write
      if (mark_commit) begin
        valid_r <= valid_r & ~t_kill_r;
        if (t_contain_any_r) begin
          valid_r[free_idx] <= 1'b1;
        end
      end

      // Shrink the walker entry
      if (step_commit && t_step_r.retire) begin
        valid_r[t_entry] <= 1'b0;
      end

      // Insert a range
      if (i_ins_we) begin
        valid_r[free_idx] <= 1'b1;
      end
    end
  end

  // Range fields hold no control state and need no reset
  always_ff @(posedge clk) begin
    if (mark_commit) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (t_set_end_r[k]) begin
          end_r[k] <= {1'b0, i_t_op.glba};
        end
        if (t_set_start_r[k]) begin
          start_r[k] <= GLBA_W'(i_t_op.glba_end);
        end
      end
      if (t_contain_any_r) begin
        start_r[free_idx] <= GLBA_W'(i_t_op.glba_end);
        end_r[free_idx]   <= max_end_r;
      end
    end
    if (step_commit) begin
      start_r[t_entry] <= t_step_r.new_start;
      end_r[t_entry]   <= t_step_r.new_end;
    end
    if (i_ins_we) begin
      start_r[free_idx] <= i_c1_op.glba;
      end_r[free_idx]   <= i_c1_op.glba_end;
    end
  end

  // Walker scan port
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      o_scan_valid[j] = valid_r[ENTRY_W'({i_scan_group, 2'(j)})];
      o_scan_start[j] = start_r[ENTRY_W'({i_scan_group, 2'(j)})];
      o_scan_end[j]   = end_r[ENTRY_W'({i_scan_group, 2'(j)})];
    end
  end

  assign o_probe_valid = valid_r[i_probe_entry];

`ifndef SYNTHESIS
  // Insert and split never meet in one cycle
  a_one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(i_ins_we && mark_commit && t_contain_any_r));
  a_insert_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_ins_we |-> o_any_free);
  a_split_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mark_commit && t_contain_any_r |-> o_any_free);
  a_insert_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_ins_we |-> (END_W'(i_c1_op.glba) < i_c1_op.glba_end));
  a_commit_after_max :
  assert property (@(posedge clk) disable iff (!rst_n) i_t_commit |-> !o_t_hold);

  // Block range of the walker clear at the table stage
  logic [63:0] clear_first;
  logic [63:0] clear_end;

  assign clear_first = 64'({t_step_r.line, t_step_r.lo}) << (8 * t_step_r.level);
  assign clear_end   = (64'({t_step_r.line, 8'b0}) + 64'(t_step_r.hi)) << (8 * t_step_r.level);

  // A clear stays inside its entry as the table holds it now, so it never covers a block that a
  // mark has trimmed out since the step read the entry.
  a_step_inside_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   step_commit |-> valid_r[t_entry] && (clear_first < clear_end) &&
                   (clear_first >= 64'(start_r[t_entry])) && (clear_end <= 64'(end_r[t_entry])));

  // A live step at the table stage leaves a nonempty part of its entry, or retires it
  a_step_leaves_part :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t_is_step && t_step_r.live |-> valid_r[t_entry] &&
                   (clear_first < clear_end) && (clear_first >= 64'(start_r[t_entry])) &&
                   (clear_end <= 64'(end_r[t_entry])) &&
                   (t_step_r.retire || ((t_step_r.new_start >= start_r[t_entry]) &&
                                        (END_W'(t_step_r.new_start) < t_step_r.new_end) &&
                                        (t_step_r.new_end <= end_r[t_entry]))));

  // Every entry is a nonempty range below the end of the block space
  logic [ENTRIES-1:0] entry_ok;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      entry_ok[k] = !valid_r[k] ||
          ((END_W'(start_r[k]) < end_r[k]) && (end_r[k] <= (END_W'(1) << GLBA_W)));
    end
  end

  a_entry_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ok == '1);

  // Largest end of the containing entries over the bits searched so far
  logic [  END_W-1:0] search_mask;
  logic [  END_W-1:0] search_max;
  logic [ENTRIES-1:0] search_cand;

  always_comb begin
    logic [5:0] searched;
    searched = max_done_r ? 6'(END_W) : 6'(max_cnt_r) * 6'd4;
    search_mask = (searched >= 6'(END_W)) ? '1 : ~(END_W'('1) >> searched);
    search_max = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (t_contain_r[k] && ((end_r[k] & search_mask) > search_max)) begin
        search_max = end_r[k] & search_mask;
      end
    end
    for (int k = 0; k < ENTRIES; k++) begin
      search_cand[k] = t_contain_r[k] && ((end_r[k] & search_mask) == search_max);
    end
  end

  a_max_under_split :
  assert property (@(posedge clk) disable iff (!rst_n)
                   max_active_r || max_done_r |->
                   t_is_mark && t_contain_any_r && !(max_active_r && max_done_r));
  a_max_search :
  assert property (@(posedge clk) disable iff (!rst_n)
                   max_active_r || max_done_r |->
                   (max_end_r == search_max) && (max_cand_r == search_cand));
  a_max_found :
  assert property (@(posedge clk) disable iff (!rst_n) max_done_r |-> search_cand != '0);
`endif

endmodule
