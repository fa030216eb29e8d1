// Host DMA engine

module bnv_host_dma
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input ctrl_t i_ctrl,

    // Host AXI4 master
    output logic o_host_awvalid,
    input logic i_host_awready,
    output logic [HOST_ID_W-1:0] o_host_awid,
    output logic [HOST_ADDR_W-1:0] o_host_awaddr,
    output logic [7:0] o_host_awlen,
    output logic [2:0] o_host_awsize,
    output logic [1:0] o_host_awburst,
    output logic o_host_wvalid,
    input logic i_host_wready,
    output logic [HOST_DATA_W-1:0] o_host_wdata,
    output logic [HOST_DATA_W/8-1:0] o_host_wstrb,
    output logic o_host_wlast,
    input logic i_host_bvalid,
    output logic o_host_bready,
    input logic [HOST_ID_W-1:0] i_host_bid,
    input logic [1:0] i_host_bresp,
    output logic o_host_arvalid,
    input logic i_host_arready,
    output logic [HOST_ID_W-1:0] o_host_arid,
    output logic [HOST_ADDR_W-1:0] o_host_araddr,
    output logic [7:0] o_host_arlen,
    output logic [2:0] o_host_arsize,
    output logic [1:0] o_host_arburst,
    input logic i_host_rvalid,
    output logic o_host_rready,
    input logic [HOST_ID_W-1:0] i_host_rid,
    input logic [HOST_DATA_W-1:0] i_host_rdata,
    input logic [1:0] i_host_rresp,
    input logic i_host_rlast,

    // SQE fetch reads
    input logic i_fetch_rd_valid,
    output logic o_fetch_rd_ready,
    input host_rd_req_t i_fetch_rd,
    output logic o_fetch_beat_valid,
    input logic i_fetch_beat_ready,
    output host_rd_beat_t o_fetch_beat,

    // List reads
    input logic i_list_rd_valid,
    output logic o_list_rd_ready,
    input host_rd_req_t i_list_rd,
    output logic o_list_beat_valid,
    input logic i_list_beat_ready,
    output host_rd_beat_t o_list_beat,

    // Segments and unit events
    input logic i_seg_valid,
    output logic o_seg_ready,
    input seg_t i_seg,
    output logic o_placed_valid,
    input logic i_placed_ready,
    output xfer_evt_t o_placed,
    output logic o_sent_valid,
    input logic i_sent_ready,
    output xfer_evt_t o_sent,

    // Completion writes
    input logic i_cplwr_valid,
    output logic o_cplwr_ready,
    input cpl_wr_t i_cplwr,

    // Data buffer
    output logic o_bwr_valid,
    input logic i_bwr_ready,
    output buf_wr_t o_bwr,
    output logic o_brd_valid,
    input logic i_brd_ready,
    output buf_rd_t o_brd,
    input logic i_brd_rvalid,
    input logic [DATA_W-1:0] i_brd_rdata,

    // Status
    output exc_evt_t o_evt,
    output logic o_idle
);

  assign o_host_awvalid = '0;
  assign o_host_awid = '0;
  assign o_host_awaddr = '0;
  assign o_host_awlen = '0;
  assign o_host_awsize = '0;
  assign o_host_awburst = '0;
  assign o_host_wvalid = '0;
  assign o_host_wdata = '0;
  assign o_host_wstrb = '0;
  assign o_host_wlast = '0;
  assign o_host_bready = '0;
  assign o_host_arvalid = '0;
  assign o_host_arid = '0;
  assign o_host_araddr = '0;
  assign o_host_arlen = '0;
  assign o_host_arsize = '0;
  assign o_host_arburst = '0;
  assign o_host_rready = '0;
  assign o_fetch_rd_ready = '0;
  assign o_fetch_beat_valid = '0;
  assign o_fetch_beat = '0;
  assign o_list_rd_ready = '0;
  assign o_list_beat_valid = '0;
  assign o_list_beat = '0;
  assign o_seg_ready = '0;
  assign o_placed_valid = '0;
  assign o_placed = '0;
  assign o_sent_valid = '0;
  assign o_sent = '0;
  assign o_cplwr_ready = '0;
  assign o_bwr_valid = '0;
  assign o_bwr = '0;
  assign o_brd_valid = '0;
  assign o_brd = '0;
  assign o_evt = '0;
  assign o_idle = '0;

endmodule
