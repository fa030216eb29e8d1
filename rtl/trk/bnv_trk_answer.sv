// Tracker answer queues

module bnv_trk_answer
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup answers
    input  logic     i_lrsp_push,
    input  trk_rsp_t i_lrsp,
    output logic     o_lrsp_room,
    output logic     o_lrsp_valid,
    input  logic     i_lrsp_ready,
    output trk_rsp_t o_lrsp,

    // Answers that wait for DRAM write responses
    input  logic            i_ack_push,
    input  ack_t            i_ack,
    output logic            o_ack_room,
    input  logic     [15:0] i_b_count,
    output logic            o_arsp_valid,
    input  logic            i_arsp_ready,
    output trk_rsp_t        o_arsp,
    output logic            o_fwflush_done,

    output logic o_empty
);

  localparam int unsigned LRSP_DEPTH = 2;
  localparam int unsigned ACKQ_DEPTH = 4;

  logic [$clog2(LRSP_DEPTH+1)-1:0] lrsp_count;
  logic ackq_valid;
  ack_t ackq_head;
  logic ackq_pop;
  logic [$clog2(ACKQ_DEPTH+1)-1:0] ackq_count;

  bnv_fifo #(
      .WIDTH($bits(trk_rsp_t)),
      .DEPTH(LRSP_DEPTH)
  ) u_lrsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(i_lrsp_push),
      .o_ready(o_lrsp_room),
      .i_data (i_lrsp),
      .o_valid(o_lrsp_valid),
      .i_ready(i_lrsp_ready),
      .o_data (o_lrsp),
      .o_count(lrsp_count)
  );

  bnv_fifo #(
      .WIDTH($bits(ack_t)),
      .DEPTH(ACKQ_DEPTH)
  ) u_ackq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(i_ack_push),
      .o_ready(o_ack_room),
      .i_data (i_ack),
      .o_valid(ackq_valid),
      .i_ready(ackq_pop),
      .o_data (ackq_head),
      .o_count(ackq_count)
  );

  // Release an answer once every write before it is acknowledged
  logic [15:0] ack_gap;
  logic ack_ready;

  assign ack_gap = i_b_count - ackq_head.seq;
  assign ack_ready = ackq_valid && (ack_gap < 16'h8000);
  assign o_arsp_valid = ack_ready && ackq_head.respond;
  assign ackq_pop = ack_ready && (!ackq_head.respond || i_arsp_ready);
  assign o_fwflush_done = ackq_pop && !ackq_head.respond;

  always_comb begin
    o_arsp = '0;
    o_arsp.op = ackq_head.mark ? TRK_MARK : TRK_FLUSH;
    o_arsp.uid = ackq_head.uid;
    o_arsp.slot = ackq_head.slot;
  end

  assign o_empty = (lrsp_count == '0) && (ackq_count == '0);

`ifndef SYNTHESIS
  a_lrsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_lrsp_push |-> o_lrsp_room);
  a_ack_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_ack_push |-> o_ack_room);
  a_arsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_arsp_valid && !i_arsp_ready |=> o_arsp_valid && $stable(
      o_arsp
  ));
`endif

endmodule
