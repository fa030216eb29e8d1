// SQ fetch control

module bnv_fetch_ctl
  import bnv_pkg::*;
#(
    parameter int unsigned RES_DEPTH = 4,
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned TAGS = NUM_TAGS,
    localparam int unsigned CREDIT_W = $clog2(TAGS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,
    input logic i_stop,
    input logic i_shutdown,

    // Pick and the picked queue's pointers
    input logic i_pick_valid,
    input logic [QID_W-1:0] i_pick_qid,
    output logic o_pick_take,
    input logic [QPTR_W-1:0] i_pick_ptr,
    input logic [QPTR_W-1:0] i_pick_tail,

    // Queue table read one cycle after the take
    input logic [HOST_ADDR_W-13:0] i_base,
    input logic [QPTR_W-1:0] i_size,
    input logic [QID_W-1:0] i_cqid,
    input logic [QUEUES-1:0] i_enable,

    // Limits
    input logic [CREDIT_W-1:0] i_credits,
    input logic [FETCH_CNT_W-1:0] i_admin_credits,
    input logic [2:0] i_burst,

    // Credits taken at the limit stage and given back when a fetch shrinks or is dropped
    output logic o_credit_take,
    output logic o_credit_take_admin,
    output logic [FETCH_CNT_W-1:0] o_credit_take_count,
    output logic o_credit_shrink,
    output logic o_credit_shrink_admin,
    output logic [FETCH_CNT_W-1:0] o_credit_shrink_count,
    output logic o_credit_drop,
    output logic o_credit_drop_admin,
    output logic [FETCH_CNT_W-1:0] o_credit_drop_count,

    // CQ reservation
    output logic o_cqres_valid,
    input logic i_cqres_ready,
    output cq_res_t o_cqres,
    input logic i_cqres_rsp_valid,
    input logic [FETCH_CNT_W-1:0] i_cqres_rsp_grant,

    // Host read
    input logic i_desc_ready,
    output logic o_fetch_rd_valid,
    input logic i_fetch_rd_ready,
    output host_rd_req_t o_fetch_rd,

    // Issued fetch
    output logic o_issue,
    output logic [QID_W-1:0] o_qid,
    output logic o_admin,
    output logic [FETCH_CNT_W-1:0] o_count,
    output logic [QPTR_W-1:0] o_next,
    output logic o_skip,
    output logic [QID_W-1:0] o_skip_qid,
    output logic [QUEUES-1:0] o_inflight,
    output logic o_idle
);

  localparam int unsigned BASE_W = HOST_ADDR_W - 12;
  localparam int unsigned Q_ADDR_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam int unsigned SPAN_W = QPTR_W + 1;
  localparam int unsigned RES_W = $clog2(RES_DEPTH);
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);

  // Queues with a fetch anywhere between pick and issue
  logic [QUEUES-1:0] inflight_r;

  // Pointer stage, queue table stage, limit stage and reservation stage
  logic a_valid_r;
  logic [QID_W-1:0] a_qid_r;
  logic [QPTR_W-1:0] a_ptr_r;
  logic [QPTR_W-1:0] a_tail_r;

  logic b_valid_r;
  logic [QID_W-1:0] b_qid_r;
  logic [QPTR_W-1:0] b_ptr_r;
  logic [QPTR_W-1:0] b_tail_r;
  logic [QPTR_W-1:0] b_size_r;
  logic [QID_W-1:0] b_cqid_r;
  logic [BASE_W-1:0] b_base_r;

  logic c_valid_r;
  logic [QID_W-1:0] c_qid_r;
  logic [QPTR_W-1:0] c_ptr_r;
  logic [SPAN_W-1:0] c_to_end_r;
  logic [SPAN_W-1:0] c_contig_r;
  logic [HOST_ADDR_W-1:0] c_addr_r;
  logic [QID_W-1:0] c_cqid_r;

  logic d_valid_r;
  logic [QID_W-1:0] d_qid_r;
  logic [QPTR_W-1:0] d_ptr_r;
  logic [SPAN_W-1:0] d_to_end_r;
  logic [HOST_ADDR_W-1:0] d_addr_r;
  logic [QID_W-1:0] d_cqid_r;
  logic [FETCH_CNT_W-1:0] d_count_r;

  // Reserved fetches waiting for their grant and their issue
  logic [QID_W-1:0] res_qid_r[RES_DEPTH];
  logic [QPTR_W-1:0] res_ptr_r[RES_DEPTH];
  logic [SPAN_W-1:0] res_to_end_r[RES_DEPTH];
  logic [HOST_ADDR_W-1:0] res_addr_r[RES_DEPTH];
  logic [FETCH_CNT_W-1:0] res_count_r[RES_DEPTH];
  logic [RES_DEPTH-1:0] res_granted_r;
  logic [RES_W-1:0] res_wr_r;
  logic [RES_W-1:0] res_rd_r;
  logic [RES_W-1:0] res_ans_r;
  logic [RES_CNT_W-1:0] res_count_used_r;

  logic b_move;
  logic c_admin;
  logic c_drop;
  logic c_move;
  logic c_leave;
  logic d_move;
  logic [FETCH_CNT_W-1:0] limit;
  logic [FETCH_CNT_W-1:0] grant;
  logic [FETCH_CNT_W-1:0] ans_count;
  logic head_valid;
  logic head_admin;
  logic head_drop;
  logic issue_take;
  logic res_pop;
  logic [1:0] stage_count;

  // Take a pick while the pointer, table and limit stages hold at most one fetch
  assign stage_count = 2'(a_valid_r) + 2'(b_valid_r) + 2'(c_valid_r);
  assign o_pick_take = i_pick_valid && (stage_count <= 2'd1) && !i_stop && !i_shutdown;

  // Pointer stage, whose queue table read lands in this cycle
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      a_valid_r <= 1'b0;
      a_qid_r   <= '0;
      a_ptr_r   <= '0;
      a_tail_r  <= '0;
    end else begin
      a_valid_r <= o_pick_take;
      if (o_pick_take) begin
        a_qid_r  <= i_pick_qid;
        a_ptr_r  <= i_pick_ptr;
        a_tail_r <= i_pick_tail;
      end
    end
  end

  // Queue table stage
  assign b_move = b_valid_r && (!c_valid_r || c_leave);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      b_valid_r <= 1'b0;
      b_qid_r   <= '0;
      b_ptr_r   <= '0;
      b_tail_r  <= '0;
      b_size_r  <= '0;
      b_cqid_r  <= '0;
      b_base_r  <= '0;
    end else begin
      if (a_valid_r) begin
        b_valid_r <= 1'b1;
        b_qid_r   <= a_qid_r;
        b_ptr_r   <= a_ptr_r;
        b_tail_r  <= a_tail_r;
        b_size_r  <= i_size;
        b_cqid_r  <= i_cqid;
        b_base_r  <= i_base;
      end else if (b_move) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  // Distance to the ring end, entries to fetch and address
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      c_valid_r  <= 1'b0;
      c_qid_r    <= '0;
      c_ptr_r    <= '0;
      c_to_end_r <= '0;
      c_contig_r <= '0;
      c_addr_r   <= '0;
      c_cqid_r   <= '0;
    end else begin
      if (b_move) begin
        c_valid_r  <= 1'b1;
        c_qid_r    <= b_qid_r;
        c_ptr_r    <= b_ptr_r;
        c_to_end_r <= {1'b0, b_size_r} + 1'b1 - {1'b0, b_ptr_r};
        if (b_tail_r >= b_ptr_r) begin
          c_contig_r <= {1'b0, b_tail_r} - {1'b0, b_ptr_r};
        end else begin
          c_contig_r <= {1'b0, b_size_r} + 1'b1 - {1'b0, b_ptr_r};
        end
        c_addr_r <= {b_base_r + BASE_W'(b_ptr_r[QPTR_W-1:6]), b_ptr_r[5:0], 6'b0};
        c_cqid_r <= b_cqid_r;
      end else if (c_leave) begin
        c_valid_r <= 1'b0;
      end
    end
  end

  // Limit the fetch to the burst, the ring, the page and the tag or mailbox credits
  assign c_admin = (c_qid_r == '0);

  always_comb begin
    logic [FETCH_CNT_W-1:0] burst_limit;
    logic [6:0] page_left;
    burst_limit = (i_burst >= 3'd3) ? FETCH_CNT_W'(FETCH_MAX) : FETCH_CNT_W'(4'd1 << i_burst);
    page_left = 7'd64 - {1'b0, c_ptr_r[5:0]};
    limit = burst_limit;
    if (c_contig_r < SPAN_W'(limit)) begin
      limit = FETCH_CNT_W'(c_contig_r);
    end
    if (page_left < 7'(limit)) begin
      limit = FETCH_CNT_W'(page_left);
    end
    if (!c_admin && i_credits < CREDIT_W'(limit)) begin
      limit = FETCH_CNT_W'(i_credits);
    end
    if (c_admin && i_admin_credits < limit) begin
      limit = i_admin_credits;
    end
  end

  assign c_drop = c_valid_r && (limit == '0 || !i_enable[Q_ADDR_W'(c_qid_r)] || i_stop);
  assign c_move = c_valid_r && !c_drop && (!d_valid_r || d_move);
  assign c_leave = c_drop || c_move;

  assign o_credit_take = c_move;
  assign o_credit_take_admin = c_admin;
  assign o_credit_take_count = limit;

  // Reservation stage, one CQ reservation a cycle with up to RES_DEPTH outstanding
  assign o_cqres_valid = d_valid_r && (res_count_used_r < RES_CNT_W'(RES_DEPTH));
  assign o_cqres.cqid = d_cqid_r;
  assign o_cqres.count = d_count_r;
  assign d_move = o_cqres_valid && i_cqres_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      d_valid_r  <= 1'b0;
      d_qid_r    <= '0;
      d_ptr_r    <= '0;
      d_to_end_r <= '0;
      d_addr_r   <= '0;
      d_cqid_r   <= '0;
      d_count_r  <= '0;
    end else begin
      if (c_move) begin
        d_valid_r  <= 1'b1;
        d_qid_r    <= c_qid_r;
        d_ptr_r    <= c_ptr_r;
        d_to_end_r <= c_to_end_r;
        d_addr_r   <= c_addr_r;
        d_cqid_r   <= c_cqid_r;
        d_count_r  <= limit;
      end else if (d_move) begin
        d_valid_r <= 1'b0;
      end
    end
  end

  // Apply grants in reservation order, and return the credits a short grant leaves unused
  assign ans_count = res_count_r[res_ans_r];
  assign grant = (i_cqres_rsp_grant < ans_count) ? i_cqres_rsp_grant : ans_count;

  assign o_credit_shrink = i_cqres_rsp_valid && (grant != ans_count);
  assign o_credit_shrink_admin = (res_qid_r[res_ans_r] == '0);
  assign o_credit_shrink_count = ans_count - grant;
  assign o_skip = i_cqres_rsp_valid && (grant == '0);
  assign o_skip_qid = res_qid_r[res_ans_r];

  // Issue the oldest granted fetch, or drop it when its grant is empty or the controller stops
  assign head_valid = (res_count_used_r != '0) && res_granted_r[res_rd_r];
  assign head_admin = (res_qid_r[res_rd_r] == '0);
  assign head_drop = head_valid && ((res_count_r[res_rd_r] == '0) || i_stop);
  assign o_fetch_rd_valid = head_valid && !head_drop && i_desc_ready;
  assign o_fetch_rd.addr = res_addr_r[res_rd_r];
  assign o_fetch_rd.len = RD_LEN_W'({res_count_r[res_rd_r], 6'b0});
  assign issue_take = o_fetch_rd_valid && i_fetch_rd_ready;
  assign res_pop = issue_take || head_drop;

  assign o_credit_drop = head_drop && (res_count_r[res_rd_r] != '0);
  assign o_credit_drop_admin = head_admin;
  assign o_credit_drop_count = res_count_r[res_rd_r];

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      res_granted_r    <= '0;
      res_wr_r         <= '0;
      res_rd_r         <= '0;
      res_ans_r        <= '0;
      res_count_used_r <= '0;
      for (int r = 0; r < RES_DEPTH; r++) begin
        res_qid_r[r]    <= '0;
        res_ptr_r[r]    <= '0;
        res_to_end_r[r] <= '0;
        res_addr_r[r]   <= '0;
        res_count_r[r]  <= '0;
      end
    end else begin
      if (d_move) begin
        res_qid_r[res_wr_r]     <= d_qid_r;
        res_ptr_r[res_wr_r]     <= d_ptr_r;
        res_to_end_r[res_wr_r]  <= d_to_end_r;
        res_addr_r[res_wr_r]    <= d_addr_r;
        res_count_r[res_wr_r]   <= d_count_r;
        res_granted_r[res_wr_r] <= 1'b0;
        res_wr_r                <= res_wr_r + 1'b1;
      end
      if (i_cqres_rsp_valid) begin
        res_count_r[res_ans_r]   <= grant;
        res_granted_r[res_ans_r] <= 1'b1;
        res_ans_r                <= res_ans_r + 1'b1;
      end
      if (res_pop) begin
        res_granted_r[res_rd_r] <= 1'b0;
        res_rd_r                <= res_rd_r + 1'b1;
      end
      res_count_used_r <= res_count_used_r + RES_CNT_W'(d_move) - RES_CNT_W'(res_pop);
    end
  end

  // Mark a queue from its pick until its fetch issues or is dropped, so that it is not picked
  // again before its fetch pointer moves
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      inflight_r <= '0;
    end else begin
      if (c_drop) begin
        inflight_r[Q_ADDR_W'(c_qid_r)] <= 1'b0;
      end
      if (res_pop) begin
        inflight_r[Q_ADDR_W'(res_qid_r[res_rd_r])] <= 1'b0;
      end
      if (o_pick_take) begin
        inflight_r[Q_ADDR_W'(i_pick_qid)] <= 1'b1;
      end
    end
  end

  assign o_inflight = inflight_r;

  // Advance the fetch pointer by the grant, wrapping at the end of the ring
  assign o_issue = issue_take;
  assign o_qid = res_qid_r[res_rd_r];
  assign o_admin = head_admin;
  assign o_count = res_count_r[res_rd_r];
  assign o_next = (SPAN_W'(res_count_r[res_rd_r]) == res_to_end_r[res_rd_r]) ? '0 :
      res_ptr_r[res_rd_r] + QPTR_W'(res_count_r[res_rd_r]);
  assign o_idle = (inflight_r == '0) && (res_count_used_r == '0) && !d_valid_r;

`ifndef SYNTHESIS
  a_cqres_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_cqres_valid && !i_cqres_ready |=> o_cqres_valid && $stable(
      o_cqres
  ));
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear || i_stop)
                   o_fetch_rd_valid && !i_fetch_rd_ready |=> o_fetch_rd_valid && $stable(
      o_fetch_rd
  ));
  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cqres_rsp_valid |-> (res_count_used_r != '0) && !res_granted_r[res_ans_r]);
  a_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cqres_rsp_valid |-> i_cqres_rsp_grant <= ans_count);
  a_fetch_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_fetch_rd_valid |-> (o_fetch_rd.len != '0) &&
                   (o_fetch_rd.len <= RD_LEN_W'(HOST_RD_MAX_BYTES)));
  a_fetch_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_fetch_rd_valid |->
                   ({1'b0, o_fetch_rd.addr[11:0]} + 13'(o_fetch_rd.len)) <= 13'h1000);
  a_desc_space :
  assert property (@(posedge clk) disable iff (!rst_n) o_fetch_rd_valid |-> i_desc_ready);
  a_take_not_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) o_pick_take |-> !inflight_r[Q_ADDR_W'(i_pick_qid)]);
  a_table_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid_r |-> !b_valid_r || b_move);
  a_res_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_count_used_r <= RES_CNT_W'(RES_DEPTH));
  a_stage_inflight :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   c_valid_r |-> inflight_r[Q_ADDR_W'(c_qid_r)]);
`endif

endmodule
