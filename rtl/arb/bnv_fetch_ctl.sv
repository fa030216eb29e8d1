// SQ fetch control

module bnv_fetch_ctl
  import bnv_pkg::*;
(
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
    input logic i_enable,

    // Limits
    input logic [TAG_W:0] i_credits,
    input logic [2:0] i_burst,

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
    output logic o_idle
);

  localparam int unsigned BASE_W = HOST_ADDR_W - 12;
  localparam int unsigned CREDIT_W = TAG_W + 1;
  localparam int unsigned SPAN_W = QPTR_W + 1;

  typedef enum logic [2:0] {
    F_IDLE,
    F_READ,
    F_CALC,
    F_LIMIT,
    F_RESERVE,
    F_GRANT,
    F_WAIT,
    F_ISSUE
  } fetch_state_e;

  fetch_state_e state_r;
  logic [QID_W-1:0] f_qid_r;
  logic f_admin_r;
  logic [QPTR_W-1:0] f_ptr_r;
  logic [QPTR_W-1:0] f_tail_r;
  logic [QPTR_W-1:0] f_size_r;
  logic [QID_W-1:0] f_cqid_r;
  logic [BASE_W-1:0] f_base_r;
  logic [SPAN_W-1:0] f_to_end_r;
  logic [SPAN_W-1:0] f_contig_r;
  logic [HOST_ADDR_W-1:0] f_addr_r;
  logic [FETCH_CNT_W-1:0] f_count_r;
  logic [FETCH_CNT_W-1:0] limit;
  logic [FETCH_CNT_W-1:0] grant;
  logic issue_take;
  logic settle_r;

  // Take a pick only once the last fetch pointer update has reached it
  assign o_pick_take = (state_r == F_IDLE) && !settle_r && i_pick_valid && !i_stop && !i_shutdown;

  // Limit the fetch to the burst, the ring, the page and the credits
  always_comb begin
    logic [FETCH_CNT_W-1:0] burst_limit;
    logic [6:0] page_left;
    burst_limit = (i_burst >= 3'd3) ? FETCH_CNT_W'(FETCH_MAX) : FETCH_CNT_W'(4'd1 << i_burst);
    page_left = 7'd64 - {1'b0, f_ptr_r[5:0]};
    limit = burst_limit;
    if (f_contig_r < SPAN_W'(limit)) begin
      limit = FETCH_CNT_W'(f_contig_r);
    end
    if (page_left < 7'(limit)) begin
      limit = FETCH_CNT_W'(page_left);
    end
    if (!f_admin_r && i_credits < CREDIT_W'(limit)) begin
      limit = FETCH_CNT_W'(i_credits);
    end
  end

  assign grant = (i_cqres_rsp_grant < f_count_r) ? i_cqres_rsp_grant : f_count_r;

  // Step one fetch at a time through reservation and issue
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      state_r    <= F_IDLE;
      f_qid_r    <= '0;
      f_admin_r  <= 1'b0;
      f_ptr_r    <= '0;
      f_tail_r   <= '0;
      f_size_r   <= '0;
      f_cqid_r   <= '0;
      f_base_r   <= '0;
      f_to_end_r <= '0;
      f_contig_r <= '0;
      f_addr_r   <= '0;
      f_count_r  <= '0;
    end else begin
      case (state_r)
        F_IDLE: begin
          if (o_pick_take) begin
            f_qid_r   <= i_pick_qid;
            f_admin_r <= (i_pick_qid == '0);
            f_ptr_r   <= i_pick_ptr;
            f_tail_r  <= i_pick_tail;
            state_r   <= F_READ;
          end
        end
        F_READ: begin
          f_base_r <= i_base;
          f_size_r <= i_size;
          f_cqid_r <= i_cqid;
          state_r  <= F_CALC;
        end
        F_CALC: begin
          f_to_end_r <= {1'b0, f_size_r} + 1'b1 - {1'b0, f_ptr_r};
          if (f_tail_r >= f_ptr_r) begin
            f_contig_r <= {1'b0, f_tail_r} - {1'b0, f_ptr_r};
          end else begin
            f_contig_r <= {1'b0, f_size_r} + 1'b1 - {1'b0, f_ptr_r};
          end
          f_addr_r <= {f_base_r + BASE_W'(f_ptr_r[QPTR_W-1:6]), f_ptr_r[5:0], 6'b0};
          state_r  <= F_LIMIT;
        end
        F_LIMIT: begin
          f_count_r <= limit;
          if (limit == '0 || !i_enable || i_stop) begin
            state_r <= F_IDLE;
          end else begin
            state_r <= F_RESERVE;
          end
        end
        F_RESERVE: begin
          if (i_cqres_ready) begin
            state_r <= F_GRANT;
          end
        end
        F_GRANT: begin
          if (i_cqres_rsp_valid) begin
            f_count_r <= grant;
            if (grant == '0 || i_stop) begin
              state_r <= F_IDLE;
            end else if (i_desc_ready) begin
              state_r <= F_ISSUE;
            end else begin
              state_r <= F_WAIT;
            end
          end
        end
        F_WAIT: begin
          if (i_stop) begin
            state_r <= F_IDLE;
          end else if (i_desc_ready) begin
            state_r <= F_ISSUE;
          end
        end
        default: begin
          if (issue_take || i_stop) begin
            state_r <= F_IDLE;
          end
        end
      endcase
    end
  end

  assign o_cqres_valid = (state_r == F_RESERVE);
  assign o_cqres.cqid  = f_cqid_r;
  assign o_cqres.count = f_count_r;

  // Wait one cycle after an issue or a skip, while the change reaches the registered pick
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      settle_r <= 1'b0;
    end else begin
      settle_r <= issue_take || o_skip;
    end
  end

  // Advance the fetch pointer by the grant, wrapping at the end of the ring
  assign o_next = (SPAN_W'(f_count_r) == f_to_end_r) ? '0 : f_ptr_r + QPTR_W'(f_count_r);

  // Withdraw the read when the controller stops, because the DMA takes no new read then
  assign o_fetch_rd_valid = (state_r == F_ISSUE) && !i_stop;
  assign o_fetch_rd.addr = f_addr_r;
  assign o_fetch_rd.len = RD_LEN_W'({f_count_r, 6'b0});
  assign issue_take = o_fetch_rd_valid && i_fetch_rd_ready;

  assign o_issue = issue_take;
  assign o_qid = f_qid_r;
  assign o_admin = f_admin_r;
  assign o_count = f_count_r;
  assign o_idle = (state_r == F_IDLE);
  assign o_skip = (state_r == F_GRANT) && i_cqres_rsp_valid && (grant == '0);

`ifndef SYNTHESIS
  a_cqres_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_cqres_valid && !i_cqres_ready |=> o_cqres_valid && $stable(
      o_cqres
  ));
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_stop)
                   o_fetch_rd_valid && !i_fetch_rd_ready |=> o_fetch_rd_valid && $stable(
      o_fetch_rd
  ));
  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_cqres_rsp_valid |-> state_r == F_GRANT);
  a_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cqres_rsp_valid |-> i_cqres_rsp_grant <= f_count_r);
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
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) o_pick_take |-> state_r == F_IDLE);
`endif

endmodule
