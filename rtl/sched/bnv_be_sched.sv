// Back-end scheduler

module bnv_be_sched
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter bit PI_EN = 1'b1,
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned CONTEXTS = CTX_NUM
) (
    input logic clk,
    input logic rst_n,

    // Control
    input ctrl_t i_ctrl,
    input logic  i_dma_idle,

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Commands
    input  logic  i_disp_valid,
    output logic  o_disp_ready,
    input  disp_t i_disp,
    output logic  o_done_valid,
    input  logic  i_done_ready,
    output done_t o_done,

    // Cancel requests
    input  logic                         i_cancel_valid,
    input  cancel_req_t                  i_cancel,
    output logic                         o_cancel_rsp_valid,
    output cancel_rsp_e                  o_cancel_rsp,
    input  logic        [NUM_QUEUES-1:0] i_sq_enabled,

    // Slots
    input logic i_alloc_valid,
    output logic o_alloc_ready,
    input slot_t i_alloc,
    output logic o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot,

    // Slot data available and transfer cancel, to the DMA
    output logic o_avail_valid,
    output logic [SLOT_W-1:0] o_avail_slot,
    output logic o_cancel_valid,
    output logic [SLOT_W-1:0] o_cancel_slot,

    // Walker
    output logic o_xfer_valid,
    input logic i_xfer_ready,
    output xfer_req_t o_xfer,
    input logic i_xerr_valid,
    output logic o_xerr_ready,
    input xfer_err_t i_xerr,

    // DMA unit events
    input logic i_placed_valid,
    output logic o_placed_ready,
    input xfer_evt_t i_placed,
    input logic i_sent_valid,
    output logic o_sent_ready,
    input xfer_evt_t i_sent,

    // Allocation tracker
    output logic o_trk_valid,
    input logic i_trk_ready,
    output trk_op_t o_trk,
    input logic i_trk_rsp_valid,
    output logic o_trk_rsp_ready,
    input trk_rsp_t i_trk_rsp,
    output logic o_dsm_valid,
    input logic i_dsm_ready,
    output dsm_job_t o_dsm,
    input logic i_dsm_done_valid,
    output logic o_dsm_done_ready,
    input dsm_done_t i_dsm_done,

    // Data buffer
    output logic o_bwr_valid,
    input logic i_bwr_ready,
    output buf_wr_t o_bwr,
    output logic o_brd_valid,
    input logic i_brd_ready,
    output buf_rd_t o_brd,
    input logic i_brd_rvalid,
    input logic [DATA_W-1:0] i_brd_rdata,
    output logic o_crd_valid,
    input logic i_crd_ready,
    output buf_rd_t o_crd,
    input logic i_crd_rvalid,
    input logic [DATA_W-1:0] i_crd_rdata,

    // Back-end data and responses
    output logic o_be_wdata_valid,
    input logic i_be_wdata_ready,
    output be_wbeat_t o_be_wdata,
    input logic i_be_rdata_valid,
    output logic o_be_rdata_ready,
    input be_rbeat_t i_be_rdata,
    input logic i_be_rsp_valid,
    output logic o_be_rsp_ready,
    input be_rsp_t i_be_rsp,

    // Watchdog
    output logic o_wd_arm_valid,
    output logic [SLOT_W-1:0] o_wd_arm_slot,
    output logic o_wd_disarm_valid,
    output logic [SLOT_W-1:0] o_wd_disarm_slot,
    input logic i_wd_timeout_valid,
    output logic o_wd_timeout_ready,
    input logic [SLOT_W-1:0] i_wd_timeout_slot,

    // Trace and status
    output logic o_trace_valid,
    output trace_t o_trace,
    output logic o_flush_done,
    output exc_evt_t o_evt,
    output logic [NUM_SLOTS-1:0] o_kept,
    output logic o_idle
);

  // Reject sizes that the structures cannot take
  // The lookahead ring has one entry per slot, and its pointers and the
  // end FIFO of the contexts need a power of two.
  if ((SLOTS < 2) || (SLOTS > NUM_SLOTS) || ((SLOTS & (SLOTS - 1)) != 0)) begin : g_bad_slots
    $error("SLOTS must be a power of two from 2 to NUM_SLOTS");
  end
  if ((CONTEXTS < 2) || (CONTEXTS > CTX_NUM) || ((CONTEXTS & (CONTEXTS - 1)) != 0)) begin : g_bad_contexts
    $error("CONTEXTS must be a power of two from 2 to CTX_NUM");
  end
  if ((QUEUES < 1) || (QUEUES > NUM_QUEUES)) begin : g_bad_queues
    $error("QUEUES must be from 1 to NUM_QUEUES");
  end

  // Ready outputs before the reset gate
  logic disp_ready_int;
  logic alloc_ready_int;
  logic xerr_ready_int;
  logic placed_ready_int;
  logic sent_ready_int;
  logic trk_rsp_ready_int;
  logic dsm_done_ready_int;
  logic be_rdata_ready_int;
  logic be_rsp_ready_int;
  logic wd_timeout_ready_int;

  // Splitter and command contexts
  logic unit_valid;
  logic unit_ready;
  unit_t unit;
  logic [CTX_W-1:0] head_ctx;
  logic [QID_W-1:0] head_sqid;
  logic [EPOCH_W-1:0] head_epoch;
  logic head_cancel;
  logic fin_slot_valid;
  logic fin_slot_ready;
  fin_t fin_slot;
  logic fin_none_valid;
  logic fin_none_ready;
  fin_t fin_none;
  logic dsm_req_valid;
  logic dsm_req_ready;
  slot_t dsm_req;
  logic [CTX_W-1:0] dsm_req_ctx;
  logic ctl_idle;

  // Lookahead and bind
  logic lk_valid;
  logic lk_ready;
  trk_op_t lk;
  logic lk_rsp_valid;
  trk_rsp_t lk_rsp;
  logic release_busy;
  logic bind_valid;
  bind_t bind_rec;
  unit_dp_t bind_dp;
  unit_trk_t bind_trk;
  logic op_valid;
  logic op_ready;
  trk_op_t op;
  logic grant_valid;
  trace_t grant;
  logic issued;
  logic lookahead_idle;

  // Tracker issue
  logic opb_valid;
  logic opb_ready;
  logic [SLOT_W-1:0] opb_slot;
  logic [GEN_W-1:0] opb_gen;
  logic opb_read;
  logic ack_valid;
  logic [SLOT_W-1:0] ack_slot;
  logic ack_read;
  logic ack_err;
  logic drain_ack_valid;
  logic [SLOT_W-1:0] drain_ack_slot;
  logic drain_wait_rsp;
  logic trk_idle;

  // Slot table
  logic fill_valid;
  logic fill_ready;
  work_t fill;
  logic wr_valid;
  logic wr_ready;
  work_t wr;
  logic [SLOTS-1:0] rd_out;
  logic [SLOTS-1:0] fenced;
  logic [SLOTS-1:0][GEN_W-1:0] gen;
  logic [SLOTS-1:0] kept;
  logic release_valid;
  trace_t release_trace;
  logic stale_rsp;
  logic rsp_idle;

  // Data paths
  logic avail_valid_r;
  logic [SLOT_W-1:0] avail_slot_r;
  logic rd_first_valid;
  logic [SLOT_W-1:0] rd_first_slot;
  logic rd_last_valid;
  logic [SLOT_W-1:0] rd_last_slot;
  logic rd_st_valid;
  slot_evt_t rd_st;
  logic rd_done_valid;
  logic [SLOT_W-1:0] rd_done_slot;
  logic cmp_done_valid;
  slot_evt_t cmp_done;
  logic rdpi_valid;
  slot_evt_t rdpi;
  logic wr_done_valid;
  logic [SLOT_W-1:0] wr_done_slot;
  logic wrpi_valid;
  slot_evt_t wrpi;
  logic stale_data;
  logic rd_idle;
  logic wr_idle;

  bnv_sched_ctl #(
      .QUEUES  (QUEUES),
      .CONTEXTS(CONTEXTS)
  ) u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (i_ctrl),
      .i_disp_valid      (i_disp_valid),
      .o_disp_ready      (disp_ready_int),
      .i_disp            (i_disp),
      .o_done_valid      (o_done_valid),
      .i_done_ready      (i_done_ready),
      .o_done            (o_done),
      .i_cancel_valid    (i_cancel_valid),
      .i_cancel          (i_cancel),
      .o_cancel_rsp_valid(o_cancel_rsp_valid),
      .o_cancel_rsp      (o_cancel_rsp),
      .i_sq_enabled      (i_sq_enabled),
      .i_bind_valid      (bind_valid && !bind_rec.drain),
      .i_bind_ctx        (bind_rec.ctx),
      .o_unit_valid      (unit_valid),
      .i_unit_ready      (unit_ready),
      .o_unit            (unit),
      .i_fin_slot_valid  (fin_slot_valid),
      .o_fin_slot_ready  (fin_slot_ready),
      .i_fin_slot        (fin_slot),
      .i_fin_none_valid  (fin_none_valid),
      .o_fin_none_ready  (fin_none_ready),
      .i_fin_none        (fin_none),
      .i_head_ctx        (head_ctx),
      .i_head_sqid       (head_sqid),
      .i_head_epoch      (head_epoch),
      .o_head_cancel     (head_cancel),
      .i_dsm_req_valid   (dsm_req_valid),
      .o_dsm_req_ready   (dsm_req_ready),
      .i_dsm_req         (dsm_req),
      .i_dsm_req_ctx     (dsm_req_ctx),
      .o_dsm_valid       (o_dsm_valid),
      .i_dsm_ready       (i_dsm_ready),
      .o_dsm             (o_dsm),
      .o_idle            (ctl_idle)
  );

  bnv_sched_lookahead #(
      .PI_EN(PI_EN),
      .DEPTH(SLOTS)
  ) u_lookahead (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_ctrl        (i_ctrl),
      .i_unit_valid  (unit_valid),
      .o_unit_ready  (unit_ready),
      .i_unit        (unit),
      .o_lk_valid    (lk_valid),
      .i_lk_ready    (lk_ready),
      .o_lk          (lk),
      .i_lk_rsp_valid(lk_rsp_valid),
      .i_lk_rsp      (lk_rsp),
      .o_head_ctx    (head_ctx),
      .o_head_sqid   (head_sqid),
      .o_head_epoch  (head_epoch),
      .i_head_cancel (head_cancel),
      .o_fin_valid   (fin_none_valid),
      .i_fin_ready   (fin_none_ready),
      .o_fin         (fin_none),
      .i_alloc_valid (i_alloc_valid),
      .o_alloc_ready (alloc_ready_int),
      .i_alloc       (i_alloc),
      .i_release_busy(release_busy),
      .o_bind_valid  (bind_valid),
      .o_bind        (bind_rec),
      .o_bind_dp     (bind_dp),
      .o_bind_trk    (bind_trk),
      .o_xfer_valid  (o_xfer_valid),
      .i_xfer_ready  (i_xfer_ready),
      .o_xfer        (o_xfer),
      .o_op_valid    (op_valid),
      .i_op_ready    (op_ready),
      .o_op          (op),
      .o_trace_valid (grant_valid),
      .o_trace       (grant),
      .o_issued      (issued),
      .o_idle        (lookahead_idle)
  );

  bnv_sched_trk #(
      .SLOTS(SLOTS)
  ) u_trk (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_lk_valid       (lk_valid),
      .o_lk_ready       (lk_ready),
      .i_lk             (lk),
      .i_op_valid       (op_valid),
      .o_op_ready       (op_ready),
      .i_op             (op),
      .i_opb_valid      (opb_valid),
      .o_opb_ready      (opb_ready),
      .i_opb_slot       (opb_slot),
      .i_opb_gen        (opb_gen),
      .i_opb_read       (opb_read),
      .i_bind_valid     (bind_valid),
      .i_bind_slot      (bind_rec.slot),
      .i_bind_trk       (bind_trk),
      .o_trk_valid      (o_trk_valid),
      .i_trk_ready      (i_trk_ready),
      .o_trk            (o_trk),
      .i_trk_rsp_valid  (i_trk_rsp_valid),
      .o_trk_rsp_ready  (trk_rsp_ready_int),
      .i_trk_rsp        (i_trk_rsp),
      .o_lk_rsp_valid   (lk_rsp_valid),
      .o_lk_rsp         (lk_rsp),
      .o_ack_valid      (ack_valid),
      .o_ack_slot       (ack_slot),
      .o_ack_read       (ack_read),
      .o_ack_err        (ack_err),
      .o_drain_ack_valid(drain_ack_valid),
      .o_drain_ack_slot (drain_ack_slot),
      .i_drain_wait_rsp (drain_wait_rsp),
      .o_wd_arm_valid   (o_wd_arm_valid),
      .o_wd_arm_slot    (o_wd_arm_slot),
      .o_idle           (trk_idle)
  );

  bnv_sched_rsp #(
      .SLOTS   (SLOTS),
      .CONTEXTS(CONTEXTS)
  ) u_rsp (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (i_ctrl),
      .i_dma_idle        (i_dma_idle),
      .i_cfg_wr_valid    (i_cfg_wr_valid),
      .i_cfg_wr          (i_cfg_wr),
      .i_cfg_rd_valid    (i_cfg_rd_valid),
      .i_cfg_rd_addr     (i_cfg_rd_addr),
      .o_cfg_rd_valid    (o_cfg_rd_valid),
      .o_cfg_rd_data     (o_cfg_rd_data),
      .i_issued          (issued),
      .i_bind_valid      (bind_valid),
      .i_bind            (bind_rec),
      .i_ack_valid       (ack_valid),
      .i_ack_slot        (ack_slot),
      .i_ack_read        (ack_read),
      .i_ack_err         (ack_err),
      .i_drain_ack_valid (drain_ack_valid),
      .i_drain_ack_slot  (drain_ack_slot),
      .o_drain_wait_rsp  (drain_wait_rsp),
      .o_opb_valid       (opb_valid),
      .i_opb_ready       (opb_ready),
      .o_opb_slot        (opb_slot),
      .o_opb_gen         (opb_gen),
      .o_opb_read        (opb_read),
      .o_dsm_req_valid   (dsm_req_valid),
      .i_dsm_req_ready   (dsm_req_ready),
      .o_dsm_req         (dsm_req),
      .o_dsm_req_ctx     (dsm_req_ctx),
      .i_dsm_done_valid  (i_dsm_done_valid),
      .o_dsm_done_ready  (dsm_done_ready_int),
      .i_dsm_done        (i_dsm_done),
      .i_placed_valid    (i_placed_valid),
      .o_placed_ready    (placed_ready_int),
      .i_placed          (i_placed),
      .i_sent_valid      (i_sent_valid),
      .o_sent_ready      (sent_ready_int),
      .i_sent            (i_sent),
      .i_xerr_valid      (i_xerr_valid),
      .o_xerr_ready      (xerr_ready_int),
      .i_xerr            (i_xerr),
      .o_fill_valid      (fill_valid),
      .i_fill_ready      (fill_ready),
      .o_fill            (fill),
      .o_rd_out          (rd_out),
      .o_fenced          (fenced),
      .o_gen             (gen),
      .i_rd_first_valid  (rd_first_valid),
      .i_rd_first_slot   (rd_first_slot),
      .i_rd_last_valid   (rd_last_valid),
      .i_rd_last_slot    (rd_last_slot),
      .i_rd_st_valid     (rd_st_valid),
      .i_rd_st           (rd_st),
      .i_rd_done_valid   (rd_done_valid),
      .i_rd_done_slot    (rd_done_slot),
      .i_cmp_done_valid  (cmp_done_valid),
      .i_cmp_done        (cmp_done),
      .i_rdpi_valid      (rdpi_valid),
      .i_rdpi            (rdpi),
      .o_wr_valid        (wr_valid),
      .i_wr_ready        (wr_ready),
      .o_wr              (wr),
      .i_wr_done_valid   (wr_done_valid),
      .i_wr_done_slot    (wr_done_slot),
      .i_wrpi_valid      (wrpi_valid),
      .i_wrpi            (wrpi),
      .i_be_rsp_valid    (i_be_rsp_valid),
      .o_be_rsp_ready    (be_rsp_ready_int),
      .i_be_rsp          (i_be_rsp),
      .o_wd_disarm_valid (o_wd_disarm_valid),
      .o_wd_disarm_slot  (o_wd_disarm_slot),
      .o_cancel_valid    (o_cancel_valid),
      .o_cancel_slot     (o_cancel_slot),
      .i_wd_timeout_valid(i_wd_timeout_valid),
      .o_wd_timeout_ready(wd_timeout_ready_int),
      .i_wd_timeout_slot (i_wd_timeout_slot),
      .o_fin_valid       (fin_slot_valid),
      .i_fin_ready       (fin_slot_ready),
      .o_fin             (fin_slot),
      .o_free_valid      (o_free_valid),
      .o_free_slot       (o_free_slot),
      .o_release_busy    (release_busy),
      .o_trace_valid     (release_valid),
      .o_trace           (release_trace),
      .o_flush_done      (o_flush_done),
      .o_stale_rsp       (stale_rsp),
      .o_kept            (kept),
      .o_idle            (rsp_idle)
  );

  // Report a slot's first back-end or fill beat, so the DMA can start its host writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avail_valid_r <= 1'b0;
    end else begin
      avail_valid_r <= rd_first_valid || (fill_valid && fill_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_first_valid) begin
      avail_slot_r <= rd_first_slot;
    end else if (fill_valid && fill_ready) begin
      avail_slot_r <= fill.slot;
    end
  end

  assign o_avail_valid = avail_valid_r;
  assign o_avail_slot  = avail_slot_r;

  bnv_be_rd_path #(
      .PI_EN(PI_EN),
      .SLOTS(SLOTS)
  ) u_rd_path (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_bind_valid    (bind_valid),
      .i_bind_slot     (bind_rec.slot),
      .i_bind_dp       (bind_dp),
      .i_be_rdata_valid(i_be_rdata_valid),
      .o_be_rdata_ready(be_rdata_ready_int),
      .i_be_rdata      (i_be_rdata),
      .i_fill_valid    (fill_valid),
      .o_fill_ready    (fill_ready),
      .i_fill          (fill),
      .i_rd_out        (rd_out),
      .i_fenced        (fenced),
      .i_gen           (gen),
      .o_rd_first_valid(rd_first_valid),
      .o_rd_first_slot (rd_first_slot),
      .o_rd_last_valid (rd_last_valid),
      .o_rd_last_slot  (rd_last_slot),
      .o_rd_st_valid   (rd_st_valid),
      .o_rd_st         (rd_st),
      .o_rd_done_valid (rd_done_valid),
      .o_rd_done_slot  (rd_done_slot),
      .o_cmp_done_valid(cmp_done_valid),
      .o_cmp_done      (cmp_done),
      .o_rdpi_valid    (rdpi_valid),
      .o_rdpi          (rdpi),
      .o_bwr_valid     (o_bwr_valid),
      .i_bwr_ready     (i_bwr_ready),
      .o_bwr           (o_bwr),
      .o_crd_valid     (o_crd_valid),
      .i_crd_ready     (i_crd_ready),
      .o_crd           (o_crd),
      .i_crd_rvalid    (i_crd_rvalid),
      .i_crd_rdata     (i_crd_rdata),
      .o_stale_data    (stale_data),
      .o_idle          (rd_idle)
  );

  bnv_be_wr_path #(
      .PI_EN(PI_EN),
      .SLOTS(SLOTS)
  ) u_wr_path (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_bind_valid    (bind_valid),
      .i_bind_slot     (bind_rec.slot),
      .i_bind_dp       (bind_dp),
      .i_wr_valid      (wr_valid),
      .o_wr_ready      (wr_ready),
      .i_wr            (wr),
      .o_brd_valid     (o_brd_valid),
      .i_brd_ready     (i_brd_ready),
      .o_brd           (o_brd),
      .i_brd_rvalid    (i_brd_rvalid),
      .i_brd_rdata     (i_brd_rdata),
      .o_be_wdata_valid(o_be_wdata_valid),
      .i_be_wdata_ready(i_be_wdata_ready),
      .o_be_wdata      (o_be_wdata),
      .o_wr_done_valid (wr_done_valid),
      .o_wr_done_slot  (wr_done_slot),
      .o_wrpi_valid    (wrpi_valid),
      .o_wrpi          (wrpi),
      .o_idle          (wr_idle)
  );

  // Take nothing while in reset
  assign o_disp_ready = rst_n && disp_ready_int;
  assign o_alloc_ready = rst_n && alloc_ready_int;
  assign o_xerr_ready = rst_n && xerr_ready_int;
  assign o_placed_ready = rst_n && placed_ready_int;
  assign o_sent_ready = rst_n && sent_ready_int;
  assign o_trk_rsp_ready = rst_n && trk_rsp_ready_int;
  assign o_dsm_done_ready = rst_n && dsm_done_ready_int;
  assign o_be_rdata_ready = rst_n && be_rdata_ready_int;
  assign o_be_rsp_ready = rst_n && be_rsp_ready_int;
  assign o_wd_timeout_ready = rst_n && wd_timeout_ready_int;

  // Grants and releases never fall in the same cycle
  assign o_trace_valid = grant_valid || release_valid;
  assign o_trace = release_valid ? release_trace : grant;

  always_comb begin
    o_evt = '0;
    o_evt.stale_be_rsp = stale_rsp;
    o_evt.stale_be_data = stale_data;
  end

  // Drive zeros past the slots in use
  assign o_kept = NUM_SLOTS'(kept);

  assign o_idle = ctl_idle && lookahead_idle && trk_idle && rsp_idle && rd_idle && wr_idle;

