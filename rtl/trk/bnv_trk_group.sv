// Pending-deallocate table group

module bnv_trk_group
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SIZE        = 16,
    localparam int unsigned INDEX_W     = $clog2(SIZE),
    localparam int unsigned QUAD_W      = (INDEX_W > 2) ? INDEX_W - 2 : 1,
    localparam int unsigned HIGH_W      = GLBA_W - 4,
    localparam int unsigned MAX_COUNT_W = $clog2(MAX_STEPS)
) (
    input logic clk,
    input logic rst_n,

    // Compare stage 1, with the step entry read
    input  logic                  i_c1_adv,
    input  logic [    GLBA_W-1:0] i_c1_glba,
    input  logic [UNIT_CNT_W-1:0] i_c1_nblocks,
    input  logic [      HIGH_W:0] i_c1_next,
    input  logic [   INDEX_W-1:0] i_c1_index,
    output logic                  o_c1_valid,
    output logic [    GLBA_W-1:0] o_c1_start,
    output logic [     END_W-1:0] o_c1_end,

    // Compare stage 2
    input  logic                   i_c2_adv,
    input  logic [ UNIT_CNT_W-1:0] i_c2_nblocks,
    output logic [UNIT_MASK_W-1:0] o_c2_mask,
    output logic                   o_c2_overlap,
    output logic                   o_c2_contain,

    // Entry writes of the table stage and of inserts, one source a cycle
    input logic                     i_mark,
    input logic [       GLBA_W-1:0] i_trim_end,
    input logic                     i_step,
    input logic [      INDEX_W-1:0] i_step_index,
    input logic                     i_retire,
    input logic                     i_alloc,
    input logic [       GLBA_W-1:0] i_wr_start,
    input logic [        END_W-1:0] i_wr_end,
    input logic [DEALLOC_SEQ_W-1:0] i_wr_seq,

    // Insert numbers whose deallocate the back end has not accepted
    input logic [DEALLOC_SEQS-1:0] i_seq_held,
    output logic o_t_cut_held,

    // Lowest free entry
    output logic [INDEX_W-1:0] o_free_index,

    // Largest end of the containing entries
    input  logic                   i_max_load,
    input  logic                   i_max_run,
    input  logic [MAX_COUNT_W-1:0] i_max_count,
    output logic [      END_W-1:0] o_max_end,

    // Walker scan
    input  logic [QUAD_W-1:0]             i_scan_quad,
    output logic [       3:0]             o_scan_valid,
    output logic [       3:0]             o_scan_held,
    output logic [       3:0][GLBA_W-1:0] o_scan_start,
    output logic [       3:0][ END_W-1:0] o_scan_end,

    // Entry state, and the compare state that the checks read
    output logic [SIZE-1:0]                    o_valid,
    output logic [SIZE-1:0]                    o_held,
    output logic [SIZE-1:0][DEALLOC_SEQ_W-1:0] o_seq,
    output logic [SIZE-1:0][       GLBA_W-1:0] o_start,
    output logic [SIZE-1:0][        END_W-1:0] o_end,
    output logic [SIZE-1:0]                    o_c2_valid,
    output logic [SIZE-1:0]                    o_c2_lt,
    output logic [SIZE-1:0]                    o_c2_gt,
    output logic [SIZE-1:0]                    o_c2_found,
    output logic [SIZE-1:0]                    o_t_set_end,
    output logic [SIZE-1:0]                    o_t_set_start,
    output logic [SIZE-1:0]                    o_t_kill,
    output logic [SIZE-1:0]                    o_t_contain,
    output logic [SIZE-1:0]                    o_max_cand
);

  // Entries
  logic [SIZE-1:0] valid_r;
  logic [SIZE-1:0][GLBA_W-1:0] start_r;
  logic [SIZE-1:0][END_W-1:0] end_r;
  logic [SIZE-1:0][DEALLOC_SEQ_W-1:0] seq_r;

  // Compare stage 2 registers
  logic [SIZE-1:0] c2_valid_r;
  logic [SIZE-1:0] c2_lt_r;
  logic [SIZE-1:0] c2_gt_r;
  logic [SIZE-1:0][3:0] c2_lo_r;
  logic [SIZE-1:0][3:0] c2_hi_r;

  // Table stage registers
  logic [SIZE-1:0] t_set_end_r;
  logic [SIZE-1:0] t_set_start_r;
  logic [SIZE-1:0] t_kill_r;
  logic [SIZE-1:0] t_contain_r;

  // Offsets of every entry from the unit, clipped to 0 and 8. Each edge is placed against the
  // unit's 16-block step and the next one by equality, which is far cheaper than a subtraction
  // per entry and gives the same offsets below 16.
  logic [SIZE-1:0] c1_lt;
  logic [SIZE-1:0] c1_gt;
  logic [SIZE-1:0][3:0] c1_lo;
  logic [SIZE-1:0][3:0] c1_hi;

  always_comb begin
    logic [HIGH_W:0] unit_high;
    logic [3:0] unit_low;
    unit_high = {1'b0, i_c1_glba[GLBA_W-1:4]};
    unit_low  = i_c1_glba[3:0];
    for (int k = 0; k < SIZE; k++) begin
      logic [HIGH_W:0] start_high;
      logic [HIGH_W:0] end_high;
      logic [3:0] start_offset;
      logic [3:0] end_offset;
      logic start_near;
      logic end_near;
      logic end_below;
      start_high = {1'b0, start_r[k][GLBA_W-1:4]};
      end_high = end_r[k][END_W-1:4];
      start_offset = start_r[k][3:0] - unit_low;
      end_offset = end_r[k][3:0] - unit_low;
      start_near = ((start_high == unit_high) && (start_r[k][3:0] >= unit_low)) ||
          ((start_high == i_c1_next) && (start_r[k][3:0] < unit_low));
      end_near = ((end_high == unit_high) && (end_r[k][3:0] >= unit_low)) ||
          ((end_high == i_c1_next) && (end_r[k][3:0] < unit_low));
      end_below = end_r[k] < END_W'(i_c1_glba);
      c1_lt[k] = start_r[k] < i_c1_glba;
      c1_lo[k] = c1_lt[k] ? 4'd0 :
          (start_near && !start_offset[3]) ? {1'b0, start_offset[2:0]} : 4'd8;
      c1_hi[k] = end_below ? 4'd0 : (end_near && !end_offset[3]) ? {1'b0, end_offset[2:0]} : 4'd8;
      c1_gt[k] = !end_below && (!end_near || (end_offset > i_c1_nblocks));
    end
  end

  always_ff @(posedge clk) begin
    if (i_c1_adv) begin
      c2_valid_r <= valid_r;
      c2_lt_r <= c1_lt;
      c2_gt_r <= c1_gt;
      c2_lo_r <= c1_lo;
      c2_hi_r <= c1_hi;
    end
  end

  // Read the step entry
  assign o_c1_valid = valid_r[i_c1_index];
  assign o_c1_start = start_r[i_c1_index];
  assign o_c1_end   = end_r[i_c1_index];

  // Classify entries and fold the lookup mask
  logic [SIZE-1:0] c2_overlap;
  logic [UNIT_MASK_W-1:0] c2_mask;

  always_comb begin
    c2_mask = '0;
    for (int k = 0; k < SIZE; k++) begin
      logic [3:0] lo_clip;
      logic [3:0] hi_clip;
      logic [UNIT_MASK_W-1:0] below_hi;
      logic [UNIT_MASK_W-1:0] below_lo;
      lo_clip = (c2_lo_r[k] > 4'(i_c2_nblocks)) ? 4'(i_c2_nblocks) : c2_lo_r[k];
      hi_clip = (c2_hi_r[k] > 4'(i_c2_nblocks)) ? 4'(i_c2_nblocks) : c2_hi_r[k];
      c2_overlap[k] = c2_valid_r[k] && (lo_clip < hi_clip);
      below_hi = UNIT_MASK_W'((9'd1 << hi_clip) - 9'd1);
      below_lo = UNIT_MASK_W'((9'd1 << lo_clip) - 9'd1);
      if (c2_overlap[k]) begin
        c2_mask = c2_mask | (below_hi & ~below_lo);
      end
    end
  end

  assign o_c2_mask = c2_mask;
  assign o_c2_overlap = |c2_overlap;
  assign o_c2_contain = |(c2_overlap & c2_lt_r & c2_gt_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_set_end_r <= '0;
      t_set_start_r <= '0;
      t_kill_r <= '0;
      t_contain_r <= '0;
    end else if (i_c2_adv) begin
      t_set_end_r <= c2_overlap & c2_lt_r;
      t_set_start_r <= c2_overlap & ~c2_lt_r & c2_gt_r;
      t_kill_r <= c2_overlap & ~c2_lt_r & ~c2_gt_r;
      t_contain_r <= c2_overlap & c2_lt_r & c2_gt_r;
    end
  end

  // Lowest free entry
  always_comb begin
    o_free_index = '0;
    for (int k = SIZE - 1; k >= 0; k--) begin
      if (!valid_r[k]) begin
        o_free_index = INDEX_W'(k);
      end
    end
  end

  // Largest end among the containing entries of this group, five bits a cycle from the top
  logic [ SIZE-1:0] max_cand_r;
  logic [END_W-1:0] max_end_r;
  logic [ SIZE-1:0] max_cand_nxt;
  logic [END_W-1:0] max_end_nxt;

  always_comb begin
    max_cand_nxt = max_cand_r;
    max_end_nxt  = max_end_r;
    for (int j = 0; j < MAX_BITS; j++) begin
      logic [ SIZE-1:0] column;
      logic [END_W-1:0] column_bit;
      column = '0;
      column_bit = '0;
      for (int c = 0; c < MAX_STEPS; c++) begin
        int position;
        position = int'(END_W) - 1 - c * int'(MAX_BITS) - j;
        if ((position >= 0) && (i_max_count == MAX_COUNT_W'(c))) begin
          column_bit[position] = 1'b1;
          for (int k = 0; k < SIZE; k++) begin
            column[k] = end_r[k][position];
          end
        end
      end
      if ((max_cand_nxt & column) != '0) begin
        max_cand_nxt = max_cand_nxt & column;
        max_end_nxt  = max_end_nxt | column_bit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_max_load) begin
      max_cand_r <= t_contain_r;
      max_end_r  <= '0;
    end else if (i_max_run) begin
      max_cand_r <= max_cand_nxt;
      max_end_r  <= max_end_nxt;
    end
  end

  assign o_max_end = max_end_r;

  // Entry writes. A write trims, splits or retires at the table stage, a step shrinks its entry,
  // and an allocation fills the lowest free entry. The pipe lets only one of them happen in a
  // cycle, so the start of every entry has one data source and its end two.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      for (int k = 0; k < SIZE; k++) begin
        if ((i_mark && t_kill_r[k]) || (i_step && i_retire && (i_step_index == INDEX_W'(k)))) begin
          valid_r[k] <= 1'b0;
        end
        if (i_alloc && (o_free_index == INDEX_W'(k))) begin
          valid_r[k] <= 1'b1;
        end
      end
    end
  end

  // Range fields and insert numbers are read only while their entry is valid, so need no reset
  always_ff @(posedge clk) begin
    for (int k = 0; k < SIZE; k++) begin
      logic entry_step;
      logic entry_alloc;
      entry_step  = i_step && (i_step_index == INDEX_W'(k));
      entry_alloc = i_alloc && (o_free_index == INDEX_W'(k));
      if ((i_mark && t_set_start_r[k]) || entry_step || entry_alloc) begin
        start_r[k] <= i_wr_start;
      end
      if (i_mark && t_set_end_r[k]) begin
        end_r[k] <= {1'b0, i_trim_end};
      end else if (entry_step || entry_alloc) begin
        end_r[k] <= i_wr_end;
      end
      if (entry_alloc) begin
        seq_r[k] <= i_wr_seq;
      end
    end
  end

  // Entries whose deallocate the back end has not accepted
  logic [SIZE-1:0] held;

  always_comb begin
    for (int k = 0; k < SIZE; k++) begin
      held[k] = i_seq_held[seq_r[k]];
    end
  end

  assign o_t_cut_held = |(t_contain_r & held);

  // Walker scan port
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      logic [INDEX_W-1:0] index;
      if (INDEX_W > 2) begin
        index = INDEX_W'({i_scan_quad, 2'(j)});
      end else begin
        index = INDEX_W'(j);
      end
      o_scan_valid[j] = valid_r[index];
      o_scan_held[j]  = held[index];
      o_scan_start[j] = start_r[index];
      o_scan_end[j]   = end_r[index];
    end
  end

  // State for the checks
  assign o_valid       = valid_r;
  assign o_held        = held;
  assign o_seq         = seq_r;
  assign o_start       = start_r;
  assign o_end         = end_r;
  assign o_c2_valid    = c2_valid_r;
  assign o_c2_lt       = c2_lt_r;
  assign o_c2_gt       = c2_gt_r;
  assign o_c2_found    = c2_overlap;
  assign o_t_set_end   = t_set_end_r;
  assign o_t_set_start = t_set_start_r;
  assign o_t_kill      = t_kill_r;
  assign o_t_contain   = t_contain_r;
  assign o_max_cand    = max_cand_r;

`ifndef SYNTHESIS
  // The three writers never meet, and a step never lands on the entry being allocated
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_step && (i_mark || i_alloc)));
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_alloc |-> !valid_r[o_free_index]);
  a_alloc_not_trimmed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_mark && i_alloc |->
                   !t_set_end_r[o_free_index] && !t_set_start_r[o_free_index]);

  // Offsets against a plain subtraction
  logic [SIZE-1:0] ref_lt;
  logic [SIZE-1:0] ref_gt;
  logic [SIZE-1:0][3:0] ref_lo;
  logic [SIZE-1:0][3:0] ref_hi;

  always_comb begin
    for (int k = 0; k < SIZE; k++) begin
      logic [GLBA_W:0] start_diff;
      logic [ END_W:0] end_diff;
      start_diff = {1'b0, start_r[k]} - {1'b0, i_c1_glba};
      end_diff = {1'b0, end_r[k]} - {2'b0, i_c1_glba};
      ref_lt[k] = start_diff[GLBA_W];
      ref_lo[k] = start_diff[GLBA_W] ? 4'd0 :
          (start_diff[GLBA_W-1:3] == '0) ? {1'b0, start_diff[2:0]} : 4'd8;
      ref_hi[k] = end_diff[END_W] ? 4'd0 :
          (end_diff[END_W-1:3] == '0) ? {1'b0, end_diff[2:0]} : 4'd8;
      ref_gt[k] = !end_diff[END_W] &&
          ((end_diff[END_W-1:4] != '0) || (end_diff[3:0] > 4'(i_c1_nblocks)));
    end
  end

  a_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_c1_adv |-> (c1_lt == ref_lt) && (c1_gt == ref_gt) && (c1_lo == ref_lo) &&
                   (c1_hi == ref_hi));
  a_next_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_c1_adv |-> i_c1_next == (HIGH_W + 1)'(i_c1_glba[GLBA_W-1:4]) + 1'b1);
`endif

endmodule
