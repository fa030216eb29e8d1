// Unit counts of the parked command contexts

module bnv_sched_count
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned QUEUES   = NUM_QUEUES,
    parameter int unsigned CONTEXTS = CTX_NUM
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Finished units
    input  logic i_fin_slot_valid,
    output logic o_fin_slot_ready,
    input  fin_t i_fin_slot,
    input  logic i_fin_none_valid,
    output logic o_fin_none_ready,
    input  fin_t i_fin_none,

    // Finished units of the context being split, counted by the splitter
    input  logic                i_splitting,
    input  logic    [CTX_W-1:0] i_cur_ctx,
    output logic                o_cur_slot_valid,
    output status_t             o_cur_slot_status,
    output logic                o_cur_none_valid,
    output status_t             o_cur_none_status,

    // Context word written at take
    input logic                  i_take_valid,
    // Context bits past CONTEXTS are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [CTX_W-1:0] i_take_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input ctx_info_t             i_take_info,

    // End word written when a split ends with units left
    input logic                 i_end_valid,
    input logic     [CTX_W-1:0] i_end_ctx,
    input ctx_end_t             i_end_word,

    // Abort lookup of the context word, and the cancel it applies
    input  logic                  i_lookup_valid,
    input  logic    [  CTX_W-1:0] i_lookup_ctx,
    output logic    [  QID_W-1:0] o_lookup_sqid,
    output logic    [EPOCH_W-1:0] o_lookup_epoch,
    input  logic                  i_cancel_valid,
    input  logic                  i_cancel_apply,
    input  logic    [  CTX_W-1:0] i_cancel_ctx,
    input  status_t               i_cancel_status,

    // Context state for the SQ deletion check
    input logic    [CONTEXTS-1:0]              i_started,
    input logic    [CONTEXTS-1:0]              i_cancelled,
    input logic    [  QUEUES-1:0][EPOCH_W-1:0] i_sq_epoch,
    input status_t [  QUEUES-1:0]              i_sq_status,

    // Command ends
    output logic                 o_ended_valid,
    output logic     [CTX_W-1:0] o_ended_ctx,
    output logic                 o_end_valid,
    input  logic                 i_end_ready,
    output end_rec_t             o_end
);

  localparam int unsigned FIN_DEPTH = 2;
  localparam int unsigned CTX_IW = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned QID_IW = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  typedef logic [CONTEXTS-1:0] ctx_vec_t;

  // Tell whether a context taken with this epoch was cancelled by an SQ deletion since
  function automatic logic sq_moved(input logic [QID_W-1:0] sqid, input logic [EPOCH_W-1:0] epoch,
                                    input logic [QUEUES-1:0][EPOCH_W-1:0] sq_epoch);
    if (sqid >= QID_W'(QUEUES)) begin
      return 1'b0;
    end
    return epoch != sq_epoch[QID_IW'(sqid)];
  endfunction

  logic fs_valid;
  fin_t fs;
  logic fs_pop;
  logic fn_valid;
  fin_t fn;
  logic fn_pop;
  logic fs_cur;
  logic fn_cur;
  logic fs_park;
  logic fn_park;
  logic fs_go;
  logic fn_go;

  logic a_valid;
  logic [CTX_W-1:0] a_ctx;
  logic [1:0] a_dec;
  status_t a_status;
  ctx_info_t info_rdata;
  logic info_re;
  // Context bits past CONTEXTS are zero at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CTX_W-1:0] info_raddr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic b_valid_r;
  logic [CTX_W-1:0] b_ctx_r;
  logic [1:0] b_dec_r;
  logic b_cancel_r;
  status_t b_status_r;
  ctx_end_t end_rdata;
  ctx_fin_t fin_rdata;
  ctx_vec_t fvalid_r;
  logic last_valid_r;
  logic [CTX_W-1:0] last_ctx_r;
  ctx_fin_t last_word_r;
  logic b_bypass;
  ctx_fin_t b_old;
  ctx_fin_t b_new;
  logic b_done;
  logic b_stale;
  end_rec_t b_rec;
  // The FIFO holds one entry per context, so it is never full
  /* verilator lint_off UNUSEDSIGNAL */
  logic ended_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue finished units
  bnv_fifo #(
      .WIDTH($bits(fin_t)),
      .DEPTH(FIN_DEPTH)
  ) u_fin_slot_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(i_fin_slot_valid),
      .o_ready(o_fin_slot_ready),
      .i_data (i_fin_slot),
      .o_valid(fs_valid),
      .i_ready(fs_pop),
      .o_data (fs),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bnv_fifo #(
      .WIDTH($bits(fin_t)),
      .DEPTH(FIN_DEPTH)
  ) u_fin_none_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(i_fin_none_valid),
      .o_ready(o_fin_none_ready),
      .i_data (i_fin_none),
      .o_valid(fn_valid),
      .i_ready(fn_pop),
      .o_data (fn),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Route finished units, the current context to the splitter and the others through the RAMs
  // The RAM port takes one event a cycle: a cancel first, then a slot unit, then a
  // slotless unit, which joins the slot unit when both are for one context. The port
  // is also held in the cycle an Abort lookup reads the context word.
  assign fs_cur = fs_valid && i_splitting && (fs.ctx == i_cur_ctx);
  assign fn_cur = fn_valid && i_splitting && (fn.ctx == i_cur_ctx);
  assign fs_park = fs_valid && !fs_cur;
  assign fn_park = fn_valid && !fn_cur;
  assign fs_go = fs_park && !i_lookup_valid && !i_cancel_valid;
  assign fn_go = fn_park && !i_lookup_valid && !i_cancel_valid &&
                 (!fs_park || (fs_go && (fn.ctx == fs.ctx)));
  assign fs_pop = fs_cur || fs_go;
  assign fn_pop = fn_cur || fn_go;

  assign o_cur_slot_valid = fs_cur;
  assign o_cur_slot_status = fs.status;
  assign o_cur_none_valid = fn_cur;
  assign o_cur_none_status = fn.status;

  // Select the RAM event
  assign a_valid = i_cancel_valid || fs_go || fn_go;
  assign a_ctx = i_cancel_valid ? i_cancel_ctx : fs_go ? fs.ctx : fn.ctx;
  assign a_dec = 2'(fs_go) + 2'(fn_go);

  always_comb begin
    if (i_cancel_valid) begin
      a_status = i_cancel_status;
    end else if (fs_go && (fs.status != ST_SUCCESS)) begin
      a_status = fs.status;
    end else if (fn_go) begin
      a_status = fn.status;
    end else begin
      a_status = ST_SUCCESS;
    end
  end

  // A cancel that its SQ check turns down is dropped after the read
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid && (!i_cancel_valid || i_cancel_apply);
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_ctx_r    <= a_ctx;
      b_dec_r    <= a_dec;
      b_cancel_r <= i_cancel_valid;
      b_status_r <= a_status;
    end
  end

  // Read the context words
  assign info_re = i_lookup_valid || a_valid;
  assign info_raddr = i_lookup_valid ? i_lookup_ctx : a_ctx;

  bnv_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(ctx_info_t)),
      .MACRO(1'b1)
  ) u_info_ram (
      .clk    (clk),
      .i_we   (i_take_valid),
      .i_waddr(CTX_IW'(i_take_ctx)),
      .i_wdata(i_take_info),
      .i_re   (info_re),
      .i_raddr(CTX_IW'(info_raddr)),
      .o_rdata(info_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(ctx_end_t)),
      .MACRO(1'b1)
  ) u_end_ram (
      .clk    (clk),
      .i_we   (i_end_valid),
      .i_waddr(CTX_IW'(i_end_ctx)),
      .i_wdata(i_end_word),
      .i_re   (a_valid),
      .i_raddr(CTX_IW'(a_ctx)),
      .o_rdata(end_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(ctx_fin_t)),
      .MACRO(1'b1)
  ) u_fin_ram (
      .clk    (clk),
      .i_we   (b_valid_r),
      .i_waddr(CTX_IW'(b_ctx_r)),
      .i_wdata(b_new),
      .i_re   (a_valid),
      .i_raddr(CTX_IW'(a_ctx)),
      .o_rdata(fin_rdata)
  );

  // Update the finished count
  // The RAM returns the old word for a write in the read cycle, so the word
  // written one cycle earlier is taken from the bypass register. A context
  // whose fin word was never written starts from its end word's status.
  assign b_bypass = last_valid_r && (last_ctx_r == b_ctx_r);

  always_comb begin
    if (b_bypass) begin
      b_old = last_word_r;
    end else if (fvalid_r[CTX_IW'(b_ctx_r)]) begin
      b_old = fin_rdata;
    end else begin
      b_old.finished = '0;
      b_old.status   = end_rdata.status;
    end
    b_new.finished = b_old.finished + UCNT_W'(b_dec_r);
    if (b_cancel_r || (b_old.status == ST_SUCCESS)) begin
      b_new.status = b_status_r;
    end else begin
      b_new.status = b_old.status;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      fvalid_r <= '0;
      last_valid_r <= 1'b0;
    end else begin
      fvalid_r <= (fvalid_r | (CONTEXTS'(b_valid_r) << CTX_IW'(b_ctx_r))) &
                  ~(CONTEXTS'(i_take_valid) << CTX_IW'(i_take_ctx));
      last_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_r) begin
      last_ctx_r  <= b_ctx_r;
      last_word_r <= b_new;
    end
  end

  // End the command when its last unit is counted
  // An Abort applied in this cycle wins, so its DONE answer matches the status.
  assign b_done = b_valid_r && !b_cancel_r && (b_new.finished == end_rdata.remaining);
  assign b_stale = sq_moved(
      info_rdata.sqid, info_rdata.epoch, i_sq_epoch
  ) && !i_started[CTX_IW'(b_ctx_r)] && !i_cancelled[CTX_IW'(b_ctx_r)];

  always_comb begin
    b_rec.ctx = b_ctx_r;
    b_rec.tag = info_rdata.tag;
    b_rec.status = b_new.status;
    if (i_cancel_apply && (i_cancel_ctx == b_ctx_r)) begin
      b_rec.status = i_cancel_status;
    end else if (b_stale) begin
      b_rec.status = i_sq_status[QID_IW'(info_rdata.sqid)];
    end
  end

  assign o_lookup_sqid = info_rdata.sqid;
  assign o_lookup_epoch = info_rdata.epoch;

  assign o_ended_valid = b_done;
  assign o_ended_ctx = b_ctx_r;

  // Hold every ended command, one entry per context, so counting never waits for o_done
  bnv_sched_ram_fifo #(
      .WIDTH($bits(end_rec_t)),
      .DEPTH(CONTEXTS),
      .MACRO(1'b1)
  ) u_end_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(b_done),
      .o_ready(ended_ready),
      .i_data (b_rec),
      .o_valid(o_end_valid),
      .i_ready(i_end_ready),
      .o_data (o_end)
  );

`ifndef SYNTHESIS
  a_end_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_done |-> ended_ready);
  a_event_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   a_valid |-> !(i_splitting && (a_ctx == i_cur_ctx)));
  a_end_before_event :
  assert property (@(posedge clk) disable iff (!rst_n)
                   a_valid |-> !(i_end_valid && (i_end_ctx == a_ctx)));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_fin_slot_ready && !o_fin_none_ready);
`endif

endmodule
