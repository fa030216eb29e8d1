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
    input logic i_cfg_wr_refused,
    output logic o_cfg_rd_valid,
    output logic [CFG_ADDR_W-1:0] o_cfg_rd_addr,
    input logic i_cfg_rd_valid,
    input logic [CFG_DATA_W-1:0] i_cfg_rd_data,

    // Controller state
    output ctrl_t o_ctrl,
    output logic  o_ams_wrr,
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
    output logic  o_mbox_pop,
    output logic  o_acpl_valid,
    input  logic  i_acpl_ready,
    output acpl_t o_acpl
);

  logic            cc_en;
  logic            en_changed;
  logic            shn_req;
  logic    [ 11:0] asqs;
  logic    [ 11:0] acqs;
  logic    [63:12] asq;
  logic    [63:12] acq;
  logic            rdy;
  logic    [  1:0] shst;
  logic            stopping;
  logic            shutting_down;
  logic            set_rdy;
  logic            clr_rdy;
  logic            fsm_cfg_wr_valid;
  cfg_wr_t         fsm_cfg_wr;
  logic            fw_cfg_wr_req;
  cfg_wr_t         fw_cfg_wr;
  logic            fw_cfg_wr_grant;
  logic            cfg_wr_valid_r;
  cfg_wr_t         cfg_wr_r;

  // Decode BAR0
  bnv_regs_bar0 #(
      .WRR_EN(WRR_EN)
  ) u_bar0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_bar_awvalid(i_bar_awvalid),
      .o_bar_awready(o_bar_awready),
      .i_bar_awid   (i_bar_awid),
      .i_bar_awaddr (i_bar_awaddr),
      .i_bar_awlen  (i_bar_awlen),
      .i_bar_awsize (i_bar_awsize),
      .i_bar_awburst(i_bar_awburst),
      .i_bar_wvalid (i_bar_wvalid),
      .o_bar_wready (o_bar_wready),
      .i_bar_wdata  (i_bar_wdata),
      .i_bar_wstrb  (i_bar_wstrb),
      .i_bar_wlast  (i_bar_wlast),
      .o_bar_bvalid (o_bar_bvalid),
      .i_bar_bready (i_bar_bready),
      .o_bar_bid    (o_bar_bid),
      .o_bar_bresp  (o_bar_bresp),
      .i_bar_arvalid(i_bar_arvalid),
      .o_bar_arready(o_bar_arready),
      .i_bar_arid   (i_bar_arid),
      .i_bar_araddr (i_bar_araddr),
      .i_bar_arlen  (i_bar_arlen),
      .i_bar_arsize (i_bar_arsize),
      .i_bar_arburst(i_bar_arburst),
      .o_bar_rvalid (o_bar_rvalid),
      .i_bar_rready (i_bar_rready),
      .o_bar_rid    (o_bar_rid),
      .o_bar_rdata  (o_bar_rdata),
      .o_bar_rresp  (o_bar_rresp),
      .o_bar_rlast  (o_bar_rlast),
      .o_sqdb_valid (o_sqdb_valid),
      .i_sqdb_ready (i_sqdb_ready),
      .o_sqdb       (o_sqdb),
      .o_cqdb_valid (o_cqdb_valid),
      .i_cqdb_ready (i_cqdb_ready),
      .o_cqdb       (o_cqdb),
      .o_msix_valid (o_msix_valid),
      .i_msix_ready (i_msix_ready),
      .o_msix       (o_msix),
      .i_msix_rvalid(i_msix_rvalid),
      .i_msix_rdata (i_msix_rdata),
      .o_cc_en      (cc_en),
      .o_ams_wrr    (o_ams_wrr),
      .o_en_changed (en_changed),
      .o_shn_req    (shn_req),
      .o_asqs       (asqs),
      .o_acqs       (acqs),
      .o_asq        (asq),
      .o_acq        (acq),
      .i_rdy        (rdy),
      .i_stop       (o_ctrl.stop),
      .i_clear      (o_ctrl.clear),
      .i_shst       (shst),
      .i_cfs        (i_cfs)
  );

  // Sequence the controller state
  bnv_ctrl_fsm u_ctrl_fsm (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_cc_en        (cc_en),
      .i_shn_req      (shn_req),
      .i_asqs         (asqs),
      .i_acqs         (acqs),
      .i_asq          (asq),
      .i_acq          (acq),
      .i_set_rdy      (set_rdy),
      .i_clr_rdy      (clr_rdy),
      .i_idle         (i_idle),
      .i_flush_done   (i_flush_done),
      .o_cfg_wr_valid (fsm_cfg_wr_valid),
      .o_cfg_wr       (fsm_cfg_wr),
      .o_ctrl         (o_ctrl),
      .o_rdy          (rdy),
      .o_shst         (shst),
      .o_stopping     (stopping),
      .o_shutting_down(shutting_down)
  );

  // Serve firmware and the mailbox
  bnv_regs_fw u_fw (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_fw_awvalid    (i_fw_awvalid),
      .o_fw_awready    (o_fw_awready),
      .i_fw_awaddr     (i_fw_awaddr),
      .i_fw_wvalid     (i_fw_wvalid),
      .o_fw_wready     (o_fw_wready),
      .i_fw_wdata      (i_fw_wdata),
      .i_fw_wstrb      (i_fw_wstrb),
      .o_fw_bvalid     (o_fw_bvalid),
      .i_fw_bready     (i_fw_bready),
      .o_fw_bresp      (o_fw_bresp),
      .i_fw_arvalid    (i_fw_arvalid),
      .o_fw_arready    (o_fw_arready),
      .i_fw_araddr     (i_fw_araddr),
      .o_fw_rvalid     (o_fw_rvalid),
      .i_fw_rready     (i_fw_rready),
      .o_fw_rdata      (o_fw_rdata),
      .o_fw_rresp      (o_fw_rresp),
      .o_fw_irq        (o_fw_irq),
      .o_cfg_wr_req    (fw_cfg_wr_req),
      .o_cfg_wr        (fw_cfg_wr),
      .i_cfg_wr_grant  (fw_cfg_wr_grant),
      .i_cfg_wr_refused(i_cfg_wr_refused),
      .o_cfg_rd_valid  (o_cfg_rd_valid),
      .o_cfg_rd_addr   (o_cfg_rd_addr),
      .i_cfg_rd_valid  (i_cfg_rd_valid),
      .i_cfg_rd_data   (i_cfg_rd_data),
      .i_clear         (o_ctrl.clear),
      .i_cc_en         (cc_en),
      .i_en_changed    (en_changed),
      .i_shn_req       (shn_req),
      .i_rdy           (rdy),
      .i_stopping      (stopping),
      .i_shutting_down (shutting_down),
      .i_shst          (shst),
      .i_cfs           (i_cfs),
      .i_exc_irq       (i_exc_irq),
      .o_set_rdy       (set_rdy),
      .o_clr_rdy       (clr_rdy),
      .i_asqe_valid    (i_asqe_valid),
      .o_asqe_ready    (o_asqe_ready),
      .i_asqe          (i_asqe),
      .o_mbox_pop      (o_mbox_pop),
      .o_acpl_valid    (o_acpl_valid),
      .i_acpl_ready    (i_acpl_ready),
      .o_acpl          (o_acpl)
  );

  // Merge bus writes, admin queue forwarding first
  assign fw_cfg_wr_grant = fw_cfg_wr_req && !fsm_cfg_wr_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_wr_valid_r <= 1'b0;
      cfg_wr_r       <= '0;
    end else begin
      cfg_wr_valid_r <= fsm_cfg_wr_valid || fw_cfg_wr_req;
      cfg_wr_r       <= fsm_cfg_wr_valid ? fsm_cfg_wr : fw_cfg_wr;
    end
  end

  assign o_cfg_wr_valid = cfg_wr_valid_r && rst_n;
  assign o_cfg_wr = cfg_wr_r;

  // PI and SGL options change no register of this unit
  /* verilator lint_off UNUSEDPARAM */
  localparam bit UNUSED_OPTIONS = PI_EN ^ SGL_EN;
  /* verilator lint_on UNUSEDPARAM */

`ifndef SYNTHESIS
  a_cfg_wr_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) fw_cfg_wr_grant |-> !fsm_cfg_wr_valid);
`endif

endmodule
