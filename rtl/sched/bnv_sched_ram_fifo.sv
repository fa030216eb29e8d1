// FIFO in a RAM with a registered head

module bnv_sched_ram_fifo #(
    parameter  int unsigned WIDTH       = 8,
    parameter  int unsigned DEPTH       = 256,
    parameter  bit          MACRO = 1'b0,
    localparam int unsigned PTR_W       = $clog2(DEPTH),
    localparam int unsigned CNT_W       = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_clear,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] stored_r;
  logic read_pend_r;
  logic head_valid_r;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] rdata;
  logic push;
  logic pop;
  logic head_free;
  logic to_head;
  logic to_ram;
  logic read_issue;

  assign o_ready = rst_n && (stored_r != CNT_W'(DEPTH));
  assign push = i_valid && o_ready;
  assign pop = head_valid_r && i_ready;
  assign head_free = !head_valid_r || pop;

  // Go straight to the head when nothing older is stored or on its way
  assign to_head = push && (stored_r == '0) && !read_pend_r && head_free;
  assign to_ram = push && !to_head;

  // Read the oldest entry once the head frees up. The stored count excludes
  // this cycle's write, so a read never meets a write of the same word.
  assign read_issue = (stored_r != '0) && !read_pend_r && head_free;

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_ram (
      .clk    (clk),
      .i_we   (to_ram),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_re   (read_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(rdata)
  );

  // Advance pointers
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      read_pend_r <= 1'b0;
    end else begin
      if (to_ram) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      stored_r <= stored_r + CNT_W'(to_ram) - CNT_W'(read_issue);
      read_pend_r <= read_issue;
    end
  end

  // Load the head
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      head_valid_r <= 1'b0;
    end else if (to_head || read_pend_r) begin
      head_valid_r <= 1'b1;
    end else if (pop) begin
      head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (to_head) begin
      head_r <= i_data;
    end else if (read_pend_r) begin
      head_r <= rdata;
    end
  end

  assign o_valid = head_valid_r;
  assign o_data  = head_r;

`ifndef SYNTHESIS
  a_depth_pow2 :
  assert property (@(posedge clk) (1 << PTR_W) == DEPTH);
  a_head_empty_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_pend_r |-> !head_valid_r);
  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_ready);
`endif

endmodule
