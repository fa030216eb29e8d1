// Outstanding fetch entries and per-queue order

module bnv_fetch_track
  import bnv_pkg::*;
#(
    parameter  int unsigned QUEUES  = NUM_QUEUES,
    parameter  int unsigned ENTRIES = FETCH_ENTRIES,
    localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Free entry for the next fetch
    output logic o_ready,
    output logic [FETCH_ENTRY_W-1:0] o_entry,

    // Issued fetch
    input logic i_issue,
    input logic [QID_W-1:0] i_issue_qid,
    input logic i_issue_admin,
    input logic [FETCH_CNT_W-1:0] i_issue_count,
    input logic [QPTR_W-1:0] i_issue_head,

    // Entry of the returning beat
    input logic [ENTRY_W-1:0] i_look_entry,
    output logic o_look_valid,
    output logic o_look_wait,
    output logic [QID_W-1:0] o_look_qid,
    output logic o_look_admin,
    output logic [FETCH_CNT_W-1:0] o_look_count,
    output logic [QPTR_W-1:0] o_look_head,

    // Last beat of an entry taken
    input logic i_release,
    input logic [ENTRY_W-1:0] i_release_entry,

    // Admin SQE output register full
    input logic i_admin_busy,

    // Entries behind an older fetch of their queue or waiting for the admin output
    output logic [FETCH_ENTRIES-1:0] o_hold,
    output logic o_idle
);

  localparam int unsigned Q_ADDR_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] wait_r;
  logic [ENTRIES-1:0] next_r;
  logic [ENTRY_W-1:0] pred_r[ENTRIES];
  logic [Q_ADDR_W-1:0] qid_r[ENTRIES];
  logic [ENTRIES-1:0] admin_r;
  logic [FETCH_CNT_W-1:0] count_r[ENTRIES];
  logic [QPTR_W-1:0] head_r[ENTRIES];

  logic [Q_ADDR_W-1:0] issue_qid;
  logic [ENTRIES-1:0] hold;
  logic [ENTRIES-1:0] tail_match;
  logic tail_found;
  logic [ENTRY_W-1:0] tail_entry;
  logic free_found;
  logic [ENTRY_W-1:0] free_entry;

  // Drop the queue bits above the size
  assign issue_qid = Q_ADDR_W'(i_issue_qid);

  // Take the lowest free entry
  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        free_found = 1'b1;
        free_entry = ENTRY_W'(e);
      end
    end
  end

  assign o_ready = rst_n && free_found;
  assign o_entry = FETCH_ENTRY_W'(free_entry);

  // Find the youngest fetch of the same queue, unless it leaves in this cycle
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tail_match[e] = valid_r[e] && !next_r[e] && (qid_r[e] == issue_qid) &&
                      !(i_release && (i_release_entry == ENTRY_W'(e)));
    end
    tail_found = (tail_match != '0);
    tail_entry = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (tail_match[e]) begin
        tail_entry = ENTRY_W'(e);
      end
    end
  end

  // Chain a new fetch behind the youngest one of its queue, and free its follower at release
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      valid_r <= '0;
      wait_r  <= '0;
      next_r  <= '0;
    end else begin
      if (i_release) begin
        valid_r[i_release_entry] <= 1'b0;
        next_r[i_release_entry]  <= 1'b0;
        for (int e = 0; e < ENTRIES; e++) begin
          if (wait_r[e] && (pred_r[e] == i_release_entry)) begin
            wait_r[e] <= 1'b0;
          end
        end
      end
      if (i_issue) begin
        valid_r[free_entry] <= 1'b1;
        wait_r[free_entry]  <= tail_found;
        next_r[free_entry]  <= 1'b0;
        if (tail_found) begin
          next_r[tail_entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_issue) begin
      pred_r[free_entry]  <= tail_entry;
      qid_r[free_entry]   <= issue_qid;
      admin_r[free_entry] <= i_issue_admin;
      count_r[free_entry] <= i_issue_count;
      head_r[free_entry]  <= i_issue_head;
    end
  end

  assign o_look_valid = valid_r[i_look_entry];
  assign o_look_wait = wait_r[i_look_entry];
  assign o_look_qid = QID_W'(qid_r[i_look_entry]);
  assign o_look_admin = admin_r[i_look_entry];
  assign o_look_count = count_r[i_look_entry];
  assign o_look_head = head_r[i_look_entry];

  // Hold admin reads too while the admin output register is full, so that I/O reads pass them
  assign hold = wait_r | (i_admin_busy ? (valid_r & admin_r) : '0);
  assign o_hold = FETCH_ENTRIES'(hold);
  assign o_idle = (valid_r == '0);

`ifndef SYNTHESIS
  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_issue |-> free_found);
  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_release |-> valid_r[i_release_entry] && !wait_r[i_release_entry]);
  a_wait_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_r & ~valid_r) == '0);
  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tail_match));
  a_pred_same_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_issue && tail_found |-> qid_r[tail_entry] == issue_qid);
  a_issue_queue :
  assert property (@(posedge clk) disable iff (!rst_n) i_issue |-> 32'(i_issue_qid) < QUEUES);
  logic [ENTRIES-1:0] follower;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      follower[e] = wait_r[e] && (pred_r[e] == i_release_entry);
    end
  end
  a_one_follower :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) i_release |-> $onehot0(follower));
  for (genvar e = 0; e < ENTRIES; e++) begin : g_check
    a_pred_live :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wait_r[e] |-> valid_r[pred_r[e]] && (qid_r[pred_r[e]] == qid_r[e]) &&
                     next_r[pred_r[e]]);
  end
`endif

endmodule
