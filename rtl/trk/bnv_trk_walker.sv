// Walker entry choice

module bnv_trk_walker
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned ENTRIES = PT_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned SCAN_W  = (ENTRY_W > 2) ? ENTRY_W - 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // Table scan
    output logic [SCAN_W-1:0] o_scan_group,
    input logic [3:0] i_scan_valid,
    input logic [3:0] i_scan_held,
    input logic [3:0][GLBA_W-1:0] i_scan_start,
    input logic [3:0][END_W-1:0] i_scan_end,
    output logic [ENTRY_W-1:0] o_probe_entry,
    input logic i_probe_valid,
    input logic i_probe_held,

    // Step requests
    input  logic               i_urgent,
    input  logic               i_run,
    output logic               o_step_valid,
    output logic [ENTRY_W-1:0] o_step_entry,
    input  logic               i_step_issue,
    input  logic               i_step_end
);

  localparam int unsigned GROUP_W = SCAN_W;

  // Rank of an entry: its length, below a flag that its deallocate waits, so that an entry the
  // back end has taken is always chosen first
  localparam int unsigned RANK_W = END_W + 1;

  // Scan four entries a cycle
  logic [GROUP_W-1:0] group_r;
  logic scan_a_valid_r;
  logic [GROUP_W-1:0] scan_a_group_r;
  logic [3:0] scan_a_live_r;
  logic [3:0][GLBA_W-1:0] scan_a_start_r;
  logic [3:0][END_W-1:0] scan_a_end_r;
  logic [3:0] scan_a_held_r;
  logic scan_b_valid_r;
  logic [GROUP_W-1:0] scan_b_group_r;
  logic [3:0] scan_b_live_r;
  logic [3:0][RANK_W-1:0] scan_b_rank_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_r <= '0;
      scan_a_valid_r <= 1'b0;
      scan_a_group_r <= '0;
      scan_a_live_r <= '0;
      scan_b_valid_r <= 1'b0;
      scan_b_group_r <= '0;
      scan_b_live_r <= '0;
    end else begin
      group_r <= group_r + 1'b1;
      scan_a_valid_r <= 1'b1;
      scan_a_group_r <= group_r;
      scan_a_live_r <= i_scan_valid;
      scan_b_valid_r <= scan_a_valid_r;
      scan_b_group_r <= scan_a_group_r;
      scan_b_live_r <= scan_a_live_r;
    end
  end

  always_ff @(posedge clk) begin
    scan_a_start_r <= i_scan_start;
    scan_a_end_r   <= i_scan_end;
    scan_a_held_r  <= i_scan_held;
    for (int j = 0; j < 4; j++) begin
      scan_b_rank_r[j] <= {scan_a_held_r[j], scan_a_end_r[j] - END_W'(scan_a_start_r[j])};
    end
  end

  assign o_scan_group = group_r;

  // Keep the best two entries of each sweep
  logic best_valid_r;
  logic [ENTRY_W-1:0] best_entry_r;
  logic [RANK_W-1:0] best_rank_r;
  logic second_valid_r;
  logic [ENTRY_W-1:0] second_entry_r;
  logic [RANK_W-1:0] second_rank_r;
  logic cand_valid_r;
  logic [ENTRY_W-1:0] cand_entry_r;
  logic spare_valid_r;
  logic [ENTRY_W-1:0] spare_entry_r;
  logic group_valid;
  logic [1:0] group_pick;
  logic [RANK_W-1:0] group_rank;
  logic [RANK_W-1:0] pair_rank[2];
  logic [1:0] pair_valid;
  logic [1:0] pair_pick;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic take_high;
      take_high = scan_b_live_r[2*p+1] &&
          (!scan_b_live_r[2*p] || (scan_b_rank_r[2*p+1] < scan_b_rank_r[2*p]));
      pair_valid[p] = scan_b_live_r[2*p] || scan_b_live_r[2*p+1];
      pair_pick[p] = take_high;
      pair_rank[p] = take_high ? scan_b_rank_r[2*p+1] : scan_b_rank_r[2*p];
    end
    if (pair_valid[1] && (!pair_valid[0] || (pair_rank[1] < pair_rank[0]))) begin
      group_pick = {1'b1, pair_pick[1]};
      group_rank = pair_rank[1];
    end else begin
      group_pick = {1'b0, pair_pick[0]};
      group_rank = pair_rank[0];
    end
    group_valid = |pair_valid;
  end

  // Register the group winner before it meets the running best
  logic scan_c_valid_r;
  logic scan_c_live_r;
  logic [GROUP_W-1:0] scan_c_group_r;
  logic [1:0] scan_c_pick_r;
  logic [RANK_W-1:0] scan_c_rank_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_c_valid_r <= 1'b0;
      scan_c_live_r  <= 1'b0;
      scan_c_group_r <= '0;
      scan_c_pick_r  <= '0;
    end else begin
      scan_c_valid_r <= scan_b_valid_r;
      scan_c_live_r  <= group_valid;
      scan_c_group_r <= scan_b_group_r;
      scan_c_pick_r  <= group_pick;
    end
  end

  always_ff @(posedge clk) begin
    scan_c_rank_r <= group_rank;
  end

  logic [ENTRY_W-1:0] scan_c_entry;
  logic beats_best;
  logic beats_second;
  logic drop_cand;
  logic drop_spare;

  assign scan_c_entry = ENTRY_W'({scan_c_group_r, scan_c_pick_r});
  assign beats_best   = scan_c_live_r && (!best_valid_r || (scan_c_rank_r < best_rank_r));
  assign beats_second = scan_c_live_r && (!second_valid_r || (scan_c_rank_r < second_rank_r));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid_r   <= 1'b0;
      best_entry_r   <= '0;
      best_rank_r    <= '0;
      second_valid_r <= 1'b0;
      second_entry_r <= '0;
      second_rank_r  <= '0;
      cand_valid_r   <= 1'b0;
      cand_entry_r   <= '0;
      spare_valid_r  <= 1'b0;
      spare_entry_r  <= '0;
    end else if (scan_c_valid_r) begin
      if (scan_c_group_r == '1) begin
        // Close the sweep
        if (beats_best) begin
          cand_valid_r  <= 1'b1;
          cand_entry_r  <= scan_c_entry;
          spare_valid_r <= best_valid_r;
          spare_entry_r <= best_entry_r;
        end else begin
          cand_valid_r  <= best_valid_r;
          cand_entry_r  <= best_entry_r;
          spare_valid_r <= beats_second || second_valid_r;
          spare_entry_r <= beats_second ? scan_c_entry : second_entry_r;
        end
        best_valid_r   <= 1'b0;
        second_valid_r <= 1'b0;
      end else begin
        if (beats_best) begin
          best_valid_r   <= 1'b1;
          best_entry_r   <= scan_c_entry;
          best_rank_r    <= scan_c_rank_r;
          second_valid_r <= best_valid_r;
          second_entry_r <= best_entry_r;
          second_rank_r  <= best_rank_r;
        end else if (beats_second) begin
          second_valid_r <= 1'b1;
          second_entry_r <= scan_c_entry;
          second_rank_r  <= scan_c_rank_r;
        end
        if (drop_cand) begin
          cand_valid_r <= 1'b0;
        end
        if (drop_spare) begin
          spare_valid_r <= 1'b0;
        end
      end
    end
  end

  // Follow the shortest entry of each sweep
  // A target whose deallocate waits is left like a retired one, so that the walker goes on with
  // the entries that the back end has already taken.
  logic target_valid_r;
  logic [ENTRY_W-1:0] target_r;
  logic target_ok;
  logic inflight_r;
  logic sweep_end_r;

  assign target_ok = i_probe_valid && !i_probe_held;

  // Forget a choice of the last sweep that the probe found retired, so that the walker does not
  // turn between two spent choices until the next sweep closes. A waiting choice is kept, because
  // its deallocate is taken within a few cycles.
  assign drop_cand = !inflight_r && target_valid_r && !i_probe_valid && (cand_entry_r == target_r);
  assign drop_spare = !inflight_r && target_valid_r && !i_probe_valid && (spare_entry_r == target_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_end_r <= 1'b0;
    end else begin
      sweep_end_r <= scan_c_valid_r && (scan_c_group_r == '1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_valid_r <= 1'b0;
      target_r <= '0;
      inflight_r <= 1'b0;
    end else begin
      // Move to a shorter entry found by the sweep that just closed, so that a target picked
      // while the table filled does not keep the walker off the shortest entry
      if (!inflight_r && sweep_end_r && cand_valid_r) begin
        target_valid_r <= 1'b1;
        target_r <= cand_entry_r;
      end else if (!inflight_r && (!target_valid_r || !target_ok)) begin
        // Take the last sweep's choice or its second, the best two of the running sweep, or the
        // entry that the scan passes
        if (cand_valid_r && (cand_entry_r != target_r)) begin
          target_valid_r <= 1'b1;
          target_r <= cand_entry_r;
        end else if (spare_valid_r && (spare_entry_r != target_r)) begin
          target_valid_r <= 1'b1;
          target_r <= spare_entry_r;
        end else if (best_valid_r && (best_entry_r != target_r)) begin
          target_valid_r <= 1'b1;
          target_r <= best_entry_r;
        end else if (second_valid_r && (second_entry_r != target_r)) begin
          target_valid_r <= 1'b1;
          target_r <= second_entry_r;
        end else if (scan_c_valid_r && scan_c_live_r && (scan_c_entry != target_r)) begin
          target_valid_r <= 1'b1;
          target_r <= scan_c_entry;
        end else if (!target_valid_r || !i_probe_valid) begin
          // Keep a waiting target when nothing else is left
          target_valid_r <= cand_valid_r;
          target_r <= cand_entry_r;
        end
      end
      if (i_step_issue) begin
        inflight_r <= 1'b1;
      end else if (i_step_end) begin
        inflight_r <= 1'b0;
      end
    end
  end

  assign o_probe_entry = target_r;
  assign o_step_valid  = target_valid_r && target_ok && !inflight_r && (i_urgent || i_run);
  assign o_step_entry  = target_r;

`ifndef SYNTHESIS
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_step_issue |-> !inflight_r && o_step_valid);
`endif

endmodule
