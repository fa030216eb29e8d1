// Protection engine, read direction

module bnv_pi_rd
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit context
    input logic i_ctx_valid,
    output logic o_ctx_ready,
    input pi_ctx_t i_ctx,

    // Beats
    input logic i_beat_valid,
    output logic o_beat_ready,
    input be_wbeat_t i_beat,
    output logic o_beat_valid,
    input logic i_beat_ready,
    output be_wbeat_t o_beat,

    // Result
    output logic o_res_valid,
    input logic i_res_ready,
    output pi_res_t o_res
);

  bnv_pi_core #(
      .POISON_EN(1'b0)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_ctx_valid (i_ctx_valid),
      .o_ctx_ready (o_ctx_ready),
      .i_ctx       (i_ctx),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat      (i_beat),
      .o_beat_valid(o_beat_valid),
      .i_beat_ready(i_beat_ready),
      .o_beat      (o_beat),
      .o_res_valid (o_res_valid),
      .i_res_ready (i_res_ready),
      .o_res       (o_res)
  );

endmodule
