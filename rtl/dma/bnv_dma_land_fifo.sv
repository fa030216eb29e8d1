// Reserved landing FIFO

module bnv_dma_land_fifo #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned RES_W  = 5,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Space reservation
    input  logic             i_reserve,
    input  logic [RES_W-1:0] i_reserve_count,
    output logic [CNT_W-1:0] o_space,

    // Push, always into reserved space
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,

    // Pop
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,

    output logic o_empty
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] stored_r;
  logic [CNT_W-1:0] reserved_r;
  logic read_inflight_r;
  logic ram_read;
  logic [WIDTH-1:0] ram_rdata;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_push_ready;
  logic pop;

  assign pop = o_valid && i_ready;

  // Prefetch into the output queue while it has room
  always_comb begin
    ram_read = (stored_r != '0) &&
        ((OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(read_inflight_r)
         < (OUT_CNT_W + 1)'(OUT_DEPTH) + (OUT_CNT_W + 1)'(pop));
  end

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .i_we   (i_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_re   (ram_read),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  // Track pointers and reservations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      reserved_r <= '0;
      read_inflight_r <= 1'b0;
    end else begin
      if (i_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      stored_r <= stored_r + CNT_W'(i_valid) - CNT_W'(ram_read);
      reserved_r <= reserved_r + (i_reserve ? CNT_W'(i_reserve_count) : '0) - CNT_W'(ram_read);
      read_inflight_r <= ram_read;
    end
  end

  assign o_space = CNT_W'(DEPTH) - reserved_r;

  bnv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(read_inflight_r),
      .o_ready(out_push_ready),
      .i_data (ram_rdata),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(out_count)
  );

  assign o_empty = (reserved_r == '0) && !read_inflight_r && !o_valid;

`ifndef SYNTHESIS
  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> stored_r < reserved_r);
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_reserve |-> CNT_W'(i_reserve_count) <= o_space);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight_r |-> out_push_ready);
`endif

endmodule
