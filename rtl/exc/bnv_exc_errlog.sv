// Error log, oldest entry overwritten when full

module bnv_exc_errlog
  import bnv_pkg::*;
#(
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Records in
    input logic     i_push,
    input log_rec_t i_rec,

    // Firmware side
    input  logic                 i_pop,
    input  logic                 i_overflow_clear,
    output log_rec_t             o_head,
    output logic     [CNT_W-1:0] o_count,
    output logic                 o_overflow
);

  log_rec_t             mem_r       [DEPTH];
  logic     [PTR_W-1:0] wr_ptr_r;
  logic     [PTR_W-1:0] rd_ptr_r;
  logic     [CNT_W-1:0] count_r;
  logic                 overflow_r;
  logic                 full;
  logic                 empty;
  logic                 pop;
  logic                 drop_oldest;

  assign full = (count_r == CNT_W'(DEPTH));
  assign empty = (count_r == '0);
  assign pop = i_pop && !empty;
  assign drop_oldest = i_push && full && !pop;

  // Store records, data only
  always_ff @(posedge clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_rec;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      count_r    <= '0;
      overflow_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop || drop_oldest) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (i_push && !pop && !full) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !i_push) begin
        count_r <= count_r - 1'b1;
      end

      // Set wins over a clear in the same cycle
      if (i_overflow_clear) begin
        overflow_r <= 1'b0;
      end
      if (drop_oldest) begin
        overflow_r <= 1'b1;
      end
    end
  end

  assign o_head = empty ? '0 : mem_r[rd_ptr_r];
  assign o_count = count_r;
  assign o_overflow = overflow_r;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= CNT_W'(DEPTH));
  a_ptr_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
  a_drop_sets_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) drop_oldest |=> overflow_r);
`endif

endmodule
