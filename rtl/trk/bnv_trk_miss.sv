// Bitmap cache miss identifiers and line reads

module bnv_trk_miss
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned IDS    = CACHE_MISS_IDS,
    parameter  int unsigned SETS   = CACHE_SETS,
    localparam int unsigned ID_W   = $clog2(IDS),
    localparam int unsigned LINE_W = $clog2(SETS) + WAY_W
) (
    input logic clk,
    input logic rst_n,

    // Missing lines of one operation, packed from lane 0
    input  logic [2:0]                  i_alloc,
    input  logic [2:0][     LINE_W-1:0] i_alloc_cline,
    input  logic [2:0][DRAM_ADDR_W-1:0] i_alloc_addr,
    output logic [2:0]                  o_room,

    // DRAM reads, of missing lines or of the level 3 reload
    input  logic                   i_reloading,
    input  logic                   i_reload_valid,
    input  logic [  DRAM_ID_W-1:0] i_reload_id,
    input  logic [DRAM_ADDR_W-1:0] i_reload_addr,
    output logic                   o_rd_valid,
    input  logic                   i_rd_ready,
    output logic [  DRAM_ID_W-1:0] o_rd_id,
    output logic [DRAM_ADDR_W-1:0] o_rd_addr,
    output logic [DRAM_ADDR_W-1:0] o_query_addr,
    input  logic                   i_query_pending,

    // Fills
    input  logic [DRAM_ID_W-1:0] i_fill_id,
    output logic [   LINE_W-1:0] o_fill_cline,
    output logic                 o_fill_known,
    input  logic                 i_fill_done,

    output logic o_idle
);

  localparam int unsigned COUNT_W = ID_W + 1;
  localparam int unsigned RQ_DEPTH = 8;
  localparam int unsigned RQ_PTR_W = 3;
  localparam int unsigned RQ_COUNT_W = 4;

  function automatic logic [ID_W-1:0] wrap(input logic [ID_W:0] index);
    return (index >= (ID_W + 1)'(IDS)) ? ID_W'(index - (ID_W + 1)'(IDS)) : ID_W'(index);
  endfunction

  // Free identifiers as a ring, taken from the head and returned at the tail
  logic [IDS-1:0][ID_W-1:0] free_r;
  logic [ID_W-1:0] head_r;
  logic [COUNT_W-1:0] free_count_r;
  logic [IDS-1:0] busy_r;
  logic [IDS-1:0][LINE_W-1:0] cline_r;
  logic [2:0][ID_W-1:0] lane_id;
  logic [1:0] taken;
  logic [ID_W-1:0] tail;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      lane_id[k] = free_r[wrap({1'b0, head_r}+(ID_W+1)'(k))];
    end
    taken = 2'(i_alloc[0]) + 2'(i_alloc[1]) + 2'(i_alloc[2]);
    tail  = wrap({1'b0, head_r} + (ID_W + 1)'(free_count_r));
  end

  // Read queue, filled in level order
  logic [RQ_DEPTH-1:0][ID_W-1:0] rq_id_r;
  logic [RQ_DEPTH-1:0][DRAM_ADDR_W-1:0] rq_addr_r;
  logic [RQ_PTR_W-1:0] rq_wr_r;
  logic [RQ_PTR_W-1:0] rq_rd_r;
  logic [RQ_COUNT_W-1:0] rq_count_r;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      o_room[k] = (free_count_r > COUNT_W'(k)) && (rq_count_r <= RQ_COUNT_W'(RQ_DEPTH - 1 - k));
    end
  end

  // Read the queue head unless a reload owns the read port. A line read waits at the head while a
  // write of its line is outstanding.
  logic rq_valid;
  logic [ID_W-1:0] rq_id;
  logic [DRAM_ADDR_W-1:0] rq_addr;
  logic rq_take;

  assign rq_valid = (rq_count_r != '0);
  assign rq_id = rq_id_r[rq_rd_r];
  assign rq_addr = rq_addr_r[rq_rd_r];
  assign rq_take = !i_reloading && rq_valid && !i_query_pending && i_rd_ready;

  always_comb begin
    if (i_reloading) begin
      o_rd_valid = i_reload_valid;
      o_rd_id = i_reload_id;
      o_rd_addr = i_reload_addr;
    end else begin
      o_rd_valid = rq_valid && !i_query_pending;
      o_rd_id = DRAM_ID_W'(rq_id);
      o_rd_addr = rq_addr;
    end
  end

  assign o_query_addr = i_reloading ? i_reload_addr : rq_addr;
  // Identifiers from 48 up belong to RELOAD
  logic [ID_W-1:0] fill_index;

  assign fill_index = (i_fill_id < DRAM_ID_W'(IDS)) ? ID_W'(i_fill_id) : '0;
  assign o_fill_cline = cline_r[fill_index];
  assign o_fill_known = (i_fill_id < DRAM_ID_W'(IDS)) && busy_r[fill_index];
  assign o_idle = (free_count_r == COUNT_W'(IDS)) && (rq_count_r == '0);

  // Identifier ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        free_r[i] <= ID_W'(i);
      end
      head_r <= '0;
      free_count_r <= COUNT_W'(IDS);
      busy_r <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (i_fill_done && (tail == ID_W'(i))) begin
          free_r[i] <= fill_index;
        end
        if (i_fill_done && (fill_index == ID_W'(i))) begin
          busy_r[i] <= 1'b0;
        end
        for (int k = 0; k < 3; k++) begin
          if (i_alloc[k] && (lane_id[k] == ID_W'(i))) begin
            busy_r[i] <= 1'b1;
          end
        end
      end
      head_r <= wrap({1'b0, head_r} + (ID_W + 1)'(taken));
      free_count_r <= free_count_r - COUNT_W'(taken) + COUNT_W'(i_fill_done);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < IDS; i++) begin
      for (int k = 0; k < 3; k++) begin
        if (i_alloc[k] && (lane_id[k] == ID_W'(i))) begin
          cline_r[i] <= i_alloc_cline[k];
        end
      end
    end
    for (int i = 0; i < RQ_DEPTH; i++) begin
      for (int k = 0; k < 3; k++) begin
        if (i_alloc[k] && ((rq_wr_r + RQ_PTR_W'(k)) == RQ_PTR_W'(i))) begin
          rq_id_r[i]   <= lane_id[k];
          rq_addr_r[i] <= i_alloc_addr[k];
        end
      end
    end
  end

  // Read queue pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_wr_r <= '0;
      rq_rd_r <= '0;
      rq_count_r <= '0;
    end else begin
      rq_wr_r <= rq_wr_r + RQ_PTR_W'(taken);
      if (rq_take) begin
        rq_rd_r <= rq_rd_r + 1'b1;
      end
      rq_count_r <= rq_count_r + RQ_COUNT_W'(taken) - RQ_COUNT_W'(rq_take);
    end
  end

`ifndef SYNTHESIS
  a_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!i_alloc[1] || i_alloc[0]) && (!i_alloc[2] || i_alloc[1]));
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) (taken != '0) |-> o_room[taken-2'd1]);
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_take |-> o_rd_valid && (o_rd_id == DRAM_ID_W'(rq_id)));
  a_fill_busy :
  assert property (@(posedge clk) disable iff (!rst_n) i_fill_done |-> o_fill_known);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (free_count_r <= COUNT_W'(IDS)) && (rq_count_r <= RQ_COUNT_W'(RQ_DEPTH)));
`endif

endmodule
