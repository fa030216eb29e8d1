// Command tag pool

module bnv_tag_pool
  import bnv_pkg::*;
#(
    parameter  int unsigned TAGS   = NUM_TAGS,
    localparam int unsigned TAG_BW = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Next free tag
    output logic o_valid,
    output logic [TAG_BW-1:0] o_tag,
    input logic i_take,

    // Released tags
    input logic i_free_valid,
    input logic [TAG_BW-1:0] i_free_tag
);

  localparam int unsigned CNT_W = TAG_BW + 1;

  logic [ CNT_W-1:0] fresh_r;
  logic              fresh_left;
  logic [TAG_BW-1:0] wr_ptr_r;
  logic [TAG_BW-1:0] rd_ptr_r;
  logic [ CNT_W-1:0] count_r;
  logic              read_pend_r;
  logic              out_valid_r;
  logic [TAG_BW-1:0] out_tag_r;
  logic [TAG_BW-1:0] ram_rdata;
  logic              out_empty;
  logic              use_fresh;
  logic              read_issue;

  // Hand out tags from the counter until it wraps, then from the free list
  assign fresh_left = (fresh_r != CNT_W'(TAGS));
  assign out_empty  = !out_valid_r || i_take;
  assign use_fresh  = out_empty && fresh_left;
  assign read_issue = out_empty && !fresh_left && !read_pend_r && (count_r != '0);

  bnv_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(TAG_BW)
  ) u_free_list (
      .clk    (clk),
      .i_we   (i_free_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_free_tag),
      .i_re   (read_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  // Move the free-list pointers
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      fresh_r     <= '0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      read_pend_r <= 1'b0;
    end else begin
      if (use_fresh) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (i_free_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r     <= count_r + CNT_W'(i_free_valid) - CNT_W'(read_issue);
      read_pend_r <= read_issue;
    end
  end

  // Load the output tag
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      out_valid_r <= 1'b0;
      out_tag_r   <= '0;
    end else if (use_fresh) begin
      out_valid_r <= 1'b1;
      out_tag_r   <= TAG_BW'(fresh_r);
    end else if (read_pend_r) begin
      out_valid_r <= 1'b1;
      out_tag_r   <= ram_rdata;
    end else if (i_take) begin
      out_valid_r <= 1'b0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_tag   = out_tag_r;

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> o_valid);
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count_r + (CNT_W'(TAGS) - fresh_r) <= CNT_W'(TAGS));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_free_valid |-> (count_r + (CNT_W'(TAGS) - fresh_r) + CNT_W'(out_valid_r) +
                                     CNT_W'(read_pend_r)) < CNT_W'(TAGS));
  a_pend_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_pend_r |-> !out_valid_r || i_take);

  // Tags held by the user, kept for the checks only
  logic [ TAGS-1:0] held_r;
  logic [CNT_W-1:0] held_count_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      held_r <= '0;
      held_count_r <= '0;
    end else begin
      if (i_take) begin
        held_r[o_tag] <= 1'b1;
      end
      if (i_free_valid) begin
        held_r[i_free_tag] <= 1'b0;
      end
      held_count_r <= held_count_r + CNT_W'(i_take) - CNT_W'(i_free_valid);
    end
  end

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_free_valid |-> held_r[i_free_tag]);
  a_take_unique :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) i_take |-> !held_r[o_tag]);
  a_no_tag_lost :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   held_count_r + count_r + (CNT_W'(TAGS) - fresh_r) + CNT_W'(out_valid_r) +
                   CNT_W'(read_pend_r) == CNT_W'(TAGS));
`endif

endmodule
