// In-order read return buffer

module bnv_dma_rob
  import bnv_pkg::*;
#(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned ORDERS = 32,
    parameter int unsigned RD_TAGS = HOST_RD_TAGS,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned TAG_ID_W = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Reservation at read issue
    output logic [CNT_W-1:0] o_space,
    output logic o_order_ready,
    output logic [ADDR_W-1:0] o_base,
    input logic i_issue,
    input logic [TAG_ID_W-1:0] i_issue_tag,
    input logic [4:0] i_issue_beats,
    input logic i_issue_final,

    // Beats from the R channel
    input logic i_wr_valid,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [DATA_W-1:0] i_wr_data,

    // Read completion per tag
    input logic [RD_TAGS-1:0] i_tag_done,
    input logic [RD_TAGS-1:0] i_tag_err,

    // Client beat stream
    output logic o_beat_valid,
    input logic i_beat_ready,
    output host_rd_beat_t o_beat,

    // Tag release
    output logic o_tag_free,
    output logic [TAG_ID_W-1:0] o_tag_free_id,

    output logic o_idle
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // The fields that steer the drain sit in the low bits, which the order FIFO resets
  typedef struct packed {
    logic [ADDR_W-1:0]   base;
    logic [TAG_ID_W-1:0] tag;
    logic [4:0]          beats;
    logic                final_read;
  } order_t;

  localparam int unsigned ORDER_CTRL_W = TAG_ID_W + 5 + 1;

  typedef struct packed {
    logic last;
    logic err;
  } side_t;

  order_t order_in;
  order_t order_head;
  logic order_valid;
  logic order_pop;
  logic order_push_ready;
  logic [$clog2(ORDERS+1)-1:0] order_count;

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] reserved_r;
  logic [4:0] drain_index_r;
  logic ram_read;
  logic read_inflight_r;
  side_t read_side_r;
  side_t read_side;
  logic [DATA_W-1:0] ram_rdata;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_push_ready;
  logic out_pop;
  logic [DATA_W+1:0] out_data;
  logic [DATA_W+1:0] out_in;

  // Record each read in issue order
  assign order_in = '{
          tag: i_issue_tag,
          base: wr_ptr_r,
          beats: i_issue_beats,
          final_read: i_issue_final
      };

  bnv_fifo #(
      .WIDTH ($bits(order_t)),
      .DEPTH (ORDERS),
      .CTRL_W(ORDER_CTRL_W)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(i_issue),
      .o_ready(order_push_ready),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_head),
      .o_count(order_count)
  );

  assign o_order_ready = order_push_ready;
  assign o_base = wr_ptr_r;
  assign o_space = CNT_W'(DEPTH) - reserved_r;

  // Read out the head read once all its beats are in
  assign out_pop = o_beat_valid && i_beat_ready;
  assign ram_read = order_valid && i_tag_done[order_head.tag] &&
      ((OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(read_inflight_r)
       < (OUT_CNT_W + 1)'(OUT_DEPTH) + (OUT_CNT_W + 1)'(out_pop));
  assign order_pop = ram_read && (drain_index_r == order_head.beats - 1'b1);
  assign read_side.last = order_head.final_read && order_pop;
  assign read_side.err = i_tag_err[order_head.tag];

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk    (clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_addr),
      .i_wdata(i_wr_data),
      .i_re   (ram_read),
      .i_raddr(order_head.base + ADDR_W'(drain_index_r)),
      .o_rdata(ram_rdata)
  );

  // Advance reservations and the drain position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r <= '0;
      reserved_r <= '0;
      drain_index_r <= '0;
      read_inflight_r <= 1'b0;
      read_side_r <= '0;
    end else begin
      if (i_issue) begin
        wr_ptr_r <= wr_ptr_r + ADDR_W'(i_issue_beats);
      end
      reserved_r <= reserved_r + (i_issue ? CNT_W'(i_issue_beats) : '0) - CNT_W'(ram_read);
      if (order_pop) begin
        drain_index_r <= '0;
      end else if (ram_read) begin
        drain_index_r <= drain_index_r + 1'b1;
      end
      read_inflight_r <= ram_read;
      read_side_r <= read_side;
    end
  end

  assign o_tag_free = order_pop;
  assign o_tag_free_id = order_head.tag;

  assign out_in = {ram_rdata, read_side_r.last, read_side_r.err};

  bnv_fifo #(
      .WIDTH(DATA_W + 2),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(read_inflight_r),
      .o_ready(out_push_ready),
      .i_data (out_in),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign o_beat.data = out_data[DATA_W+1:2];
  assign o_beat.last = out_data[1];
  assign o_beat.err = out_data[0];

  assign o_idle = (reserved_r == '0) && !read_inflight_r && !o_beat_valid && (order_count == '0);

`ifndef SYNTHESIS
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_issue |-> CNT_W'(i_issue_beats) <= o_space && order_push_ready);
  a_beats_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_issue |-> i_issue_beats != '0 && i_issue_beats <= 5'd16);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight_r |-> out_push_ready);
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));
`endif

endmodule
