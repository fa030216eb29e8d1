// Bitmap DRAM master

module bnv_trk_dram
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter int unsigned RETRIES    = DRAM_WR_RETRIES,
    parameter int unsigned FAIL_LINES = DRAM_FAIL_LINES
) (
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
    input logic [DRAM_ID_W-1:0] i_dram_bid,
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
    output logic o_fatal,
    output logic o_idle,

    // Lines given up, held for firmware
    output logic [FAIL_LINES-1:0] o_fail_valid,
    output logic [FAIL_LINES-1:0][DRAM_ADDR_W-1:0] o_fail_addr,
    output logic o_fail_all
);

  localparam int unsigned PEND_DEPTH = 16;
  localparam int unsigned PEND_IDX_W = 4;
  localparam int unsigned PEND_PTR_W = 5;
  localparam int unsigned RETRY_W = (RETRIES > 0) ? $clog2(RETRIES + 1) : 1;
  localparam int unsigned SENT_W = $clog2(PEND_DEPTH + 1);
  localparam int unsigned NUM_IDS = 1 << DRAM_ID_W;
  localparam logic [2:0] LINE_SIZE = 3'd5;

  // Every write is kept, address and data, from enqueue until it lands or is given up. Entries
  // from head to send are on the bus or answered, and entries from send to tail wait to be sent.
  logic [DRAM_ADDR_W-1:0] pend_addr_r[PEND_DEPTH];
  logic [PEND_PTR_W-1:0] head_r;
  logic [PEND_PTR_W-1:0] send_r;
  logic [PEND_PTR_W-1:0] send_nxt;
  logic [PEND_PTR_W-1:0] tail_r;
  logic [PEND_PTR_W-1:0] tail_seen_r;
  logic [PEND_DEPTH-1:0] pend_live;
  logic pend_full;
  logic wr_push;

  assign pend_full = (tail_r - head_r) == PEND_PTR_W'(PEND_DEPTH);
  assign o_wr_ready = rst_n && !pend_full;
  assign wr_push = i_wr_valid && o_wr_ready;

  always_comb begin
    for (int i = 0; i < PEND_DEPTH; i++) begin
      logic [PEND_IDX_W-1:0] offset;
      // Wrap the distance from the head over the entries, not over the pointer range
      offset = PEND_IDX_W'(i) - head_r[PEND_IDX_W-1:0];
      pend_live[i] = PEND_PTR_W'(offset) < (tail_r - head_r);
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
      pend_addr_r[tail_r[PEND_IDX_W-1:0]] <= i_wr_addr;
    end
  end

  // Line data, read at the next entry to send
  // The RAM returns the old word when one address is written and read in a cycle, so an entry
  // becomes sendable only a cycle after its write (tail_seen_r).
  logic [LINE_BITS-1:0] send_data;

  bnv_ram_1r1w #(
      .DEPTH(PEND_DEPTH),
      .WIDTH(LINE_BITS)
  ) u_data (
      .clk    (clk),
      .i_we   (wr_push),
      .i_waddr(tail_r[PEND_IDX_W-1:0]),
      .i_wdata(i_wr_data),
      .i_re   (1'b1),
      .i_raddr(send_nxt[PEND_IDX_W-1:0]),
      .o_rdata(send_data)
  );

  // Send the entry at send on AW and W
  logic rewind_r;
  logic rewind_done;
  logic aw_sent_r;
  logic w_sent_r;
  logic offered_r;
  logic send_avail;
  logic send_on;
  logic send_done;
  logic send_skip;
  logic [PEND_DEPTH-1:0] spent_r;

  assign send_avail = (send_r != tail_seen_r);
  // An entry whose valids are up finishes even in a rewind, because AXI forbids withdrawing an
  // offer. A rewind holds back only entries not yet offered.
  assign send_on = send_avail && !spent_r[send_r[PEND_IDX_W-1:0]] &&
      (!rewind_r || aw_sent_r || w_sent_r || offered_r);
  assign send_done = send_on && (aw_sent_r || i_dram_awready) && (w_sent_r || i_dram_wready);
  // Step over a write given up, which is never sent again
  assign send_skip = send_avail && spent_r[send_r[PEND_IDX_W-1:0]] && !rewind_r;

  assign o_dram_awvalid = send_on && !aw_sent_r;
  assign o_dram_awid = '0;
  assign o_dram_awaddr = pend_addr_r[send_r[PEND_IDX_W-1:0]];
  assign o_dram_awlen = 8'd0;
  assign o_dram_awsize = LINE_SIZE;
  assign o_dram_awburst = 2'b01;
  assign o_dram_wvalid = send_on && !w_sent_r;
  assign o_dram_wdata = send_data;
  assign o_dram_wstrb = '1;
  assign o_dram_wlast = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_r <= 1'b0;
    end else begin
      offered_r <= send_on && !send_done;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_sent_r <= 1'b0;
      w_sent_r  <= 1'b0;
    end else if (send_done) begin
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

  // Keep the entries sent, in send order
  // All writes use one ID, so the B responses return in this order, including those counted off
  // in a rewind, and each failure is charged to its own write.
  logic [PEND_IDX_W-1:0] b_entry;
  logic [SENT_W-1:0] b_due;
  logic sent_room;
  logic b_expected;
  logic b_take;

  bnv_fifo #(
      .WIDTH(PEND_IDX_W),
      .DEPTH(PEND_DEPTH)
  ) u_sent (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(send_done),
      .o_ready(sent_room),
      .i_data (send_r[PEND_IDX_W-1:0]),
      .o_valid(b_expected),
      .i_ready(b_take),
      .o_data (b_entry),
      .o_count(b_due)
  );

  // Take B responses in order
  logic [RETRY_W-1:0] fails_r[PEND_DEPTH];
  logic b_own;
  logic b_last;
  logic b_ok;
  logic b_bad;
  logic head_spent;
  logic retire_ok;
  logic retry;
  logic give_up;
  logic [DRAM_ADDR_W-1:0] head_addr;

  assign head_spent = (head_r != tail_r) && spent_r[head_r[PEND_IDX_W-1:0]];
  // Take no response while reset is asserted, nor while a head given up in a rewind retires,
  // because the next response belongs to an entry behind it
  assign o_dram_bready = rst_n && !head_spent;
  // Drop a B with an ID other than 0, because no line write uses it
  assign b_own = (i_dram_bid == '0);
  assign b_take = i_dram_bvalid && o_dram_bready && b_expected && b_own;
  assign b_last = (fails_r[b_entry] == RETRY_W'(RETRIES));
  assign b_ok = b_take && (i_dram_bresp == 2'b00);
  assign b_bad = b_take && (i_dram_bresp != 2'b00);
  assign head_addr = pend_addr_r[head_r[PEND_IDX_W-1:0]];

  // Outside a rewind every response is the head's. A failed head is sent again together with every
  // entry behind it, because those may write the same line and must land after it. A write that
  // fails its last attempt inside a rewind is marked spent and given up once it is the head.
  assign retire_ok = !rewind_r && b_ok;
  assign retry = !rewind_r && b_bad && !b_last;
  assign give_up = (!rewind_r && b_bad && b_last) ||
      (!rewind_r && head_spent && (send_r != head_r));
  assign rewind_done = rewind_r && !b_expected && !aw_sent_r && !w_sent_r && !offered_r;

  always_comb begin
    send_nxt = send_r;
    if (rewind_done) begin
      send_nxt = head_r;
    end else if (send_done || send_skip) begin
      send_nxt = send_r + 1'b1;
    end
  end

  // Count failures per write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spent_r <= '0;
    end else begin
      if (b_bad && b_last) begin
        spent_r[b_entry] <= 1'b1;
      end
      if (wr_push) begin
        spent_r[tail_r[PEND_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PEND_DEPTH; i++) begin
        fails_r[i] <= '0;
      end
    end else begin
      if (b_bad && !b_last) begin
        fails_r[b_entry] <= fails_r[b_entry] + 1'b1;
      end
      if (wr_push) begin
        fails_r[tail_r[PEND_IDX_W-1:0]] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r <= '0;
      send_r <= '0;
      tail_r <= '0;
      tail_seen_r <= '0;
      rewind_r <= 1'b0;
      o_wr_count <= '0;
      o_b_count <= '0;
    end else begin
      tail_seen_r <= tail_r;
      send_r <= send_nxt;
      if (wr_push) begin
        tail_r <= tail_r + 1'b1;
        o_wr_count <= o_wr_count + 1'b1;
      end
      if (retire_ok || give_up) begin
        head_r <= head_r + 1'b1;
        o_b_count <= o_b_count + 1'b1;
      end
      if (retry) begin
        rewind_r <= 1'b1;
      end else if (rewind_done) begin
        rewind_r <= 1'b0;
      end
    end
  end

  // Remember the lines given up
  // A read of such a line returns as failed until a later write of the line lands. Past
  // FAIL_LINES lines every read returns as failed.
  logic [FAIL_LINES-1:0] fail_valid_r;
  logic [DRAM_ADDR_W-1:0] fail_addr_r[FAIL_LINES];
  logic fail_all_r;
  logic [FAIL_LINES-1:0] fail_head_hit;
  logic [FAIL_LINES-1:0] fail_free;
  logic [FAIL_LINES-1:0] fail_take;
  logic fatal_r;

  always_comb begin
    for (int i = 0; i < FAIL_LINES; i++) begin
      fail_head_hit[i] = fail_valid_r[i] && (fail_addr_r[i] == head_addr);
    end
    fail_free = ~fail_valid_r;
    fail_take = fail_free & ~(fail_free - 1'b1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_r <= '0;
      fail_all_r <= 1'b0;
      fatal_r <= 1'b0;
    end else begin
      if (retire_ok) begin
        fail_valid_r <= fail_valid_r & ~fail_head_hit;
      end
      if (give_up) begin
        fatal_r <= 1'b1;
        if (fail_head_hit == '0) begin
          fail_valid_r <= fail_valid_r | fail_take;
          fail_all_r   <= fail_all_r || (fail_free == '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FAIL_LINES; i++) begin
      if (give_up && (fail_head_hit == '0) && fail_take[i]) begin
        fail_addr_r[i] <= head_addr;
      end
    end
  end

  assign o_fatal = fatal_r;
  assign o_fail_valid = fail_valid_r;
  assign o_fail_all = fail_all_r;

  always_comb begin
    for (int i = 0; i < FAIL_LINES; i++) begin
      o_fail_addr[i] = fail_addr_r[i];
    end
  end

  // Read address
  logic ar_valid_r;
  logic [DRAM_ID_W-1:0] ar_id_r;
  logic [DRAM_ADDR_W-1:0] ar_addr_r;
  logic [NUM_IDS-1:0] rd_live_r;
  logic [NUM_IDS-1:0] rd_accepted_r;
  logic [NUM_IDS-1:0] rd_failed_r;
  logic rd_failed;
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

  // Take R beats only for IDs accepted on AR. An ID is live, and never reused, from the push into
  // the AR register, but its read is outstanding only from the AR handshake, so a beat on the ID
  // that AR still presents is stale.
  assign r_known = rd_accepted_r[i_dram_rid];

  always_comb begin
    rd_failed = fail_all_r;
    for (int i = 0; i < FAIL_LINES; i++) begin
      if (fail_valid_r[i] && (fail_addr_r[i] == i_rd_addr)) begin
        rd_failed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_r <= 1'b0;
      ar_id_r <= '0;
      ar_addr_r <= '0;
      rd_live_r <= '0;
      rd_accepted_r <= '0;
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
        rd_accepted_r[i_dram_rid] <= 1'b0;
      end
      if (rd_push) begin
        rd_live_r[i_rd_id] <= 1'b1;
      end
      if (ar_valid_r && i_dram_arready) begin
        rd_accepted_r[ar_id_r] <= 1'b1;
      end
    end
  end

  // Mark the reads of given-up lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_failed_r <= '0;
    end else if (rd_push) begin
      rd_failed_r[i_rd_id] <= rd_failed;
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
      .i_data ({i_dram_rid, (i_dram_rresp != 2'b00) || rd_failed_r[i_dram_rid], i_dram_rdata}),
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
      o_dram_err <= (o_fill_valid && i_fill_ready && o_fill_err) || b_bad;
      o_stale_rsp <= (r_take && !r_known) ||
          (i_dram_bvalid && o_dram_bready && !(b_expected && b_own));
    end
  end

  // Report a line write given up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_wr_err <= 1'b0;
    end else begin
      o_wr_err <= give_up;
    end
  end

  always_ff @(posedge clk) begin
    if (give_up) begin
      o_wr_err_addr <= head_addr;
    end
  end

  assign o_idle = (head_r == tail_r) && (rd_live_r == '0) && !ar_valid_r && (rq_count == '0);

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
  a_accepted_live :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_accepted_r & ~rd_live_r) == '0);
  a_presented_not_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_r |-> !rd_accepted_r[ar_id_r]);
  // The cache reads no line while a write of it is kept here
  logic rd_behind_write;

  always_comb begin
    rd_behind_write = 1'b0;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (pend_live[i] && (pend_addr_r[i] == i_rd_addr)) begin
        rd_behind_write = 1'b1;
      end
    end
  end

  a_no_read_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_push |-> !rd_behind_write);
  a_due_outside_rewind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !rewind_r |-> (PEND_PTR_W'(b_due) <= PEND_PTR_W'(send_r - head_r)));
  a_b_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !rewind_r && b_take |-> (b_entry == head_r[PEND_IDX_W-1:0]));
  a_sent_room :
  assert property (@(posedge clk) disable iff (!rst_n) send_done |-> sent_room);
  a_spent_never_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_dram_awvalid || o_dram_wvalid |-> !spent_r[send_r[PEND_IDX_W-1:0]]);
  a_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_dram_awvalid && !i_dram_awready) || (o_dram_wvalid && !i_dram_wready)
                   |=> $stable(
      send_r
  ));
  a_send_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
                   PEND_PTR_W'(send_r - head_r) <= PEND_PTR_W'(tail_r - head_r));
  a_retry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> 32'(fails_r[b_entry]) <= RETRIES);
  a_fatal_held :
  assert property (@(posedge clk) disable iff (!rst_n) fatal_r |=> fatal_r);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_wr_ready && !o_rd_ready && !o_dram_bready && !o_dram_rready);
`endif

endmodule
