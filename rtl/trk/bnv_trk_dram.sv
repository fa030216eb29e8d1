// Bitmap DRAM master

module bnv_trk_dram
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line writes, applied in order under one write ID
    input  logic                   i_wr_valid,
    output logic                   o_wr_ready,
    input  logic [DRAM_ADDR_W-1:0] i_wr_addr,
    input  logic [  LINE_BITS-1:0] i_wr_data,
    output logic [           15:0] o_wr_count,
    output logic [           15:0] o_b_count,

    // Outstanding write lookup
    input  logic [DRAM_ADDR_W-1:0] i_query_addr,
    output logic                   o_query_pending,

    // Line reads
    input  logic                   i_rd_valid,
    output logic                   o_rd_ready,
    input  logic [  DRAM_ID_W-1:0] i_rd_id,
    input  logic [DRAM_ADDR_W-1:0] i_rd_addr,
    output logic                   o_fill_valid,
    input  logic                   i_fill_ready,
    output logic [  DRAM_ID_W-1:0] o_fill_id,
    output logic [  LINE_BITS-1:0] o_fill_data,
    output logic                   o_fill_err,

    // AXI4 master
    output logic o_dram_awvalid,
    input logic i_dram_awready,
    output logic [DRAM_ID_W-1:0] o_dram_awid,
    output logic [DRAM_ADDR_W-1:0] o_dram_awaddr,
    output logic [7:0] o_dram_awlen,
    output logic [2:0] o_dram_awsize,
    output logic [1:0] o_dram_awburst,
    output logic o_dram_wvalid,
    input logic i_dram_wready,
    output logic [DRAM_DATA_W-1:0] o_dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] o_dram_wstrb,
    output logic o_dram_wlast,
    input logic i_dram_bvalid,
    output logic o_dram_bready,
    // Every write uses ID 0, so B responses need no ID match
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DRAM_ID_W-1:0] i_dram_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] i_dram_bresp,
    output logic o_dram_arvalid,
    input logic i_dram_arready,
    output logic [DRAM_ID_W-1:0] o_dram_arid,
    output logic [DRAM_ADDR_W-1:0] o_dram_araddr,
    output logic [7:0] o_dram_arlen,
    output logic [2:0] o_dram_arsize,
    output logic [1:0] o_dram_arburst,
    input logic i_dram_rvalid,
    output logic o_dram_rready,
    input logic [DRAM_ID_W-1:0] i_dram_rid,
    input logic [DRAM_DATA_W-1:0] i_dram_rdata,
    input logic [1:0] i_dram_rresp,
    input logic i_dram_rlast,

    // Events
    output logic o_wr_err,
    output logic [DRAM_ADDR_W-1:0] o_wr_err_addr,
    output logic o_dram_err,
    output logic o_stale_rsp,
    output logic o_idle
);

  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned PEND_DEPTH = 16;
  localparam int unsigned PEND_PTR_W = 5;
  localparam int unsigned NUM_IDS = 1 << DRAM_ID_W;
  localparam logic [2:0] LINE_SIZE = 3'd5;

  // Every write of the tracker is recorded from enqueue to its B response
  logic [DRAM_ADDR_W-1:0] pend_addr_r[PEND_DEPTH];
  logic [PEND_PTR_W-1:0] pend_head_r;
  logic [PEND_PTR_W-1:0] pend_tail_r;
  logic [PEND_DEPTH-1:0] pend_live;
  logic pend_full;
  logic wq_ready;
  logic wr_push;
  logic b_take;
  logic b_expected;

  assign pend_full = (pend_tail_r - pend_head_r) == PEND_PTR_W'(PEND_DEPTH);
  assign o_wr_ready = rst_n && wq_ready && !pend_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign b_expected = (pend_tail_r != pend_head_r);
  assign b_take = i_dram_bvalid;
  // Take no response while reset is asserted
  assign o_dram_bready = rst_n;

  always_comb begin
    for (int i = 0; i < PEND_DEPTH; i++) begin
      logic [PEND_PTR_W-1:0] offset;
      offset = PEND_PTR_W'(i) - pend_head_r;
      pend_live[i] = offset < (pend_tail_r - pend_head_r);
    end
    o_query_pending = 1'b0;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (pend_live[i] && (pend_addr_r[i] == i_query_addr)) begin
        o_query_pending = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_push) begin
      pend_addr_r[pend_tail_r[PEND_PTR_W-2:0]] <= i_wr_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_head_r <= '0;
      pend_tail_r <= '0;
      o_wr_count  <= '0;
      o_b_count   <= '0;
    end else begin
      if (wr_push) begin
        pend_tail_r <= pend_tail_r + 1'b1;
        o_wr_count  <= o_wr_count + 1'b1;
      end
      if (b_take && b_expected) begin
        pend_head_r <= pend_head_r + 1'b1;
        o_b_count   <= o_b_count + 1'b1;
      end
    end
  end

  // Write queue to AW and W
  logic wq_valid;
  logic [DRAM_ADDR_W+LINE_BITS-1:0] wq_head;
  logic wq_pop;
  logic aw_sent_r;
  logic w_sent_r;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;

  bnv_fifo #(
      .WIDTH(DRAM_ADDR_W + LINE_BITS),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(wr_push),
      .o_ready(wq_ready),
      .i_data ({i_wr_addr, i_wr_data}),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  assign o_dram_awvalid = wq_valid && !aw_sent_r;
  assign o_dram_awid = '0;
  assign o_dram_awaddr = wq_head[LINE_BITS+:DRAM_ADDR_W];
  assign o_dram_awlen = 8'd0;
  assign o_dram_awsize = LINE_SIZE;
  assign o_dram_awburst = 2'b01;
  assign o_dram_wvalid = wq_valid && !w_sent_r;
  assign o_dram_wdata = wq_head[LINE_BITS-1:0];
  assign o_dram_wstrb = '1;
  assign o_dram_wlast = 1'b1;
  assign wq_pop = wq_valid && (aw_sent_r || i_dram_awready) && (w_sent_r || i_dram_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_sent_r <= 1'b0;
      w_sent_r  <= 1'b0;
    end else if (wq_pop) begin
      aw_sent_r <= 1'b0;
      w_sent_r  <= 1'b0;
    end else begin
      if (o_dram_awvalid && i_dram_awready) begin
        aw_sent_r <= 1'b1;
      end
      if (o_dram_wvalid && i_dram_wready) begin
        w_sent_r <= 1'b1;
      end
    end
  end

  // Read address
  logic ar_valid_r;
  logic [DRAM_ID_W-1:0] ar_id_r;
  logic [DRAM_ADDR_W-1:0] ar_addr_r;
  logic [NUM_IDS-1:0] rd_live_r;
  logic rd_push;
  logic r_known;
  logic r_take;

  assign o_rd_ready = rst_n && (!ar_valid_r || i_dram_arready);
  assign rd_push = i_rd_valid && o_rd_ready;
  assign o_dram_arvalid = ar_valid_r;
  assign o_dram_arid = ar_id_r;
  assign o_dram_araddr = ar_addr_r;
  assign o_dram_arlen = 8'd0;
  assign o_dram_arsize = LINE_SIZE;
  assign o_dram_arburst = 2'b01;
  assign r_known = rd_live_r[i_dram_rid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_r <= 1'b0;
      ar_id_r <= '0;
      ar_addr_r <= '0;
      rd_live_r <= '0;
    end else begin
      if (rd_push) begin
        ar_valid_r <= 1'b1;
        ar_id_r <= i_rd_id;
        ar_addr_r <= i_rd_addr;
      end else if (i_dram_arready) begin
        ar_valid_r <= 1'b0;
      end
      if (r_take && r_known && i_dram_rlast) begin
        rd_live_r[i_dram_rid] <= 1'b0;
      end
      if (rd_push) begin
        rd_live_r[i_rd_id] <= 1'b1;
      end
    end
  end

  // Register the R channel
  // Every beat is registered before the cache sees it, and RREADY is the slice's own room, so no
  // path runs from the R inputs into the cache or back to RREADY. The ID is released on entry, which
  // is safe because the cache reuses an ID only after its fill has left the slice.
  localparam int unsigned R_W = DRAM_ID_W + 1 + DRAM_DATA_W;

  logic r_push;
  logic rq_ready;
  logic rq_valid;
  logic [R_W-1:0] rq_head;
  logic [1:0] rq_count;

  assign o_dram_rready = rq_ready;
  assign r_take = i_dram_rvalid && rq_ready;
  // Drop responses that match nothing outstanding
  assign r_push = r_take && r_known;

  bnv_fifo #(
      .WIDTH(R_W),
      .DEPTH(2)
  ) u_rq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(r_push),
      .o_ready(rq_ready),
      .i_data ({i_dram_rid, i_dram_rresp != 2'b00, i_dram_rdata}),
      .o_valid(rq_valid),
      .i_ready(i_fill_ready),
      .o_data (rq_head),
      .o_count(rq_count)
  );

  assign o_fill_valid = rq_valid;
  assign o_fill_id = rq_head[DRAM_DATA_W+1+:DRAM_ID_W];
  assign o_fill_err = rq_head[DRAM_DATA_W];
  assign o_fill_data = rq_head[DRAM_DATA_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_dram_err  <= 1'b0;
      o_stale_rsp <= 1'b0;
    end else begin
      o_dram_err <= (o_fill_valid && i_fill_ready && o_fill_err) ||
          (i_dram_bvalid && b_expected && (i_dram_bresp != 2'b00));
      o_stale_rsp <= (r_take && !r_known) || (i_dram_bvalid && !b_expected);
    end
  end

  // Failed line write, with the address recorded when it was queued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_wr_err <= 1'b0;
    end else begin
      o_wr_err <= i_dram_bvalid && b_expected && (i_dram_bresp != 2'b00);
    end
  end

  always_ff @(posedge clk) begin
    if (i_dram_bvalid) begin
      o_wr_err_addr <= pend_addr_r[pend_head_r[PEND_PTR_W-2:0]];
    end
  end

  assign o_idle = !b_expected && (rd_live_r == '0) && !ar_valid_r && (wq_count == '0) &&
      (rq_count == '0);

`ifndef SYNTHESIS
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_dram_awvalid && !i_dram_awready |=> o_dram_awvalid && $stable(
      o_dram_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_dram_wvalid && !i_dram_wready |=> o_dram_wvalid && $stable(
      o_dram_wdata
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_dram_arvalid && !i_dram_arready |=> o_dram_arvalid && $stable(
      o_dram_araddr
  ));
  a_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_push |-> !rd_live_r[i_rd_id]);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_wr_ready && !o_rd_ready && !o_dram_bready && !o_dram_rready);
`endif

endmodule
