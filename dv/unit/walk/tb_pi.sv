// Protection engine test harness

module tb_pi
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write direction
    input logic wr_ctx_valid,
    output logic wr_ctx_ready,
    input pi_ctx_t wr_ctx,
    input logic wr_in_valid,
    output logic wr_in_ready,
    input be_wbeat_t wr_in,
    output logic wr_out_valid,
    input logic wr_out_ready,
    output be_wbeat_t wr_out,
    output logic wr_res_valid,
    input logic wr_res_ready,
    output pi_res_t wr_res,

    // Read direction
    input logic rd_ctx_valid,
    output logic rd_ctx_ready,
    input pi_ctx_t rd_ctx,
    input logic rd_in_valid,
    output logic rd_in_ready,
    input be_wbeat_t rd_in,
    output logic rd_out_valid,
    input logic rd_out_ready,
    output be_wbeat_t rd_out,
    output logic rd_res_valid,
    input logic rd_res_ready,
    output pi_res_t rd_res
);

  bnv_pi_wr u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_ctx_valid (wr_ctx_valid),
      .o_ctx_ready (wr_ctx_ready),
      .i_ctx       (wr_ctx),
      .i_beat_valid(wr_in_valid),
      .o_beat_ready(wr_in_ready),
      .i_beat      (wr_in),
      .o_beat_valid(wr_out_valid),
      .i_beat_ready(wr_out_ready),
      .o_beat      (wr_out),
      .o_res_valid (wr_res_valid),
      .i_res_ready (wr_res_ready),
      .o_res       (wr_res)
  );

  bnv_pi_rd u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_ctx_valid (rd_ctx_valid),
      .o_ctx_ready (rd_ctx_ready),
      .i_ctx       (rd_ctx),
      .i_beat_valid(rd_in_valid),
      .o_beat_ready(rd_in_ready),
      .i_beat      (rd_in),
      .o_beat_valid(rd_out_valid),
      .i_beat_ready(rd_out_ready),
      .o_beat      (rd_out),
      .o_res_valid (rd_res_valid),
      .i_res_ready (rd_res_ready),
      .o_res       (rd_res)
  );

endmodule
