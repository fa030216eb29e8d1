// PRP and SGL walker

module bnv_walker
  import bnv_pkg::*;
#(
    parameter bit SGL_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Control
    input ctrl_t i_ctrl,

    // Walk context and unit requests
    input logic i_ctx_valid,
    output logic o_ctx_ready,
    input walk_ctx_t i_ctx,
    input logic i_xfer_valid,
    output logic o_xfer_ready,
    input xfer_req_t i_xfer,
    output logic o_xerr_valid,
    input logic i_xerr_ready,
    output xfer_err_t o_xerr,

    // DMA segments
    output logic o_seg_valid,
    input  logic i_seg_ready,
    output seg_t o_seg,

    // List reads
    output logic o_list_rd_valid,
    input logic i_list_rd_ready,
    output host_rd_req_t o_list_rd,
    input logic i_list_beat_valid,
    output logic o_list_beat_ready,
    input host_rd_beat_t i_list_beat,

    // Status
    output logic o_idle
);

  assign o_ctx_ready = '0;
  assign o_xfer_ready = '0;
  assign o_xerr_valid = '0;
  assign o_xerr = '0;
  assign o_seg_valid = '0;
  assign o_seg = '0;
  assign o_list_rd_valid = '0;
  assign o_list_rd = '0;
  assign o_list_beat_ready = '0;
  assign o_idle = '0;

endmodule
