// Dispatch queue

module bnv_cmd_queue
  import bnv_pkg::*;
#(
    parameter  int unsigned DEPTH = NUM_TAGS,
    parameter  int unsigned SET_W = 10,
    parameter  int unsigned WAY_W = 3,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_stop,

    // Validated commands
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  cmd_t             i_push_cmd,
    input  logic             i_push_keyed,
    input  logic [SET_W-1:0] i_push_set,
    input  logic [WAY_W-1:0] i_push_way,

    // Dispatch to the scheduler
    output logic o_disp_valid,
    input  logic i_disp_ready,
    output cmd_t o_disp,

    // Commands ended in the queue
    output logic                o_fail_valid,
    input  logic                i_fail_ready,
    output cmd_t                o_fail_cmd,
    output status_t             o_fail_status,
    output logic                o_fail_keyed,
    output logic    [SET_W-1:0] o_fail_set,
    output logic    [WAY_W-1:0] o_fail_way,

    // SQ state
    input logic [NUM_QUEUES-1:0] i_sq_enabled,

    // Abort probe, answered in the same cycle
    input  logic             i_probe_valid,
    input  logic [TAG_W-1:0] i_probe_tag,
    output logic             o_probe_hit,

    // Status
    output logic o_idle
);

  typedef struct packed {
    cmd_t             cmd;
    logic             keyed;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } entry_t;

  // Queue RAM
  logic   [PTR_W-1:0] wr_ptr_r;
  logic   [PTR_W-1:0] rd_ptr_r;
  logic   [CNT_W-1:0] count_r;
  logic               push;
  logic               bypass;
  logic               ram_push;
  logic               read_issue;
  logic               read_pend_r;
  entry_t             push_entry;
  entry_t             ram_rdata;

  // Check stage
  logic               check_valid_r;
  entry_t             check_r;
  logic               check_move;
  logic               check_aborted;
  logic               check_sq_gone;
  logic               check_fail;

  // Output to the scheduler
  logic               out_valid_r;
  cmd_t               out_cmd_r;
  logic               out_free;

  // Tags in the RAM or the check stage, and their Abort marks
  logic   [DEPTH-1:0] queued_r;
  logic   [DEPTH-1:0] aborted_r;
  logic               probe_hit;

  assign push = i_push_valid && o_push_ready;

  // Pass a command straight to the output register when nothing waits ahead of it
  assign bypass = push && (count_r == '0) && !read_pend_r && !check_valid_r && out_free && !i_stop;
  assign ram_push = push && !bypass;
  assign o_push_ready = rst_n && (count_r != CNT_W'(DEPTH));

  always_comb begin
    push_entry.cmd   = i_push_cmd;
    push_entry.keyed = i_push_keyed;
    push_entry.set   = i_push_set;
    push_entry.way   = i_push_way;
  end

  // Read the next entry once the check stage will be free. Reads stop while the controller
  // stops, and the entries left in the RAM are discarded by the controller reset.
  assign read_issue = (count_r != '0) && !i_stop && !read_pend_r && (!check_valid_r || check_move);

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .clk    (clk),
      .i_we   (ram_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(push_entry),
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

  // Check the entry for an Abort mark or a deleted SQ
  assign check_aborted = aborted_r[check_r.cmd.tag];
  assign check_sq_gone = (check_r.cmd.sqid < QID_W'(NUM_QUEUES)) ?
                         !i_sq_enabled[check_r.cmd.sqid] : 1'b0;
  assign check_fail = check_aborted || check_sq_gone || i_stop;
  assign out_free = !out_valid_r || i_disp_ready;
  assign check_move = check_valid_r && (check_fail ? i_fail_ready : out_free);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      check_valid_r <= 1'b0;
    end else if (read_pend_r) begin
      check_valid_r <= 1'b1;
    end else if (check_move) begin
      check_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pend_r) begin
      check_r <= ram_rdata;
    end
  end

  assign o_fail_valid = check_valid_r && check_fail;
  assign o_fail_cmd   = check_r.cmd;
  assign o_fail_keyed = check_r.keyed;
  assign o_fail_set   = check_r.set;
  assign o_fail_way   = check_r.way;

  // An aborted command keeps 07h even if its SQ is deleted later, because Abort has answered
  always_comb begin
    if (check_aborted) begin
      o_fail_status = ST_ABORT_REQ;
    end else if (check_sq_gone) begin
      o_fail_status = ST_ABORT_SQ_DEL;
    end else begin
      o_fail_status = ST_SUCCESS;
    end
  end

  // Present the command to the scheduler
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if ((check_move && !check_fail) || bypass) begin
      out_valid_r <= 1'b1;
    end else if (i_disp_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      out_cmd_r <= i_push_cmd;
    end else if (check_move && !check_fail) begin
      out_cmd_r <= check_r.cmd;
    end
  end

  assign o_disp_valid = out_valid_r;
  assign o_disp = out_cmd_r;

  // Mark an Abort of a queued command. A command leaving the check stage in this cycle is
  // missed here and found by the scheduler's own probe.
  assign probe_hit = i_probe_valid && queued_r[i_probe_tag] &&
                     !(check_move && (check_r.cmd.tag == i_probe_tag));
  assign o_probe_hit = probe_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      queued_r  <= '0;
      aborted_r <= '0;
    end else begin
      if (ram_push) begin
        queued_r[i_push_cmd.tag]  <= 1'b1;
        aborted_r[i_push_cmd.tag] <= 1'b0;
      end
      if (check_move) begin
        queued_r[check_r.cmd.tag]  <= 1'b0;
        aborted_r[check_r.cmd.tag] <= 1'b0;
      end
      if (probe_hit) begin
        aborted_r[i_probe_tag] <= 1'b1;
      end
    end
  end

  assign o_idle = !read_pend_r && !check_valid_r && !out_valid_r && ((count_r == '0) || i_stop);

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= CNT_W'(DEPTH));
  a_ptr_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
  a_push_new_tag :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   push |-> !queued_r[i_push_cmd.tag]);
  a_bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> !(check_move && !check_fail));
  a_check_queued :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   check_valid_r |-> queued_r[check_r.cmd.tag]);
  a_disp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_disp_valid && !i_disp_ready |=> o_disp_valid && $stable(
      o_disp
  ));
  a_fail_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear || i_stop)
                   o_fail_valid && !i_fail_ready && check_aborted |=> o_fail_valid &&
                   (o_fail_status == ST_ABORT_REQ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_push_ready);
`endif

endmodule
