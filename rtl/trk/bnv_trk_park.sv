// Parked bitmap operations

module bnv_trk_park
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Park an operation with the lines it holds
    input  logic                    i_park,
    input  cop_t                    i_park_op,
    input  logic [2:0]              i_park_use,
    input  logic [2:0][CLINE_W-1:0] i_park_cline,
    output logic                    o_full,
    output logic                    o_empty,

    // Head of the queue
    input  logic [CACHE_LINES-1:0] i_fill_out,
    output logic                   o_head_ready,
    input  logic                   i_head_read,
    output cop_t                   o_head_op,
    input  logic                   i_head_done,

    // Lines held by parked operations
    output logic [CACHE_LINES-1:0] o_pinned
);

  localparam int unsigned CNT_W = PTR_W + 1;

  logic [PTR_W:0] head_r;
  logic [PTR_W:0] tail_r;
  logic [2:0] use_r[DEPTH];
  logic [2:0][CLINE_W-1:0] cline_r[DEPTH];
  logic [CNT_W-1:0] pin_r[CACHE_LINES];
  logic [PTR_W-1:0] head_idx;
  logic [PTR_W-1:0] tail_idx;

  assign head_idx = head_r[PTR_W-1:0];
  assign tail_idx = tail_r[PTR_W-1:0];
  assign o_empty  = (head_r == tail_r);
  assign o_full   = (head_r[PTR_W] != tail_r[PTR_W]) && (head_idx == tail_idx);

  // Operation payloads
  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cop_t))
  ) u_ops (
      .clk    (clk),
      .i_we   (i_park),
      .i_waddr(tail_idx),
      .i_wdata(i_park_op),
      .i_re   (i_head_read),
      .i_raddr(head_idx),
      .o_rdata(o_head_op)
  );

  // The head may run once none of its lines waits for a fill
  always_comb begin
    o_head_ready = !o_empty;
    for (int l = 0; l < 3; l++) begin
      if (use_r[head_idx][l] && i_fill_out[cline_r[head_idx][l]]) begin
        o_head_ready = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_park) begin
      use_r[tail_idx]   <= i_park_use;
      cline_r[tail_idx] <= i_park_cline;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r <= '0;
      tail_r <= '0;
    end else begin
      if (i_park) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_head_done) begin
        head_r <= head_r + 1'b1;
      end
    end
  end

  // Count the parked operations that hold each line
  logic [CACHE_LINES-1:0] pin_add;
  logic [CACHE_LINES-1:0] pin_drop;

  always_comb begin
    pin_add  = '0;
    pin_drop = '0;
    for (int l = 0; l < 3; l++) begin
      if (i_park && i_park_use[l]) begin
        pin_add[i_park_cline[l]] = 1'b1;
      end
      if (i_head_done && use_r[head_idx][l]) begin
        pin_drop[cline_r[head_idx][l]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CACHE_LINES; c++) begin
        pin_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CACHE_LINES; c++) begin
        if (pin_add[c] && !pin_drop[c]) begin
          pin_r[c] <= pin_r[c] + 1'b1;
        end else if (pin_drop[c] && !pin_add[c]) begin
          pin_r[c] <= pin_r[c] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CACHE_LINES; c++) begin
      o_pinned[c] = (pin_r[c] != '0);
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) i_park |-> !o_full);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) i_head_done |-> !o_empty);
  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) i_head_read |-> o_head_ready);
`endif

endmodule
