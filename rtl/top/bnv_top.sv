// Babaco-NVMe command and data path

module bnv_top
  import bnv_pkg::*;
#(
    parameter bit PI_EN  = 1'b1,
    parameter bit SGL_EN = 1'b1,
    parameter bit WRR_EN = 1'b1,

    // Sizes, reduced only for a unit-by-unit layout
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned NAMESPACES = NUM_NS,
    parameter int unsigned VECTORS = MSIX_VECTORS,
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned RD_TAGS = HOST_RD_TAGS,
    parameter int unsigned WALK_LANES = 8,
    parameter int unsigned SCHED_CONTEXTS = bnv_sched_pkg::CTX_NUM,
    parameter int unsigned TRK_ENTRIES = PT_ENTRIES,
    parameter int unsigned TRK_SETS = bnv_trk_pkg::CACHE_SETS,

    // Depths, reduced only for a unit-by-unit layout
    parameter int unsigned ARB_ENTRIES = FETCH_ENTRIES,
    parameter int unsigned BUF_BANKS = 64,
    parameter int unsigned WALK_EXT_DEPTH = bnv_walk_pkg::EXT_FIFO_DEPTH,
    parameter int unsigned WALK_UNIT_DEPTH = bnv_walk_pkg::UNIT_FIFO_DEPTH,
    parameter int unsigned DMA_PARK_ENTRIES = 256,
    parameter int unsigned TRK_PARK_DEPTH = bnv_trk_pkg::CACHE_PARK_DEPTH,
    parameter int unsigned TRK_MISS_IDS = bnv_trk_pkg::CACHE_MISS_IDS,
    parameter int unsigned TRK_WAIT_DEPTH = bnv_trk_pkg::CACHE_WAIT_DEPTH
) (
    input logic clk,
    input logic rst_n,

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

    // Back-end requests
    output logic o_be_req_valid,
    input logic i_be_req_ready,
    output logic [1:0] o_be_req_op,
    output logic [SLOT_W-1:0] o_be_req_slot,
    output logic [GEN_W-1:0] o_be_req_gen,
    output logic [NS_W-1:0] o_be_req_ns,
    output logic [GLBA_W-1:0] o_be_req_glba,
    output logic [31:0] o_be_req_nblocks,
    output logic o_be_req_lbads4k,
    output logic o_be_req_meta8,
    output logic o_be_req_fua,
    output logic o_be_req_deac,

    // Back-end write data
    output logic o_be_wdata_valid,
    input logic i_be_wdata_ready,
    output logic [DATA_W-1:0] o_be_wdata_data,
    output logic [SLOT_W-1:0] o_be_wdata_slot,
    output logic [GEN_W-1:0] o_be_wdata_gen,
    output logic o_be_wdata_last,
    output logic o_be_wdata_poison,

    // Back-end read data
    input logic i_be_rdata_valid,
    output logic o_be_rdata_ready,
    input logic [DATA_W-1:0] i_be_rdata_data,
    input logic [SLOT_W-1:0] i_be_rdata_slot,
    input logic [GEN_W-1:0] i_be_rdata_gen,
    input logic i_be_rdata_last,
    input logic [UNIT_MASK_W-1:0] i_be_rdata_nodata,

    // Back-end responses
    input logic i_be_rsp_valid,
    output logic o_be_rsp_ready,
    input logic [SLOT_W-1:0] i_be_rsp_slot,
    input logic [GEN_W-1:0] i_be_rsp_gen,
    input logic [1:0] i_be_rsp_status,

    // Hint queue
    output logic o_hint_valid,
    input logic i_hint_ready,
    output logic [NS_W-1:0] o_hint_ns,
    output logic [LBA_W-1:0] o_hint_slba,
    output logic [31:0] o_hint_nlb,
    output logic [31:0] o_hint_cattr,
    output logic o_hint_ad,
    output logic o_hint_idr,
    output logic o_hint_idw,

    // Trace
    output logic o_trace_valid,
    output logic o_trace_release,
    output logic [TAG_W-1:0] o_trace_tag,
    output logic [SLOT_W-1:0] o_trace_slot,

    // PCIe configuration inputs
    input logic i_msix_enable,
    input logic i_func_mask
);

  // Keep host read tags for list and data reads
  // A fetch holds its read tag until the arbiter has taken its last SQE, and
  // the arbiter stops taking SQEs while the command table's key stage waits
  // on a full set. If the fetches could hold every tag, the commands in that
  // set could never read their data, so at most half the tags go to fetches.
  if (2 * ARB_ENTRIES > RD_TAGS) begin : g_fetch_tag_check
    $error("bnv_top: ARB_ENTRIES must not exceed half of RD_TAGS");
  end

  // Controller state and configuration bus
  ctrl_t ctrl;
  logic ams_wrr;
  logic cfg_wr_valid;
  cfg_wr_t cfg_wr;
  logic cfg_rd_valid;
  logic [CFG_ADDR_W-1:0] cfg_rd_addr;
  logic arb_cfg_rd_valid;
  logic [CFG_DATA_W-1:0] arb_cfg_rd_data;
  logic cmd_cfg_rd_valid;
  logic [CFG_DATA_W-1:0] cmd_cfg_rd_data;
  logic sched_cfg_rd_valid;
  logic [CFG_DATA_W-1:0] sched_cfg_rd_data;
  logic trk_cfg_rd_valid;
  logic [CFG_DATA_W-1:0] trk_cfg_rd_data;
  logic cpl_cfg_rd_valid;
  logic [CFG_DATA_W-1:0] cpl_cfg_rd_data;
  logic exc_cfg_rd_valid;
  logic [CFG_DATA_W-1:0] exc_cfg_rd_data;
  logic cfg_rsp_valid;
  logic [CFG_DATA_W-1:0] cfg_rsp_data;

  // Namespace table shared with the format engine
  ns_info_t ns_info[NUM_NS];
  logic [NUM_NS-1:0] ns_active;
  logic ns_lock_valid;
  logic [NS_W-1:0] ns_lock_ns;
  logic ns_wr_refused;

  // Doorbells, MSI-X access and mailbox
  logic sqdb_valid;
  logic sqdb_ready;
  db_t sqdb;
  logic cqdb_valid;
  logic cqdb_ready;
  db_t cqdb;
  logic msix_valid;
  logic msix_ready;
  msix_acc_t msix;
  logic msix_rvalid;
  logic [BAR_DATA_W-1:0] msix_rdata;
  logic asqe_valid;
  logic asqe_ready;
  sqe_t asqe;
  logic mbox_pop;
  logic acpl_valid;
  logic acpl_ready;
  acpl_t acpl;

  // Fetch path
  logic cqres_valid;
  logic cqres_ready;
  cq_res_t cqres;
  logic cqres_rsp_valid;
  logic [FETCH_CNT_W-1:0] cqres_rsp_grant;
  logic tag_free_valid;
  logic [QID_W-1:0] tag_free_sqid;
  logic fetch_rd_valid;
  logic fetch_rd_ready;
  host_rd_req_t fetch_rd;
  logic [FETCH_ENTRY_W-1:0] fetch_rd_entry;
  logic [FETCH_ENTRIES-1:0] fetch_hold;
  logic fetch_beat_valid;
  logic fetch_beat_ready;
  host_rd_beat_t fetch_beat;
  logic [FETCH_ENTRY_W-1:0] fetch_beat_entry;
  logic sqe_valid;
  logic sqe_ready;
  sqe_t sqe;
  logic sqhead_valid;
  logic sqhead_ready;
  sq_head_t sqhead;

  // Command table
  logic disp_valid;
  logic disp_ready;
  disp_t disp;
  logic done_valid;
  logic done_ready;
  done_t done;
  logic cpl_valid;
  logic cpl_ready;
  cpl_t cpl;
  logic err_valid;
  logic err_ready;
  err_rec_t err;
  logic trk_err_valid;
  logic trk_err_ready;
  err_rec_t trk_err;
  logic exc_err_valid;
  err_rec_t exc_err;

  // Walker and DMA
  logic ctx_valid;
  logic ctx_ready;
  walk_ctx_t ctx;
  logic xfer_valid;
  logic xfer_ready;
  xfer_req_t xfer;
  logic xerr_valid;
  logic xerr_ready;
  xfer_err_t xerr;
  logic seg_valid;
  logic seg_ready;
  seg_t seg;
  logic list_rd_valid;
  logic list_rd_ready;
  host_rd_req_t list_rd;
  logic list_beat_valid;
  logic list_beat_ready;
  host_rd_beat_t list_beat;
  logic placed_valid;
  logic placed_ready;
  xfer_evt_t placed;
  logic sent_valid;
  logic sent_ready;
  xfer_evt_t sent;
  logic cplwr_valid;
  logic cplwr_ready;
  cpl_wr_t cplwr;

  // Data buffer
  logic alloc_valid;
  logic alloc_ready;
  slot_t alloc;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot;
  logic avail_valid;
  logic [SLOT_W-1:0] avail_slot;
  logic dma_cancel_valid;
  logic [SLOT_W-1:0] dma_cancel_slot;
  logic hwr_valid;
  logic hwr_ready;
  buf_wr_t hwr;
  logic hrd_valid;
  logic hrd_ready;
  buf_rd_t hrd;
  logic hrd_rvalid;
  logic [DATA_W-1:0] hrd_rdata;
  logic bwr_valid;
  logic bwr_ready;
  buf_wr_t bwr;
  logic brd_valid;
  logic brd_ready;
  buf_rd_t brd;
  logic brd_rvalid;
  logic [DATA_W-1:0] brd_rdata;
  logic crd_valid;
  logic crd_ready;
  buf_rd_t crd;
  logic crd_rvalid;
  logic [DATA_W-1:0] crd_rdata;
  logic drd_valid;
  logic drd_ready;
  buf_rd_t drd;
  logic drd_rvalid;
  logic [DATA_W-1:0] drd_rdata;

  // Allocation tracker
  logic trk_valid;
  logic trk_ready;
  trk_op_t trk;
  logic trk_rsp_valid;
  logic trk_rsp_ready;
  trk_rsp_t trk_rsp;
  logic dsm_valid;
  logic dsm_ready;
  dsm_job_t dsm;
  logic dsm_done_valid;
  logic dsm_done_ready;
  dsm_done_t dsm_done;
  be_req_t be_req;
  hint_t hint;

  // Back-end data
  be_wbeat_t be_wbeat;
  be_rbeat_t be_rbeat;
  be_rsp_t be_rsp;

  // Watchdog, trace and status
  logic wd_arm_valid;
  logic [SLOT_W-1:0] wd_arm_slot;
  logic wd_disarm_valid;
  logic [SLOT_W-1:0] wd_disarm_slot;
  logic wd_timeout_valid;
  logic wd_timeout_ready;
  logic [SLOT_W-1:0] wd_timeout_slot;
  trace_t trace;
  logic flush_done;
  logic cfs;
  logic trk_fatal;
  logic csts_cfs;
  logic exc_irq;
  exc_evt_t arb_evt;
  exc_evt_t dma_evt;
  hwr_id_t wr_err_id;
  exc_evt_t sched_evt;
  exc_evt_t trk_evt;
  exc_evt_t cpl_evt;
  exc_evt_t evt;
  logic arb_idle;
  logic cmd_idle;

  // Abort and SQ deletion
  logic [NUM_QUEUES-1:0] sq_enabled;
  logic sq_delete_valid;
  logic [QID_W-1:0] sq_delete_qid;
  logic cancel_valid;
  cancel_req_t cancel;
  logic cancel_rsp_valid;
  cancel_rsp_e cancel_rsp;
  logic walk_idle;
  logic dma_idle;
  logic buf_idle;
  logic sched_idle;
  logic [NUM_SLOTS-1:0] kept_slots;
  logic trk_idle;
  logic cpl_idle;
  logic idle;

  // Merge configuration read answers
  assign cfg_rsp_valid = arb_cfg_rd_valid | cmd_cfg_rd_valid | sched_cfg_rd_valid |
                         trk_cfg_rd_valid | cpl_cfg_rd_valid | exc_cfg_rd_valid;
  assign cfg_rsp_data = arb_cfg_rd_data | cmd_cfg_rd_data | sched_cfg_rd_data |
                        trk_cfg_rd_data | cpl_cfg_rd_data | exc_cfg_rd_data;

  // Merge events and idle
  assign evt = arb_evt | dma_evt | sched_evt | trk_evt | cpl_evt;
  assign idle = arb_idle & cmd_idle & walk_idle & dma_idle & buf_idle & sched_idle &
                trk_idle & cpl_idle;

  // Add the tracker's fatal state to CSTS.CFS
  // It is held until a hard reset, because the DRAM copy of a line given up stays stale across a
  // controller reset.
  assign csts_cfs = cfs || trk_fatal;

  // Flatten back-end streams
  assign o_be_req_op = be_req.op;
  assign o_be_req_slot = be_req.slot;
  assign o_be_req_gen = be_req.gen;
  assign o_be_req_ns = be_req.ns;
  assign o_be_req_glba = be_req.glba;
  assign o_be_req_nblocks = be_req.nblocks;
  assign o_be_req_lbads4k = be_req.lbads4k;
  assign o_be_req_meta8 = be_req.meta8;
  assign o_be_req_fua = be_req.fua;
  assign o_be_req_deac = be_req.deac;
  assign o_be_wdata_data = be_wbeat.data;
  assign o_be_wdata_slot = be_wbeat.slot;
  assign o_be_wdata_gen = be_wbeat.gen;
  assign o_be_wdata_last = be_wbeat.last;
  assign o_be_wdata_poison = be_wbeat.poison;
  assign be_rbeat.data = i_be_rdata_data;
  assign be_rbeat.slot = i_be_rdata_slot;
  assign be_rbeat.gen = i_be_rdata_gen;
  assign be_rbeat.last = i_be_rdata_last;
  assign be_rbeat.nodata = i_be_rdata_nodata;
  assign be_rsp.slot = i_be_rsp_slot;
  assign be_rsp.gen = i_be_rsp_gen;
  assign be_rsp.status = i_be_rsp_status;
  assign o_hint_ns = hint.ns;
  assign o_hint_slba = hint.slba;
  assign o_hint_nlb = hint.nlb;
  assign o_hint_cattr = hint.cattr;
  assign o_hint_ad = hint.ad;
  assign o_hint_idr = hint.idr;
  assign o_hint_idw = hint.idw;
  assign o_trace_release = trace.release_evt;
  assign o_trace_tag = trace.tag;
  assign o_trace_slot = trace.slot;

  bnv_regs #(
      .PI_EN (PI_EN),
      .SGL_EN(SGL_EN),
      .WRR_EN(WRR_EN)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_bar_awvalid (i_bar_awvalid),
      .o_bar_awready (o_bar_awready),
      .i_bar_awid    (i_bar_awid),
      .i_bar_awaddr  (i_bar_awaddr),
      .i_bar_awlen   (i_bar_awlen),
      .i_bar_awsize  (i_bar_awsize),
      .i_bar_awburst (i_bar_awburst),
      .i_bar_wvalid  (i_bar_wvalid),
      .o_bar_wready  (o_bar_wready),
      .i_bar_wdata   (i_bar_wdata),
      .i_bar_wstrb   (i_bar_wstrb),
      .i_bar_wlast   (i_bar_wlast),
      .o_bar_bvalid  (o_bar_bvalid),
      .i_bar_bready  (i_bar_bready),
      .o_bar_bid     (o_bar_bid),
      .o_bar_bresp   (o_bar_bresp),
      .i_bar_arvalid (i_bar_arvalid),
      .o_bar_arready (o_bar_arready),
      .i_bar_arid    (i_bar_arid),
      .i_bar_araddr  (i_bar_araddr),
      .i_bar_arlen   (i_bar_arlen),
      .i_bar_arsize  (i_bar_arsize),
      .i_bar_arburst (i_bar_arburst),
      .o_bar_rvalid  (o_bar_rvalid),
      .i_bar_rready  (i_bar_rready),
      .o_bar_rid     (o_bar_rid),
      .o_bar_rdata   (o_bar_rdata),
      .o_bar_rresp   (o_bar_rresp),
      .o_bar_rlast   (o_bar_rlast),
      .i_fw_awvalid  (i_fw_awvalid),
      .o_fw_awready  (o_fw_awready),
      .i_fw_awaddr   (i_fw_awaddr),
      .i_fw_wvalid   (i_fw_wvalid),
      .o_fw_wready   (o_fw_wready),
      .i_fw_wdata    (i_fw_wdata),
      .i_fw_wstrb    (i_fw_wstrb),
      .o_fw_bvalid   (o_fw_bvalid),
      .i_fw_bready   (i_fw_bready),
      .o_fw_bresp    (o_fw_bresp),
      .i_fw_arvalid  (i_fw_arvalid),
      .o_fw_arready  (o_fw_arready),
      .i_fw_araddr   (i_fw_araddr),
      .o_fw_rvalid   (o_fw_rvalid),
      .i_fw_rready   (i_fw_rready),
      .o_fw_rdata    (o_fw_rdata),
      .o_fw_rresp    (o_fw_rresp),
      .o_fw_irq      (o_fw_irq),
      .o_cfg_wr_valid(cfg_wr_valid),
      .o_cfg_wr      (cfg_wr),
      .i_cfg_wr_refused(ns_wr_refused),
      .o_cfg_rd_valid(cfg_rd_valid),
      .o_cfg_rd_addr (cfg_rd_addr),
      .i_cfg_rd_valid(cfg_rsp_valid),
      .i_cfg_rd_data (cfg_rsp_data),
      .o_ctrl        (ctrl),
      .o_ams_wrr     (ams_wrr),
      .i_idle        (idle),
      .i_flush_done  (flush_done),
      .i_cfs         (csts_cfs),
      .i_exc_irq     (exc_irq),
      .o_sqdb_valid  (sqdb_valid),
      .i_sqdb_ready  (sqdb_ready),
      .o_sqdb        (sqdb),
      .o_cqdb_valid  (cqdb_valid),
      .i_cqdb_ready  (cqdb_ready),
      .o_cqdb        (cqdb),
      .o_msix_valid  (msix_valid),
      .i_msix_ready  (msix_ready),
      .o_msix        (msix),
      .i_msix_rvalid (msix_rvalid),
      .i_msix_rdata  (msix_rdata),
      .i_asqe_valid  (asqe_valid),
      .o_asqe_ready  (asqe_ready),
      .i_asqe        (asqe),
      .o_mbox_pop    (mbox_pop),
      .o_acpl_valid  (acpl_valid),
      .i_acpl_ready  (acpl_ready),
      .o_acpl        (acpl)
  );

  bnv_sq_arb #(
      .WRR_EN(WRR_EN),
      .QUEUES (QUEUES),
      .TAGS   (TAGS),
      .ENTRIES(ARB_ENTRIES)
  ) u_sq_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (ctrl),
      .i_ams_wrr         (ams_wrr),
      .i_cfg_wr_valid    (cfg_wr_valid),
      .i_cfg_wr          (cfg_wr),
      .i_cfg_rd_valid    (cfg_rd_valid),
      .i_cfg_rd_addr     (cfg_rd_addr),
      .o_cfg_rd_valid    (arb_cfg_rd_valid),
      .o_cfg_rd_data     (arb_cfg_rd_data),
      .i_sqdb_valid      (sqdb_valid),
      .o_sqdb_ready      (sqdb_ready),
      .i_sqdb            (sqdb),
      .o_cqres_valid     (cqres_valid),
      .i_cqres_ready     (cqres_ready),
      .o_cqres           (cqres),
      .i_cqres_rsp_valid (cqres_rsp_valid),
      .i_cqres_rsp_grant (cqres_rsp_grant),
      .i_tag_free_valid  (tag_free_valid),
      .i_tag_free_sqid   (tag_free_sqid),
      .o_fetch_rd_valid  (fetch_rd_valid),
      .i_fetch_rd_ready  (fetch_rd_ready),
      .o_fetch_rd        (fetch_rd),
      .o_fetch_rd_entry  (fetch_rd_entry),
      .o_fetch_hold      (fetch_hold),
      .i_fetch_beat_valid(fetch_beat_valid),
      .o_fetch_beat_ready(fetch_beat_ready),
      .i_fetch_beat      (fetch_beat),
      .i_fetch_beat_entry(fetch_beat_entry),
      .o_sqe_valid       (sqe_valid),
      .i_sqe_ready       (sqe_ready),
      .o_sqe             (sqe),
      .o_asqe_valid      (asqe_valid),
      .i_asqe_ready      (asqe_ready),
      .o_asqe            (asqe),
      .i_mbox_pop        (mbox_pop),
      .o_sqhead_valid    (sqhead_valid),
      .i_sqhead_ready    (sqhead_ready),
      .o_sqhead          (sqhead),
      .o_sq_enabled      (sq_enabled),
      .o_sq_delete_valid (sq_delete_valid),
      .o_sq_delete_qid   (sq_delete_qid),
      .o_evt             (arb_evt),
      .o_idle            (arb_idle)
  );

  bnv_cmd_table #(
      .PI_EN     (PI_EN),
      .SGL_EN    (SGL_EN),
      .QUEUES    (QUEUES),
      .TAGS      (TAGS),
      .NAMESPACES(NAMESPACES)
  ) u_cmd_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_ctrl          (ctrl),
      .i_cfg_wr_valid  (cfg_wr_valid),
      .i_cfg_wr        (cfg_wr),
      .i_cfg_rd_valid  (cfg_rd_valid),
      .i_cfg_rd_addr   (cfg_rd_addr),
      .o_cfg_rd_valid  (cmd_cfg_rd_valid),
      .o_cfg_rd_data   (cmd_cfg_rd_data),
      .o_ns_info       (ns_info),
      .o_ns_active     (ns_active),
      .i_ns_lock_valid (ns_lock_valid),
      .i_ns_lock_ns    (ns_lock_ns),
      .o_ns_wr_refused (ns_wr_refused),
      .i_sqe_valid     (sqe_valid),
      .o_sqe_ready     (sqe_ready),
      .i_sqe           (sqe),
      .o_tag_free_valid(tag_free_valid),
      .o_tag_free_sqid (tag_free_sqid),
      .o_disp_valid    (disp_valid),
      .i_disp_ready    (disp_ready),
      .o_walk_ctx_valid(ctx_valid),
      .i_walk_ctx_ready(ctx_ready),
      .o_walk_ctx      (ctx),
      .o_disp          (disp),
      .i_done_valid    (done_valid),
      .o_done_ready    (done_ready),
      .i_done          (done),
      .i_sq_enabled    (sq_enabled),
      .i_sq_delete_valid(sq_delete_valid),
      .i_sq_delete_qid (sq_delete_qid),
      .o_cancel_valid  (cancel_valid),
      .o_cancel        (cancel),
      .i_cancel_rsp_valid(cancel_rsp_valid),
      .i_cancel_rsp    (cancel_rsp),
      .o_cpl_valid     (cpl_valid),
      .i_cpl_ready     (cpl_ready),
      .o_cpl           (cpl),
      .o_err_valid     (err_valid),
      .i_err_ready     (err_ready),
      .o_err           (err),
      .o_idle          (cmd_idle)
  );

  bnv_walker #(
      .SGL_EN(SGL_EN),
      .LANES     (WALK_LANES),
      .TAGS      (TAGS),
      .EXT_DEPTH (WALK_EXT_DEPTH),
      .UNIT_DEPTH(WALK_UNIT_DEPTH)
  ) u_walker (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_ctrl           (ctrl),
      .i_ctx_valid      (ctx_valid),
      .o_ctx_ready      (ctx_ready),
      .i_ctx            (ctx),
      .i_xfer_valid     (xfer_valid),
      .o_xfer_ready     (xfer_ready),
      .i_xfer           (xfer),
      .o_xerr_valid     (xerr_valid),
      .i_xerr_ready     (xerr_ready),
      .o_xerr           (xerr),
      .o_seg_valid      (seg_valid),
      .i_seg_ready      (seg_ready),
      .o_seg            (seg),
      .o_list_rd_valid  (list_rd_valid),
      .i_list_rd_ready  (list_rd_ready),
      .o_list_rd        (list_rd),
      .i_list_beat_valid(list_beat_valid),
      .o_list_beat_ready(list_beat_ready),
      .i_list_beat      (list_beat),
      .o_idle           (walk_idle)
  );

  bnv_host_dma #(
      .SLOTS       (SLOTS),
      .RD_TAGS     (RD_TAGS),
      .PARK_ENTRIES(DMA_PARK_ENTRIES)
  ) u_host_dma (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (ctrl),
      .o_host_awvalid    (o_host_awvalid),
      .i_host_awready    (i_host_awready),
      .o_host_awid       (o_host_awid),
      .o_host_awaddr     (o_host_awaddr),
      .o_host_awlen      (o_host_awlen),
      .o_host_awsize     (o_host_awsize),
      .o_host_awburst    (o_host_awburst),
      .o_host_wvalid     (o_host_wvalid),
      .i_host_wready     (i_host_wready),
      .o_host_wdata      (o_host_wdata),
      .o_host_wstrb      (o_host_wstrb),
      .o_host_wlast      (o_host_wlast),
      .i_host_bvalid     (i_host_bvalid),
      .o_host_bready     (o_host_bready),
      .i_host_bid        (i_host_bid),
      .i_host_bresp      (i_host_bresp),
      .o_host_arvalid    (o_host_arvalid),
      .i_host_arready    (i_host_arready),
      .o_host_arid       (o_host_arid),
      .o_host_araddr     (o_host_araddr),
      .o_host_arlen      (o_host_arlen),
      .o_host_arsize     (o_host_arsize),
      .o_host_arburst    (o_host_arburst),
      .i_host_rvalid     (i_host_rvalid),
      .o_host_rready     (o_host_rready),
      .i_host_rid        (i_host_rid),
      .i_host_rdata      (i_host_rdata),
      .i_host_rresp      (i_host_rresp),
      .i_host_rlast      (i_host_rlast),
      .i_fetch_rd_valid  (fetch_rd_valid),
      .o_fetch_rd_ready  (fetch_rd_ready),
      .i_fetch_rd        (fetch_rd),
      .i_fetch_rd_entry  (fetch_rd_entry),
      .i_fetch_hold      (fetch_hold),
      .o_fetch_beat_valid(fetch_beat_valid),
      .i_fetch_beat_ready(fetch_beat_ready),
      .o_fetch_beat      (fetch_beat),
      .o_fetch_beat_entry(fetch_beat_entry),
      .i_list_rd_valid   (list_rd_valid),
      .o_list_rd_ready   (list_rd_ready),
      .i_list_rd         (list_rd),
      .o_list_beat_valid (list_beat_valid),
      .i_list_beat_ready (list_beat_ready),
      .o_list_beat       (list_beat),
      .i_seg_valid       (seg_valid),
      .o_seg_ready       (seg_ready),
      .i_seg             (seg),
      .o_placed_valid    (placed_valid),
      .i_placed_ready    (placed_ready),
      .o_placed          (placed),
      .o_sent_valid      (sent_valid),
      .i_sent_ready      (sent_ready),
      .o_sent            (sent),
      .i_avail_valid     (avail_valid),
      .i_avail_slot      (avail_slot),
      .i_cancel_valid    (dma_cancel_valid),
      .i_cancel_slot     (dma_cancel_slot),
      .i_free_valid      (free_valid),
      .i_free_slot       (free_slot),
      .i_cplwr_valid     (cplwr_valid),
      .o_cplwr_ready     (cplwr_ready),
      .i_cplwr           (cplwr),
      .o_bwr_valid       (hwr_valid),
      .i_bwr_ready       (hwr_ready),
      .o_bwr             (hwr),
      .o_brd_valid       (hrd_valid),
      .i_brd_ready       (hrd_ready),
      .o_brd             (hrd),
      .i_brd_rvalid      (hrd_rvalid),
      .i_brd_rdata       (hrd_rdata),
      .o_evt             (dma_evt),
      .o_wr_err_id       (wr_err_id),
      .o_idle            (dma_idle)
  );

  bnv_data_buf #(
      .SLOTS(SLOTS),
      .BANKS(BUF_BANKS)
  ) u_data_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_ctrl       (ctrl),
      .o_alloc_valid(alloc_valid),
      .i_alloc_ready(alloc_ready),
      .o_alloc      (alloc),
      .i_free_valid (free_valid),
      .i_free_slot  (free_slot),
      .i_hwr_valid  (hwr_valid),
      .o_hwr_ready  (hwr_ready),
      .i_hwr        (hwr),
      .i_bwr_valid  (bwr_valid),
      .o_bwr_ready  (bwr_ready),
      .i_bwr        (bwr),
      .i_hrd_valid  (hrd_valid),
      .o_hrd_ready  (hrd_ready),
      .i_hrd        (hrd),
      .o_hrd_rvalid (hrd_rvalid),
      .o_hrd_rdata  (hrd_rdata),
      .i_brd_valid  (brd_valid),
      .o_brd_ready  (brd_ready),
      .i_brd        (brd),
      .o_brd_rvalid (brd_rvalid),
      .o_brd_rdata  (brd_rdata),
      .i_crd_valid  (crd_valid),
      .o_crd_ready  (crd_ready),
      .i_crd        (crd),
      .o_crd_rvalid (crd_rvalid),
      .o_crd_rdata  (crd_rdata),
      .i_drd_valid  (drd_valid),
      .o_drd_ready  (drd_ready),
      .i_drd        (drd),
      .o_drd_rvalid (drd_rvalid),
      .o_drd_rdata  (drd_rdata),
      .i_kept       (kept_slots),
      .o_idle       (buf_idle)
  );

  bnv_be_sched #(
      .PI_EN   (PI_EN),
      .QUEUES  (QUEUES),
      .SLOTS   (SLOTS),
      .CONTEXTS(SCHED_CONTEXTS)
  ) u_be_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (ctrl),
      .i_dma_idle        (dma_idle),
      .i_cfg_wr_valid    (cfg_wr_valid),
      .i_cfg_wr          (cfg_wr),
      .i_cfg_rd_valid    (cfg_rd_valid),
      .i_cfg_rd_addr     (cfg_rd_addr),
      .o_cfg_rd_valid    (sched_cfg_rd_valid),
      .o_cfg_rd_data     (sched_cfg_rd_data),
      .i_disp_valid      (disp_valid),
      .o_disp_ready      (disp_ready),
      .i_disp            (disp),
      .o_done_valid      (done_valid),
      .i_done_ready      (done_ready),
      .o_done            (done),
      .i_cancel_valid    (cancel_valid),
      .i_cancel          (cancel),
      .o_cancel_rsp_valid(cancel_rsp_valid),
      .o_cancel_rsp      (cancel_rsp),
      .i_sq_enabled      (sq_enabled),
      .i_alloc_valid     (alloc_valid),
      .o_alloc_ready     (alloc_ready),
      .i_alloc           (alloc),
      .o_free_valid      (free_valid),
      .o_free_slot       (free_slot),
      .o_avail_valid     (avail_valid),
      .o_avail_slot      (avail_slot),
      .o_cancel_valid    (dma_cancel_valid),
      .o_cancel_slot     (dma_cancel_slot),
      .o_xfer_valid      (xfer_valid),
      .i_xfer_ready      (xfer_ready),
      .o_xfer            (xfer),
      .i_xerr_valid      (xerr_valid),
      .o_xerr_ready      (xerr_ready),
      .i_xerr            (xerr),
      .i_placed_valid    (placed_valid),
      .o_placed_ready    (placed_ready),
      .i_placed          (placed),
      .i_sent_valid      (sent_valid),
      .o_sent_ready      (sent_ready),
      .i_sent            (sent),
      .o_trk_valid       (trk_valid),
      .i_trk_ready       (trk_ready),
      .o_trk             (trk),
      .i_trk_rsp_valid   (trk_rsp_valid),
      .o_trk_rsp_ready   (trk_rsp_ready),
      .i_trk_rsp         (trk_rsp),
      .o_dsm_valid       (dsm_valid),
      .i_dsm_ready       (dsm_ready),
      .o_dsm             (dsm),
      .i_dsm_done_valid  (dsm_done_valid),
      .o_dsm_done_ready  (dsm_done_ready),
      .i_dsm_done        (dsm_done),
      .o_bwr_valid       (bwr_valid),
      .i_bwr_ready       (bwr_ready),
      .o_bwr             (bwr),
      .o_brd_valid       (brd_valid),
      .i_brd_ready       (brd_ready),
      .o_brd             (brd),
      .i_brd_rvalid      (brd_rvalid),
      .i_brd_rdata       (brd_rdata),
      .o_crd_valid       (crd_valid),
      .i_crd_ready       (crd_ready),
      .o_crd             (crd),
      .i_crd_rvalid      (crd_rvalid),
      .i_crd_rdata       (crd_rdata),
      .o_be_wdata_valid  (o_be_wdata_valid),
      .i_be_wdata_ready  (i_be_wdata_ready),
      .o_be_wdata        (be_wbeat),
      .i_be_rdata_valid  (i_be_rdata_valid),
      .o_be_rdata_ready  (o_be_rdata_ready),
      .i_be_rdata        (be_rbeat),
      .i_be_rsp_valid    (i_be_rsp_valid),
      .o_be_rsp_ready    (o_be_rsp_ready),
      .i_be_rsp          (be_rsp),
      .o_wd_arm_valid    (wd_arm_valid),
      .o_wd_arm_slot     (wd_arm_slot),
      .o_wd_disarm_valid (wd_disarm_valid),
      .o_wd_disarm_slot  (wd_disarm_slot),
      .i_wd_timeout_valid(wd_timeout_valid),
      .o_wd_timeout_ready(wd_timeout_ready),
      .i_wd_timeout_slot (wd_timeout_slot),
      .o_trace_valid     (o_trace_valid),
      .o_trace           (trace),
      .o_flush_done      (flush_done),
      .o_evt             (sched_evt),
      .o_kept            (kept_slots),
      .o_idle            (sched_idle)
  );

  bnv_alloc_tracker #(
      .NAMESPACES(NAMESPACES),
      .ENTRIES   (TRK_ENTRIES),
      .SETS      (TRK_SETS),
      .PARK_DEPTH(TRK_PARK_DEPTH),
      .MISS_IDS  (TRK_MISS_IDS),
      .WAIT_DEPTH(TRK_WAIT_DEPTH)
  ) u_alloc_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_ctrl          (ctrl),
      .i_cfg_wr_valid  (cfg_wr_valid),
      .i_cfg_wr        (cfg_wr),
      .i_cfg_rd_valid  (cfg_rd_valid),
      .i_cfg_rd_addr   (cfg_rd_addr),
      .o_cfg_rd_valid  (trk_cfg_rd_valid),
      .o_cfg_rd_data   (trk_cfg_rd_data),
      .i_nsi           (ns_info),
      .i_ns_active     (ns_active),
      .o_ns_lock_valid (ns_lock_valid),
      .o_ns_lock_ns    (ns_lock_ns),
      .i_ns_wr_refused (ns_wr_refused),
      .i_op_valid      (trk_valid),
      .o_op_ready      (trk_ready),
      .i_op            (trk),
      .o_rsp_valid     (trk_rsp_valid),
      .i_rsp_ready     (trk_rsp_ready),
      .o_rsp           (trk_rsp),
      .i_dsm_valid     (dsm_valid),
      .o_dsm_ready     (dsm_ready),
      .i_dsm           (dsm),
      .o_dsm_done_valid(dsm_done_valid),
      .i_dsm_done_ready(dsm_done_ready),
      .o_dsm_done      (dsm_done),
      .o_drd_valid     (drd_valid),
      .i_drd_ready     (drd_ready),
      .o_drd           (drd),
      .i_drd_rvalid    (drd_rvalid),
      .i_drd_rdata     (drd_rdata),
      .o_be_req_valid  (o_be_req_valid),
      .i_be_req_ready  (i_be_req_ready),
      .o_be_req        (be_req),
      .o_hint_valid    (o_hint_valid),
      .i_hint_ready    (i_hint_ready),
      .o_hint          (hint),
      .o_dram_awvalid  (o_dram_awvalid),
      .i_dram_awready  (i_dram_awready),
      .o_dram_awid     (o_dram_awid),
      .o_dram_awaddr   (o_dram_awaddr),
      .o_dram_awlen    (o_dram_awlen),
      .o_dram_awsize   (o_dram_awsize),
      .o_dram_awburst  (o_dram_awburst),
      .o_dram_wvalid   (o_dram_wvalid),
      .i_dram_wready   (i_dram_wready),
      .o_dram_wdata    (o_dram_wdata),
      .o_dram_wstrb    (o_dram_wstrb),
      .o_dram_wlast    (o_dram_wlast),
      .i_dram_bvalid   (i_dram_bvalid),
      .o_dram_bready   (o_dram_bready),
      .i_dram_bid      (i_dram_bid),
      .i_dram_bresp    (i_dram_bresp),
      .o_dram_arvalid  (o_dram_arvalid),
      .i_dram_arready  (i_dram_arready),
      .o_dram_arid     (o_dram_arid),
      .o_dram_araddr   (o_dram_araddr),
      .o_dram_arlen    (o_dram_arlen),
      .o_dram_arsize   (o_dram_arsize),
      .o_dram_arburst  (o_dram_arburst),
      .i_dram_rvalid   (i_dram_rvalid),
      .o_dram_rready   (o_dram_rready),
      .i_dram_rid      (i_dram_rid),
      .i_dram_rdata    (i_dram_rdata),
      .i_dram_rresp    (i_dram_rresp),
      .i_dram_rlast    (i_dram_rlast),
      .o_err_valid     (trk_err_valid),
      .i_err_ready     (trk_err_ready),
      .o_err           (trk_err),
      .o_evt           (trk_evt),
      .o_fatal         (trk_fatal),
      .o_idle          (trk_idle)
  );

  bnv_cpl_engine #(
      .QUEUES (QUEUES),
      .VECTORS(VECTORS)
  ) u_cpl_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_ctrl           (ctrl),
      .i_cfg_wr_valid   (cfg_wr_valid),
      .i_cfg_wr         (cfg_wr),
      .i_cfg_rd_valid   (cfg_rd_valid),
      .i_cfg_rd_addr    (cfg_rd_addr),
      .o_cfg_rd_valid   (cpl_cfg_rd_valid),
      .o_cfg_rd_data    (cpl_cfg_rd_data),
      .i_cpl_valid      (cpl_valid),
      .o_cpl_ready      (cpl_ready),
      .i_cpl            (cpl),
      .i_acpl_valid     (acpl_valid),
      .o_acpl_ready     (acpl_ready),
      .i_acpl           (acpl),
      .i_cqdb_valid     (cqdb_valid),
      .o_cqdb_ready     (cqdb_ready),
      .i_cqdb           (cqdb),
      .i_sqhead_valid   (sqhead_valid),
      .o_sqhead_ready   (sqhead_ready),
      .i_sqhead         (sqhead),
      .i_sq_enabled     (sq_enabled),
      .i_cqres_valid    (cqres_valid),
      .o_cqres_ready    (cqres_ready),
      .i_cqres          (cqres),
      .o_cqres_rsp_valid(cqres_rsp_valid),
      .o_cqres_rsp_grant(cqres_rsp_grant),
      .i_msix_valid     (msix_valid),
      .o_msix_ready     (msix_ready),
      .i_msix           (msix),
      .o_msix_rvalid    (msix_rvalid),
      .o_msix_rdata     (msix_rdata),
      .i_msix_enable    (i_msix_enable),
      .i_func_mask      (i_func_mask),
      .o_cplwr_valid    (cplwr_valid),
      .i_cplwr_ready    (cplwr_ready),
      .o_cplwr          (cplwr),
      .o_evt            (cpl_evt),
      .o_idle           (cpl_idle)
  );

  // Tracker error records take the cycles the command table leaves free
  assign exc_err_valid = err_valid || trk_err_valid;
  assign exc_err = err_valid ? err : trk_err;
  assign trk_err_ready = err_ready && !err_valid;

  bnv_exc u_exc (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (ctrl),
      .i_cfg_wr_valid    (cfg_wr_valid),
      .i_cfg_wr          (cfg_wr),
      .i_cfg_rd_valid    (cfg_rd_valid),
      .i_cfg_rd_addr     (cfg_rd_addr),
      .o_cfg_rd_valid    (exc_cfg_rd_valid),
      .o_cfg_rd_data     (exc_cfg_rd_data),
      .i_err_valid       (exc_err_valid),
      .o_err_ready       (err_ready),
      .i_err             (exc_err),
      .i_evt             (evt),
      .i_wr_err_id       (wr_err_id),
      .i_wd_arm_valid    (wd_arm_valid),
      .i_wd_arm_slot     (wd_arm_slot),
      .i_wd_disarm_valid (wd_disarm_valid),
      .i_wd_disarm_slot  (wd_disarm_slot),
      .o_wd_timeout_valid(wd_timeout_valid),
      .i_wd_timeout_ready(wd_timeout_ready),
      .o_wd_timeout_slot (wd_timeout_slot),
      .o_cfs             (cfs),
      .o_irq             (exc_irq)
  );

`ifndef SYNTHESIS
  a_one_cfg_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        arb_cfg_rd_valid,
        cmd_cfg_rd_valid,
        sched_cfg_rd_valid,
        trk_cfg_rd_valid,
        cpl_cfg_rd_valid,
        exc_cfg_rd_valid
      }
  ));
`endif

endmodule
