// Completion engine

module bnv_cpl_engine
  import bnv_pkg::*;
(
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

    // Completions
    input  logic  i_cpl_valid,
    output logic  o_cpl_ready,
    input  cpl_t  i_cpl,
    input  logic  i_acpl_valid,
    output logic  o_acpl_ready,
    input  acpl_t i_acpl,

    // Queue pointers
    input logic i_cqdb_valid,
    output logic o_cqdb_ready,
    input db_t i_cqdb,
    input logic i_sqhead_valid,
    output logic o_sqhead_ready,
    input sq_head_t i_sqhead,
    input logic i_cqres_valid,
    output logic o_cqres_ready,
    input cq_res_t i_cqres,
    output logic o_cqres_rsp_valid,
    output logic [FETCH_CNT_W-1:0] o_cqres_rsp_grant,

    // MSI-X table and PBA
    input logic i_msix_valid,
    output logic o_msix_ready,
    input msix_acc_t i_msix,
    output logic o_msix_rvalid,
    output logic [BAR_DATA_W-1:0] o_msix_rdata,
    input logic i_msix_enable,
    input logic i_func_mask,

    // Posted writes
    output logic o_cplwr_valid,
    input logic i_cplwr_ready,
    output cpl_wr_t o_cplwr,

    // Status
    output exc_evt_t o_evt,
    output logic o_idle
);

  assign o_cfg_rd_valid = '0;
  assign o_cfg_rd_data = '0;
  assign o_cpl_ready = '0;
  assign o_acpl_ready = '0;
  assign o_cqdb_ready = '0;
  assign o_sqhead_ready = '0;
  assign o_cqres_ready = '0;
  assign o_cqres_rsp_valid = '0;
  assign o_cqres_rsp_grant = '0;
  assign o_msix_ready = '0;
  assign o_msix_rvalid = '0;
  assign o_msix_rdata = '0;
  assign o_cplwr_valid = '0;
  assign o_cplwr = '0;
  assign o_evt = '0;
  assign o_idle = '0;

endmodule
