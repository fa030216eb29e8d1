// Synchronous FIFO

module bnv_fifo #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned CTRL_W = 0,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_clear,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [CNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign o_ready = rst_n && (count_r != CNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  if (CTRL_W > WIDTH) begin : g_ctrl_check
    $error("bnv_fifo: CTRL_W must not exceed WIDTH");
  end

  // Reset the low CTRL_W bits of every entry, which hold control fields that
  // steer the reader, so that an empty FIFO never feeds it unknown values
  if (CTRL_W > 0) begin : g_ctrl
    logic [CTRL_W-1:0] ctrl_r[DEPTH];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < DEPTH; i++) begin
          ctrl_r[i] <= '0;
        end
      end else if (push) begin
        ctrl_r[wr_ptr_r] <= i_data[CTRL_W-1:0];
      end
    end

    assign o_data[CTRL_W-1:0] = ctrl_r[rd_ptr_r];
  end

  // Keep the data fields without reset
  if (CTRL_W < WIDTH) begin : g_data
    logic [WIDTH-1:CTRL_W] mem_r[DEPTH];

    always_ff @(posedge clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_data[WIDTH-1:CTRL_W];
      end
    end

    assign o_data[WIDTH-1:CTRL_W] = mem_r[rd_ptr_r];
  end

  // Advance pointers
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid && !o_ready |-> !push);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_r <= CNT_W'(DEPTH));
  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_ready);
`endif

endmodule
