// Protection engine datapath

module bnv_pi_core
  import bnv_pkg::*;
#(
    parameter bit POISON_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Unit context
    input logic i_ctx_valid,
    output logic o_ctx_ready,
    input pi_ctx_t i_ctx,

    // Beats
    input logic i_beat_valid,
    output logic o_beat_ready,
    input be_wbeat_t i_beat,
    output logic o_beat_valid,
    input logic i_beat_ready,
    output be_wbeat_t o_beat,

    // Result
    output logic o_res_valid,
    input logic i_res_ready,
    output pi_res_t o_res
);

  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned CTX_IDX_W = 2;
  localparam int unsigned CTX_PTR_W = CTX_IDX_W + 1;
  localparam int unsigned BEAT_CNT_W = 7;
  localparam int unsigned BLOCK_W = 3;
  localparam int unsigned CRC_W = 16;
  localparam int unsigned REF_W = 32;
  localparam int unsigned REF_HI_W = REF_W - BLOCK_W;
  localparam int unsigned META_SLOTS = 4;
  localparam int unsigned META_BITS = 64;
  localparam int unsigned OUT_DEPTH = 2;
  localparam logic [BEAT_CNT_W-1:0] LAST_BEAT_512 = 7'd15;
  localparam logic [BEAT_CNT_W-1:0] LAST_BEAT_4K = 7'd127;
  localparam logic [15:0] APP_ESCAPE = 16'hFFFF;
  localparam logic [31:0] REF_ESCAPE = 32'hFFFF_FFFF;

  typedef struct packed {
    pi_ctx_t ctx;
    logic [REF_HI_W-1:0] ref_hi_inc;
  } unit_t;

  typedef struct packed {
    logic meta;
    logic meta_idx;
    logic [BLOCK_W-1:0] block;
    logic block_first;
    logic block_last;
  } beat_info_t;

  // Context queue
  unit_t unit_r[CTX_DEPTH];
  logic [CTX_PTR_W-1:0] ctx_wr_ptr_r;
  logic [CTX_PTR_W-1:0] ctx_in_ptr_r;
  logic [CTX_PTR_W-1:0] ctx_out_ptr_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The input stage reads only the block size, count and mode
  unit_t unit_in;
  /* verilator lint_on UNUSEDSIGNAL */
  unit_t unit_out;
  logic ctx_push;
  logic ctx_pending;

  // Input counters
  logic [BEAT_CNT_W-1:0] beat_cnt_r;
  logic [BLOCK_W-1:0] block_r;
  logic meta_r;
  logic meta_idx_r;
  logic block_last_beat;
  logic unit_last_block;
  beat_info_t info_in;

  // Pipeline registers
  logic advance;
  logic beat_accept;
  logic valid0_r;
  be_wbeat_t beat0_r;
  beat_info_t info0_r;
  logic valid1_r;
  be_wbeat_t beat1_r;
  beat_info_t info1_r;
  logic [CRC_W-1:0] term1_r;
  logic valid2_r;
  be_wbeat_t beat2_r;
  logic meta2_r;
  logic meta_idx2_r;

  // Guard accumulation
  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] state_term;
  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;
  logic [CRC_W-1:0] guard_r[UNIT_BLOCKS];

  // Metadata stage
  logic [META_SLOTS-1:0] slot_valid;
  logic [META_SLOTS-1:0] guard_err;
  logic [META_SLOTS-1:0] app_err;
  logic [META_SLOTS-1:0] ref_err;
  logic beat_err;
  status_t beat_status;
  logic unit_err_r;
  status_t unit_status_r;
  logic unit_err;
  status_t unit_status;
  be_wbeat_t beat_out;
  be_wbeat_t beat_final;
  logic out_push;
  logic out_ready;
  logic res_push;
  logic res_ready;
  pi_res_t res_in;

  // Accept contexts
  assign o_ctx_ready = rst_n && ((ctx_wr_ptr_r ^ ctx_out_ptr_r) != {1'b1, {CTX_IDX_W{1'b0}}});
  assign ctx_push = i_ctx_valid && o_ctx_ready;
  assign ctx_pending = ctx_in_ptr_r != ctx_wr_ptr_r;
  assign unit_in = unit_r[ctx_in_ptr_r[CTX_IDX_W-1:0]];
  assign unit_out = unit_r[ctx_out_ptr_r[CTX_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (ctx_push) begin
      unit_r[ctx_wr_ptr_r[CTX_IDX_W-1:0]] <= '{
          ctx: i_ctx,
          ref_hi_inc: i_ctx.reftag[REF_W-1:BLOCK_W] + REF_HI_W'(1)
      };
    end
  end

  // Stall every stage together on registered FIFO space
  assign advance = out_ready && res_ready;
  assign o_beat_ready = rst_n && advance && ctx_pending;
  assign beat_accept = i_beat_valid && o_beat_ready;

  // Locate the beat within its unit
  assign block_last_beat = unit_in.ctx.lbads4k ? (beat_cnt_r == LAST_BEAT_4K) :
      (beat_cnt_r[3:0] == LAST_BEAT_512[3:0]);
  assign unit_last_block = ({1'b0, block_r} + 1'b1) == unit_in.ctx.nblocks;

  always_comb begin
    info_in.meta = meta_r;
    info_in.meta_idx = meta_idx_r;
    info_in.block = block_r;
    info_in.block_first = (beat_cnt_r == '0);
    info_in.block_last = block_last_beat;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_cnt_r <= '0;
      block_r <= '0;
      meta_r <= 1'b0;
      meta_idx_r <= 1'b0;
    end else if (beat_accept) begin
      if (i_beat.last) begin
        beat_cnt_r <= '0;
        block_r <= '0;
        meta_r <= 1'b0;
        meta_idx_r <= 1'b0;
      end else if (meta_r) begin
        meta_idx_r <= 1'b1;
      end else if (block_last_beat) begin
        beat_cnt_r <= '0;
        if (unit_last_block) begin
          block_r <= '0;
          meta_r  <= 1'b1;
        end else begin
          block_r <= block_r + 1'b1;
        end
      end else begin
        beat_cnt_r <= beat_cnt_r + 1'b1;
      end
    end
  end

  // Advance context pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_wr_ptr_r  <= '0;
      ctx_in_ptr_r  <= '0;
      ctx_out_ptr_r <= '0;
    end else begin
      if (ctx_push) begin
        ctx_wr_ptr_r <= ctx_wr_ptr_r + 1'b1;
      end
      if (beat_accept && i_beat.last) begin
        ctx_in_ptr_r <= ctx_in_ptr_r + 1'b1;
      end
      if (out_push && beat2_r.last) begin
        ctx_out_ptr_r <= ctx_out_ptr_r + 1'b1;
      end
    end
  end

  // Advance stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid0_r <= 1'b0;
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
    end else if (advance) begin
      valid0_r <= beat_accept;
      valid1_r <= valid0_r;
      valid2_r <= valid1_r;
    end
  end

  // Advance stage payloads
  always_ff @(posedge clk) begin
    if (advance) begin
      beat0_r <= i_beat;
      info0_r <= info_in;
      beat1_r <= beat0_r;
      info1_r <= info0_r;
      term1_r <= data_term;
      beat2_r <= beat1_r;
      meta2_r <= info1_r.meta;
      meta_idx2_r <= info1_r.meta_idx;
    end
  end

  // Compute the beat's CRC term, then fold in the running state
  bnv_pi_crc16 #(
      .DATA_W(DATA_W)
  ) u_crc (
      .i_data      (beat0_r.data),
      .i_state     (crc_r),
      .o_data_term (data_term),
      .o_state_term(state_term)
  );

  assign crc_nxt = info1_r.block_first ? term1_r : (term1_r ^ state_term);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_r <= '0;
    end else if (advance && valid1_r && !info1_r.meta) begin
      crc_r <= crc_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid1_r && !info1_r.meta && info1_r.block_last) begin
      guard_r[info1_r.block] <= crc_nxt;
    end
  end

  // Check or rebuild each block's protection information
  always_comb begin
    beat_out = beat2_r;
    slot_valid = '0;
    guard_err = '0;
    app_err = '0;
    ref_err = '0;
    for (int q = 0; q < META_SLOTS; q++) begin
      logic [BLOCK_W-1:0] block;
      logic [META_BITS-1:0] field;
      logic [15:0] guard_seen;
      logic [15:0] app_seen;
      logic [31:0] ref_seen;
      logic [BLOCK_W:0] ref_low;
      logic [31:0] ref_expect;
      logic [15:0] guard_calc;
      logic escape;
      logic check;

      block = unit_out.ctx.lbads4k ? '0 : BLOCK_W'({meta_idx2_r, q[1:0]});
      field = beat2_r.data[q*META_BITS+:META_BITS];
      guard_seen = {field[7:0], field[15:8]};
      app_seen = {field[23:16], field[31:24]};
      ref_seen = {field[39:32], field[47:40], field[55:48], field[63:56]};
      guard_calc = guard_r[block];

      ref_low = {1'b0, unit_out.ctx.reftag[BLOCK_W-1:0]} + {1'b0, block};
      if (unit_out.ctx.pi_type == 2'd3) begin
        ref_expect = unit_out.ctx.reftag;
      end else begin
        ref_expect = {
          ref_low[BLOCK_W] ? unit_out.ref_hi_inc : unit_out.ctx.reftag[REF_W-1:BLOCK_W],
          ref_low[BLOCK_W-1:0]
        };
      end

      slot_valid[q] = valid2_r && meta2_r &&
          (unit_out.ctx.lbads4k ? (q == 0) : ({1'b0, block} < unit_out.ctx.nblocks));

      if (unit_out.ctx.pi_type == 2'd3) begin
        escape = (app_seen == APP_ESCAPE) && (ref_seen == REF_ESCAPE);
      end else begin
        escape = (app_seen == APP_ESCAPE);
      end
      check = slot_valid[q] && (unit_out.ctx.mode == PI_CHECK) && (unit_out.ctx.pi_type != 2'd0) &&
          !unit_out.ctx.skip[block] && !escape;

      guard_err[q] = check && unit_out.ctx.prchk[2] && (guard_seen != guard_calc);
      app_err[q] = check && unit_out.ctx.prchk[1] &&
          (((app_seen ^ unit_out.ctx.apptag) & unit_out.ctx.appmask) != '0);
      ref_err[q] = check && unit_out.ctx.prchk[0] && (unit_out.ctx.pi_type != 2'd3) &&
          (ref_seen != ref_expect);

      if (slot_valid[q] && (unit_out.ctx.mode == PI_INSERT)) begin
        beat_out.data[q*META_BITS+:META_BITS] = {
          ref_expect[7:0],
          ref_expect[15:8],
          ref_expect[23:16],
          ref_expect[31:24],
          unit_out.ctx.apptag[7:0],
          unit_out.ctx.apptag[15:8],
          guard_calc[7:0],
          guard_calc[15:8]
        };
      end
    end
  end

  // Pick the first failing block, guard before application before reference
  always_comb begin
    beat_err = 1'b0;
    beat_status = ST_SUCCESS;
    for (int q = META_SLOTS - 1; q >= 0; q--) begin
      if (guard_err[q]) begin
        beat_err = 1'b1;
        beat_status = ST_GUARD_ERROR;
      end else if (app_err[q]) begin
        beat_err = 1'b1;
        beat_status = ST_APPTAG_ERROR;
      end else if (ref_err[q]) begin
        beat_err = 1'b1;
        beat_status = ST_REFTAG_ERROR;
      end
    end
  end

  assign unit_err = unit_err_r || beat_err;
  assign unit_status = unit_err_r ? unit_status_r : beat_status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_err_r <= 1'b0;
      unit_status_r <= ST_SUCCESS;
    end else if (out_push) begin
      if (beat2_r.last) begin
        unit_err_r <= 1'b0;
        unit_status_r <= ST_SUCCESS;
      end else begin
        unit_err_r <= unit_err;
        unit_status_r <= unit_status;
      end
    end
  end

  // Poison a failed unit on its last beat
  always_comb begin
    beat_final = beat_out;
    if (POISON_EN && beat2_r.last && unit_err) begin
      beat_final.poison = 1'b1;
    end
  end

  assign out_push = advance && valid2_r;
  assign res_push = out_push && beat2_r.last;
  assign res_in   = '{slot: unit_out.ctx.slot, status: unit_status};

  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy is not needed because o_ready already gives the stall
  bnv_fifo #(
      .WIDTH($bits(be_wbeat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (beat_final),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy is not needed because o_ready already gives the stall
  bnv_fifo #(
      .WIDTH($bits(pi_res_t)),
      .DEPTH(OUT_DEPTH)
  ) u_res_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(res_push),
      .o_ready(res_ready),
      .i_data (res_in),
      .o_valid(o_res_valid),
      .i_ready(i_res_ready),
      .o_data (o_res),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  logic [3:0] expect_meta_beats;
  assign expect_meta_beats = unit_in.ctx.lbads4k ? 4'd1 : ((unit_in.ctx.nblocks + 4'd3) >> 2);

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat
  ));
  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_ctx_valid && !o_ctx_ready |=> i_ctx_valid && $stable(
      i_ctx
  ));
  a_nblocks_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctx_push |-> (i_ctx.nblocks != '0) &&
                   (i_ctx.nblocks <= UNIT_CNT_W'(UNIT_BLOCKS)) &&
                   (!i_ctx.lbads4k || i_ctx.nblocks == 4'd1));
  a_unit_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_accept && unit_in.ctx.mode != PI_PASS |->
                   (i_beat.last == (meta_r && ({3'd0, meta_idx_r} + 4'd1 == expect_meta_beats))));
  a_units_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) valid2_r |-> ctx_out_ptr_r != ctx_wr_ptr_r);
`endif

endmodule
