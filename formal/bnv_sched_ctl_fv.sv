// Splitter unit port proof harness

module bnv_sched_ctl_fv
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned QUEUES   = 2,
    parameter int unsigned CONTEXTS = 4
) (
    input logic                         clk,
    input logic                         i_rst_n,
    input ctrl_t                        i_ctrl,
    input logic                         i_disp_valid,
    input disp_t                        i_disp,
    input logic                         i_done_ready,
    input logic                         i_unit_ready,
    input logic                         i_fin_slot_valid,
    input fin_t                         i_fin_slot,
    input logic                         i_fin_none_valid,
    input fin_t                         i_fin_none,
    input logic                         i_cancel_valid,
    input cancel_req_t                  i_cancel,
    input logic        [NUM_QUEUES-1:0] i_sq_enabled,
    input logic                         i_bind_valid,
    input logic        [     CTX_W-1:0] i_bind_ctx,
    input logic        [     CTX_W-1:0] i_head_ctx,
    input logic        [     QID_W-1:0] i_head_sqid,
    input logic        [   EPOCH_W-1:0] i_head_epoch,
    input logic                         i_dsm_req_valid,
    input slot_t                        i_dsm_req,
    input logic        [     CTX_W-1:0] i_dsm_req_ctx,
    input logic                         i_dsm_ready
);

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && i_rst_n;

  // Unit under proof
  logic disp_ready;
  logic done_valid;
  done_t done;
  logic unit_valid;
  unit_t unit;
  logic fin_slot_ready;
  logic fin_none_ready;
  logic cancel_rsp_valid;
  cancel_rsp_e cancel_rsp;
  logic head_cancel;
  logic dsm_req_ready;
  logic dsm_valid;
  dsm_job_t dsm;
  logic idle;

  bnv_sched_ctl #(
      .QUEUES  (QUEUES),
      .CONTEXTS(CONTEXTS)
  ) u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (i_ctrl),
      .i_disp_valid      (i_disp_valid),
      .o_disp_ready      (disp_ready),
      .i_disp            (i_disp),
      .o_done_valid      (done_valid),
      .i_done_ready      (i_done_ready),
      .o_done            (done),
      .o_unit_valid      (unit_valid),
      .i_unit_ready      (i_unit_ready),
      .o_unit            (unit),
      .i_fin_slot_valid  (i_fin_slot_valid),
      .o_fin_slot_ready  (fin_slot_ready),
      .i_fin_slot        (i_fin_slot),
      .i_fin_none_valid  (i_fin_none_valid),
      .o_fin_none_ready  (fin_none_ready),
      .i_fin_none        (i_fin_none),
      .i_cancel_valid    (i_cancel_valid),
      .i_cancel          (i_cancel),
      .o_cancel_rsp_valid(cancel_rsp_valid),
      .o_cancel_rsp      (cancel_rsp),
      .i_sq_enabled      (i_sq_enabled),
      .i_bind_valid      (i_bind_valid),
      .i_bind_ctx        (i_bind_ctx),
      .i_head_ctx        (i_head_ctx),
      .i_head_sqid       (i_head_sqid),
      .i_head_epoch      (i_head_epoch),
      .o_head_cancel     (head_cancel),
      .i_dsm_req_valid   (i_dsm_req_valid),
      .o_dsm_req_ready   (dsm_req_ready),
      .i_dsm_req         (i_dsm_req),
      .i_dsm_req_ctx     (i_dsm_req_ctx),
      .o_dsm_valid       (dsm_valid),
      .i_dsm_ready       (i_dsm_ready),
      .o_dsm             (dsm),
      .o_idle            (idle)
  );

  // Remember the streams in waiting for the hold rules
  logic disp_wait_r = 1'b0;
  disp_t disp_r;
  logic fin_slot_wait_r = 1'b0;
  fin_t fin_slot_r;
  logic fin_none_wait_r = 1'b0;
  fin_t fin_none_r;
  logic dsm_req_wait_r = 1'b0;
  slot_t dsm_req_r;
  logic [CTX_W-1:0] dsm_req_ctx_r;

  always_ff @(posedge clk) begin
    disp_wait_r     <= rst_n && i_disp_valid && !disp_ready;
    fin_slot_wait_r <= rst_n && i_fin_slot_valid && !fin_slot_ready;
    fin_none_wait_r <= rst_n && i_fin_none_valid && !fin_none_ready;
    dsm_req_wait_r  <= rst_n && i_dsm_req_valid && !dsm_req_ready;
    disp_r          <= i_disp;
    fin_slot_r      <= i_fin_slot;
    fin_none_r      <= i_fin_none;
    dsm_req_r       <= i_dsm_req;
    dsm_req_ctx_r   <= i_dsm_req_ctx;
  end

  // Keep every input stream held until taken, and its indices below the sizes
  always_comb begin
    if (rst_n) begin
      assume (!disp_wait_r || (i_disp_valid && (i_disp == disp_r)));
      assume (!fin_slot_wait_r || (i_fin_slot_valid && (i_fin_slot == fin_slot_r)));
      assume (!fin_none_wait_r || (i_fin_none_valid && (i_fin_none == fin_none_r)));
      assume (!dsm_req_wait_r ||
              (i_dsm_req_valid && (i_dsm_req == dsm_req_r) && (i_dsm_req_ctx == dsm_req_ctx_r)));
      assume (32'(i_disp.cmd.sqid) < QUEUES);
      assume (!i_cancel_valid || !i_cancel.by_sq || (32'(i_cancel.sqid) < QUEUES));
      assume (i_sq_enabled[NUM_QUEUES-1:QUEUES] == '0);
      assume (32'(i_fin_slot.ctx) < CONTEXTS);
      assume (32'(i_fin_none.ctx) < CONTEXTS);
      assume (32'(i_dsm_req_ctx) < CONTEXTS);
      assume (32'(i_bind_ctx) < CONTEXTS);
      assume (32'(i_head_ctx) < CONTEXTS);
    end
  end

  // Shadow of the command being split: its block count, the next unit's first
  // block, and whether its last unit has been taken
  logic cmd_take;
  logic unit_take;
  logic [NLB_W:0] unit_end;
  logic take_last;
  logic [NLB_W:0] total_r;
  logic [NLB_W-1:0] next_first_r;
  logic last_taken_r;

  assign cmd_take = i_disp_valid && disp_ready && !i_ctrl.stop;
  assign unit_take = unit_valid && i_unit_ready;
  assign unit_end = (NLB_W + 1)'(unit.first_block) + (NLB_W + 1)'(unit.dp.nblocks);
  assign take_last = (unit.dp.cls == CLS_FLUSH) || (unit.dp.cls == CLS_DSM) ||
                     (unit_end >= total_r);

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      last_taken_r <= 1'b0;
      next_first_r <= '0;
      total_r      <= '0;
    end else if (cmd_take) begin
      last_taken_r <= 1'b0;
      next_first_r <= '0;
      total_r      <= (NLB_W + 1)'(i_disp.cmd.nlb) + 1'b1;
    end else if (unit_take) begin
      last_taken_r <= take_last;
      next_first_r <= NLB_W'(unit_end);
    end
  end

  // Remember an offer that waits
  logic  unit_wait_r = 1'b0;
  unit_t unit_r;
  logic  last_wait_r = 1'b0;

  always_ff @(posedge clk) begin
    unit_wait_r <= rst_n && !i_ctrl.clear && unit_valid && !i_unit_ready;
    unit_r      <= unit;
  end

  // Note a last unit that waited for room for its end record
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear || cmd_take) begin
      last_wait_r <= 1'b0;
    end else if (u_ctl.splitting && !u_ctl.cancel && u_ctl.unit_last && !u_ctl.end_ready) begin
      last_wait_r <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // A unit is counted exactly when the lookahead takes it
      a_unit_take_counted : assert (unit_take == u_ctl.unit_fire);

      // An offer is held with its unit until taken, unless the command is cancelled
      a_unit_hold : assert (!unit_wait_r || (unit_valid && (unit == unit_r)) || u_ctl.cancel);

      // Each unit is taken once: it starts where the one before it ended, and
      // nothing of a command is taken after its last unit
      a_unit_in_order : assert (!unit_take || (unit.first_block == next_first_r));
      a_unit_once : assert (!unit_take || !last_taken_r);

      // The end FIFO never holds more than its two entries
      a_end_bound : assert (u_ctl.u_end_fifo.count_r <= 2'd2);

      // While a command is split, the splitter's next block and the blocks it has
      // left match the units taken, and its last unit has not been taken
      a_split_first : assert (!u_ctl.splitting || (u_ctl.cur_unit_r.first_block == next_first_r));
      a_split_left :
      assert (!u_ctl.splitting ||
              ((u_ctl.remaining_r != '0) && (u_ctl.remaining_r <= total_r) &&
               (total_r <= (NLB_W + 1)'(1 << NLB_W)) &&
               ((NLB_W + 1)'(u_ctl.cur_unit_r.first_block) + u_ctl.remaining_r == total_r)));
      a_split_open : assert (!u_ctl.splitting || !last_taken_r);
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (u_ctl.splitting && !u_ctl.cancel && u_ctl.unit_last && !u_ctl.end_ready);
      cover (unit_take && take_last && last_wait_r);
      cover (unit_take && (next_first_r != '0) && take_last);
      cover (unit_take && cmd_take);
    end
  end

endmodule
