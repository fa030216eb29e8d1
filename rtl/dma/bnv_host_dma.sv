// Host DMA engine

module bnv_host_dma
  import bnv_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned RD_TAGS = HOST_RD_TAGS,
    parameter int unsigned PARK_ENTRIES = 256
) (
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
    input logic [FETCH_ENTRY_W-1:0] i_fetch_rd_entry,
    input logic [FETCH_ENTRIES-1:0] i_fetch_hold,
    output logic o_fetch_beat_valid,
    input logic i_fetch_beat_ready,
    output host_rd_beat_t o_fetch_beat,
    output logic [FETCH_ENTRY_W-1:0] o_fetch_beat_entry,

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

    // Slot events for slot-to-host units
    input logic i_avail_valid,
    input logic [SLOT_W-1:0] i_avail_slot,
    input logic i_cancel_valid,
    input logic [SLOT_W-1:0] i_cancel_slot,
    input logic i_free_valid,
    input logic [SLOT_W-1:0] i_free_slot,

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
    output hwr_id_t o_wr_err_id,
    output logic o_idle
);

  localparam int unsigned TAG_ID_W = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1;
  localparam int unsigned LAND_W = TAG_ID_W + 4 + 1 + DATA_W;

  logic h2c_seg_ready;
  logic h2c_seg_ready_raw;
  logic c2h_seg_ready;
  logic chunk_valid;
  logic [HOST_ADDR_W-1:0] chunk_addr;
  logic [4:0] chunk_beats;
  logic chunk_issue;
  logic [TAG_ID_W-1:0] chunk_tag;
  logic land_valid;
  logic land_ready;
  logic [LAND_W-1:0] land;
  logic tag_free;
  logic [TAG_ID_W-1:0] tag_free_id;
  logic rd_stale;
  logic rd_idle;
  logic place_idle;
  logic wr_err;
  logic wr_stale;
  logic wr_idle;
  logic park_ready;
  logic park_valid;
  logic park_take;
  seg_t park_seg;
  logic park_idle;

  // Reject sizes that cannot work
  if (SLOTS < 1 || SLOTS > NUM_SLOTS) begin : g_slots_check
    $error("bnv_host_dma: SLOTS must be from 1 to NUM_SLOTS");
  end
  if (RD_TAGS < 2 || RD_TAGS > HOST_RD_TAGS || (RD_TAGS & (RD_TAGS - 1)) != 0) begin : g_tags_check
    $error("bnv_host_dma: RD_TAGS must be a power of two from 2 to HOST_RD_TAGS");
  end
  if (PARK_ENTRIES < 2 || (PARK_ENTRIES & (PARK_ENTRIES - 1)) != 0) begin : g_park_check
    $error("bnv_host_dma: PARK_ENTRIES must be a power of two of at least 2");
  end

  // Split segments by direction
  assign o_seg_ready = i_seg.c2h ? c2h_seg_ready : h2c_seg_ready;

  bnv_dma_rd #(
      .RD_TAGS(RD_TAGS)
  ) u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_stop            (i_ctrl.stop),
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
      .i_fetch_rd_valid  (i_fetch_rd_valid),
      .o_fetch_rd_ready  (o_fetch_rd_ready),
      .i_fetch_rd        (i_fetch_rd),
      .i_fetch_rd_entry  (i_fetch_rd_entry),
      .i_fetch_hold      (i_fetch_hold),
      .o_fetch_beat_valid(o_fetch_beat_valid),
      .i_fetch_beat_ready(i_fetch_beat_ready),
      .o_fetch_beat      (o_fetch_beat),
      .o_fetch_beat_entry(o_fetch_beat_entry),
      .i_list_rd_valid   (i_list_rd_valid),
      .o_list_rd_ready   (o_list_rd_ready),
      .i_list_rd         (i_list_rd),
      .o_list_beat_valid (o_list_beat_valid),
      .i_list_beat_ready (i_list_beat_ready),
      .o_list_beat       (o_list_beat),
      .i_chunk_valid     (chunk_valid),
      .i_chunk_addr      (chunk_addr),
      .i_chunk_beats     (chunk_beats),
      .o_chunk_issue     (chunk_issue),
      .o_chunk_tag       (chunk_tag),
      .o_land_valid      (land_valid),
      .i_land_ready      (land_ready),
      .o_land            (land),
      .i_tag_free        (tag_free),
      .i_tag_free_id     (tag_free_id),
      .o_stale_rsp       (rd_stale),
      .o_idle            (rd_idle)
  );

  bnv_dma_place #(
      .SLOTS  (SLOTS),
      .RD_TAGS(RD_TAGS)
  ) u_place (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_clear       (i_ctrl.clear),
      .i_seg_valid   (i_seg_valid && !i_seg.c2h && !i_ctrl.stop && rst_n),
      .o_seg_ready   (h2c_seg_ready_raw),
      .i_seg         (i_seg),
      .o_chunk_valid (chunk_valid),
      .o_chunk_addr  (chunk_addr),
      .o_chunk_beats (chunk_beats),
      .i_chunk_issue (chunk_issue),
      .i_chunk_tag   (chunk_tag),
      .i_land_valid  (land_valid),
      .o_land_ready  (land_ready),
      .i_land        (land),
      .o_tag_free    (tag_free),
      .o_tag_free_id (tag_free_id),
      .o_hwr_valid   (o_bwr_valid),
      .i_hwr_ready   (i_bwr_ready),
      .o_hwr         (o_bwr),
      .o_placed_valid(o_placed_valid),
      .i_placed_ready(i_placed_ready),
      .o_placed      (o_placed),
      .o_idle        (place_idle)
  );

  assign h2c_seg_ready = h2c_seg_ready_raw && !i_ctrl.stop && rst_n;

  // Hold slot-to-host segments until their slot has data
  bnv_dma_park #(
      .SLOTS  (SLOTS),
      .ENTRIES(PARK_ENTRIES)
  ) u_park (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_stop        (i_ctrl.stop),
      .i_clear       (i_ctrl.clear),
      .i_seg_valid   (i_seg_valid && i_seg.c2h),
      .o_seg_ready   (park_ready),
      .i_seg         (i_seg),
      .i_avail_valid (i_avail_valid),
      .i_avail_slot  (i_avail_slot),
      .i_cancel_valid(i_cancel_valid),
      .i_cancel_slot (i_cancel_slot),
      .i_free_valid  (i_free_valid),
      .i_free_slot   (i_free_slot),
      .o_seg_valid   (park_valid),
      .i_seg_ready   (park_take),
      .o_seg         (park_seg),
      .o_idle        (park_idle)
  );

  assign c2h_seg_ready = park_ready;

  bnv_dma_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_stop        (i_ctrl.stop),
      .i_seg_valid   (park_valid),
      .o_seg_ready   (park_take),
      .i_seg         (park_seg),
      .i_cplwr_valid (i_cplwr_valid),
      .o_cplwr_ready (o_cplwr_ready),
      .i_cplwr       (i_cplwr),
      .o_host_awvalid(o_host_awvalid),
      .i_host_awready(i_host_awready),
      .o_host_awid   (o_host_awid),
      .o_host_awaddr (o_host_awaddr),
      .o_host_awlen  (o_host_awlen),
      .o_host_awsize (o_host_awsize),
      .o_host_awburst(o_host_awburst),
      .o_host_wvalid (o_host_wvalid),
      .i_host_wready (i_host_wready),
      .o_host_wdata  (o_host_wdata),
      .o_host_wstrb  (o_host_wstrb),
      .o_host_wlast  (o_host_wlast),
      .i_host_bvalid (i_host_bvalid),
      .o_host_bready (o_host_bready),
      .i_host_bid    (i_host_bid),
      .i_host_bresp  (i_host_bresp),
      .o_brd_valid   (o_brd_valid),
      .i_brd_ready   (i_brd_ready),
      .o_brd         (o_brd),
      .i_brd_rvalid  (i_brd_rvalid),
      .i_brd_rdata   (i_brd_rdata),
      .o_sent_valid  (o_sent_valid),
      .i_sent_ready  (i_sent_ready),
      .o_sent        (o_sent),
      .o_wr_err      (wr_err),
      .o_wr_err_id   (o_wr_err_id),
      .o_stale_rsp   (wr_stale),
      .o_idle        (wr_idle)
  );

  // Report events
  always_comb begin
    o_evt = '0;
    o_evt.stale_host_rsp = rd_stale || wr_stale;
    o_evt.host_wr_err = wr_err;
  end

  assign o_idle = rd_idle && place_idle && wr_idle && park_idle;

  logic unused_ctrl;
  assign unused_ctrl = i_ctrl.enable ^ i_ctrl.shutdown ^ i_ctrl.flush ^ i_ctrl.ready;

`ifndef SYNTHESIS
  // The walker withdraws an untaken segment when stop rises
  a_seg_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.stop)
                   i_seg_valid && !o_seg_ready |=> i_seg_valid && $stable(
      i_seg
  ));
  a_cplwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cplwr_valid && !o_cplwr_ready |=> i_cplwr_valid && $stable(
      i_cplwr
  ));
  a_seg_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_seg_valid |-> 32'(i_seg.slot) < SLOTS);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_seg_ready && !o_cplwr_ready && !o_fetch_rd_ready &&
                   !o_list_rd_ready && !o_host_rready && !o_host_bready);
`endif

endmodule
