// Protection engine, write direction

module bnv_pi_wr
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

  assign o_ctx_ready = '0;
  assign o_beat_ready = '0;
  assign o_beat_valid = '0;
  assign o_beat = '0;
  assign o_res_valid = '0;
  assign o_res = '0;

endmodule
