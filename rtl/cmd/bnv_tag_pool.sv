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
  logic [TAG_BW-1:0] ram_rdata;
  logic              use_fresh;
  logic              read_issue;

  // Ready queue of two tags
  logic [       1:0] ready_count_r;
  logic [       1:0] ready_count_nxt;
  logic [       1:0] ready_kept;
  logic              head_valid_r;
  logic              head_valid_nxt;
  logic [TAG_BW-1:0] head_tag_r;
  logic [TAG_BW-1:0] head_tag_nxt;
  logic [TAG_BW-1:0] next_tag_r;
  logic [TAG_BW-1:0] next_tag_nxt;
  logic              fill_valid;
  logic [TAG_BW-1:0] fill_tag;

  // Hand out tags from the counter until it wraps, then from the free list.
  // Two tags are kept ready because a free-list read takes two cycles to reach the queue, and
  // the next entry may be offered in the cycle after a take.
  assign fresh_left = (fresh_r != CNT_W'(TAGS));
  assign ready_kept = ready_count_r - 2'(i_take);
  assign use_fresh  = fresh_left && (ready_kept != 2'd2);
  assign read_issue = !fresh_left && (count_r != '0) && ((ready_kept + 2'(read_pend_r)) < 2'd2);

  bnv_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(TAG_BW),
      .MACRO(1'b1)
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

  // Pop the head on a take, then append the counter or free-list tag
  assign fill_valid = use_fresh || read_pend_r;
  assign fill_tag   = use_fresh ? TAG_BW'(fresh_r) : ram_rdata;

  always_comb begin
    head_tag_nxt = head_tag_r;
    next_tag_nxt = next_tag_r;
    if (i_take) begin
      head_tag_nxt = next_tag_r;
    end
    if (fill_valid) begin
      if (ready_kept == 2'd0) begin
        head_tag_nxt = fill_tag;
      end else begin
        next_tag_nxt = fill_tag;
      end
    end
    ready_count_nxt = ready_kept + 2'(fill_valid);
    head_valid_nxt  = (ready_count_nxt != 2'd0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      ready_count_r <= '0;
      head_valid_r  <= 1'b0;
      head_tag_r    <= '0;
      next_tag_r    <= '0;
    end else begin
      ready_count_r <= ready_count_nxt;
      head_valid_r  <= head_valid_nxt;
      head_tag_r    <= head_tag_nxt;
      next_tag_r    <= next_tag_nxt;
    end
  end

  assign o_valid = head_valid_r;
  assign o_tag   = head_tag_r;

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> o_valid);
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count_r + (CNT_W'(TAGS) - fresh_r) <= CNT_W'(TAGS));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_free_valid |-> (count_r + (CNT_W'(TAGS) - fresh_r) + CNT_W'(ready_count_r) +
                                     CNT_W'(read_pend_r)) < CNT_W'(TAGS));
  a_pend_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_pend_r |-> ready_kept != 2'd2);
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_count_r <= 2'd2);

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
                   held_count_r + count_r + (CNT_W'(TAGS) - fresh_r) + CNT_W'(ready_count_r) +
                   CNT_W'(read_pend_r) == CNT_W'(TAGS));
`endif

endmodule
