// Tag pool proof harness

module bnv_tag_pool_fv
  import bnv_pkg::*;
#(
    parameter int unsigned TAGS = 8
) (
    input logic                    clk,
    input logic                    i_rst_n,
    input logic                    i_clear,
    input logic                    i_take,
    input logic                    i_free_valid,
    input logic [$clog2(TAGS)-1:0] i_free_tag
);

  localparam int unsigned TAG_BW = $clog2(TAGS);
  localparam int unsigned CNT_W = TAG_BW + 1;

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && i_rst_n;

  // Unit under proof
  logic              tag_valid;
  logic [TAG_BW-1:0] tag;

  bnv_tag_pool #(
      .TAGS(TAGS)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_clear     (i_clear),
      .o_valid     (tag_valid),
      .o_tag       (tag),
      .i_take      (i_take),
      .i_free_valid(i_free_valid),
      .i_free_tag  (i_free_tag)
  );

  // Shadow of the tags held by the environment
  logic [ TAGS-1:0] in_use_r;
  logic [CNT_W-1:0] in_use_count;
  logic [CNT_W-1:0] free_count;

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      in_use_r <= '0;
    end else begin
      if (i_take) begin
        in_use_r[tag] <= 1'b1;
      end
      if (i_free_valid) begin
        in_use_r[i_free_tag] <= 1'b0;
      end
    end
  end

  always_comb begin
    in_use_count = '0;
    for (int i = 0; i < TAGS; i++) begin
      in_use_count = in_use_count + CNT_W'(in_use_r[i]);
    end
  end

  // Tags the pool can still hand out
  assign free_count = u_pool.count_r + (CNT_W'(TAGS) - u_pool.fresh_r) +
      CNT_W'(u_pool.ready_count_r) + CNT_W'(u_pool.read_pend_r);

  // Count where each tag sits: held, fresh, in the ready queue, being read or in the free list
  logic [CNT_W-1:0] copies[TAGS];

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      copies[t] = CNT_W'(in_use_r[t]) + CNT_W'(CNT_W'(t) >= u_pool.fresh_r) +
          CNT_W'((u_pool.ready_count_r != 2'd0) && (u_pool.head_tag_r == TAG_BW'(t))) +
          CNT_W'((u_pool.ready_count_r == 2'd2) && (u_pool.next_tag_r == TAG_BW'(t))) +
          CNT_W'(u_pool.read_pend_r && (u_pool.u_free_list.rdata_r == TAG_BW'(t)));
      for (int i = 0; i < TAGS; i++) begin
        if (CNT_W'(i) < u_pool.count_r) begin
          copies[t] = copies[t] +
              CNT_W'(u_pool.u_free_list.mem_r[TAG_BW'(u_pool.rd_ptr_r + TAG_BW'(i))] == TAG_BW'(t));
        end
      end
    end
  end

  // Take only an offered tag, free only a held one, and never both on one tag
  always_comb begin
    if (rst_n && !i_clear) begin
      assume (!i_take || tag_valid);
      assume (!i_free_valid || in_use_r[i_free_tag]);
    end
  end

  // Track two cycles of history for the progress bound
  logic valid_d1_r = 1'b0;
  logic valid_d2_r = 1'b0;
  logic quiet_d1_r = 1'b0;
  logic quiet_d2_r = 1'b0;
  logic [CNT_W-1:0] in_use_d2_r;
  logic [CNT_W-1:0] in_use_d1_r;

  always_ff @(posedge clk) begin
    valid_d1_r  <= tag_valid;
    valid_d2_r  <= valid_d1_r;
    quiet_d1_r  <= rst_n && !i_clear;
    quiet_d2_r  <= quiet_d1_r;
    in_use_d1_r <= in_use_count;
    in_use_d2_r <= in_use_d1_r;
  end

  always_comb begin
    if (rst_n && !i_clear) begin
      // A tag handed out is not already in use
      assert (!i_take || !in_use_r[tag]);
      assert (!tag_valid || !in_use_r[tag]);

      // No tag is lost or counted twice
      assert (in_use_count + free_count == CNT_W'(TAGS));

      // Free list pointers agree with its count
      assert (u_pool.wr_ptr_r == TAG_BW'(u_pool.rd_ptr_r + TAG_BW'(u_pool.count_r)));
      assert (u_pool.fresh_r <= CNT_W'(TAGS));

      // Every tag sits in exactly one place
      for (int t = 0; t < TAGS; t++) begin
        assert (copies[t] == CNT_W'(1));
      end

      // A free tag is offered within two cycles
      assert (!(quiet_d1_r && quiet_d2_r && !tag_valid && !valid_d1_r && !valid_d2_r &&
                (in_use_d2_r < CNT_W'(TAGS))));
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && !i_clear) begin
      cover (in_use_count == CNT_W'(TAGS));
      cover (i_take && (u_pool.fresh_r == CNT_W'(TAGS)) && (tag == TAG_BW'(TAGS - 1)));
      cover (i_take && (u_pool.fresh_r == CNT_W'(TAGS)) && (tag == '0));
    end
  end

endmodule
