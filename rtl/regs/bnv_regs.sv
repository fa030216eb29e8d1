// Register file, doorbells and firmware port

module bnv_regs
  import bnv_pkg::*;
#(
    parameter bit PI_EN  = 1'b1,
    parameter bit SGL_EN = 1'b1,
    parameter bit WRR_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // BAR0 AXI4 slave
    input logic i_bar_awvalid,
    output logic o_bar_awready,
    input logic [BAR_ID_W-1:0] i_bar_awid,
    input logic [BAR_ADDR_W-1:0] i_bar_awaddr,
    input logic [7:0] i_bar_awlen,
    input logic [2:0] i_bar_awsize,
    input logic [1:0] i_bar_awburst,
    input logic i_bar_wvalid,
    output logic o_bar_wready,
    input logic [BAR_DATA_W-1:0] i_bar_wdata,
    input logic [BAR_DATA_W/8-1:0] i_bar_wstrb,
    input logic i_bar_wlast,
    output logic o_bar_bvalid,
    input logic i_bar_bready,
    output logic [BAR_ID_W-1:0] o_bar_bid,
    output logic [1:0] o_bar_bresp,
    input logic i_bar_arvalid,
    output logic o_bar_arready,
    input logic [BAR_ID_W-1:0] i_bar_arid,
    input logic [BAR_ADDR_W-1:0] i_bar_araddr,
    input logic [7:0] i_bar_arlen,
    input logic [2:0] i_bar_arsize,
    input logic [1:0] i_bar_arburst,
    output logic o_bar_rvalid,
    input logic i_bar_rready,
    output logic [BAR_ID_W-1:0] o_bar_rid,
    output logic [BAR_DATA_W-1:0] o_bar_rdata,
    output logic [1:0] o_bar_rresp,
    output logic o_bar_rlast,

    // Firmware AXI4-Lite slave
    input logic i_fw_awvalid,
    output logic o_fw_awready,
    input logic [FW_ADDR_W-1:0] i_fw_awaddr,
    input logic i_fw_wvalid,
    output logic o_fw_wready,
    input logic [FW_DATA_W-1:0] i_fw_wdata,
    input logic [FW_DATA_W/8-1:0] i_fw_wstrb,
    output logic o_fw_bvalid,
    input logic i_fw_bready,
    output logic [1:0] o_fw_bresp,
    input logic i_fw_arvalid,
    output logic o_fw_arready,
    input logic [FW_ADDR_W-1:0] i_fw_araddr,
    output logic o_fw_rvalid,
    input logic i_fw_rready,
    output logic [FW_DATA_W-1:0] o_fw_rdata,
    output logic [1:0] o_fw_rresp,
    output logic o_fw_irq,

    // Configuration bus
    output logic o_cfg_wr_valid,
    output cfg_wr_t o_cfg_wr,
    output logic o_cfg_rd_valid,
    output logic [CFG_ADDR_W-1:0] o_cfg_rd_addr,
    input logic i_cfg_rd_valid,
    input logic [CFG_DATA_W-1:0] i_cfg_rd_data,

    // Controller state
    output ctrl_t o_ctrl,
    input  logic  i_idle,
    input  logic  i_flush_done,
    input  logic  i_cfs,
    input  logic  i_exc_irq,

    // Doorbells
    output logic o_sqdb_valid,
    input  logic i_sqdb_ready,
    output db_t  o_sqdb,
    output logic o_cqdb_valid,
    input  logic i_cqdb_ready,
    output db_t  o_cqdb,

    // MSI-X table and PBA
    output logic o_msix_valid,
    input logic i_msix_ready,
    output msix_acc_t o_msix,
    input logic i_msix_rvalid,
    input logic [BAR_DATA_W-1:0] i_msix_rdata,

    // Admin mailbox
    input  logic  i_asqe_valid,
    output logic  o_asqe_ready,
    input  sqe_t  i_asqe,
    output logic  o_acpl_valid,
    input  logic  i_acpl_ready,
    output acpl_t o_acpl
);

  assign o_bar_awready = '0;
  assign o_bar_wready = '0;
  assign o_bar_bvalid = '0;
  assign o_bar_bid = '0;
  assign o_bar_bresp = '0;
  assign o_bar_arready = '0;
  assign o_bar_rvalid = '0;
  assign o_bar_rid = '0;
  assign o_bar_rdata = '0;
  assign o_bar_rresp = '0;
  assign o_bar_rlast = '0;
  assign o_fw_awready = '0;
  assign o_fw_wready = '0;
  assign o_fw_bvalid = '0;
  assign o_fw_bresp = '0;
  assign o_fw_arready = '0;
  assign o_fw_rvalid = '0;
  assign o_fw_rdata = '0;
  assign o_fw_rresp = '0;
  assign o_fw_irq = '0;
  assign o_cfg_wr_valid = '0;
  assign o_cfg_wr = '0;
  assign o_cfg_rd_valid = '0;
  assign o_cfg_rd_addr = '0;
  assign o_ctrl = '0;
  assign o_sqdb_valid = '0;
  assign o_sqdb = '0;
  assign o_cqdb_valid = '0;
  assign o_cqdb = '0;
  assign o_msix_valid = '0;
  assign o_msix = '0;
  assign o_asqe_ready = '0;
  assign o_acpl_valid = '0;
  assign o_acpl = '0;

endmodule
