// Unit lookahead ring and slot binding

module bnv_sched_lookahead
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter bit PI_EN = 1'b1,
    parameter int unsigned DEPTH = RING_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Control
    // Only stop, clear and flush matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Units from the splitter
    input  logic  i_unit_valid,
    output logic  o_unit_ready,
    input  unit_t i_unit,

    // Tracker lookups
    output logic     o_lk_valid,
    input  logic     i_lk_ready,
    output trk_op_t  o_lk,
    input  logic     i_lk_rsp_valid,
    // Lookup answers carry no slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_rsp_t i_lk_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Command context state
    output logic [  CTX_W-1:0] o_head_ctx,
    output logic [  QID_W-1:0] o_head_sqid,
    output logic [EPOCH_W-1:0] o_head_epoch,
    input  logic               i_head_cancel,
    output logic               o_fin_valid,
    input  logic               i_fin_ready,
    output fin_t               o_fin,

    // Slots
    input  logic  i_alloc_valid,
    output logic  o_alloc_ready,
    input  slot_t i_alloc,
    input  logic  i_release_busy,

    // Slot bind and per-slot contexts
    output logic      o_bind_valid,
    output bind_t     o_bind,
    output unit_dp_t  o_bind_dp,
    output unit_trk_t o_bind_trk,

    // Host transfers and tracker operations
    output logic      o_xfer_valid,
    input  logic      i_xfer_ready,
    output xfer_req_t o_xfer,
    output logic      o_op_valid,
    input  logic      i_op_ready,
    output trk_op_t   o_op,

    // Trace and status
    output logic   o_trace_valid,
    output trace_t o_trace,
    output logic   o_issued,
    output logic   o_idle
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LK_DEPTH = 4;
  localparam int unsigned XFER_DEPTH = 2;
  localparam int unsigned OP_DEPTH = 2;

  // Ring pointers carry a wrap bit
  logic [PTR_W:0] head_r;
  logic [PTR_W:0] tail_r;
  logic [PTR_W-1:0] head_idx;
  logic [PTR_W-1:0] tail_idx;
  logic ring_empty;
  logic ring_full;
  logic [DEPTH-1:0] ready_r;
  logic [DEPTH-1:0] lk_err_r;
  logic [UNIT_MASK_W-1:0] lk_mask_r[DEPTH];
  logic nolk_valid_r;
  logic [PTR_W-1:0] nolk_idx_r;
  unit_t head_unit;
  // The SQID, epoch and first block of a unit are not bound
  /* verilator lint_off UNUSEDSIGNAL */
  unit_t bind_unit;
  /* verilator lint_on UNUSEDSIGNAL */

  logic unit_push;
  logic unit_lookup;
  logic pop;
  logic [PTR_W-1:0] read_idx;

  logic lk_fifo_ready;
  logic lk_fifo_valid;
  logic lk_drop;
  trk_op_t lk_op;
  trk_op_t lk_fifo_out;

  // Head decisions
  logic head_valid;
  logic head_err;
  logic [UNIT_MASK_W-1:0] head_raw_mask;
  cls_e head_cls;
  logic head_lookup;
  logic [UNIT_MASK_W-1:0] head_mask;
  logic head_any;
  logic head_all;
  logic head_cancel;
  logic head_none;
  status_t head_status;
  logic need_xfer;
  logic need_op;
  logic res_ok;
  logic bind_fire;
  logic drain_fire;
  logic flush_pend_r;

  logic xfer_push;
  logic xfer_fifo_valid;
  logic xfer_fifo_ready;
  xfer_req_t xfer_in;
  logic xfer_held;
  logic op_push;
  logic op_held;
  logic op_fifo_ready;
  trk_op_t op_in;

  logic trace_valid_r;
  trace_t trace_r;

  assign head_idx = head_r[PTR_W-1:0];
  assign tail_idx = tail_r[PTR_W-1:0];
  assign ring_empty = (head_r == tail_r);
  assign ring_full = (head_idx == tail_idx) && (head_r[PTR_W] != tail_r[PTR_W]);

  // Queue a unit and its lookup
  assign unit_lookup = (i_unit.dp.cls == CLS_READ) || (i_unit.dp.cls == CLS_VERIFY) ||
                       (i_unit.dp.cls == CLS_COMPARE);
  assign o_unit_ready = rst_n && !ring_full && lk_fifo_ready;
  assign unit_push = i_unit_valid && o_unit_ready;

  always_comb begin
    lk_op = '0;
    lk_op.op = TRK_LOOKUP;
    lk_op.uid = UNIT_ID_W'(tail_idx);
    lk_op.ns = i_unit.ns;
    lk_op.glba = i_unit.glba;
    lk_op.nblocks = i_unit.dp.nblocks;
    lk_op.lbads4k = i_unit.dp.lbads4k;
    lk_op.meta8 = i_unit.dp.meta8;
  end

  bnv_sched_pass_fifo #(
      .WIDTH($bits(trk_op_t)),
      .DEPTH(LK_DEPTH)
  ) u_lk_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(unit_push && unit_lookup),
      .o_ready(lk_fifo_ready),
      .i_data (lk_op),
      .o_valid(lk_fifo_valid),
      .i_ready(i_lk_ready || i_ctrl.stop),
      .o_data (lk_fifo_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Idle reads the pass-through valid of this FIFO
      .o_held ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lookups still queued when the controller stops are dropped
  assign o_lk_valid = lk_fifo_valid && !i_ctrl.stop;
  assign o_lk = lk_fifo_out;
  assign lk_drop = lk_fifo_valid && i_ctrl.stop;

  // Read the ring ahead of the head
  assign read_idx = pop ? head_idx + 1'b1 : head_idx;

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(unit_t)),
      .MACRO(1'b1)
  ) u_ring_ram (
      .clk    (clk),
      .i_we   (unit_push),
      .i_waddr(tail_idx),
      .i_wdata(i_unit),
      .i_re   (1'b1),
      .i_raddr(read_idx),
      .o_rdata(head_unit)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      head_r <= '0;
      tail_r <= '0;
      nolk_valid_r <= 1'b0;
    end else begin
      if (unit_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      nolk_valid_r <= unit_push && !unit_lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_push) begin
      nolk_idx_r <= tail_idx;
    end
  end

  // Mark entries ready once looked up, or a cycle after the write when no lookup is needed
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      ready_r <= '0;
    end else begin
      if (nolk_valid_r) begin
        ready_r[nolk_idx_r] <= 1'b1;
      end
      if (i_lk_rsp_valid) begin
        ready_r[PTR_W'(i_lk_rsp.uid)] <= 1'b1;
      end
      if (lk_drop) begin
        ready_r[PTR_W'(lk_fifo_out.uid)] <= 1'b1;
      end

      // Clear the entry as it leaves the head
      if (pop) begin
        ready_r[head_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (nolk_valid_r) begin
      lk_mask_r[nolk_idx_r] <= '0;
      lk_err_r[nolk_idx_r]  <= 1'b0;
    end
    if (i_lk_rsp_valid) begin
      lk_mask_r[PTR_W'(i_lk_rsp.uid)] <= i_lk_rsp.dealloc;
      lk_err_r[PTR_W'(i_lk_rsp.uid)]  <= i_lk_rsp.err;
    end
    if (lk_drop) begin
      lk_mask_r[PTR_W'(lk_fifo_out.uid)] <= '0;
      lk_err_r[PTR_W'(lk_fifo_out.uid)]  <= 1'b0;
    end
  end

  // Decide what the head unit needs
  // A lookup answer is used from the cycle after it arrives, so the tracker's
  // answer port does not reach the bind and the slot table behind it.
  assign head_valid = !ring_empty && ready_r[head_idx];
  assign head_raw_mask = lk_mask_r[head_idx];
  assign head_err = lk_err_r[head_idx];
  assign head_cls = head_unit.dp.cls;
  assign head_lookup = (head_cls == CLS_READ) || (head_cls == CLS_VERIFY) ||
                       (head_cls == CLS_COMPARE);
  assign head_mask = head_raw_mask & block_mask(head_unit.dp.nblocks);
  assign head_any = (head_mask != '0);
  assign head_all = (head_mask == block_mask(head_unit.dp.nblocks));
  assign o_head_ctx = head_unit.ctx;
  assign o_head_sqid = head_unit.sqid;
  assign o_head_epoch = head_unit.epoch;
  assign head_cancel = i_ctrl.stop || i_head_cancel;

  // Units that end without a slot
  always_comb begin
    head_none   = 1'b1;
    head_status = ST_SUCCESS;
    if (head_cancel) begin
      head_status = ST_SUCCESS;
    end else if (head_lookup && head_err) begin
      head_status = ST_INTERNAL_ERROR;
    end else if (head_lookup && head_unit.dp.dulbe && head_any) begin
      head_status = ST_DEALLOCATED;
    end else if ((head_cls == CLS_VERIFY) && head_all) begin
      head_status = ST_SUCCESS;
    end else begin
      head_none = 1'b0;
    end
  end

  assign need_xfer = (head_cls == CLS_READ) || (head_cls == CLS_COMPARE) ||
                     (head_cls == CLS_WRITE) || (head_cls == CLS_DSM);
  assign need_op = ((head_cls == CLS_READ) && !head_all) || (head_cls == CLS_VERIFY) ||
                   (head_cls == CLS_ZEROES) || (head_cls == CLS_FLUSH);
  assign res_ok = i_alloc_valid && !i_release_busy && (!need_xfer || xfer_fifo_ready) &&
                  (!need_op || op_fifo_ready);

  // The shutdown flush goes ahead of queued units
  assign drain_fire = flush_pend_r && i_alloc_valid && !i_release_busy && op_fifo_ready;
  assign bind_fire = !flush_pend_r && head_valid && !head_none && res_ok;
  assign pop = head_valid && ((head_none && i_fin_ready) || bind_fire);
  assign o_alloc_ready = bind_fire || drain_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pend_r <= 1'b0;
    end else if (i_ctrl.flush) begin
      flush_pend_r <= 1'b1;
    end else if (drain_fire) begin
      flush_pend_r <= 1'b0;
    end
  end

  // Finish units that take no slot
  assign o_fin_valid = head_valid && head_none;
  assign o_fin.ctx = head_unit.ctx;
  assign o_fin.status = head_status;

  // Give the drain flush a unit of zeros
  // No unit is bound while the flush is pending, so the registered flag selects the zeros
  // without waiting for the bind decision.
  assign bind_unit = flush_pend_r ? '0 : head_unit;

  // Bind record and per-slot contexts
  always_comb begin
    o_bind_valid = bind_fire || drain_fire;
    o_bind.slot = i_alloc.slot;
    o_bind.gen = i_alloc.gen;
    o_bind.ctx = bind_unit.ctx;
    o_bind.tag = bind_unit.tag;
    o_bind.cls = drain_fire ? CLS_FLUSH : head_cls;
    o_bind.drain = drain_fire;
    o_bind.fill = !drain_fire && head_lookup && head_all;
    o_bind.pi = PI_EN && !drain_fire && (head_cls != CLS_FLUSH) && (head_cls != CLS_DSM);
    o_bind.nblocks = bind_unit.dp.nblocks;
    o_bind.lbads4k = bind_unit.dp.lbads4k;
    o_bind.meta8 = bind_unit.dp.meta8;
    o_bind_dp = bind_unit.dp;
    o_bind_dp.dealloc = flush_pend_r ? '0 : head_mask;
    o_bind_trk.ns = bind_unit.ns;
    o_bind_trk.glba = bind_unit.glba;
    o_bind_trk.nblocks = bind_unit.dp.nblocks;
    o_bind_trk.lbads4k = bind_unit.dp.lbads4k;
    o_bind_trk.meta8 = bind_unit.dp.meta8;
    o_bind_trk.fua = bind_unit.fua;
    o_bind_trk.deac = bind_unit.deac;
  end

  // Queue the host transfer
  always_comb begin
    xfer_in.tag = head_unit.tag;
    xfer_in.slot = i_alloc.slot;
    xfer_in.c2h = (head_cls == CLS_READ);
    xfer_in.first_block = (head_cls == CLS_DSM) ? '0 : head_unit.first_block;
    xfer_in.nblocks = (head_cls == CLS_DSM) ? '0 : head_unit.dp.nblocks;
  end
  assign xfer_push = bind_fire && need_xfer;

  bnv_sched_pass_fifo #(
      .WIDTH($bits(xfer_req_t)),
      .DEPTH(XFER_DEPTH)
  ) u_xfer_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(xfer_push),
      .o_ready(xfer_fifo_ready),
      .i_data (xfer_in),
      .o_valid(xfer_fifo_valid),
      .i_ready(i_xfer_ready && o_xfer_valid),
      .o_data (o_xfer),
      .o_held (xfer_held)
  );

  assign o_xfer_valid = xfer_fifo_valid;

  // Queue the tracker operation that follows the bind
  always_comb begin
    op_in = '0;
    op_in.slot = i_alloc.slot;
    op_in.gen = i_alloc.gen;
    op_in.ns = bind_unit.ns;
    op_in.glba = bind_unit.glba;
    op_in.nblocks = bind_unit.dp.nblocks;
    op_in.lbads4k = bind_unit.dp.lbads4k;
    op_in.meta8 = bind_unit.dp.meta8;
    op_in.fua = bind_unit.fua;
    op_in.deac = bind_unit.deac;
    if (drain_fire) begin
      op_in.op = TRK_FLUSH;
      op_in.drain = 1'b1;
    end else if ((head_cls == CLS_READ) || (head_cls == CLS_VERIFY)) begin
      op_in.op = TRK_READ;
    end else if (head_cls == CLS_ZEROES) begin
      op_in.op = TRK_MARK;
    end else begin
      op_in.op = TRK_FLUSH;
    end
  end
  assign op_push = (bind_fire && need_op) || drain_fire;

  bnv_sched_pass_fifo #(
      .WIDTH($bits(trk_op_t)),
      .DEPTH(OP_DEPTH)
  ) u_op_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(op_push),
      .o_ready(op_fifo_ready),
      .i_data (op_in),
      .o_valid(o_op_valid),
      .i_ready(i_op_ready),
      .o_data (o_op),
      .o_held (op_held)
  );

  // Report the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trace_valid_r <= 1'b0;
    end else begin
      trace_valid_r <= bind_fire || drain_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_fire || drain_fire) begin
      trace_r.release_evt <= 1'b0;
      trace_r.tag <= drain_fire ? '0 : head_unit.tag;
      trace_r.slot <= i_alloc.slot;
    end
  end

  assign o_trace_valid = trace_valid_r;
  assign o_trace = trace_r;
  // Count issued units a cycle late, off the bind path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_issued <= 1'b0;
    end else begin
      o_issued <= bind_fire;
    end
  end

  // Idle takes the queued transfer and operation, not the ones passing through,
  // which a bind sends only from a ring that is not empty
  assign o_idle = ring_empty && !lk_fifo_valid && !xfer_held && !op_held && !flush_pend_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) unit_push |-> !ring_full);
  a_lk_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_lk_rsp_valid |-> !ready_r[PTR_W'(i_lk_rsp.uid)]);
  a_one_bind :
  assert property (@(posedge clk) disable iff (!rst_n) !(bind_fire && drain_fire));
  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.stop)
                   o_lk_valid && !i_lk_ready |=> o_lk_valid && $stable(
      o_lk
  ));
  a_alloc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) o_alloc_ready |-> i_alloc_valid);
  a_fin_take :
  assert property (@(posedge clk) disable iff (!rst_n) o_fin_valid && i_fin_ready |-> pop);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_unit_ready);
`endif

endmodule
