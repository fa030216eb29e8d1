// Back-end request queue

module bnv_trk_breq
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // From the table stage
    input  logic  i_valid,
    output logic  o_ready,
    input  breq_t i_req,

    // Back-end request stream
    output logic    o_be_req_valid,
    input  logic    i_be_req_ready,
    output be_req_t o_be_req,

    // Read answers once the request is accepted
    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output trk_rsp_t o_rsp,

    // Deallocate accepted
    output logic o_dealloc_accepted,
    output logic o_empty
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned RSP_DEPTH = 4;

  logic head_valid;
  breq_t head;
  logic head_pop;
  logic rsp_push;
  logic rsp_room;
  trk_rsp_t rsp_in;
  logic [$clog2(DEPTH+1)-1:0] queue_count;
  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count;

  bnv_fifo #(
      .WIDTH($bits(breq_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_req),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(queue_count)
  );

  // Hold a read until its answer has room
  assign o_be_req_valid = head_valid && (!head.respond || rsp_room);
  assign o_be_req = head.req;
  assign head_pop = o_be_req_valid && i_be_req_ready;
  assign rsp_push = head_pop && head.respond;
  assign o_dealloc_accepted = head_pop && head.dealloc;

  always_comb begin
    rsp_in = '0;
    rsp_in.op = head.op;
    rsp_in.uid = head.uid;
    rsp_in.slot = head.req.slot;
  end

  bnv_fifo #(
      .WIDTH($bits(trk_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(rsp_push),
      .o_ready(rsp_room),
      .i_data (rsp_in),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp),
      .o_count(rsp_count)
  );

  assign o_empty = (queue_count == '0) && (rsp_count == '0);

`ifndef SYNTHESIS
  a_be_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_be_req_valid && !i_be_req_ready |=> o_be_req_valid && $stable(
      o_be_req
  ));
`endif

endmodule
