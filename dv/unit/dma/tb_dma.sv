// Host DMA and data buffer testbench top

module tb_dma
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_stop,
    input logic i_clear,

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

    // Fetch and list clients
    input logic i_fetch_rd_valid,
    output logic o_fetch_rd_ready,
    input logic [HOST_ADDR_W-1:0] i_fetch_rd_addr,
    input logic [RD_LEN_W-1:0] i_fetch_rd_len,
    output logic o_fetch_beat_valid,
    input logic i_fetch_beat_ready,
    output logic [DATA_W-1:0] o_fetch_beat_data,
    output logic o_fetch_beat_last,
    output logic o_fetch_beat_err,
    input logic i_list_rd_valid,
    output logic o_list_rd_ready,
    input logic [HOST_ADDR_W-1:0] i_list_rd_addr,
    input logic [RD_LEN_W-1:0] i_list_rd_len,
    output logic o_list_beat_valid,
    input logic i_list_beat_ready,
    output logic [DATA_W-1:0] o_list_beat_data,
    output logic o_list_beat_last,
    output logic o_list_beat_err,

    // Segments
    input logic i_seg_valid,
    output logic o_seg_ready,
    input logic i_seg_c2h,
    input logic i_seg_bucket,
    input logic [HOST_ADDR_W-1:0] i_seg_addr,
    input logic [SEG_LEN_W-1:0] i_seg_len,
    input logic [SLOT_W-1:0] i_seg_slot,
    input logic [SLOT_BYTE_W-1:0] i_seg_slot_off,
    input logic [TAG_W-1:0] i_seg_tag,
    input logic i_seg_last,

    // Unit events
    output logic o_placed_valid,
    input logic i_placed_ready,
    output logic [SLOT_W-1:0] o_placed_slot,
    output logic [TAG_W-1:0] o_placed_tag,
    output logic o_placed_err,
    output logic o_sent_valid,
    input logic i_sent_ready,
    output logic [SLOT_W-1:0] o_sent_slot,
    output logic [TAG_W-1:0] o_sent_tag,
    input logic i_avail_valid,
    input logic [SLOT_W-1:0] i_avail_slot,
    input logic i_cancel_valid,
    input logic [SLOT_W-1:0] i_cancel_slot,

    // Posted writes
    input logic i_cplwr_valid,
    output logic o_cplwr_ready,
    input logic [HOST_ADDR_W-1:0] i_cplwr_addr,
    input logic [127:0] i_cplwr_data,
    input logic i_cplwr_msix,
    input logic [QID_W-1:0] i_cplwr_index,

    // Buffer ports on the back-end side
    output logic o_alloc_valid,
    input logic i_alloc_ready,
    output logic [SLOT_W-1:0] o_alloc_slot,
    output logic [GEN_W-1:0] o_alloc_gen,
    input logic i_free_valid,
    input logic [SLOT_W-1:0] i_free_slot,
    input logic i_bwr_valid,
    output logic o_bwr_ready,
    input logic [SLOT_W-1:0] i_bwr_slot,
    input logic [WORD_W-1:0] i_bwr_word,
    input logic [DATA_W-1:0] i_bwr_data,
    input logic i_bwr_last,
    input logic i_brd_valid,
    output logic o_brd_ready,
    input logic [SLOT_W-1:0] i_brd_slot,
    input logic [WORD_W-1:0] i_brd_word,
    output logic o_brd_rvalid,
    output logic [DATA_W-1:0] o_brd_rdata,
    input logic i_crd_valid,
    output logic o_crd_ready,
    input logic [SLOT_W-1:0] i_crd_slot,
    input logic [WORD_W-1:0] i_crd_word,
    output logic o_crd_rvalid,
    output logic [DATA_W-1:0] o_crd_rdata,

    // Status
    output logic o_evt_stale_host_rsp,
    output logic o_evt_host_wr_err,
    output logic [1:0] o_wr_err_kind,
    output logic [HWR_INFO_W-1:0] o_wr_err_info,
    output logic o_dma_idle,
    output logic o_buf_idle
);

  ctrl_t ctrl;
  logic started;
  logic dut_rst_n;
  host_rd_req_t fetch_rd;
  host_rd_beat_t fetch_beat;
  host_rd_req_t list_rd;
  host_rd_beat_t list_beat;
  seg_t seg;
  xfer_evt_t placed;
  xfer_evt_t sent;
  cpl_wr_t cplwr;
  slot_t alloc;
  logic hwr_valid;
  logic hwr_ready;
  buf_wr_t hwr;
  logic hrd_valid;
  logic hrd_ready;
  buf_rd_t hrd;
  logic hrd_rvalid;
  logic [DATA_W-1:0] hrd_rdata;
  buf_wr_t bwr;
  buf_rd_t brd;
  buf_rd_t crd;
  exc_evt_t evt;
  hwr_id_t wr_err_id;
  logic drd_ready;
  logic drd_rvalid;
  logic [DATA_W-1:0] drd_rdata;

  // Hold the units in reset until the first clock edge has passed, because
  // the simulation starts from random flop and port values and may see an
  // edge at time zero.
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assign dut_rst_n = rst_n && started;

  always_comb begin
    ctrl = '0;
    ctrl.enable = !i_stop;
    ctrl.stop = i_stop;
    ctrl.clear = i_clear;
    fetch_rd.addr = i_fetch_rd_addr;
    fetch_rd.len = i_fetch_rd_len;
    list_rd.addr = i_list_rd_addr;
    list_rd.len = i_list_rd_len;
    seg.c2h = i_seg_c2h;
    seg.bucket = i_seg_bucket;
    seg.addr = i_seg_addr;
    seg.len = i_seg_len;
    seg.slot = i_seg_slot;
    seg.slot_off = i_seg_slot_off;
    seg.tag = i_seg_tag;
    seg.last = i_seg_last;
    cplwr.addr = i_cplwr_addr;
    cplwr.data = i_cplwr_data;
    cplwr.msix = i_cplwr_msix;
    cplwr.index = i_cplwr_index;
    bwr.slot = i_bwr_slot;
    bwr.word = i_bwr_word;
    bwr.data = i_bwr_data;
    bwr.last = i_bwr_last;
    brd.slot = i_brd_slot;
    brd.word = i_brd_word;
    crd.slot = i_crd_slot;
    crd.word = i_crd_word;
  end

  // Drive the fetch entries as one queue would: in turn, each held until the one before it
  // has left, and at most FETCH_ENTRIES outstanding
  logic [FETCH_ENTRY_W-1:0] fetch_issue_entry_r;
  logic [FETCH_ENTRY_W-1:0] fetch_oldest_r;
  logic [FETCH_ENTRY_W:0] fetch_outstanding_r;
  logic [FETCH_ENTRY_W-1:0] fetch_beat_entry;
  logic [FETCH_ENTRIES-1:0] fetch_hold;
  logic fetch_room;
  logic fetch_rd_ready;
  logic fetch_issue;
  logic fetch_leave;

  assign fetch_room = (fetch_outstanding_r != (FETCH_ENTRY_W + 1)'(FETCH_ENTRIES));
  assign o_fetch_rd_ready = fetch_rd_ready && fetch_room;
  assign fetch_issue = i_fetch_rd_valid && o_fetch_rd_ready;
  assign fetch_leave = o_fetch_beat_valid && i_fetch_beat_ready && fetch_beat.last;

  always_ff @(posedge clk) begin
    if (!dut_rst_n) begin
      fetch_issue_entry_r <= '0;
      fetch_oldest_r      <= '0;
      fetch_outstanding_r <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_issue_entry_r <= fetch_issue_entry_r + 1'b1;
      end
      if (fetch_leave) begin
        fetch_oldest_r <= fetch_oldest_r + 1'b1;
      end
      fetch_outstanding_r <= fetch_outstanding_r + (FETCH_ENTRY_W + 1)'(fetch_issue) -
                             (FETCH_ENTRY_W + 1)'(fetch_leave);
    end
  end

  always_comb begin
    for (int e = 0; e < FETCH_ENTRIES; e++) begin
      fetch_hold[e] = (FETCH_ENTRY_W'(e) != fetch_oldest_r);
    end
  end

  assign o_fetch_beat_data = fetch_beat.data;
  assign o_fetch_beat_last = fetch_beat.last;
  assign o_fetch_beat_err = fetch_beat.err;
  assign o_list_beat_data = list_beat.data;
  assign o_list_beat_last = list_beat.last;
  assign o_list_beat_err = list_beat.err;
  assign o_placed_slot = placed.slot;
  assign o_placed_tag = placed.tag;
  assign o_placed_err = placed.err;
  assign o_sent_slot = sent.slot;
  assign o_sent_tag = sent.tag;
  assign o_alloc_slot = alloc.slot;
  assign o_alloc_gen = alloc.gen;
  assign o_evt_stale_host_rsp = evt.stale_host_rsp;
  assign o_evt_host_wr_err = evt.host_wr_err;
  assign o_wr_err_kind = wr_err_id.kind;
  assign o_wr_err_info = wr_err_id.info;

  bnv_host_dma u_dma (
      .clk               (clk),
      .rst_n             (dut_rst_n),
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
      .i_fetch_rd_valid  (i_fetch_rd_valid && fetch_room),
      .o_fetch_rd_ready  (fetch_rd_ready),
      .i_fetch_rd        (fetch_rd),
      .i_fetch_rd_entry  (fetch_issue_entry_r),
      .i_fetch_hold      (fetch_hold),
      .o_fetch_beat_valid(o_fetch_beat_valid),
      .i_fetch_beat_ready(i_fetch_beat_ready),
      .o_fetch_beat      (fetch_beat),
      .o_fetch_beat_entry(fetch_beat_entry),
      .i_list_rd_valid   (i_list_rd_valid),
      .o_list_rd_ready   (o_list_rd_ready),
      .i_list_rd         (list_rd),
      .o_list_beat_valid (o_list_beat_valid),
      .i_list_beat_ready (i_list_beat_ready),
      .o_list_beat       (list_beat),
      .i_seg_valid       (i_seg_valid),
      .o_seg_ready       (o_seg_ready),
      .i_seg             (seg),
      .o_placed_valid    (o_placed_valid),
      .i_placed_ready    (i_placed_ready),
      .o_placed          (placed),
      .o_sent_valid      (o_sent_valid),
      .i_sent_ready      (i_sent_ready),
      .o_sent            (sent),
      .i_avail_valid     (i_avail_valid),
      .i_avail_slot      (i_avail_slot),
      .i_cancel_valid    (i_cancel_valid),
      .i_cancel_slot     (i_cancel_slot),
      .i_free_valid      (i_free_valid),
      .i_free_slot       (i_free_slot),
      .i_cplwr_valid     (i_cplwr_valid),
      .o_cplwr_ready     (o_cplwr_ready),
      .i_cplwr           (cplwr),
      .o_bwr_valid       (hwr_valid),
      .i_bwr_ready       (hwr_ready),
      .o_bwr             (hwr),
      .o_brd_valid       (hrd_valid),
      .i_brd_ready       (hrd_ready),
      .o_brd             (hrd),
      .i_brd_rvalid      (hrd_rvalid),
      .i_brd_rdata       (hrd_rdata),
      .o_evt             (evt),
      .o_wr_err_id       (wr_err_id),
      .o_idle            (o_dma_idle)
  );

  bnv_data_buf u_buf (
      .clk          (clk),
      .rst_n        (dut_rst_n),
      .i_ctrl       (ctrl),
      .o_alloc_valid(o_alloc_valid),
      .i_alloc_ready(i_alloc_ready),
      .o_alloc      (alloc),
      .i_free_valid (i_free_valid),
      .i_free_slot  (i_free_slot),
      .i_hwr_valid  (hwr_valid),
      .o_hwr_ready  (hwr_ready),
      .i_hwr        (hwr),
      .i_bwr_valid  (i_bwr_valid),
      .o_bwr_ready  (o_bwr_ready),
      .i_bwr        (bwr),
      .i_hrd_valid  (hrd_valid),
      .o_hrd_ready  (hrd_ready),
      .i_hrd        (hrd),
      .o_hrd_rvalid (hrd_rvalid),
      .o_hrd_rdata  (hrd_rdata),
      .i_brd_valid  (i_brd_valid),
      .o_brd_ready  (o_brd_ready),
      .i_brd        (brd),
      .o_brd_rvalid (o_brd_rvalid),
      .o_brd_rdata  (o_brd_rdata),
      .i_crd_valid  (i_crd_valid),
      .o_crd_ready  (o_crd_ready),
      .i_crd        (crd),
      .o_crd_rvalid (o_crd_rvalid),
      .o_crd_rdata  (o_crd_rdata),
      .i_drd_valid  (1'b0),
      .o_drd_ready  (drd_ready),
      .i_drd        ('0),
      .o_drd_rvalid (drd_rvalid),
      .o_drd_rdata  (drd_rdata),
      .i_kept       ('0),
      .o_idle       (o_buf_idle)
  );

  logic unused_tb;
  assign unused_tb = ^{evt, drd_ready, drd_rvalid, drd_rdata, sent.err};

`ifndef SYNTHESIS
  a_fetch_oldest :
  assert property (@(posedge clk) disable iff (!dut_rst_n)
                   o_fetch_beat_valid |-> fetch_beat_entry == fetch_oldest_r);
`endif

endmodule
