// Allocation tracker

module bnv_alloc_tracker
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

    // Unit operations
    input logic i_op_valid,
    output logic o_op_ready,
    input trk_op_t i_op,
    output logic o_rsp_valid,
    input logic i_rsp_ready,
    output trk_rsp_t o_rsp,

    // Dataset Management
    input logic i_dsm_valid,
    output logic o_dsm_ready,
    input dsm_job_t i_dsm,
    output logic o_dsm_done_valid,
    input logic i_dsm_done_ready,
    output dsm_done_t o_dsm_done,
    output logic o_drd_valid,
    input logic i_drd_ready,
    output buf_rd_t o_drd,
    input logic i_drd_rvalid,
    input logic [DATA_W-1:0] i_drd_rdata,

    // Back-end requests and hints
    output logic o_be_req_valid,
    input logic i_be_req_ready,
    output be_req_t o_be_req,
    output logic o_hint_valid,
    input logic i_hint_ready,
    output hint_t o_hint,

    // DRAM AXI4 master
    output logic o_dram_awvalid,
    input logic i_dram_awready,
    output logic [DRAM_ID_W-1:0] o_dram_awid,
    output logic [DRAM_ADDR_W-1:0] o_dram_awaddr,
    output logic [7:0] o_dram_awlen,
    output logic [2:0] o_dram_awsize,
    output logic [1:0] o_dram_awburst,
    output logic o_dram_wvalid,
    input logic i_dram_wready,
    output logic [DRAM_DATA_W-1:0] o_dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] o_dram_wstrb,
    output logic o_dram_wlast,
    input logic i_dram_bvalid,
    output logic o_dram_bready,
    input logic [DRAM_ID_W-1:0] i_dram_bid,
    input logic [1:0] i_dram_bresp,
    output logic o_dram_arvalid,
    input logic i_dram_arready,
    output logic [DRAM_ID_W-1:0] o_dram_arid,
    output logic [DRAM_ADDR_W-1:0] o_dram_araddr,
    output logic [7:0] o_dram_arlen,
    output logic [2:0] o_dram_arsize,
    output logic [1:0] o_dram_arburst,
    input logic i_dram_rvalid,
    output logic o_dram_rready,
    input logic [DRAM_ID_W-1:0] i_dram_rid,
    input logic [DRAM_DATA_W-1:0] i_dram_rdata,
    input logic [1:0] i_dram_rresp,
    input logic i_dram_rlast,

    // Status
    output exc_evt_t o_evt,
    output logic o_idle
);

  assign o_cfg_rd_valid = '0;
  assign o_cfg_rd_data = '0;
  assign o_op_ready = '0;
  assign o_rsp_valid = '0;
  assign o_rsp = '0;
  assign o_dsm_ready = '0;
  assign o_dsm_done_valid = '0;
  assign o_dsm_done = '0;
  assign o_drd_valid = '0;
  assign o_drd = '0;
  assign o_be_req_valid = '0;
  assign o_be_req = '0;
  assign o_hint_valid = '0;
  assign o_hint = '0;
  assign o_dram_awvalid = '0;
  assign o_dram_awid = '0;
  assign o_dram_awaddr = '0;
  assign o_dram_awlen = '0;
  assign o_dram_awsize = '0;
  assign o_dram_awburst = '0;
  assign o_dram_wvalid = '0;
  assign o_dram_wdata = '0;
  assign o_dram_wstrb = '0;
  assign o_dram_wlast = '0;
  assign o_dram_bready = '0;
  assign o_dram_arvalid = '0;
  assign o_dram_arid = '0;
  assign o_dram_araddr = '0;
  assign o_dram_arlen = '0;
  assign o_dram_arsize = '0;
  assign o_dram_arburst = '0;
  assign o_dram_rready = '0;
  assign o_evt = '0;
  assign o_idle = '0;

endmodule
