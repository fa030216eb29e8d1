// Back-end scheduler

module bnv_be_sched
  import bnv_pkg::*;
#(
    parameter bit PI_EN = 1'b1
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

    // Commands
    input  logic  i_disp_valid,
    output logic  o_disp_ready,
    input  cmd_t  i_disp,
    output logic  o_done_valid,
    input  logic  i_done_ready,
    output done_t o_done,

    // Slots
    input logic i_alloc_valid,
    output logic o_alloc_ready,
    input slot_t i_alloc,
    output logic o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot,

    // Walker
    output logic o_ctx_valid,
    input logic i_ctx_ready,
    output walk_ctx_t o_ctx,
    output logic o_xfer_valid,
    input logic i_xfer_ready,
    output xfer_req_t o_xfer,
    input logic i_xerr_valid,
    output logic o_xerr_ready,
    input xfer_err_t i_xerr,

    // DMA unit events
    input logic i_placed_valid,
    output logic o_placed_ready,
    input xfer_evt_t i_placed,
    input logic i_sent_valid,
    output logic o_sent_ready,
    input xfer_evt_t i_sent,

    // Allocation tracker
    output logic o_trk_valid,
    input logic i_trk_ready,
    output trk_op_t o_trk,
    input logic i_trk_rsp_valid,
    output logic o_trk_rsp_ready,
    input trk_rsp_t i_trk_rsp,
    output logic o_dsm_valid,
    input logic i_dsm_ready,
    output dsm_job_t o_dsm,
    input logic i_dsm_done_valid,
    output logic o_dsm_done_ready,
    input dsm_done_t i_dsm_done,

    // Data buffer
    output logic o_bwr_valid,
    input logic i_bwr_ready,
    output buf_wr_t o_bwr,
    output logic o_brd_valid,
    input logic i_brd_ready,
    output buf_rd_t o_brd,
    input logic i_brd_rvalid,
    input logic [DATA_W-1:0] i_brd_rdata,
    output logic o_crd_valid,
    input logic i_crd_ready,
    output buf_rd_t o_crd,
    input logic i_crd_rvalid,
    input logic [DATA_W-1:0] i_crd_rdata,

    // Back-end data and responses
    output logic o_be_wdata_valid,
    input logic i_be_wdata_ready,
    output be_wbeat_t o_be_wdata,
    input logic i_be_rdata_valid,
    output logic o_be_rdata_ready,
    input be_rbeat_t i_be_rdata,
    input logic i_be_rsp_valid,
    output logic o_be_rsp_ready,
    input be_rsp_t i_be_rsp,

    // Watchdog
    output logic o_wd_arm_valid,
    output logic [SLOT_W-1:0] o_wd_arm_slot,
    output logic o_wd_disarm_valid,
    output logic [SLOT_W-1:0] o_wd_disarm_slot,
    input logic i_wd_timeout_valid,
    output logic o_wd_timeout_ready,
    input logic [SLOT_W-1:0] i_wd_timeout_slot,

    // Trace and status
    output logic o_trace_valid,
    output trace_t o_trace,
    output logic o_flush_done,
    output exc_evt_t o_evt,
    output logic o_idle
);

  assign o_cfg_rd_valid = '0;
  assign o_cfg_rd_data = '0;
  assign o_disp_ready = '0;
  assign o_done_valid = '0;
  assign o_done = '0;
  assign o_alloc_ready = '0;
  assign o_free_valid = '0;
  assign o_free_slot = '0;
  assign o_ctx_valid = '0;
  assign o_ctx = '0;
  assign o_xfer_valid = '0;
  assign o_xfer = '0;
  assign o_xerr_ready = '0;
  assign o_placed_ready = '0;
  assign o_sent_ready = '0;
  assign o_trk_valid = '0;
  assign o_trk = '0;
  assign o_trk_rsp_ready = '0;
  assign o_dsm_valid = '0;
  assign o_dsm = '0;
  assign o_dsm_done_ready = '0;
  assign o_bwr_valid = '0;
  assign o_bwr = '0;
  assign o_brd_valid = '0;
  assign o_brd = '0;
  assign o_crd_valid = '0;
  assign o_crd = '0;
  assign o_be_wdata_valid = '0;
  assign o_be_wdata = '0;
  assign o_be_rdata_ready = '0;
  assign o_be_rsp_ready = '0;
  assign o_wd_arm_valid = '0;
  assign o_wd_arm_slot = '0;
  assign o_wd_disarm_valid = '0;
  assign o_wd_disarm_slot = '0;
  assign o_wd_timeout_ready = '0;
  assign o_trace_valid = '0;
  assign o_trace = '0;
  assign o_flush_done = '0;
  assign o_evt = '0;
  assign o_idle = '0;

endmodule