`ifndef SYNTHESIS
  a_trace_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid && release_valid));
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_trk_valid && !i_trk_ready |=> o_trk_valid && $stable(
      o_trk
  ));
  a_no_done_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) i_ctrl.stop |-> !o_done_valid);

  // Indices of the inputs stay below the sizes
  a_disp_sqid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_disp_valid |-> 32'(i_disp.cmd.sqid) < QUEUES);
  a_cancel_sqid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cancel_valid && i_cancel.by_sq |-> 32'(i_cancel.sqid) < QUEUES);
  if (QUEUES < NUM_QUEUES) begin : g_sq_enabled_check
    a_sq_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) i_sq_enabled[NUM_QUEUES-1:QUEUES] == '0);
  end
  a_alloc_slot :
  assert property (@(posedge clk) disable iff (!rst_n) i_alloc_valid |-> 32'(i_alloc.slot) < SLOTS);
  a_placed_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_placed_valid |-> 32'(i_placed.slot) < SLOTS);
  a_sent_slot :
  assert property (@(posedge clk) disable iff (!rst_n) i_sent_valid |-> 32'(i_sent.slot) < SLOTS);
  a_xerr_slot :
  assert property (@(posedge clk) disable iff (!rst_n) i_xerr_valid |-> 32'(i_xerr.slot) < SLOTS);
  a_dsm_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_dsm_done_valid |-> 32'(i_dsm_done.slot) < SLOTS);
  a_be_rdata_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_be_rdata_valid |-> 32'(i_be_rdata.slot) < SLOTS);
  a_be_rsp_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_be_rsp_valid |-> 32'(i_be_rsp.slot) < SLOTS);
  a_timeout_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_wd_timeout_valid |-> 32'(i_wd_timeout_slot) < SLOTS);
  a_trk_rsp_index :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_trk_rsp_valid |-> (i_trk_rsp.op == TRK_LOOKUP) ?
                                       (32'(i_trk_rsp.uid) < SLOTS) :
                                       (32'(i_trk_rsp.slot) < SLOTS));
`endif

endmodule
