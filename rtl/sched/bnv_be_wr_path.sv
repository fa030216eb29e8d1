// Back-end write data path

module bnv_be_wr_path
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter bit PI_EN = 1'b1,
    parameter int unsigned SLOTS = NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Unit contexts written at bind
    input logic                  i_bind_valid,
    // Slot bits past SLOTS are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [SLOT_W-1:0] i_bind_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input unit_dp_t              i_bind_dp,

    // Units whose write request is on the stream
    input  logic  i_wr_valid,
    output logic  o_wr_ready,
    // The unit context RAM supplies the block counts
    /* verilator lint_off UNUSEDSIGNAL */
    input  work_t i_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Data buffer
    output logic                 o_brd_valid,
    input  logic                 i_brd_ready,
    output buf_rd_t              o_brd,
    input  logic                 i_brd_rvalid,
    input  logic    [DATA_W-1:0] i_brd_rdata,

    // Back-end write beats
    output logic      o_be_wdata_valid,
    input  logic      i_be_wdata_ready,
    output be_wbeat_t o_be_wdata,

    // Unit events
    output logic                   o_wr_done_valid,
    output logic      [SLOT_W-1:0] o_wr_done_slot,
    output logic                   o_wrpi_valid,
    output slot_evt_t              o_wrpi,

    output logic o_idle
);

  localparam int unsigned SLOT_IW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(BEAT_DEPTH + 1);

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_CTX,
    WR_BEATS
  } wr_state_e;

  // Beat tag for a slot read in flight
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
    logic              last;
  } beat_tag_t;

  wr_state_e state_r;
  logic [SLOT_W-1:0] slot_r;
  logic [GEN_W-1:0] gen_r;
  // Fill fields are read-side only
  /* verilator lint_off UNUSEDSIGNAL */
  unit_dp_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_IDX_W-1:0] count_r;
  logic [BEAT_IDX_W-1:0] total_r;
  logic [WORD_W-1:0] word_r;
  logic [BEAT_IDX_W-1:0] unit_beats;
  logic zeroes;
  logic beat_last;

  logic pi_ctx_valid;
  logic pi_ctx_ready;
  pi_ctx_t pi_ctx;

  logic [CNT_W-1:0] tag_count;
  logic [CNT_W-1:0] beat_count;
  logic tag_valid;
  beat_tag_t tag_in;
  beat_tag_t tag_out;
  logic tag_ready;
  logic credit;
  logic read_issue;
  logic zero_issue;
  logic beat_push;
  be_wbeat_t beat_in;
  logic beat_ready;
  logic beat_valid;
  be_wbeat_t beat_out;
  logic pi_in_ready;
  logic done_r;
  logic [SLOT_W-1:0] done_slot_r;

  // Take one unit at a time
  assign o_wr_ready = rst_n && (state_r == WR_IDLE);

  bnv_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(unit_dp_t)),
      .MACRO(1'b1)
  ) u_ctx_ram (
      .clk    (clk),
      .i_we   (i_bind_valid),
      .i_waddr(SLOT_IW'(i_bind_slot)),
      .i_wdata(i_bind_dp),
      .i_re   (i_wr_valid && o_wr_ready),
      .i_raddr(SLOT_IW'(i_wr.slot)),
      .o_rdata(ctx)
  );

  assign zeroes = (ctx.cls == CLS_ZEROES);
  assign unit_beats = data_beats(
      ctx.nblocks, ctx.lbads4k
  ) + BEAT_IDX_W'(meta_beats(
      ctx.nblocks, ctx.lbads4k, ctx.meta8
  ));

  // Choose the protection mode
  always_comb begin
    pi_ctx.slot = slot_r;
    pi_ctx.mode = PI_PASS;
    if (ctx.pi_type != 2'd0) begin
      if (ctx.pract) begin
        pi_ctx.mode = PI_INSERT;
      end else if (!zeroes && (ctx.prchk != 3'd0)) begin
        pi_ctx.mode = PI_CHECK;
      end
    end
    pi_ctx.pi_type = ctx.pi_type;
    pi_ctx.lbads4k = ctx.lbads4k;
    pi_ctx.nblocks = ctx.nblocks;
    pi_ctx.prchk = ctx.prchk;
    pi_ctx.reftag = ctx.reftag;
    pi_ctx.apptag = ctx.apptag;
    pi_ctx.appmask = ctx.appmask;
    pi_ctx.skip = '0;
  end

  assign pi_ctx_valid = (state_r == WR_CTX);

  // Slot reads are issued only against free beat buffer space
  assign credit = (32'(tag_count) + 32'(beat_count)) < BEAT_DEPTH;
  assign beat_last = (count_r == total_r);
  assign read_issue = (state_r == WR_BEATS) && !zeroes && credit && tag_ready && i_brd_ready;
  assign zero_issue = (state_r == WR_BEATS) && zeroes && !tag_valid && beat_ready;
  assign o_brd_valid = (state_r == WR_BEATS) && !zeroes && credit && tag_ready;
  assign o_brd.slot = slot_r;
  assign o_brd.word = word_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= WR_IDLE;
    end else begin
      unique case (state_r)
        WR_IDLE: begin
          if (i_wr_valid) begin
            state_r <= WR_CTX;
          end
        end
        WR_CTX: begin
          if (pi_ctx_ready) begin
            state_r <= WR_BEATS;
          end
        end
        default: begin
          if ((read_issue || zero_issue) && beat_last) begin
            state_r <= WR_IDLE;
          end
        end
      endcase
    end
  end

  // Walk data words, then metadata words
  always_ff @(posedge clk) begin
    if (i_wr_valid && o_wr_ready) begin
      slot_r  <= i_wr.slot;
      gen_r   <= i_wr.gen;
      count_r <= '0;
      word_r  <= '0;
    end else if (state_r == WR_CTX) begin
      total_r <= unit_beats - 1'b1;
    end else if (read_issue || zero_issue) begin
      count_r <= count_r + 1'b1;
      if (word_r == WORD_W'(data_beats(ctx.nblocks, ctx.lbads4k) - 1'b1)) begin
        word_r <= WORD_W'(META_WORD_BASE);
      end else begin
        word_r <= word_r + 1'b1;
      end
    end
  end

  // Tags of slot reads in flight
  assign tag_in.slot = slot_r;
  assign tag_in.gen  = gen_r;
  assign tag_in.last = beat_last;

  bnv_fifo #(
      .WIDTH($bits(beat_tag_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_tag_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(read_issue),
      .o_ready(tag_ready),
      .i_data (tag_in),
      .o_valid(tag_valid),
      .i_ready(i_brd_rvalid),
      .o_data (tag_out),
      .o_count(tag_count)
  );

  // Beats from the slot or the zero generator
  assign beat_push = i_brd_rvalid || zero_issue;

  always_comb begin
    if (i_brd_rvalid) begin
      beat_in.slot = tag_out.slot;
      beat_in.gen  = tag_out.gen;
      beat_in.data = i_brd_rdata;
      beat_in.last = tag_out.last;
    end else begin
      beat_in.slot = slot_r;
      beat_in.gen  = gen_r;
      beat_in.data = '0;
      beat_in.last = beat_last;
    end
    beat_in.poison = 1'b0;
  end

  bnv_fifo #(
      .WIDTH($bits(be_wbeat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(beat_push),
      .o_ready(beat_ready),
      .i_data (beat_in),
      .o_valid(beat_valid),
      .i_ready(pi_in_ready),
      .o_data (beat_out),
      .o_count(beat_count)
  );

  // Check or insert protection information, or pass beats straight on
  if (PI_EN) begin : g_pi
    bnv_pi_wr u_pi_wr (
        .clk         (clk),
        .rst_n       (rst_n),
        .i_ctx_valid (pi_ctx_valid),
        .o_ctx_ready (pi_ctx_ready),
        .i_ctx       (pi_ctx),
        .i_beat_valid(beat_valid),
        .o_beat_ready(pi_in_ready),
        .i_beat      (beat_out),
        .o_beat_valid(o_be_wdata_valid),
        .i_beat_ready(i_be_wdata_ready),
        .o_beat      (o_be_wdata),
        .o_res_valid (o_wrpi_valid),
        .i_res_ready (1'b1),
        .o_res       (o_wrpi)
    );
  end else begin : g_no_pi
    // The context has no consumer without the protection engine
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ctx;
    assign unused_ctx = ^{pi_ctx_valid, pi_ctx};
    /* verilator lint_on UNUSEDSIGNAL */
    assign pi_ctx_ready = 1'b1;
    assign o_be_wdata_valid = beat_valid;
    assign pi_in_ready = i_be_wdata_ready;
    assign o_be_wdata = beat_out;
    assign o_wrpi_valid = 1'b0;
    assign o_wrpi = '0;
  end

  // Unit ends when its last beat is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= o_be_wdata_valid && i_be_wdata_ready && o_be_wdata.last;
    end
  end

  always_ff @(posedge clk) begin
    if (o_be_wdata_valid && i_be_wdata_ready) begin
      done_slot_r <= o_be_wdata.slot;
    end
  end

  assign o_wr_done_valid = done_r;
  assign o_wr_done_slot = done_slot_r;

  assign o_idle = (state_r == WR_IDLE) && !tag_valid && !beat_valid;

`ifndef SYNTHESIS
  a_brd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_brd_valid && !i_brd_ready |=> o_brd_valid && $stable(
      o_brd
  ));
  a_brd_take :
  assert property (@(posedge clk) disable iff (!rst_n) o_brd_valid && i_brd_ready |-> read_issue);
  a_wr_take :
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_valid && o_wr_ready |=> state_r == WR_CTX);
  a_brd_return :
  assert property (@(posedge clk) disable iff (!rst_n) i_brd_rvalid |-> tag_valid && beat_ready);
  a_wdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_be_wdata_valid && !i_be_wdata_ready |=> o_be_wdata_valid && $stable(
      o_be_wdata
  ));
  a_no_mixed_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_brd_rvalid && zero_issue));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_wr_ready);
`endif

endmodule
