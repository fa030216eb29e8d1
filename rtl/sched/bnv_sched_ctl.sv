// Command splitter and command contexts

module bnv_sched_ctl
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    // Only stop and clear matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commands
    input  logic  i_disp_valid,
    output logic  o_disp_ready,
    // The namespace size is checked by the validator
    /* verilator lint_off UNUSEDSIGNAL */
    input  disp_t i_disp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  o_done_valid,
    input  logic  i_done_ready,
    output done_t o_done,

    // Units to the lookahead stage
    output logic  o_unit_valid,
    input  logic  i_unit_ready,
    output unit_t o_unit,

    // Finished units
    input logic i_fin_slot_valid,
    input fin_t i_fin_slot,
    input logic i_fin_none_valid,
    input fin_t i_fin_none,

    // Cancel requests from the command table
    input  logic                         i_cancel_valid,
    input  cancel_req_t                  i_cancel,
    output logic                         o_cancel_rsp_valid,
    output cancel_rsp_e                  o_cancel_rsp,
    input  logic        [NUM_QUEUES-1:0] i_sq_enabled,

    // Slot binds from the lookahead stage
    input logic             i_bind_valid,
    input logic [CTX_W-1:0] i_bind_ctx,

    // Context error flags
    output logic [CTX_NUM-1:0] o_ctx_err,
    output logic [  TAG_W-1:0] o_ctx_tag[CTX_NUM],

    // Dataset Management jobs
    input  logic                 i_dsm_req_valid,
    output logic                 o_dsm_req_ready,
    input  slot_t                i_dsm_req,
    input  logic     [CTX_W-1:0] i_dsm_req_ctx,
    output logic                 o_dsm_valid,
    input  logic                 i_dsm_ready,
    output dsm_job_t             o_dsm,

    // Status
    output logic o_idle
);

  typedef enum logic {
    SPLIT_IDLE,
    SPLIT_UNITS
  } split_state_e;

  split_state_e state_r;

  // Context table
  logic [CTX_NUM-1:0] alive_r;
  logic [CTX_NUM-1:0] split_done_r;
  logic [CTX_NUM-1:0] err_r;
  logic [UCNT_W-1:0] count_r[CTX_NUM];
  logic [TAG_W-1:0] tag_r[CTX_NUM];
  status_t status_r[CTX_NUM];

  // Current command
  logic [CTX_W-1:0] cur_ctx_r;
  unit_t cur_unit_r;
  logic [NLB_W:0] remaining_r;
  logic [2:0] lba_off_r;

  logic free_found;
  logic [CTX_W-1:0] free_ctx;
  logic disp_take;
  cls_e disp_cls;
  logic unit_fire;
  logic unit_last;
  logic cancel;
  logic [UNIT_CNT_W-1:0] unit_blocks;
  logic [UNIT_CNT_W-1:0] first_blocks;
  logic split_end;

  logic done_found;
  logic [CTX_W-1:0] done_pick;
  logic done_valid_r;
  logic [CTX_W-1:0] done_ctx_r;
  done_t done_r;
  logic done_pop;
  logic done_fast;
  logic done_load;
  logic [CTX_W-1:0] fin_ctx;
  logic [CTX_W-1:0] done_ctx_nxt;
  done_t done_nxt;

  logic dsm_valid_r;
  slot_t dsm_slot_r;
  dsm_info_t dsm_rdata;
  dsm_info_t dsm_wdata;

  // Cancel state
  logic [QID_W-1:0] sqid_r[CTX_NUM];
  logic [CTX_NUM-1:0] started_r;
  logic [CTX_NUM-1:0] cancelled_r;
  logic cancel_a_valid_r;
  cancel_req_t cancel_a_r;
  logic [CTX_NUM-1:0] cancel_match;
  logic cancel_b_valid_r;
  logic cancel_b_by_sq_r;
  logic cancel_b_disp_r;
  status_t cancel_b_status_r;
  logic [CTX_NUM-1:0] cancel_b_match_r;
  logic [CTX_NUM-1:0] done_held;
  logic [CTX_NUM-1:0] cancel_apply;
  logic cancel_started;
  logic armed_r;
  logic [TAG_W-1:0] armed_tag_r;
  status_t armed_status_r;
  logic disp_hit_armed;
  logic disp_hit_request;
  logic disp_hit_again;
  logic cancel_b_again_r;
  logic disp_sq_gone;
  logic disp_cancel;
  status_t disp_cancel_status;

  // Pick a free context
  always_comb begin
    free_found = 1'b0;
    free_ctx   = '0;
    for (int i = CTX_NUM - 1; i >= 0; i--) begin
      if (!alive_r[i]) begin
        free_found = 1'b1;
        free_ctx   = CTX_W'(i);
      end
    end
  end

  // Classify the dispatched command
  always_comb begin
    unique case (i_disp.cmd.opcode)
      OPC_READ: disp_cls = CLS_READ;
      OPC_VERIFY: disp_cls = CLS_VERIFY;
      OPC_COMPARE: disp_cls = CLS_COMPARE;
      OPC_WRITE: disp_cls = CLS_WRITE;
      OPC_WRITE_ZEROES: disp_cls = CLS_ZEROES;
      OPC_DSM: disp_cls = CLS_DSM;
      default: disp_cls = CLS_FLUSH;
    endcase
  end

  // Accept commands, dropping them while stopped
  // The next command is taken in the cycle the current one ends
  assign disp_take = i_disp_valid && !i_ctrl.stop && ((state_r == SPLIT_IDLE) || split_end) &&
                     free_found;
  assign o_disp_ready = i_ctrl.stop || (((state_r == SPLIT_IDLE) || split_end) && free_found);

  // Size the next unit
  assign first_blocks = cur_unit_r.dp.lbads4k ? UNIT_CNT_W'(1) :
                        UNIT_CNT_W'(UNIT_BLOCKS) - UNIT_CNT_W'(lba_off_r);
  assign unit_last = (cur_unit_r.dp.cls == CLS_FLUSH) || (cur_unit_r.dp.cls == CLS_DSM) ||
                     (remaining_r <= (NLB_W + 1)'(first_blocks));
  assign unit_blocks = (cur_unit_r.dp.cls == CLS_FLUSH) || (cur_unit_r.dp.cls == CLS_DSM) ? '0 :
                       unit_last ? UNIT_CNT_W'(remaining_r) : first_blocks;

  // Stop splitting after an error or when the controller stops
  assign cancel = err_r[cur_ctx_r] || i_ctrl.stop;
  assign unit_fire = (state_r == SPLIT_UNITS) && !cancel && i_unit_ready;
  assign split_end = (state_r == SPLIT_UNITS) && (cancel || (unit_fire && unit_last));

  always_comb begin
    o_unit = cur_unit_r;
    o_unit.dp.nblocks = unit_blocks;
  end
  assign o_unit_valid = (state_r == SPLIT_UNITS) && !cancel;

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      state_r <= SPLIT_IDLE;
    end else if (disp_take) begin
      state_r <= SPLIT_UNITS;
    end else if (split_end) begin
      state_r <= SPLIT_IDLE;
    end
  end

  // Latch the command and advance per unit
  always_ff @(posedge clk) begin
    if (disp_take) begin
      cur_ctx_r <= free_ctx;
      cur_unit_r.ctx <= free_ctx;
      cur_unit_r.tag <= i_disp.cmd.tag;
      cur_unit_r.ns <= i_disp.cmd.ns;
      cur_unit_r.glba <= i_disp.nsi.base + GLBA_W'(i_disp.cmd.slba);
      cur_unit_r.first_block <= '0;
      cur_unit_r.fua <= i_disp.cmd.fua;
      cur_unit_r.deac <= i_disp.cmd.deac;
      cur_unit_r.dp.cls <= disp_cls;
      cur_unit_r.dp.nblocks <= '0;
      cur_unit_r.dp.lbads4k <= i_disp.nsi.lbads4k;
      cur_unit_r.dp.meta8 <= i_disp.nsi.meta8;
      cur_unit_r.dp.pi_type <= i_disp.nsi.pi_type;
      cur_unit_r.dp.prchk <= i_disp.cmd.prchk;
      cur_unit_r.dp.pract <= i_disp.cmd.pract;
      cur_unit_r.dp.drb <= i_disp.nsi.drb;
      cur_unit_r.dp.dulbe <= i_disp.nsi.dulbe;
      cur_unit_r.dp.dealloc <= '0;
      cur_unit_r.dp.reftag <= i_disp.cmd.eilbrt;
      cur_unit_r.dp.apptag <= i_disp.cmd.elbat;
      cur_unit_r.dp.appmask <= i_disp.cmd.elbatm;
      remaining_r <= (NLB_W + 1)'(i_disp.cmd.nlb) + 1'b1;
      lba_off_r <= i_disp.nsi.lbads4k ? 3'd0 : i_disp.cmd.slba[2:0];
    end else if (unit_fire) begin
      cur_unit_r.glba <= cur_unit_r.glba + GLBA_W'(unit_blocks);
      cur_unit_r.first_block <= cur_unit_r.first_block + NLB_W'(unit_blocks);
      cur_unit_r.dp.reftag <= cur_unit_r.dp.reftag + 32'(unit_blocks);
      remaining_r <= remaining_r - (NLB_W + 1)'(unit_blocks);
      lba_off_r <= 3'd0;
    end
  end

  // Count units per context and record the first error
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      alive_r <= '0;
      split_done_r <= '0;
      err_r <= '0;
      started_r <= '0;
      cancelled_r <= '0;
    end else begin
      err_r <= err_r | cancel_apply;
      cancelled_r <= cancelled_r | cancel_apply;
      if (i_bind_valid) begin
        started_r[i_bind_ctx] <= 1'b1;
      end
      if (disp_take) begin
        alive_r[free_ctx] <= 1'b1;
        split_done_r[free_ctx] <= 1'b0;
        err_r[free_ctx] <= disp_cancel;
        started_r[free_ctx] <= 1'b0;
        cancelled_r[free_ctx] <= disp_cancel;
      end
      if (split_end) begin
        split_done_r[cur_ctx_r] <= 1'b1;
      end
      if (i_fin_slot_valid && (i_fin_slot.status != ST_SUCCESS)) begin
        err_r[i_fin_slot.ctx] <= 1'b1;
      end
      if (i_fin_none_valid && (i_fin_none.status != ST_SUCCESS)) begin
        err_r[i_fin_none.ctx] <= 1'b1;
      end
      if (done_load) begin
        split_done_r[done_ctx_nxt] <= 1'b0;
      end
      if (done_pop) begin
        alive_r[done_ctx_r] <= 1'b0;
      end
    end
  end

  // Unit counters take one increment and two decrements a cycle
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      for (int i = 0; i < CTX_NUM; i++) begin
        count_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < CTX_NUM; i++) begin
        count_r[i] <= count_r[i] + UCNT_W'(unit_fire && (cur_ctx_r == CTX_W'(i)))
                      - UCNT_W'(i_fin_slot_valid && (i_fin_slot.ctx == CTX_W'(i)))
                      - UCNT_W'(i_fin_none_valid && (i_fin_none.ctx == CTX_W'(i)));
      end
    end
  end

  // First error wins, with the slot side ahead in the same cycle
  always_ff @(posedge clk) begin
    if (disp_take) begin
      tag_r[free_ctx]  <= i_disp.cmd.tag;
      sqid_r[free_ctx] <= i_disp.cmd.sqid;
    end
    for (int i = 0; i < CTX_NUM; i++) begin
      if (disp_take && (free_ctx == CTX_W'(i))) begin
        status_r[i] <= disp_cancel ? disp_cancel_status : ST_SUCCESS;
      end else if (cancel_apply[i]) begin
        status_r[i] <= cancel_b_status_r;
      end else if (status_r[i] == ST_SUCCESS) begin
        if (i_fin_slot_valid && (i_fin_slot.ctx == CTX_W'(i))) begin
          status_r[i] <= i_fin_slot.status;
        end else if (i_fin_none_valid && (i_fin_none.ctx == CTX_W'(i))) begin
          status_r[i] <= i_fin_none.status;
        end
      end
    end
  end

  // Show a cancel to the lookahead in the cycle it is applied, so no unit of it binds then
  assign o_ctx_err = err_r | cancel_apply;
  assign o_ctx_tag = tag_r;

  // Pick a finished command
  always_comb begin
    done_found = 1'b0;
    done_pick  = '0;
    for (int i = CTX_NUM - 1; i >= 0; i--) begin
      if (alive_r[i] && split_done_r[i] && (count_r[i] == '0) && !cancel_apply[i]) begin
        done_found = 1'b1;
        done_pick  = CTX_W'(i);
      end
    end
  end

  // A command whose last unit finishes now skips the pick
  assign fin_ctx = i_fin_slot.ctx;
  assign done_fast = i_fin_slot_valid && alive_r[fin_ctx] && split_done_r[fin_ctx] &&
                     (count_r[fin_ctx] == UCNT_W'(1)) &&
                     !(i_fin_none_valid && (i_fin_none.ctx == fin_ctx));
  assign done_load = !done_valid_r && (done_fast || done_found);
  assign done_ctx_nxt = done_fast ? fin_ctx : done_pick;

  always_comb begin
    done_nxt.tag = tag_r[done_ctx_nxt];
    done_nxt.status = status_r[done_ctx_nxt];
    done_nxt.dw0 = '0;
    if (done_fast && (status_r[fin_ctx] == ST_SUCCESS)) begin
      done_nxt.status = i_fin_slot.status;
    end
  end

  // Report the command end, or drop it while stopped
  assign done_pop = done_valid_r && (i_done_ready || i_ctrl.stop);

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      done_valid_r <= 1'b0;
    end else if (done_load) begin
      done_valid_r <= 1'b1;
    end else if (done_pop) begin
      done_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_load) begin
      done_ctx_r <= done_ctx_nxt;
      done_r <= done_nxt;
    end
  end

  assign o_done_valid = done_valid_r && !i_ctrl.stop;
  assign o_done = done_r;

  // Register a cancel request and compare it with every live context
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      cancel_a_valid_r <= 1'b0;
    end else begin
      cancel_a_valid_r <= i_cancel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (i_cancel_valid) begin
      cancel_a_r <= i_cancel;
    end
  end

  always_comb begin
    for (int i = 0; i < CTX_NUM; i++) begin
      cancel_match[i] = alive_r[i] && (cancel_a_r.by_sq ? (sqid_r[i] == cancel_a_r.sqid) :
                                                          (tag_r[i] == cancel_a_r.tag));
    end
  end

  // Catch the command waiting on dispatch, either now or once it is taken
  assign disp_hit_request = cancel_a_valid_r && !cancel_a_r.by_sq && i_disp_valid &&
                            (i_disp.cmd.tag == cancel_a_r.tag);
  assign disp_hit_armed = armed_r && (i_disp.cmd.tag == armed_tag_r);

  // A second request for the command already armed finds it cancelled
  assign disp_hit_again = disp_hit_request && armed_r && (armed_tag_r == cancel_a_r.tag);
  assign disp_sq_gone = (i_disp.cmd.sqid < QID_W'(NUM_QUEUES)) ? !i_sq_enabled[i_disp.cmd.sqid] : 1'b0;
  assign disp_cancel = disp_hit_armed || disp_hit_request || disp_sq_gone;

  always_comb begin
    if (disp_hit_armed) begin
      disp_cancel_status = armed_status_r;
    end else if (disp_hit_request) begin
      disp_cancel_status = cancel_a_r.status;
    end else begin
      disp_cancel_status = ST_ABORT_SQ_DEL;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      armed_r <= 1'b0;
    end else if (disp_take && disp_hit_armed) begin
      armed_r <= 1'b0;
    end else if (disp_hit_request && !disp_take) begin
      armed_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_hit_request && !disp_take) begin
      armed_tag_r    <= cancel_a_r.tag;
      armed_status_r <= cancel_a_r.status;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      cancel_b_valid_r <= 1'b0;
    end else begin
      cancel_b_valid_r <= cancel_a_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_a_valid_r) begin
      cancel_b_by_sq_r  <= cancel_a_r.by_sq;
      cancel_b_disp_r   <= disp_hit_request && !disp_hit_again;
      cancel_b_again_r  <= disp_hit_again;
      cancel_b_status_r <= cancel_a_r.status;
      cancel_b_match_r  <= cancel_match;
    end
  end

  // Apply the cancel to matching contexts that have not started. A context whose end is
  // already presented is left alone, because the command table may take that end now.
  always_comb begin
    done_held = '0;
    if (done_valid_r) begin
      done_held[done_ctx_r] = 1'b1;
    end
  end

  assign cancel_apply = cancel_b_valid_r ?
                        (cancel_b_match_r & alive_r & ~started_r & ~cancelled_r & ~done_held) :
                        '0;
  assign cancel_started = |(cancel_b_match_r & alive_r & (started_r | cancelled_r) & ~done_held);

  // Answer a request by tag
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      o_cancel_rsp_valid <= 1'b0;
      o_cancel_rsp <= CANCEL_ABSENT;
    end else begin
      o_cancel_rsp_valid <= cancel_b_valid_r && !cancel_b_by_sq_r;
      if (cancel_b_disp_r || (cancel_apply != '0)) begin
        o_cancel_rsp <= CANCEL_DONE;
      end else if (cancel_started || cancel_b_again_r) begin
        o_cancel_rsp <= CANCEL_STARTED;
      end else begin
        o_cancel_rsp <= CANCEL_ABSENT;
      end
    end
  end

  // Keep Dataset Management fields per context
  always_comb begin
    dsm_wdata.tag = i_disp.cmd.tag;
    dsm_wdata.nr  = i_disp.cmd.dsm_nr;
    dsm_wdata.ad  = i_disp.cmd.dsm_ad;
    dsm_wdata.idr = i_disp.cmd.dsm_idr;
    dsm_wdata.idw = i_disp.cmd.dsm_idw;
    dsm_wdata.ns  = i_disp.cmd.ns;
    dsm_wdata.nsi = i_disp.nsi;
  end

  bnv_ram_1r1w #(
      .DEPTH(CTX_NUM),
      .WIDTH($bits(dsm_info_t))
  ) u_dsm_ram (
      .clk    (clk),
      .i_we   (disp_take && (disp_cls == CLS_DSM)),
      .i_waddr(free_ctx),
      .i_wdata(dsm_wdata),
      .i_re   (i_dsm_req_valid && o_dsm_req_ready),
      .i_raddr(i_dsm_req_ctx),
      .o_rdata(dsm_rdata)
  );

  // Send the job once the context word is read
  assign o_dsm_req_ready = rst_n && (!dsm_valid_r || i_dsm_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dsm_valid_r <= 1'b0;
    end else if (o_dsm_req_ready) begin
      dsm_valid_r <= i_dsm_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (i_dsm_req_valid && o_dsm_req_ready) begin
      dsm_slot_r <= i_dsm_req;
    end
  end

  always_comb begin
    o_dsm.tag  = dsm_rdata.tag;
    o_dsm.slot = dsm_slot_r.slot;
    o_dsm.gen  = dsm_slot_r.gen;
    o_dsm.nr   = dsm_rdata.nr;
    o_dsm.ad   = dsm_rdata.ad;
    o_dsm.idr  = dsm_rdata.idr;
    o_dsm.idw  = dsm_rdata.idw;
    o_dsm.ns   = dsm_rdata.ns;
    o_dsm.nsi  = dsm_rdata.nsi;
  end
  assign o_dsm_valid = dsm_valid_r;

  assign o_idle = (state_r == SPLIT_IDLE) && (alive_r == '0) && !dsm_valid_r;

`ifndef SYNTHESIS
  a_unit_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   o_unit_valid && !i_unit_ready |=> (o_unit_valid && $stable(
      o_unit
  )) || cancel);
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.stop)
                   o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ));
  a_dsm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_dsm_valid && !i_dsm_ready |=> o_dsm_valid && $stable(
      o_dsm
  ));
  a_fin_alive :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_fin_slot_valid |-> alive_r[i_fin_slot.ctx] && (count_r[i_fin_slot.ctx] != '0));
  a_fin_none_alive :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_fin_none_valid |-> alive_r[i_fin_none.ctx] && (count_r[i_fin_none.ctx] != '0));
  a_cancel_not_started :
  assert property (@(posedge clk) disable iff (!rst_n) (cancel_apply & started_r) == '0);
  a_bind_not_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_bind_valid |-> !err_r[i_bind_ctx] && !cancel_apply[i_bind_ctx]);
  a_tag_cancel_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cancel_b_valid_r && !cancel_b_by_sq_r |-> $onehot0(
      cancel_apply
  ));
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unit_fire |-> count_r[cur_ctx_r] != '1);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_dsm_req_ready);
`endif

endmodule
