// Command table and validator

module bnv_cmd_table
  import bnv_pkg::*;
#(
    parameter bit SGL_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Control
    input ctrl_t i_ctrl,

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Submission entries
    input  logic i_sqe_valid,
    output logic o_sqe_ready,
    input  sqe_t i_sqe,

    // Tag credits
    output logic o_tag_free_valid,
    output logic [QID_W-1:0] o_tag_free_sqid,

    // Dispatch
    output logic o_disp_valid,
    input  logic i_disp_ready,
    output cmd_t o_disp,

    // Command end
    input  logic  i_done_valid,
    output logic  o_done_ready,
    input  done_t i_done,

    // Completions
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_t o_cpl,
    output logic o_err_valid,
    input logic i_err_ready,
    output err_rec_t o_err,

    // Status
    output logic o_idle
);

  assign o_cfg_rd_valid = '0;
  assign o_cfg_rd_data = '0;
  assign o_sqe_ready = '0;
  assign o_tag_free_valid = '0;
  assign o_tag_free_sqid = '0;
  assign o_disp_valid = '0;
  assign o_disp = '0;
  assign o_done_ready = '0;
  assign o_cpl_valid = '0;
  assign o_cpl = '0;
  assign o_err_valid = '0;
  assign o_err = '0;
  assign o_idle = '0;

endmodule
