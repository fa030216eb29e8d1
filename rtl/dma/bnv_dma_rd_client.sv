// Client read request splitter

module bnv_dma_rd_client
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_stop,

    // Client request
    input logic i_req_valid,
    output logic o_req_ready,
    input host_rd_req_t i_req,

    // Next host read of the request
    output logic o_chunk_valid,
    output logic [HOST_ADDR_W-1:0] o_chunk_addr,
    output logic [4:0] o_chunk_beats,
    output logic o_chunk_final,
    input logic i_chunk_issue,

    output logic o_idle
);

  localparam int unsigned SPAN_W = RD_LEN_W + 1;

  logic active_r;
  logic [HOST_ADDR_W-1:0] addr_r;
  logic [RD_LEN_W-1:0] remain_r;
  logic [4:0] offset;
  logic [SPAN_W-1:0] max_len;
  logic [SPAN_W-1:0] chunk_len;
  logic [SPAN_W-1:0] chunk_end;

  // Size the read so that its aligned burst stays within 16 beats
  always_comb begin
    offset = addr_r[4:0];
    max_len = SPAN_W'(HOST_RD_MAX_BYTES) - SPAN_W'(offset);
    chunk_len = (SPAN_W'(remain_r) <= max_len) ? SPAN_W'(remain_r) : max_len;
    chunk_end = SPAN_W'(offset) + chunk_len - 1'b1;
  end

  logic unused_bits;
  assign unused_bits = ^chunk_end[4:0];

  assign o_chunk_valid = active_r;
  assign o_chunk_addr = {addr_r[HOST_ADDR_W-1:5], 5'd0};
  assign o_chunk_beats = 5'(chunk_end[SPAN_W-1:5]) + 1'b1;
  assign o_chunk_final = (chunk_len == SPAN_W'(remain_r));
  assign o_req_ready = rst_n && !active_r && !i_stop;
  assign o_idle = !active_r;

  // Hold the request until its last read is issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      addr_r   <= '0;
      remain_r <= '0;
    end else if (i_req_valid && o_req_ready) begin
      active_r <= 1'b1;
      addr_r   <= i_req.addr;
      remain_r <= i_req.len;
    end else if (i_chunk_issue) begin
      active_r <= !o_chunk_final;
      addr_r   <= addr_r + HOST_ADDR_W'(chunk_len);
      remain_r <= remain_r - RD_LEN_W'(chunk_len);
    end
  end

`ifndef SYNTHESIS
  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_req_valid |-> i_req.len != '0 && i_req.len <= RD_LEN_W'(HOST_RD_MAX_BYTES));
  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_req_valid |->
                   (13'(i_req.addr[11:0]) + 13'(i_req.len)) <= 13'(HOST_PAGE_BYTES));
  a_issue_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) i_chunk_issue |-> active_r);
`endif

endmodule
