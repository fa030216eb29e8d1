// Operation queues of the bitmap cache

module bnv_trk_queue
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter int unsigned WAIT_DEPTH = CACHE_WAIT_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input  logic i_valid,
    output logic o_ready,
    input  cop_t i_op,

    // Head of the compare stage
    output logic o_valid,
    output cop_t o_head,
    input  logic i_pop,

    output logic o_busy
);

  localparam int unsigned OPQ_DEPTH = 4;

  // Operations wait here while the compare stage is held, so that the table stage keeps moving
  // reads past cold lookups. Only the short queue behind it feeds the compare stage, which keeps
  // its head a four-way select.
  logic waitq_valid;
  logic waitq_ready;
  cop_t waitq_head;
  logic waitq_push;
  logic waitq_pop;
  logic [$clog2(WAIT_DEPTH+1)-1:0] waitq_count;
  logic opq_in_valid;
  logic opq_in_ready;
  cop_t opq_in;
  logic to_opq;

  // Go straight to the head queue while nothing waits
  assign to_opq = (waitq_count == '0) && opq_in_ready;
  assign waitq_push = i_valid && !to_opq;
  assign waitq_pop = !to_opq && waitq_valid && opq_in_ready;
  assign o_ready = to_opq || waitq_ready;
  assign opq_in_valid = to_opq ? i_valid : waitq_valid;
  assign opq_in = to_opq ? i_op : waitq_head;

  bnv_fifo #(
      .WIDTH($bits(cop_t)),
      .DEPTH(WAIT_DEPTH)
  ) u_waitq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(waitq_push),
      .o_ready(waitq_ready),
      .i_data (i_op),
      .o_valid(waitq_valid),
      .i_ready(waitq_pop),
      .o_data (waitq_head),
      .o_count(waitq_count)
  );

  // Operation queue, whose head is the compare stage
  logic [$clog2(OPQ_DEPTH+1)-1:0] opq_count;

  bnv_fifo #(
      .WIDTH($bits(cop_t)),
      .DEPTH(OPQ_DEPTH)
  ) u_opq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(opq_in_valid),
      .o_ready(opq_in_ready),
      .i_data (opq_in),
      .o_valid(o_valid),
      .i_ready(i_pop),
      .o_data (o_head),
      .o_count(opq_count)
  );

  assign o_busy = (opq_count != '0) || (waitq_count != '0);

`ifndef SYNTHESIS
  a_waitq_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) waitq_valid |-> !to_opq);
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid && !o_ready |=> i_valid);
`endif

endmodule
