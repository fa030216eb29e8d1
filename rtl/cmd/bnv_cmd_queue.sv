// Dispatch queue

module bnv_cmd_queue
  import bnv_pkg::*;
#(
    parameter  int unsigned DEPTH = NUM_TAGS,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_stop,

    // Validated commands
    input  logic      i_push_valid,
    output logic      o_push_ready,
    input  disp_cmd_t i_push,

    // Namespace table
    input ns_info_t i_nsi[NUM_NS],
    input epoch_t i_epoch[NUM_NS],
    input logic [NUM_NS-1:0] i_active,

    // Dispatch to the scheduler
    output logic  o_disp_valid,
    input  logic  i_disp_ready,
    output disp_t o_disp,

    // Commands ended in the queue
    output logic  o_fail_valid,
    input  logic  i_fail_ready,
    output done_t o_fail,

    // SQ state
    input logic [NUM_QUEUES-1:0] i_sq_enabled,

    // Abort probe, answered in the same cycle
    input  logic             i_probe_valid,
    input  logic [TAG_W-1:0] i_probe_tag,
    output logic             o_probe_hit,

    // Status
    output logic o_idle
);

  // The RAM read takes a cycle, so a read is issued only while the prefetch FIFO has room
  // for it and for the read already in flight. Three entries keep one read a cycle with
  // registered counts, and a fourth takes an entry that finds the RAM empty.
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_CREDIT = 3;
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);

  // Queue RAM
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic push;
  logic direct;
  logic prefetch_push;
  logic ram_push;
  logic read_issue;
  logic read_pend_r;
  disp_cmd_t ram_rdata;

  // Prefetch FIFO and head check
  logic fifo_in_valid;
  disp_cmd_t fifo_in;
  logic fifo_in_ready;
  logic head_valid;
  disp_cmd_t head;
  logic [PREFETCH_CNT_W-1:0] fifo_count;
  logic head_pop;
  logic head_aborted;
  logic head_sq_gone;
  logic head_ns_changed;
  logic push_ns_changed;
  logic head_fail;

  // Output to the scheduler
  logic out_valid_r;
  disp_t out_r;
  logic out_free;
  logic out_load;
  disp_cmd_t out_cmd;

  // Tags in the RAM or the prefetch FIFO, and their Abort marks
  logic [DEPTH-1:0] queued_r;
  logic [DEPTH-1:0] aborted_r;
  logic probe_hit;

  assign push = i_push_valid && o_push_ready;
  assign o_push_ready = rst_n && (count_r != CNT_W'(DEPTH));

  // Pass a command straight to the output register when nothing waits ahead of it, else
  // into the prefetch FIFO while the RAM is empty, else into the RAM
  assign out_free = !out_valid_r || i_disp_ready;
  assign direct = push && (count_r == '0) && !read_pend_r && !head_valid && out_free &&
                  !i_stop && !push_ns_changed;
  assign prefetch_push = push && !direct && (count_r == '0) && !read_pend_r && fifo_in_ready;
  assign ram_push = push && !direct && !prefetch_push;

  // Read the next entry while the FIFO has room. Reads stop while the controller stops,
  // and the entries left in the RAM are discarded by the controller reset.
  assign read_issue = (count_r != '0) && !i_stop &&
                      ((PREFETCH_CNT_W + 1)'(fifo_count) + (PREFETCH_CNT_W + 1)'(read_pend_r) <
                       (PREFETCH_CNT_W + 1)'(PREFETCH_CREDIT));

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(disp_cmd_t))
  ) u_ram (
      .clk    (clk),
      .i_we   (ram_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push),
      .i_re   (read_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      read_pend_r <= 1'b0;
    end else begin
      if (ram_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r     <= count_r + CNT_W'(ram_push) - CNT_W'(read_issue);
      read_pend_r <= read_issue;
    end
  end

  // Fill the prefetch FIFO from the RAM or from an entry that found the RAM empty
  assign fifo_in_valid = read_pend_r || prefetch_push;
  assign fifo_in = read_pend_r ? ram_rdata : i_push;

  bnv_fifo #(
      .WIDTH($bits(disp_cmd_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(fifo_in_valid),
      .o_ready(fifo_in_ready),
      .i_data (fifo_in),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(fifo_count)
  );

  // Check the head for an Abort mark, a deleted SQ or a namespace entry written since the
  // command was validated. The namespace entry is read again below, so a command whose entry
  // changed would see two different formats in the walker and the scheduler.
  assign head_aborted = aborted_r[head.tag];
  assign head_sq_gone = (head.sqid < QID_W'(NUM_QUEUES)) ? !i_sq_enabled[head.sqid] : 1'b0;
  assign head_ns_changed = !head.ns_all &&
                           ((i_epoch[head.ns] != head.ns_epoch) || !i_active[head.ns]);
  assign push_ns_changed = !i_push.ns_all &&
                           ((i_epoch[i_push.ns] != i_push.ns_epoch) || !i_active[i_push.ns]);
  assign head_fail = head_aborted || head_sq_gone || head_ns_changed || i_stop;
  assign head_pop = head_valid && (head_fail ? i_fail_ready : out_free);

  assign o_fail_valid = head_valid && head_fail;
  assign o_fail.tag = head.tag;
  assign o_fail.dw0 = '0;

  // An aborted command keeps 07h even if its SQ is deleted later, because Abort has answered
  always_comb begin
    if (head_aborted) begin
      o_fail.status = ST_ABORT_REQ;
    end else if (head_sq_gone) begin
      o_fail.status = ST_ABORT_SQ_DEL;
    end else if (head_ns_changed) begin
      o_fail.status = ST_INVALID_NS;
    end else begin
      o_fail.status = ST_SUCCESS;
    end
  end

  // Present the command to the scheduler with its namespace entry
  assign out_load = direct || (head_pop && !head_fail);
  assign out_cmd  = direct ? i_push : head;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (i_disp_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_r.cmd <= out_cmd;
      out_r.nsi <= out_cmd.ns_all ? '0 : i_nsi[out_cmd.ns];
    end
  end

  assign o_disp_valid = out_valid_r;
  assign o_disp = out_r;

  // Mark an Abort of a queued command. A command leaving the head in this cycle is missed
  // here and found by the scheduler's own probe.
  assign probe_hit = i_probe_valid && queued_r[i_probe_tag] &&
                     !(head_pop && (head.tag == i_probe_tag));
  assign o_probe_hit = probe_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      queued_r  <= '0;
      aborted_r <= '0;
    end else begin
      if (push && !direct) begin
        queued_r[i_push.tag] <= 1'b1;
      end
      if (head_pop) begin
        queued_r[head.tag]  <= 1'b0;
        aborted_r[head.tag] <= 1'b0;
      end
      if (probe_hit) begin
        aborted_r[i_probe_tag] <= 1'b1;
      end
    end
  end

  assign o_idle = !read_pend_r && !head_valid && !out_valid_r && ((count_r == '0) || i_stop);

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= CNT_W'(DEPTH));
  a_ptr_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
  a_push_new_tag :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) push |-> !queued_r[i_push.tag]);
  a_read_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) read_pend_r |-> fifo_in_ready);
  a_fill_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_pend_r && prefetch_push));
  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> !head_valid);
  a_head_queued :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   head_valid |-> queued_r[head.tag]);
  a_aborted_queued :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) (aborted_r & ~queued_r) == '0);
  a_disp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_disp_valid && !i_disp_ready |=> o_disp_valid && $stable(
      o_disp
  ));
  a_fail_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear || i_stop)
                   o_fail_valid && !i_fail_ready && head_aborted |=> o_fail_valid &&
                   (o_fail.status == ST_ABORT_REQ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_push_ready);
`endif

endmodule
