// Tracker answer stream and error records

module bnv_trk_out
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Answers of the cache and of the back-end queue
    input  logic     i_arsp_valid,
    output logic     o_arsp_ready,
    input  trk_rsp_t i_arsp,
    input  logic     i_lrsp_valid,
    output logic     o_lrsp_ready,
    input  trk_rsp_t i_lrsp,
    input  logic     i_read_valid,
    output logic     o_read_ready,
    input  trk_rsp_t i_read,

    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output trk_rsp_t o_rsp,

    // Bitmap DRAM errors
    input logic                   i_rd_err,
    input logic [DRAM_ADDR_W-1:0] i_rd_err_addr,
    input logic                   i_wr_err,
    input logic [DRAM_ADDR_W-1:0] i_wr_err_addr,

    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_rec_t o_err,

    output logic o_empty
);

  // Merge the answers into one registered stream
  logic rsp_load;

  assign rsp_load = !o_rsp_valid || i_rsp_ready;
  assign o_arsp_ready = rsp_load;
  assign o_lrsp_ready = rsp_load && !i_arsp_valid;
  assign o_read_ready = rsp_load && !i_arsp_valid && !i_lrsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_rsp_valid <= 1'b0;
      o_rsp <= '0;
    end else if (rsp_load) begin
      o_rsp_valid <= i_arsp_valid || i_lrsp_valid || i_read_valid;
      if (i_arsp_valid) begin
        o_rsp <= i_arsp;
      end else if (i_lrsp_valid) begin
        o_rsp <= i_lrsp;
      end else if (i_read_valid) begin
        o_rsp <= i_read;
      end
    end
  end

  // Error log records, one a cycle, a read error ahead of a write error in the same cycle
  localparam int unsigned ERRQ_DEPTH = 4;

  logic errq_push;
  err_rec_t errq_in;
  logic errq_room;
  logic wr_err_held_r;
  logic [DRAM_ADDR_W-1:0] wr_err_held_addr_r;
  logic [$clog2(ERRQ_DEPTH+1)-1:0] errq_count;

  always_comb begin
    errq_in = '0;
    errq_in.sqid = '1;
    errq_in.cid = '1;
    errq_push = 1'b0;
    if (i_rd_err) begin
      errq_push = 1'b1;
      errq_in.status = ST_UNRECOVERED_READ;
      errq_in.lba = LBA_W'(i_rd_err_addr);
    end else if (i_wr_err || wr_err_held_r) begin
      errq_push = 1'b1;
      errq_in.status = ST_WRITE_FAULT;
      errq_in.lba = LBA_W'(wr_err_held_r ? wr_err_held_addr_r : i_wr_err_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_err_held_r <= 1'b0;
      wr_err_held_addr_r <= '0;
    end else if (i_rd_err && i_wr_err) begin
      wr_err_held_r <= 1'b1;
      wr_err_held_addr_r <= i_wr_err_addr;
    end else if (errq_push && !i_rd_err) begin
      wr_err_held_r <= i_wr_err && wr_err_held_r;
      wr_err_held_addr_r <= i_wr_err_addr;
    end
  end

  // A record that finds the queue full is dropped, and its event still counts
  bnv_fifo #(
      .WIDTH($bits(err_rec_t)),
      .DEPTH(ERRQ_DEPTH)
  ) u_errq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(errq_push && errq_room),
      .o_ready(errq_room),
      .i_data (errq_in),
      .o_valid(o_err_valid),
      .i_ready(i_err_ready),
      .o_data (o_err),
      .o_count(errq_count)
  );

  assign o_empty = !o_rsp_valid && (errq_count == '0);

`ifndef SYNTHESIS
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
`endif

endmodule
