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

  typedef struct packed {
    logic [SPAN_W-1:0] len;
    logic [4:0]        beats;
    logic              final_read;
  } chunk_t;

  logic active_r;
  logic [HOST_ADDR_W-1:0] addr_r;
  logic [RD_LEN_W-1:0] remain_r;
  chunk_t chunk_r;
  chunk_t chunk_first;
  chunk_t chunk_next;
  logic [HOST_ADDR_W-1:0] next_addr;
  logic [RD_LEN_W-1:0] next_remain;

  // Size the read so that its aligned burst stays within 16 beats
  function automatic chunk_t size_chunk(input logic [4:0] offset,
                                        input logic [RD_LEN_W-1:0] remain);
    chunk_t chunk;
    logic [SPAN_W-1:0] max_len;
    logic [SPAN_W-1:0] chunk_end;
    max_len = SPAN_W'(HOST_RD_MAX_BYTES) - SPAN_W'(offset);
    chunk.len = (SPAN_W'(remain) <= max_len) ? SPAN_W'(remain) : max_len;
    chunk_end = SPAN_W'(offset) + chunk.len - 1'b1;
    chunk.beats = 5'(chunk_end >> 5) + 1'b1;
    chunk.final_read = (chunk.len == SPAN_W'(remain));
    return chunk;
  endfunction

  // Size the first read of a request and the read after the current one, so that the
  // read offered to the arbiter comes from a register
  always_comb begin
    next_addr   = addr_r + HOST_ADDR_W'(chunk_r.len);
    next_remain = remain_r - RD_LEN_W'(chunk_r.len);
    chunk_first = size_chunk(i_req.addr[4:0], i_req.len);
    chunk_next  = size_chunk(next_addr[4:0], next_remain);
  end

  assign o_chunk_valid = active_r;
  assign o_chunk_addr = {addr_r[HOST_ADDR_W-1:5], 5'd0};
  assign o_chunk_beats = chunk_r.beats;
  assign o_chunk_final = chunk_r.final_read;
  assign o_req_ready = rst_n && !active_r && !i_stop;
  assign o_idle = !active_r;

  // Hold the request until its last read is issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      addr_r   <= '0;
      remain_r <= '0;
      chunk_r  <= '0;
    end else if (i_req_valid && o_req_ready) begin
      active_r <= 1'b1;
      addr_r   <= i_req.addr;
      remain_r <= i_req.len;
      chunk_r  <= chunk_first;
    end else if (i_chunk_issue) begin
      active_r <= !chunk_r.final_read;
      addr_r   <= next_addr;
      remain_r <= next_remain;
      chunk_r  <= chunk_next;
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
