// Command splitter and command contexts

module bnv_sched_ctl
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned QUEUES   = NUM_QUEUES,
    parameter int unsigned CONTEXTS = CTX_NUM
) (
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
    input  logic i_fin_slot_valid,
    output logic o_fin_slot_ready,
    input  fin_t i_fin_slot,
    input  logic i_fin_none_valid,
    output logic o_fin_none_ready,
    input  fin_t i_fin_none,

    // Cancel requests from the command table
    input  logic                         i_cancel_valid,
    input  cancel_req_t                  i_cancel,
    output logic                         o_cancel_rsp_valid,
    output cancel_rsp_e                  o_cancel_rsp,
    // Queues past QUEUES are never enabled at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [NUM_QUEUES-1:0] i_sq_enabled,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot binds from the lookahead stage
    input logic             i_bind_valid,
    input logic [CTX_W-1:0] i_bind_ctx,

    // Cancel check of the ring head unit
    input  logic [  CTX_W-1:0] i_head_ctx,
    input  logic [  QID_W-1:0] i_head_sqid,
    input  logic [EPOCH_W-1:0] i_head_epoch,
    output logic               o_head_cancel,

    // Dataset Management jobs
    input  logic                 i_dsm_req_valid,
    output logic                 o_dsm_req_ready,
    input  slot_t                i_dsm_req,
    // Context bits past CONTEXTS are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [CTX_W-1:0] i_dsm_req_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 o_dsm_valid,
    input  logic                 i_dsm_ready,
    output dsm_job_t             o_dsm,

    // Status
    output logic o_idle
);

  localparam int unsigned END_DEPTH = 2;
  localparam int unsigned CTX_IW = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned QID_IW = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  typedef logic [CONTEXTS-1:0] ctx_vec_t;

  typedef enum logic {
    SPLIT_IDLE,
    SPLIT_UNITS
  } split_state_e;

  // One-hot context select
  function automatic ctx_vec_t hit(input logic valid, input logic [CTX_W-1:0] ctx);
    ctx_vec_t vec;
    vec = '0;
    if (32'(ctx) < CONTEXTS) begin
      vec[CTX_IW'(ctx)] = valid;
    end
    return vec;
  endfunction

  // Tell whether a context taken with this epoch was cancelled by an SQ deletion since
  function automatic logic sq_moved(input logic [QID_W-1:0] sqid, input logic [EPOCH_W-1:0] epoch,
                                    input logic [QUEUES-1:0][EPOCH_W-1:0] sq_epoch);
    if (sqid >= QID_W'(QUEUES)) begin
      return 1'b0;
    end
    return epoch != sq_epoch[QID_IW'(sqid)];
  endfunction

  split_state_e state_r;

  // Context flags
  ctx_vec_t alive_r;
  ctx_vec_t started_r;
  ctx_vec_t err_r;
  ctx_vec_t cancelled_r;
  ctx_vec_t queued_r;
  ctx_vec_t alive_nxt;
  ctx_vec_t take_hit;

  // Free context
  logic free_found_r;
  logic [CTX_W-1:0] free_ctx_r;
  logic free_found_nxt;
  logic [CTX_W-1:0] free_ctx_nxt;

  // Current command
  logic [CTX_W-1:0] cur_ctx_r;
  unit_t cur_unit_r;
  logic [NLB_W:0] remaining_r;
  logic [2:0] lba_off_r;
  logic [UCNT_W-1:0] cur_count_r;
  status_t cur_status_r;
  logic [UCNT_W-1:0] cur_count_nxt;
  status_t cur_status_nxt;
  logic cur_stale;
  logic splitting;

  logic disp_take;
  cls_e disp_cls;
  logic unit_fire;
  logic unit_last;
  logic cancel;
  logic [UNIT_CNT_W-1:0] unit_blocks;
  logic [UNIT_CNT_W-1:0] first_blocks;
  logic split_end;
  logic end_ready;
  logic end_now;
  end_rec_t end_rec;
  logic [EPOCH_W-1:0] disp_epoch;

  // Finished units
  logic fin_slot_take;
  logic fin_none_take;
  logic cur_slot_valid;
  status_t cur_slot_status;
  logic cur_none_valid;
  status_t cur_none_status;
  logic [QID_W-1:0] lookup_sqid;
  logic [EPOCH_W-1:0] lookup_epoch;
  logic ended_valid;
  logic [CTX_W-1:0] ended_ctx;

  // Command ends
  logic end_a_valid;
  end_rec_t end_a;
  logic end_a_pop;
  logic end_b_valid;
  end_rec_t end_b;
  logic end_b_pop;
  logic done_valid_r;
  logic [CTX_W-1:0] done_ctx_r;
  done_t done_r;
  logic done_load;
  logic done_pop;

  logic dsm_valid_r;
  slot_t dsm_slot_r;
  dsm_info_t dsm_rdata;
  dsm_info_t dsm_wdata;

  // SQ deletion epochs
  logic [QUEUES-1:0][EPOCH_W-1:0] sq_epoch_r;
  status_t [QUEUES-1:0] sq_status_r;
  logic [QUEUES-1:0] sq_armed_r;
  logic sq_bump;
  logic [QUEUES-1:0] sq_enabled;

  // Cancel state
  logic cancel_a_valid_r;
  cancel_req_t cancel_a_r;
  logic tag_read;
  logic cam_hit;
  logic [CTX_W-1:0] cam_ctx;
  logic cancel_b_valid_r;
  logic cancel_b_by_sq_r;
  logic cancel_b_disp_r;
  logic cancel_b_again_r;
  logic cancel_b_hit_r;
  logic [CTX_W-1:0] cancel_b_ctx_r;
  status_t cancel_b_status_r;
  logic tc_base;
  logic tc_open;
  logic tc_open_cur;
  logic tc_stale;
  logic tc_apply;
  logic tc_started;
  logic tc_cur;
  logic tc_event;
  logic armed_r;
  logic [TAG_W-1:0] armed_tag_r;
  status_t armed_status_r;
  logic disp_hit_armed;
  logic disp_hit_request;
  logic disp_hit_again;
  logic disp_sq_gone;
  logic disp_cancel;
  status_t disp_cancel_status;

  // Pick the lowest free context for the next take
  always_comb begin
    free_found_nxt = 1'b0;
    free_ctx_nxt   = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      if (!alive_nxt[i]) begin
        free_found_nxt = 1'b1;
        free_ctx_nxt   = CTX_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      free_found_r <= 1'b1;
      free_ctx_r   <= '0;
    end else begin
      free_found_r <= free_found_nxt;
      free_ctx_r   <= free_ctx_nxt;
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
                     free_found_r;
  assign o_disp_ready = i_ctrl.stop || (((state_r == SPLIT_IDLE) || split_end) && free_found_r);

  // Snapshot the SQ epoch, counting a deletion registered in this cycle
  always_comb begin
    disp_epoch = '0;
    if (i_disp.cmd.sqid < QID_W'(QUEUES)) begin
      disp_epoch = sq_epoch_r[QID_IW'(i_disp.cmd.sqid)] +
                   EPOCH_W'(sq_bump && (cancel_a_r.sqid == i_disp.cmd.sqid));
    end
  end

  // Size the next unit
  assign first_blocks = cur_unit_r.dp.lbads4k ? UNIT_CNT_W'(1) :
                        UNIT_CNT_W'(UNIT_BLOCKS) - UNIT_CNT_W'(lba_off_r);
  assign unit_last = (cur_unit_r.dp.cls == CLS_FLUSH) || (cur_unit_r.dp.cls == CLS_DSM) ||
                     (remaining_r <= (NLB_W + 1)'(first_blocks));
  assign unit_blocks = (cur_unit_r.dp.cls == CLS_FLUSH) || (cur_unit_r.dp.cls == CLS_DSM) ? '0 :
                       unit_last ? UNIT_CNT_W'(remaining_r) : first_blocks;

  // Stop splitting after an error, an SQ deletion or when the controller stops
  // A split ends only with room for its end record, because the end may be due now.
  assign splitting = (state_r == SPLIT_UNITS);
  assign cur_stale = sq_moved(
      cur_unit_r.sqid, cur_unit_r.epoch, sq_epoch_r
  ) && !started_r[CTX_IW'(cur_ctx_r)] && !cancelled_r[CTX_IW'(cur_ctx_r)];
  assign cancel = err_r[CTX_IW'(cur_ctx_r)] || cur_stale || i_ctrl.stop;
  assign unit_fire = splitting && !cancel && i_unit_ready && (end_ready || !unit_last);
  assign split_end = splitting && end_ready && (cancel || (unit_fire && unit_last));

  always_comb begin
    o_unit = cur_unit_r;
    o_unit.dp.nblocks = unit_blocks;
  end
  // Offer a last unit only with room for its end record
  assign o_unit_valid = splitting && !cancel && (end_ready || !unit_last);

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
      cur_ctx_r <= free_ctx_r;
      cur_unit_r.ctx <= free_ctx_r;
      cur_unit_r.tag <= i_disp.cmd.tag;
      cur_unit_r.sqid <= i_disp.cmd.sqid;
      cur_unit_r.epoch <= disp_epoch;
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

  // Count finished units, those of the current context here and the others in RAM
  assign fin_slot_take = i_fin_slot_valid && o_fin_slot_ready;
  assign fin_none_take = i_fin_none_valid && o_fin_none_ready;

  bnv_sched_count #(
      .QUEUES  (QUEUES),
      .CONTEXTS(CONTEXTS)
  ) u_count (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_clear          (i_ctrl.clear),
      .i_fin_slot_valid (i_fin_slot_valid),
      .o_fin_slot_ready (o_fin_slot_ready),
      .i_fin_slot       (i_fin_slot),
      .i_fin_none_valid (i_fin_none_valid),
      .o_fin_none_ready (o_fin_none_ready),
      .i_fin_none       (i_fin_none),
      .i_splitting      (splitting),
      .i_cur_ctx        (cur_ctx_r),
      .o_cur_slot_valid (cur_slot_valid),
      .o_cur_slot_status(cur_slot_status),
      .o_cur_none_valid (cur_none_valid),
      .o_cur_none_status(cur_none_status),
      .i_take_valid     (disp_take),
      .i_take_ctx       (free_ctx_r),
      .i_take_info      ({i_disp.cmd.tag, i_disp.cmd.sqid, disp_epoch}),
      .i_end_valid      (split_end && !end_now),
      .i_end_ctx        (cur_ctx_r),
      .i_end_word       ({cur_count_nxt, cur_status_nxt}),
      .i_lookup_valid   (tag_read),
      .i_lookup_ctx     (cam_ctx),
      .o_lookup_sqid    (lookup_sqid),
      .o_lookup_epoch   (lookup_epoch),
      .i_cancel_valid   (tc_event),
      .i_cancel_apply   (tc_apply),
      .i_cancel_ctx     (cancel_b_ctx_r),
      .i_cancel_status  (cancel_b_status_r),
      .i_started        (started_r),
      .i_cancelled      (cancelled_r),
      .i_sq_epoch       (sq_epoch_r),
      .i_sq_status      (sq_status_r),
      .o_ended_valid    (ended_valid),
      .o_ended_ctx      (ended_ctx),
      .o_end_valid      (end_b_valid),
      .i_end_ready      (end_b_pop),
      .o_end            (end_b)
  );

  // Count the current context
  always_comb begin
    cur_count_nxt = cur_count_r + UCNT_W'(unit_fire) - UCNT_W'(cur_slot_valid) -
                    UCNT_W'(cur_none_valid);
    cur_status_nxt = cur_status_r;
    if (tc_cur) begin
      cur_status_nxt = cancel_b_status_r;
    end else if (cur_status_r == ST_SUCCESS) begin
      if (cur_slot_valid && (cur_slot_status != ST_SUCCESS)) begin
        cur_status_nxt = cur_slot_status;
      end else if (cur_none_valid) begin
        cur_status_nxt = cur_none_status;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (disp_take) begin
      cur_count_r  <= '0;
      cur_status_r <= disp_cancel ? disp_cancel_status : ST_SUCCESS;
    end else begin
      cur_count_r  <= cur_count_nxt;
      cur_status_r <= cur_status_nxt;
    end
  end

  // End the split, at once when no unit is left, or else park the count
  assign end_now = split_end && (cur_count_nxt == '0);

  always_comb begin
    end_rec.ctx = cur_ctx_r;
    end_rec.tag = cur_unit_r.tag;
    end_rec.status = cur_status_nxt;
    if (tc_cur) begin
      end_rec.status = cancel_b_status_r;
    end else if (cur_stale) begin
      end_rec.status = sq_status_r[QID_IW'(cur_unit_r.sqid)];
    end
  end

  bnv_fifo #(
      .WIDTH($bits(end_rec_t)),
      .DEPTH(END_DEPTH)
  ) u_end_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_ctrl.clear),
      .i_valid(end_now),
      .o_ready(end_ready),
      .i_data (end_rec),
      .o_valid(end_a_valid),
      .i_ready(end_a_pop),
      .o_data (end_a),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Take a cancel of a parked context to the RAM port
  // The event takes the port before its SQ check is known, to keep the check off
  // the RAM address. If the check then fails, the event is dropped after the read.
  assign tc_event  = tc_open && !tc_open_cur;

  // Present the next command end
  assign done_load = !done_valid_r && (end_a_valid || end_b_valid);
  assign end_a_pop = done_load && end_a_valid;
  assign end_b_pop = done_load && !end_a_valid;
  assign done_pop  = done_valid_r && (i_done_ready || i_ctrl.stop);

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
      done_ctx_r    <= end_a_valid ? end_a.ctx : end_b.ctx;
      done_r.tag    <= end_a_valid ? end_a.tag : end_b.tag;
      done_r.status <= end_a_valid ? end_a.status : end_b.status;
      done_r.dw0    <= '0;
    end
  end

  assign o_done_valid = done_valid_r && !i_ctrl.stop;
  assign o_done = done_r;

  // Context flags
  assign take_hit = hit(disp_take, free_ctx_r);
  assign alive_nxt = (alive_r & ~hit(done_pop, done_ctx_r)) | take_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      alive_r     <= '0;
      started_r   <= '0;
      err_r       <= '0;
      cancelled_r <= '0;
      queued_r    <= '0;
    end else begin
      alive_r <= alive_nxt;
      started_r <= (started_r | hit(i_bind_valid, i_bind_ctx)) & ~take_hit;
      err_r <= ((err_r | hit(
          fin_slot_take && (i_fin_slot.status != ST_SUCCESS), i_fin_slot.ctx
      ) | hit(
          fin_none_take && (i_fin_none.status != ST_SUCCESS), i_fin_none.ctx
      ) | hit(
          tc_apply, cancel_b_ctx_r
      )) & ~take_hit) | hit(
          disp_take && disp_cancel, free_ctx_r
      );
      cancelled_r <= ((cancelled_r | hit(
          tc_apply, cancel_b_ctx_r
      )) & ~take_hit) | hit(
          disp_take && disp_cancel, free_ctx_r
      );
      queued_r <= (queued_r | hit(end_now, cur_ctx_r) | hit(ended_valid, ended_ctx)) & ~take_hit;
    end
  end

  // Check the ring head, with a cancel applied now counted at once
  // The cancel's own SQ check is left out because a context that fails it is
  // cancelled by its SQ deletion, which the last term covers.
  assign o_head_cancel = err_r[CTX_IW'(i_head_ctx)] || (tc_open && (cancel_b_ctx_r == i_head_ctx)) ||
                         (sq_moved(
      i_head_sqid, i_head_epoch, sq_epoch_r
  ) && !started_r[CTX_IW'(i_head_ctx)] && !cancelled_r[CTX_IW'(i_head_ctx)]);

  // Register a cancel request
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

  assign sq_enabled = i_sq_enabled[QUEUES-1:0];

  // Advance the SQ's epoch, unless no command of it was taken since the last deletion
  // A deletion of an SQ that has not been enabled since its last one finds every
  // context of it taken since then already cancelled at take, so it changes nothing.
  assign sq_bump = cancel_a_valid_r && cancel_a_r.by_sq &&
                   (cancel_a_r.sqid < QID_W'(QUEUES)) && sq_armed_r[QID_IW'(cancel_a_r.sqid)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_epoch_r <= '0;
      sq_armed_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (sq_bump && (cancel_a_r.sqid == QID_W'(q))) begin
          sq_epoch_r[q] <= sq_epoch_r[q] + 1'b1;
        end
      end
      sq_armed_r <= (sq_armed_r & ~(QUEUES'(sq_bump) << QID_IW'(cancel_a_r.sqid))) | sq_enabled;
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (sq_bump && (cancel_a_r.sqid == QID_W'(q))) begin
        sq_status_r[q] <= cancel_a_r.status;
      end
    end
  end

  // Look the tag up among the live contexts
  assign tag_read = cancel_a_valid_r && !cancel_a_r.by_sq;

  bnv_sched_cam #(
      .CONTEXTS(CONTEXTS)
  ) u_cam (
      .clk    (clk),
      .i_we   (disp_take),
      .i_waddr(free_ctx_r),
      .i_wtag (i_disp.cmd.tag),
      .i_live (alive_r),
      .i_tag  (cancel_a_r.tag),
      .o_hit  (cam_hit),
      .o_ctx  (cam_ctx)
  );

  // Catch the command waiting on dispatch, either now or once it is taken
  assign disp_hit_request = cancel_a_valid_r && !cancel_a_r.by_sq && i_disp_valid &&
                            (i_disp.cmd.tag == cancel_a_r.tag);
  assign disp_hit_armed = armed_r && (i_disp.cmd.tag == armed_tag_r);

  // A second request for the command already armed finds it cancelled
  assign disp_hit_again = disp_hit_request && armed_r && (armed_tag_r == cancel_a_r.tag);
  assign disp_sq_gone = (i_disp.cmd.sqid < QID_W'(QUEUES)) ?
                        !sq_enabled[QID_IW'(i_disp.cmd.sqid)] : 1'b0;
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
      cancel_b_hit_r    <= cam_hit;
      cancel_b_ctx_r    <= cam_ctx;
    end
  end

  // Apply the cancel to the matching context if it has not started. A context whose
  // end is already queued for o_done is left alone, and so is one that an SQ deletion
  // has cancelled. The context word read in the lookup cycle gives its SQ and epoch.
  assign tc_base = cancel_b_valid_r && !cancel_b_by_sq_r && cancel_b_hit_r &&
                   alive_r[CTX_IW'(cancel_b_ctx_r)] && !queued_r[CTX_IW'(cancel_b_ctx_r)];
  assign tc_stale = sq_moved(lookup_sqid, lookup_epoch, sq_epoch_r);
  assign tc_open = tc_base && !started_r[CTX_IW'(cancel_b_ctx_r)] && !cancelled_r[CTX_IW'(cancel_b_ctx_r)];
  assign tc_open_cur = splitting && (cancel_b_ctx_r == cur_ctx_r);
  assign tc_apply = tc_open && !tc_stale;
  assign tc_started = tc_base && (started_r[CTX_IW'(cancel_b_ctx_r)] || cancelled_r[CTX_IW'(cancel_b_ctx_r)] ||
                                  tc_stale);
  assign tc_cur = tc_apply && tc_open_cur;

  // Answer a request by tag
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      o_cancel_rsp_valid <= 1'b0;
      o_cancel_rsp <= CANCEL_ABSENT;
    end else begin
      o_cancel_rsp_valid <= cancel_b_valid_r && !cancel_b_by_sq_r;
      if (cancel_b_disp_r || tc_apply) begin
        o_cancel_rsp <= CANCEL_DONE;
      end else if (tc_started || cancel_b_again_r) begin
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
      .DEPTH(CONTEXTS),
      .WIDTH($bits(dsm_info_t)),
      .MACRO(1'b1)
  ) u_dsm_ram (
      .clk    (clk),
      .i_we   (disp_take && (disp_cls == CLS_DSM)),
      .i_waddr(CTX_IW'(free_ctx_r)),
      .i_wdata(dsm_wdata),
      .i_re   (i_dsm_req_valid && o_dsm_req_ready),
      .i_raddr(CTX_IW'(i_dsm_req_ctx)),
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
  // Mirror of the flop-per-context model, updated from the port events in their
  // arrival order. Counts and cancel results must match exactly. Of several
  // different errors of one command any may be reported.
  logic [UCNT_W-1:0] m_count[CONTEXTS];
  status_t m_err[CONTEXTS];
  status_t m_cstatus[CONTEXTS];
  logic [QID_W-1:0] m_sqid[CONTEXTS];
  ctx_vec_t m_multi;
  ctx_vec_t m_cancelled;
  ctx_vec_t m_split_done;
  ctx_vec_t m_sq_match_r;
  ctx_vec_t m_sq_apply;
  status_t m_expect;

  always_comb begin
    m_sq_apply = '0;
    if (cancel_b_valid_r && cancel_b_by_sq_r) begin
      m_sq_apply = m_sq_match_r & alive_r & ~started_r & ~m_cancelled & ~queued_r;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      m_cancelled  <= '0;
      m_split_done <= '0;
      m_multi      <= '0;
      m_sq_match_r <= '0;
      for (int i = 0; i < CONTEXTS; i++) begin
        m_count[i] <= '0;
      end
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        m_sq_match_r[i] <= cancel_a_valid_r && cancel_a_r.by_sq && alive_r[i] &&
                           (m_sqid[i] == cancel_a_r.sqid);
        if (m_sq_apply[i]) begin
          m_cancelled[i] <= 1'b1;
          m_cstatus[i]   <= cancel_b_status_r;
        end
      end
      if (tc_apply) begin
        m_cancelled[CTX_IW'(cancel_b_ctx_r)] <= 1'b1;
        m_cstatus[CTX_IW'(cancel_b_ctx_r)]   <= cancel_b_status_r;
      end
      if (fin_slot_take && (i_fin_slot.status != ST_SUCCESS)) begin
        if (m_err[CTX_IW'(i_fin_slot.ctx)] == ST_SUCCESS) begin
          m_err[CTX_IW'(i_fin_slot.ctx)] <= i_fin_slot.status;
        end else if (m_err[CTX_IW'(i_fin_slot.ctx)] != i_fin_slot.status) begin
          m_multi[CTX_IW'(i_fin_slot.ctx)] <= 1'b1;
        end
      end
      if (fin_none_take && (i_fin_none.status != ST_SUCCESS)) begin
        if ((m_err[CTX_IW'(i_fin_none.ctx)] == ST_SUCCESS) && !(fin_slot_take &&
            (i_fin_slot.ctx == i_fin_none.ctx) && (i_fin_slot.status != ST_SUCCESS))) begin
          m_err[CTX_IW'(i_fin_none.ctx)] <= i_fin_none.status;
        end else if (m_err[CTX_IW'(i_fin_none.ctx)] != i_fin_none.status) begin
          m_multi[CTX_IW'(i_fin_none.ctx)] <= 1'b1;
        end
      end
      if (split_end) begin
        m_split_done[CTX_IW'(cur_ctx_r)] <= 1'b1;
      end
      for (int i = 0; i < CONTEXTS; i++) begin
        m_count[i] <= m_count[i] + UCNT_W'(unit_fire && (cur_ctx_r == CTX_W'(i))) -
                      UCNT_W'(fin_slot_take && (i_fin_slot.ctx == CTX_W'(i))) -
                      UCNT_W'(fin_none_take && (i_fin_none.ctx == CTX_W'(i)));
      end
      if (disp_take) begin
        m_sqid[CTX_IW'(free_ctx_r)]       <= i_disp.cmd.sqid;
        m_err[CTX_IW'(free_ctx_r)]        <= ST_SUCCESS;
        m_multi[CTX_IW'(free_ctx_r)]      <= 1'b0;
        m_split_done[CTX_IW'(free_ctx_r)] <= 1'b0;
        m_cancelled[CTX_IW'(free_ctx_r)]  <= disp_cancel;
        m_cstatus[CTX_IW'(free_ctx_r)]    <= disp_cancel_status;
        m_count[CTX_IW'(free_ctx_r)]      <= '0;
      end
    end
  end

  always_comb begin
    m_expect = m_cancelled[CTX_IW'(done_ctx_r)] ? m_cstatus[CTX_IW'(done_ctx_r)] : m_err[CTX_IW'(done_ctx_r)];
  end

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.stop)
                   o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ));
  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear) $rose(
      done_valid_r
  ) |-> (m_count[CTX_IW'(done_ctx_r)] == '0) && m_split_done[CTX_IW'(done_ctx_r)]);
  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear) $rose(
      done_valid_r
  ) && !m_multi[CTX_IW'(done_ctx_r)] |-> done_r.status == m_expect);
  a_done_error :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear) $rose(
      done_valid_r
  ) && m_multi[CTX_IW'(done_ctx_r)] &&
      !m_cancelled[CTX_IW'(done_ctx_r)] |-> done_r.status != ST_SUCCESS);
  a_queued_zero :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   ended_valid |-> (m_count[CTX_IW'(ended_ctx)] == '0) && m_split_done[CTX_IW'(ended_ctx)]);
  a_end_zero :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear) end_now |=> m_count[$past(
      CTX_IW'(cur_ctx_r)
  )] == '0);
  a_tag_apply_mirror :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   tc_base |-> tc_apply == (!started_r[CTX_IW'(cancel_b_ctx_r)] &&
                                            !m_cancelled[CTX_IW'(cancel_b_ctx_r)]));
  a_stale_mirror :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   splitting |-> cur_stale == ((m_cancelled[CTX_IW'(cur_ctx_r)] || m_sq_apply[CTX_IW'(cur_ctx_r)]) &&
                                               !cancelled_r[CTX_IW'(cur_ctx_r)]));
  a_unit_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   o_unit_valid && !i_unit_ready |=> (o_unit_valid && $stable(
      o_unit
  )) || cancel);
  // Check that a unit is counted exactly in the cycles the lookahead takes one
  a_unit_take_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (o_unit_valid && i_unit_ready) == unit_fire);
  // Check the other takes against their handshakes
  a_disp_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_take == (i_disp_valid && o_disp_ready && !i_ctrl.stop));
  a_done_take :
  assert property (@(posedge clk) disable iff (!rst_n) o_done_valid && i_done_ready |-> done_pop);
  a_end_push :
  assert property (@(posedge clk) disable iff (!rst_n) end_now |-> end_ready);
  a_dsm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_dsm_valid && !i_dsm_ready |=> o_dsm_valid && $stable(
      o_dsm
  ));
  a_fin_alive :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fin_slot_take |-> alive_r[CTX_IW'(i_fin_slot.ctx)] && (m_count[CTX_IW'(i_fin_slot.ctx)] != '0));
  a_fin_none_alive :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fin_none_take |-> alive_r[CTX_IW'(i_fin_none.ctx)] && (m_count[CTX_IW'(i_fin_none.ctx)] != '0));
  a_cancel_not_started :
  assert property (@(posedge clk) disable iff (!rst_n) tc_apply |-> !started_r[CTX_IW'(cancel_b_ctx_r)]);
  a_bind_not_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_bind_valid |-> !err_r[CTX_IW'(i_bind_ctx)] && !m_cancelled[CTX_IW'(i_bind_ctx)] &&
                                    !(tc_apply && (cancel_b_ctx_r == i_bind_ctx)));
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unit_fire |-> cur_count_r != '1);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_dsm_req_ready);
`endif

endmodule
