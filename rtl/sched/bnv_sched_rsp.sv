// Slot table, responses, fencing and release

module bnv_sched_rsp
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned CONTEXTS = CTX_NUM
) (
    input logic clk,
    input logic rst_n,

    // Control
    // Only stop and clear matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  i_dma_idle,

    // Configuration bus
    input  logic                     i_cfg_wr_valid,
    input  cfg_wr_t                  i_cfg_wr,
    input  logic                     i_cfg_rd_valid,
    input  logic    [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic                     o_cfg_rd_valid,
    output logic    [CFG_DATA_W-1:0] o_cfg_rd_data,
    input  logic                     i_issued,

    // Slot bind
    input logic  i_bind_valid,
    input bind_t i_bind,

    // Tracker answers for reads and marks
    input logic              i_ack_valid,
    input logic [SLOT_W-1:0] i_ack_slot,
    input logic              i_ack_read,
    input logic              i_ack_err,

    // Tracker answer of the drain flush
    input  logic              i_drain_ack_valid,
    input  logic [SLOT_W-1:0] i_drain_ack_slot,
    output logic              o_drain_wait_rsp,

    // Operations released by placement
    output logic              o_opb_valid,
    input  logic              i_opb_ready,
    output logic [SLOT_W-1:0] o_opb_slot,
    output logic [ GEN_W-1:0] o_opb_gen,
    output logic              o_opb_read,

    // Dataset Management jobs
    output logic                  o_dsm_req_valid,
    input  logic                  i_dsm_req_ready,
    output slot_t                 o_dsm_req,
    output logic      [CTX_W-1:0] o_dsm_req_ctx,
    input  logic                  i_dsm_done_valid,
    output logic                  o_dsm_done_ready,
    // Events are matched by slot, not by tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  dsm_done_t             i_dsm_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host transfer events
    input  logic      i_placed_valid,
    output logic      o_placed_ready,
    // Events are matched by slot, not by tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  xfer_evt_t i_placed,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      i_sent_valid,
    output logic      o_sent_ready,
    // Events are matched by slot, and send errors go to the exception path
    /* verilator lint_off UNUSEDSIGNAL */
    input  xfer_evt_t i_sent,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      i_xerr_valid,
    output logic      o_xerr_ready,
    // Events are matched by slot, not by tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  xfer_err_t i_xerr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read path
    output logic                              o_fill_valid,
    input  logic                              i_fill_ready,
    output work_t                             o_fill,
    output logic      [ SLOTS-1:0]            o_rd_out,
    output logic      [ SLOTS-1:0]            o_fenced,
    output logic      [ SLOTS-1:0][GEN_W-1:0] o_gen,
    input  logic                              i_rd_first_valid,
    input  logic      [SLOT_W-1:0]            i_rd_first_slot,
    input  logic                              i_rd_last_valid,
    input  logic      [SLOT_W-1:0]            i_rd_last_slot,
    input  logic                              i_rd_st_valid,
    input  slot_evt_t                         i_rd_st,
    input  logic                              i_rd_done_valid,
    input  logic      [SLOT_W-1:0]            i_rd_done_slot,
    input  logic                              i_cmp_done_valid,
    input  slot_evt_t                         i_cmp_done,
    input  logic                              i_rdpi_valid,
    input  slot_evt_t                         i_rdpi,

    // Write path
    output logic                   o_wr_valid,
    input  logic                   i_wr_ready,
    output work_t                  o_wr,
    input  logic                   i_wr_done_valid,
    input  logic      [SLOT_W-1:0] i_wr_done_slot,
    input  logic                   i_wrpi_valid,
    input  slot_evt_t              i_wrpi,

    // Back-end responses and watchdog
    input  logic                 i_be_rsp_valid,
    output logic                 o_be_rsp_ready,
    input  be_rsp_t              i_be_rsp,
    output logic                 o_wd_disarm_valid,
    output logic    [SLOT_W-1:0] o_wd_disarm_slot,
    output logic                 o_cancel_valid,
    output logic    [SLOT_W-1:0] o_cancel_slot,
    input  logic                 i_wd_timeout_valid,
    output logic                 o_wd_timeout_ready,
    input  logic    [SLOT_W-1:0] i_wd_timeout_slot,

    // Retirement
    output logic                o_fin_valid,
    input  logic                i_fin_ready,
    output fin_t                o_fin,
    output logic                o_free_valid,
    output logic   [SLOT_W-1:0] o_free_slot,
    output logic                o_release_busy,
    output logic                o_trace_valid,
    output trace_t              o_trace,
    output logic                o_flush_done,
    output logic                o_stale_rsp,
    output logic                o_idle,

    // Fenced slots of finished units
    output logic [SLOTS-1:0] o_kept
);

  localparam int unsigned SLOT_IW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned CTX_IW = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  typedef logic [SLOTS-1:0] slot_vec_t;

  localparam int unsigned STATUS_SRC = 10;
  localparam int unsigned OPB_DEPTH = 4;
  localparam int unsigned DSM_DEPTH = 2;
  localparam logic [CFG_ADDR_W-1:0] REG_SLOT_RELEASE = FW_SCHED_BASE + 16'h0000;
  localparam logic [CFG_ADDR_W-1:0] REG_FENCED_COUNT = FW_SCHED_BASE + 16'h0004;
  localparam logic [CFG_ADDR_W-1:0] REG_UNITS_ISSUED = FW_SCHED_BASE + 16'h0008;
  localparam logic [CFG_ADDR_W-1:0] REG_SLOTS_IN_USE = FW_SCHED_BASE + 16'h000C;

  // One-hot slot select
  function automatic slot_vec_t hit(input logic valid, input logic [SLOT_W-1:0] slot);
    slot_vec_t vec;
    vec = '0;
    if (32'(slot) < SLOTS) begin
      vec[SLOT_IW'(slot)] = valid;
    end
    return vec;
  endfunction

  // Per-slot state
  slot_vec_t active_r;
  slot_vec_t done_ctx_r;
  slot_vec_t fenced_r;
  slot_vec_t release_r;
  slot_vec_t drain_r;
  slot_vec_t drain_open_r;
  slot_vec_t drain_bind;
  slot_vec_t drain_close;
  slot_vec_t free_hit;
  slot_vec_t release_cfg_hit;
  slot_vec_t fill_r;
  slot_vec_t w_trk_r;
  slot_vec_t w_rsp_r;
  slot_vec_t w_data_r;
  slot_vec_t w_pi_r;
  slot_vec_t w_sent_r;
  slot_vec_t w_placed_r;
  slot_vec_t w_dsm_r;
  slot_vec_t w_drain_r;
  slot_vec_t w_land_r;
  slot_vec_t xfail_r;
  slot_vec_t rd_out_r;
  slot_vec_t rd_started_r;
  slot_vec_t cls_write;
  slot_vec_t cls_read;
  slot_vec_t fill_req_r;
  slot_vec_t wr_req_r;
  logic [SLOTS-1:0][GEN_W-1:0] gen_r;
  logic [CTX_IW-1:0] ctx_r[SLOTS];
  cls_e [SLOTS-1:0] cls_r;
  logic [UNIT_CNT_W-1:0] nblocks_r[SLOTS];
  logic [SLOTS-1:0] lbads4k_r;
  logic [SLOTS-1:0] meta8_r;
  status_t retire_status;
  logic [TAG_W-1:0] retire_tag;

  // Events this cycle
  slot_vec_t bind_hit;
  slot_vec_t placed_hit;
  slot_vec_t sent_hit;
  slot_vec_t xerr_hit;
  slot_vec_t dsm_hit;
  slot_vec_t ack_hit;
  slot_vec_t drain_ack_hit;
  slot_vec_t rsp_hit;
  slot_vec_t fence_hit;
  slot_vec_t fence_nodata;
  slot_vec_t fence_drop;
  slot_vec_t release_hit;
  slot_vec_t rd_last_hit;
  slot_vec_t data_done_hit;
  slot_vec_t pi_done_hit;
  slot_vec_t fill_take_hit;
  slot_vec_t wr_take_hit;
  slot_vec_t retire_hit;
  slot_vec_t bind_fill;
  slot_vec_t placed_fill;
  slot_vec_t ack_fill;
  slot_vec_t fill_raise;
  slot_vec_t fill_drop;
  slot_vec_t placed_op;
  slot_vec_t placed_drop;
  slot_vec_t placed_dsm;
  slot_vec_t ack_mark;
  slot_vec_t ack_fail;
  slot_vec_t stop_vec;
  slot_vec_t stop_abandon;
  slot_vec_t stop_data;
  slot_vec_t settled;
  slot_vec_t settled_r;
  logic dma_drained_r;

  logic [SLOT_IW-1:0] bind_slot;
  logic [SLOT_IW-1:0] placed_slot;
  logic [SLOT_IW-1:0] rsp_slot;
  logic [SLOT_IW-1:0] timeout_slot;
  logic [SLOT_IW-1:0] release_slot;
  logic placed_ok;
  logic placed_bad;
  logic placed_take;
  cls_e placed_cls;
  logic opb_ready;
  logic [SLOT_IW-1:0] opb_slot;
  logic [SLOT_IW-1:0] dsm_req_slot;
  logic [CTX_IW-1:0] dsm_req_ctx;
  logic dsm_fifo_ready;
  logic rsp_match;
  logic rsp_take;
  logic rsp_stale;
  logic rsp_fenced;
  status_t rsp_status;
  logic timeout_take;
  logic release_take;

  logic [STATUS_SRC-1:0] src_valid;
  logic [STATUS_SRC-1:0][SLOT_W-1:0] src_slot;
  status_t [STATUS_SRC-1:0] src_status;

  slot_vec_t retire_ready;
  logic retire_found;
  logic retire_take;
  logic [SLOT_IW-1:0] retire_pick;
  logic pick_found;
  logic [SLOT_IW-1:0] pick_next;
  logic retire_frees;
  logic retire_valid_r;
  logic retire_free_r;
  logic retire_reports;
  logic retire_drain_r;
  logic [SLOT_IW-1:0] retire_slot_r;

  logic fill_found;
  logic [SLOT_IW-1:0] fill_pick;
  logic wr_found;
  logic [SLOT_IW-1:0] wr_pick;

  logic [COUNT_W-1:0] in_use_r;
  logic [COUNT_W-1:0] fenced_count_r;
  logic [31:0] issued_r;
  logic cfg_rd_valid_r;
  logic [CFG_DATA_W-1:0] cfg_rd_data_r;
  logic stale_r;
  logic disarm_valid_r;
  logic [SLOT_W-1:0] disarm_slot_r;
  logic cancel_valid_r;
  logic [SLOT_W-1:0] cancel_slot_r;
  slot_vec_t kept;
  // Bind
  assign bind_hit = hit(i_bind_valid, i_bind.slot);
  assign bind_fill = hit(i_bind_valid && i_bind.fill && (i_bind.cls == CLS_READ), i_bind.slot);

  // Use only the slot index bits below SLOTS
  assign placed_slot = SLOT_IW'(i_placed.slot);
  assign rsp_slot = SLOT_IW'(i_be_rsp.slot);
  assign timeout_slot = SLOT_IW'(i_wd_timeout_slot);
  assign release_slot = SLOT_IW'(i_cfg_wr.data);

  // Placement releases the next step of the unit
  assign placed_ok = active_r[placed_slot] && w_placed_r[placed_slot];
  assign placed_cls = cls_r[placed_slot];
  assign o_placed_ready = opb_ready && dsm_fifo_ready;
  assign placed_take = i_placed_valid && o_placed_ready && placed_ok;
  assign placed_hit = hit(placed_take, i_placed.slot);

  // A unit that the walker failed is placed as usual and then dropped like a read error
  assign placed_bad = i_placed.err || i_ctrl.stop || xfail_r[placed_slot];
  assign placed_drop = hit(placed_take && placed_bad, i_placed.slot);
  assign placed_fill = hit(
      placed_take && !placed_bad && (placed_cls == CLS_COMPARE) && fill_r[placed_slot],
      i_placed.slot
  );
  assign placed_op = hit(
      placed_take && !placed_bad &&
                         (((placed_cls == CLS_COMPARE) && !fill_r[placed_slot]) ||
                          (placed_cls == CLS_WRITE)),
      i_placed.slot
  );
  assign placed_dsm = hit(placed_take && !placed_bad && (placed_cls == CLS_DSM), i_placed.slot);

  bnv_fifo #(
      .WIDTH(SLOT_IW + GEN_W + 1),
      .DEPTH(OPB_DEPTH)
  ) u_opb_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(placed_op != '0),
      .o_ready(opb_ready),
      .i_data ({placed_slot, gen_r[placed_slot], placed_cls == CLS_COMPARE}),
      .o_valid(o_opb_valid),
      .i_ready(i_opb_ready),
      .o_data ({opb_slot, o_opb_gen, o_opb_read}),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bnv_fifo #(
      .WIDTH(SLOT_IW + GEN_W + CTX_IW),
      .DEPTH(DSM_DEPTH)
  ) u_dsm_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(placed_dsm != '0),
      .o_ready(dsm_fifo_ready),
      .i_data ({placed_slot, gen_r[placed_slot], ctx_r[placed_slot]}),
      .o_valid(o_dsm_req_valid),
      .i_ready(i_dsm_req_ready),
      .o_data ({dsm_req_slot, o_dsm_req.gen, dsm_req_ctx}),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_opb_slot = SLOT_W'(opb_slot);
  assign o_dsm_req.slot = SLOT_W'(dsm_req_slot);
  assign o_dsm_req_ctx = CTX_W'(dsm_req_ctx);

  // The walker and the DMA drop unfinished transfers while stopped, so no unit waits for them
  // A Read unit still waits for its data, because its back-end beats, or a fill that the
  // generator has taken, keep writing the slot after stop rises.
  assign stop_vec = {SLOTS{i_ctrl.stop}};
  assign stop_abandon = (w_placed_r | w_sent_r) & stop_vec;
  assign stop_data = stop_abandon & ~cls_read;

  // Drop fills not yet taken while stopped
  // No fill is offered during stop, so a dropped request never writes its slot and its unit
  // stops waiting for that data at once.
  assign fill_raise = bind_fill | placed_fill | ack_fill;
  assign fill_drop = (fill_req_r | fill_raise) & stop_vec;
  assign settled = ~(w_trk_r | w_rsp_r | w_data_r | w_pi_r | w_drain_r | fill_req_r | wr_req_r);

  // Keep an abandoned slot until the DMA has been idle with the unit settled
  // Host reads of an abandoned placement still land in the slot, and a Read unit's
  // segments already released still read it. Its avail pulse precedes its last data
  // beat, so once the data is in and the DMA is idle no slot read can follow. A dropped
  // fill sends no avail pulse, so its segments stay parked. The DMA takes no segment
  // during stop, so no placement write can follow either.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_drained_r <= 1'b0;
      settled_r <= '0;
      w_land_r <= '0;
    end else begin
      dma_drained_r <= i_ctrl.stop && i_dma_idle;
      settled_r <= settled;
      w_land_r <= (w_land_r | stop_abandon) & ~(settled_r & {SLOTS{dma_drained_r}});
    end
  end

  // Host transfer events
  assign o_sent_ready = 1'b1;
  assign o_xerr_ready = 1'b1;
  assign o_dsm_done_ready = 1'b1;
  assign sent_hit = hit(i_sent_valid, i_sent.slot) & active_r & w_sent_r;
  assign xerr_hit = hit(i_xerr_valid, i_xerr.slot) & active_r;
  assign dsm_hit = hit(i_dsm_done_valid, i_dsm_done.slot) & active_r & w_dsm_r;

  // Tracker answers
  assign ack_hit = hit(i_ack_valid, i_ack_slot) & active_r & w_trk_r;
  assign ack_mark = hit(i_ack_valid && !i_ack_read && !i_ack_err, i_ack_slot) & ack_hit;
  assign ack_fail = hit(i_ack_valid && i_ack_err, i_ack_slot) & ack_hit;
  assign ack_fill = hit(i_ack_valid && i_ack_read && i_ack_err, i_ack_slot) & ack_hit;
  assign drain_ack_hit = hit(i_drain_ack_valid, i_drain_ack_slot) & active_r & w_drain_r;
  assign o_drain_wait_rsp = ((active_r & drain_r & w_rsp_r) != '0);

  // Back-end responses are checked against the slot and its generation
  assign o_be_rsp_ready = 1'b1;
  assign rsp_match = active_r[rsp_slot] && (gen_r[rsp_slot] == i_be_rsp.gen) &&
                     (w_rsp_r[rsp_slot] || fenced_r[rsp_slot]);
  assign rsp_take = i_be_rsp_valid && rsp_match;
  assign rsp_stale = i_be_rsp_valid && !rsp_match;
  assign rsp_fenced = fenced_r[rsp_slot];
  assign rsp_hit = hit(rsp_take, i_be_rsp.slot);

  always_comb begin
    unique case (i_be_rsp.status)
      BE_ST_OK: rsp_status = ST_SUCCESS;
      BE_ST_MEDIA: begin
        if ((cls_r[rsp_slot] == CLS_READ) || (cls_r[rsp_slot] == CLS_VERIFY) ||
            (cls_r[rsp_slot] == CLS_COMPARE)) begin
          rsp_status = ST_UNRECOVERED_READ;
        end else begin
          rsp_status = ST_WRITE_FAULT;
        end
      end
      BE_ST_INTERNAL: rsp_status = ST_INTERNAL_ERROR;
      default: rsp_status = ST_INTERNAL_ERROR;
    endcase
  end

  // Watchdog timeouts fence the slot
  assign o_wd_timeout_ready = 1'b1;
  assign timeout_take = i_wd_timeout_valid && active_r[timeout_slot] && w_rsp_r[timeout_slot] &&
                        !fenced_r[timeout_slot] && !(rsp_take && (rsp_slot == timeout_slot));
  assign fence_hit = hit(timeout_take, i_wd_timeout_slot);

  // A unit whose data never started stops waiting for it
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cls_write[s] = (cls_r[s] == CLS_WRITE) || (cls_r[s] == CLS_ZEROES);
      cls_read[s]  = (cls_r[s] == CLS_READ);
    end
  end

  assign fence_nodata = fence_hit & rd_out_r & ~rd_started_r & ~hit(
      i_rd_first_valid, i_rd_first_slot
  );
  assign fence_drop = fence_nodata | (fence_hit & cls_write);

  // Firmware releases a fenced slot
  assign release_take = i_cfg_wr_valid && (i_cfg_wr.addr == REG_SLOT_RELEASE) &&
                        active_r[release_slot] && fenced_r[release_slot];
  assign release_hit = hit(release_take, SLOT_W'(release_slot)) | (rsp_hit & fenced_r);

  // Data path events
  assign rd_last_hit = hit(i_rd_last_valid, i_rd_last_slot);
  assign data_done_hit = hit(
      i_rd_done_valid, i_rd_done_slot
  ) | hit(
      i_cmp_done_valid, i_cmp_done.slot
  ) | hit(
      i_wr_done_valid, i_wr_done_slot
  );
  assign pi_done_hit = hit(i_rdpi_valid, i_rdpi.slot) | hit(i_wrpi_valid, i_wrpi.slot);
  assign fill_take_hit = hit(o_fill_valid && i_fill_ready, SLOT_W'(fill_pick));
  assign wr_take_hit = hit(o_wr_valid && i_wr_ready, SLOT_W'(wr_pick));

  // Wait flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_trk_r      <= '0;
      w_rsp_r      <= '0;
      w_data_r     <= '0;
      w_pi_r       <= '0;
      w_sent_r     <= '0;
      w_placed_r   <= '0;
      w_dsm_r      <= '0;
      w_drain_r    <= '0;
      rd_out_r     <= '0;
      rd_started_r <= '0;
      fill_req_r   <= '0;
      wr_req_r     <= '0;
    end else begin
      w_trk_r <= (w_trk_r & ~ack_hit & ~fence_hit) | placed_op | hit(
          i_bind_valid && !i_bind.fill &&
                     ((i_bind.cls == CLS_READ) || (i_bind.cls == CLS_VERIFY) ||
                      (i_bind.cls == CLS_ZEROES)),
          i_bind.slot
      );
      w_rsp_r <= (w_rsp_r & ~rsp_hit & ~ack_fail & ~fence_hit) | placed_op | hit(
          i_bind_valid && !i_bind.fill &&
                     ((i_bind.cls == CLS_READ) || (i_bind.cls == CLS_VERIFY) ||
                      (i_bind.cls == CLS_ZEROES) || (i_bind.cls == CLS_FLUSH)),
          i_bind.slot
      );
      w_data_r <= ((w_data_r & ~data_done_hit & ~placed_drop & ~fence_drop & ~stop_data &
                    ~(ack_fail & ~ack_fill)) |
                   hit(
          i_bind_valid && (i_bind.cls != CLS_FLUSH) && (i_bind.cls != CLS_DSM), i_bind.slot
      )) & ~fill_drop;
      w_pi_r <= ((w_pi_r & ~pi_done_hit & ~placed_drop & ~fence_drop & ~stop_data &
                  ~(ack_fail & ~ack_fill)) | hit(
          i_bind_valid && i_bind.pi, i_bind.slot
      )) & ~fill_drop;
      w_sent_r <= (w_sent_r & ~sent_hit & ~stop_vec) | hit(
          i_bind_valid && (i_bind.cls == CLS_READ), i_bind.slot
      );
      w_placed_r <= (w_placed_r & ~placed_hit & ~fence_hit & ~stop_vec) | hit(
          i_bind_valid && ((i_bind.cls == CLS_COMPARE) ||
                                         (i_bind.cls == CLS_WRITE) || (i_bind.cls == CLS_DSM)),
          i_bind.slot
      );
      w_dsm_r <= (w_dsm_r & ~dsm_hit & ~fence_hit) | placed_dsm;
      w_drain_r <= (w_drain_r & ~drain_ack_hit) | hit(i_bind_valid && i_bind.drain, i_bind.slot);
      rd_out_r <= (rd_out_r & ~rd_last_hit & ~ack_fill & ~fence_nodata) | (placed_op & hit(
          placed_cls == CLS_COMPARE, i_placed.slot
      )) | hit(
          i_bind_valid && !i_bind.fill && ((i_bind.cls == CLS_READ) || (i_bind.cls == CLS_VERIFY)),
          i_bind.slot
      );
      fill_req_r <= ((fill_req_r & ~fill_take_hit) | fill_raise) & ~stop_vec;
      wr_req_r <= (wr_req_r & ~wr_take_hit & ~(fence_hit & cls_write)) | ack_mark;
      rd_started_r <= (rd_started_r & ~bind_hit) | hit(i_rd_first_valid, i_rd_first_slot);
    end
  end

  // Remember a walker error until the DMA reports the unit that it closed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfail_r <= '0;
    end else begin
      xfail_r <= (xfail_r & ~bind_hit) | xerr_hit;
    end
  end

  // Slot life
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r   <= '0;
      done_ctx_r <= '0;
      fenced_r   <= '0;
      release_r  <= '0;
    end else begin
      active_r   <= (active_r & ~(retire_hit & hit(retire_frees, SLOT_W'(retire_pick)))) | bind_hit;
      done_ctx_r <= (done_ctx_r & ~bind_hit) | retire_hit;
      fenced_r   <= (fenced_r & ~bind_hit) | fence_hit;
      release_r  <= (release_r & ~bind_hit & ~retire_hit) | release_hit;
    end
  end

  // Keep a drain flush open until it reports done or is given up
  // A fenced drain reports done only with its late response. SLOT_RELEASE gives it up, and so
  // does the clear, so that a late response cannot end the next shutdown's wait.
  assign drain_bind = hit(i_bind_valid && i_bind.drain, i_bind.slot);
  assign free_hit = retire_hit & hit(retire_frees, SLOT_W'(retire_pick));
  assign release_cfg_hit = hit(release_take, SLOT_W'(release_slot));
  assign drain_close = free_hit | release_cfg_hit | {SLOTS{i_ctrl.clear}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_open_r <= '0;
    end else begin
      drain_open_r <= (drain_open_r & ~drain_close) | drain_bind;
    end
  end

  assign bind_slot = SLOT_IW'(i_bind.slot);

  always_ff @(posedge clk) begin
    if (i_bind_valid) begin
      gen_r[bind_slot] <= i_bind.gen;
      ctx_r[bind_slot] <= CTX_IW'(i_bind.ctx);
      cls_r[bind_slot] <= i_bind.cls;
      nblocks_r[bind_slot] <= i_bind.nblocks;
      lbads4k_r[bind_slot] <= i_bind.lbads4k;
      meta8_r[bind_slot] <= i_bind.meta8;
      drain_r[bind_slot] <= i_bind.drain;
      fill_r[bind_slot] <= i_bind.fill;
    end
  end

  // Status sources in priority order
  always_comb begin
    src_valid[0]  = timeout_take;
    src_slot[0]   = i_wd_timeout_slot;
    src_status[0] = ST_INTERNAL_ERROR;
    src_valid[1]  = rsp_take && !rsp_fenced;
    src_slot[1]   = i_be_rsp.slot;
    src_status[1] = rsp_status;
    src_valid[2]  = placed_take && i_placed.err;
    src_slot[2]   = i_placed.slot;
    src_status[2] = ST_DATA_XFER_ERROR;
    src_valid[3]  = (xerr_hit != '0);
    src_slot[3]   = i_xerr.slot;
    src_status[3] = i_xerr.status;
    src_valid[4]  = (dsm_hit != '0);
    src_slot[4]   = i_dsm_done.slot;
    src_status[4] = i_dsm_done.status;
    src_valid[5]  = (ack_fail != '0);
    src_slot[5]   = i_ack_slot;
    src_status[5] = ST_INTERNAL_ERROR;
    src_valid[6]  = i_rd_st_valid;
    src_slot[6]   = i_rd_st.slot;
    src_status[6] = i_rd_st.status;
    src_valid[7]  = i_cmp_done_valid;
    src_slot[7]   = i_cmp_done.slot;
    src_status[7] = i_cmp_done.status;
    src_valid[8]  = i_rdpi_valid;
    src_slot[8]   = i_rdpi.slot;
    src_status[8] = i_rdpi.status;
    src_valid[9]  = i_wrpi_valid;
    src_slot[9]   = i_wrpi.slot;
    src_status[9] = i_wrpi.status;
  end

  // Record the first error of a unit
  bnv_sched_slot_status #(
      .SOURCES(STATUS_SRC),
      .SLOTS  (SLOTS)
  ) u_status (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_bind_valid(i_bind_valid),
      .i_bind_slot (i_bind.slot),
      .i_src_valid (src_valid),
      .i_src_slot  (src_slot),
      .i_src_status(src_status),
      .i_rd_slot   (SLOT_W'(retire_pick)),
      .o_rd_status (retire_status)
  );

  // Pick a slot with fill work
  always_comb begin
    fill_found = 1'b0;
    fill_pick  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (fill_req_r[s]) begin
        fill_found = 1'b1;
        fill_pick  = SLOT_IW'(s);
      end
    end
  end

  assign o_fill_valid = fill_found && !i_ctrl.stop;
  assign o_fill.slot = SLOT_W'(fill_pick);
  assign o_fill.gen = gen_r[fill_pick];
  assign o_fill.nblocks = nblocks_r[fill_pick];
  assign o_fill.lbads4k = lbads4k_r[fill_pick];
  assign o_fill.meta8 = meta8_r[fill_pick];

  // Pick a slot with write data to send
  always_comb begin
    wr_found = 1'b0;
    wr_pick  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (wr_req_r[s]) begin
        wr_found = 1'b1;
        wr_pick  = SLOT_IW'(s);
      end
    end
  end

  assign o_wr_valid = wr_found;
  assign o_wr.slot = SLOT_W'(wr_pick);
  assign o_wr.gen = gen_r[wr_pick];
  assign o_wr.nblocks = nblocks_r[wr_pick];
  assign o_wr.lbads4k = lbads4k_r[wr_pick];
  assign o_wr.meta8 = meta8_r[wr_pick];

  assign o_rd_out = rd_out_r;
  assign o_fenced = fenced_r;
  assign o_gen = gen_r;

  // Pick a finished unit or a released fenced slot, to retire in the next cycle
  // A slot stays ready until it is retired, because only the retire clears its
  // readiness, so the registered pick is still valid one cycle later. The slot
  // retiring now is left out of the next pick.
  assign retire_ready = active_r & (~done_ctx_r | release_r) & ~w_trk_r & ~w_rsp_r & ~w_data_r &
                        ~w_pi_r & ~w_sent_r & ~w_placed_r & ~w_dsm_r & ~w_drain_r & ~w_land_r &
                        ~fill_req_r & ~wr_req_r & ~retire_hit;

  always_comb begin
    pick_found = 1'b0;
    pick_next  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (retire_ready[s]) begin
        pick_found = 1'b1;
        pick_next  = SLOT_IW'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_found <= 1'b0;
      retire_pick  <= '0;
    end else if (!retire_found || retire_take) begin
      retire_found <= pick_found;
      retire_pick  <= pick_next;
    end
  end

  // Retire only while the context side can take the unit
  assign retire_take = retire_found && i_fin_ready;
  assign retire_frees = !fenced_r[retire_pick] || release_r[retire_pick];
  assign retire_hit = hit(retire_take, SLOT_W'(retire_pick));
  assign o_release_busy = retire_take && retire_frees;
  assign retire_reports = drain_open_r[retire_pick] &&
                          (!fenced_r[retire_pick] || release_r[retire_pick]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_r <= 1'b0;
      retire_free_r  <= 1'b0;
      retire_drain_r <= 1'b0;
    end else begin
      retire_valid_r <= retire_take;
      retire_free_r  <= retire_take && retire_frees;
      retire_drain_r <= retire_take && retire_reports;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_take) begin
      retire_slot_r <= retire_pick;
    end
  end

  // Keep each slot's tag for the release trace
  bnv_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(TAG_W)
  ) u_tag_ram (
      .clk    (clk),
      .i_we   (i_bind_valid),
      .i_waddr(bind_slot),
      .i_wdata(i_bind.tag),
      .i_re   (retire_take),
      .i_raddr(retire_pick),
      .o_rdata(retire_tag)
  );

  // Count the unit against its command in the cycle it retires
  assign o_fin_valid = retire_found && !done_ctx_r[retire_pick] && !drain_r[retire_pick];
  assign o_fin.ctx = CTX_W'(ctx_r[retire_pick]);
  assign o_fin.status = retire_status;
  assign o_free_valid = retire_free_r;
  assign o_free_slot = SLOT_W'(retire_slot_r);
  assign o_flush_done = retire_drain_r;
  assign o_trace_valid = retire_free_r;
  assign o_trace.release_evt = 1'b1;
  assign o_trace.tag = drain_r[retire_slot_r] ? '0 : retire_tag;
  assign o_trace.slot = SLOT_W'(retire_slot_r);

  // Disarm the watchdog on every accepted response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disarm_valid_r <= 1'b0;
      stale_r <= 1'b0;
    end else begin
      disarm_valid_r <= rsp_take;
      stale_r <= rsp_stale;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      disarm_slot_r <= i_be_rsp.slot;
    end
  end

  // Cancel the host transfer of a timed-out read. The slot stays allocated until the
  // DMA reports the unit sent, so no later unit's data can leave through it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_valid_r <= 1'b0;
    end else begin
      cancel_valid_r <= timeout_take && w_sent_r[timeout_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (timeout_take) begin
      cancel_slot_r <= i_wd_timeout_slot;
    end
  end

  assign o_cancel_valid = cancel_valid_r;
  assign o_cancel_slot = cancel_slot_r;
  assign o_wd_disarm_valid = disarm_valid_r;
  assign o_wd_disarm_slot = disarm_slot_r;
  assign o_stale_rsp = stale_r;

  // Status counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_r <= '0;
      fenced_count_r <= '0;
      issued_r <= '0;
    end else begin
      in_use_r <= in_use_r + COUNT_W'(i_bind_valid) - COUNT_W'(retire_take && retire_frees);
      fenced_count_r <= fenced_count_r + COUNT_W'(timeout_take) -
                        COUNT_W'(retire_take && fenced_r[retire_pick] && release_r[retire_pick]);
      issued_r <= issued_r + 32'(i_issued);
    end
  end

  // Register reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_rd_valid_r <= 1'b0;
      cfg_rd_data_r  <= '0;
    end else begin
      cfg_rd_valid_r <= i_cfg_rd_valid && (i_cfg_rd_addr >= FW_SCHED_BASE) &&
                        (i_cfg_rd_addr < FW_EXC_BASE);
      cfg_rd_data_r <= '0;
      if (i_cfg_rd_valid) begin
        unique case (i_cfg_rd_addr)
          REG_FENCED_COUNT: cfg_rd_data_r <= CFG_DATA_W'(fenced_count_r);
          REG_UNITS_ISSUED: cfg_rd_data_r <= issued_r;
          REG_SLOTS_IN_USE: cfg_rd_data_r <= CFG_DATA_W'(in_use_r);
          default: cfg_rd_data_r <= '0;
        endcase
      end
    end
  end

  assign o_cfg_rd_valid = cfg_rd_valid_r;
  assign o_cfg_rd_data = cfg_rd_valid_r ? cfg_rd_data_r : '0;

  // A fenced slot whose unit has finished waits only for its late response or SLOT_RELEASE,
  // so it holds neither idle nor the buffer's idle
  assign kept = active_r & fenced_r & done_ctx_r;
  assign o_kept = kept;
  assign o_idle = ((active_r & ~kept) == '0) && !retire_found && !retire_valid_r && !o_opb_valid &&
                  !o_dsm_req_valid;

`ifndef SYNTHESIS
  a_bind_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_bind_valid |-> !active_r[bind_slot]);
  a_wr_only_mark :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_req_r & ~(active_r)) == '0);
  a_in_use_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_use_r <= COUNT_W'(SLOTS));
  a_fenced_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_count_r <= in_use_r);
  a_free_active :
  assert property (@(posedge clk) disable iff (!rst_n) retire_found |-> active_r[retire_pick]);
  a_pick_still_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_found |-> retire_ready[retire_pick] || retire_hit[retire_pick]);
  a_fin_take :
  assert property (@(posedge clk) disable iff (!rst_n) o_fin_valid && i_fin_ready |-> retire_take);
  a_free_after_sent :
  assert property (@(posedge clk) disable iff (!rst_n) retire_found |-> !w_sent_r[retire_pick]);
  a_opb_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) (placed_op != '0) |-> opb_ready);
  a_drain_ack_waited :
  assert property (@(posedge clk) disable iff (!rst_n) i_drain_ack_valid |-> (drain_ack_hit != '0));
  a_one_drain_waits :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(active_r & drain_r & w_rsp_r));
  a_drain_fence_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (fence_hit & drain_r & w_drain_r) == '0);
  a_drain_open_active :
  assert property (@(posedge clk) disable iff (!rst_n) (drain_open_r & ~active_r) == '0);
  a_land_before_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_found && retire_frees |-> !w_land_r[retire_pick]);
  a_land_only_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (w_land_r != '0) |-> i_ctrl.stop);
  a_no_fill_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) i_ctrl.stop |-> !o_fill_valid);
  a_no_fill_req_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) i_ctrl.stop && $past(
      i_ctrl.stop
  ) |-> (fill_req_r == '0));
  a_kept_waits_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (kept & (w_trk_r | w_rsp_r | w_data_r | w_pi_r | w_sent_r | w_placed_r | w_dsm_r |
                            w_drain_r | w_land_r | fill_req_r | wr_req_r)) == '0);
  a_kept_across_clear :
  assert property (@(posedge clk) disable iff (!rst_n) i_ctrl.clear |=> (($past(
      kept
  ) & ~fenced_r) == '0));
`endif

endmodule
