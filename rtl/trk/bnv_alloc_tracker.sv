// Allocation tracker

module bnv_alloc_tracker
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned NAMESPACES = NUM_NS,
    parameter  int unsigned ENTRIES    = PT_ENTRIES,
    parameter  int unsigned SETS       = CACHE_SETS,
    parameter  int unsigned PARK_DEPTH = CACHE_PARK_DEPTH,
    parameter  int unsigned MISS_IDS   = CACHE_MISS_IDS,
    parameter  int unsigned WAIT_DEPTH = CACHE_WAIT_DEPTH,
    localparam int unsigned ENTRY_W    = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Control
    // Only enable and shutdown are used, by the walker and the format engine
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Namespace table
    input ns_info_t i_nsi[NUM_NS],
    input logic [NUM_NS-1:0] i_ns_active,
    output logic o_ns_lock_valid,
    output logic [NS_W-1:0] o_ns_lock_ns,
    input logic i_ns_wr_refused,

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

    // Error log records of bitmap DRAM errors
    output logic o_err_valid,
    input logic i_err_ready,
    output err_rec_t o_err,

    // Status
    output exc_evt_t o_evt,
    output logic o_fatal,
    output logic o_idle
);

  // Registers
  logic [DRAM_ADDR_W-1:0] base;
  logic [7:0] dmrl;
  logic [31:0] dmrsl;
  logic [63:0] dmsl;
  logic variants;
  logic [15:0][31:0] rule_mask;
  logic [15:0][31:0] rule_value;
  logic [7:0][GLBA_W-1:0] ro_start;
  logic [7:0][GLBA_W-1:0] ro_end;
  logic reload_req;
  logic fwflush_req;
  logic [DRAM_FAIL_LINES-1:0] fail_valid;
  logic [DRAM_FAIL_LINES-1:0][DRAM_ADDR_W-1:0] fail_addr;
  logic fail_all;
  logic reload_done;
  logic fwflush_done;
  logic [PT_IDX_W:0] used;
  logic [ENTRY_W:0] table_used;
  logic [CFG_ADDR_W-1:0] fmt_rd_addr;
  logic fmt_rd_hit;
  logic [CFG_DATA_W-1:0] fmt_rd_data;

  bnv_trk_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_cfg_wr_valid(i_cfg_wr_valid),
      .i_cfg_wr      (i_cfg_wr),
      .i_cfg_rd_valid(i_cfg_rd_valid),
      .i_cfg_rd_addr (i_cfg_rd_addr),
      .o_cfg_rd_valid(o_cfg_rd_valid),
      .o_cfg_rd_data (o_cfg_rd_data),
      .o_base        (base),
      .o_dmrl        (dmrl),
      .o_dmrsl       (dmrsl),
      .o_dmsl        (dmsl),
      .o_variants    (variants),
      .o_rule_mask   (rule_mask),
      .o_rule_value  (rule_value),
      .o_ro_start    (ro_start),
      .o_ro_end      (ro_end),
      .o_reload_req  (reload_req),
      .o_fwflush_req (fwflush_req),
      .i_reload_done (reload_done),
      .i_fwflush_done(fwflush_done),
      .i_used        (used),
      .i_fatal       (o_fatal),
      .i_fail_valid  (fail_valid),
      .i_fail_addr   (fail_addr),
      .i_fail_all    (fail_all),
      .o_fmt_rd_addr (fmt_rd_addr),
      .i_fmt_rd_hit  (fmt_rd_hit),
      .i_fmt_rd_data (fmt_rd_data)
  );

  // Dataset Management engine
  logic  ins_valid;
  logic  ins_ready;
  pop_t  ins;
  logic  dealloc_accepted;
  logic  dsm_busy;
  logic  dsm_ins_valid;
  logic  dsm_ins_ready;
  pop_t  dsm_ins;
  logic  dsm_hint_valid;
  logic  dsm_hint_ready;
  hint_t dsm_hint;
  logic  dsm_job_ready;
  logic  fmt_hold_dsm;
  logic  fmt_owns_port;

  bnv_trk_dsm u_dsm (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_dmrl            (dmrl),
      .i_dmrsl           (dmrsl),
      .i_dmsl            (dmsl),
      .i_variants        (variants),
      .i_rule_mask       (rule_mask),
      .i_rule_value      (rule_value),
      .i_ro_start        (ro_start),
      .i_ro_end          (ro_end),
      .i_dsm_valid       (i_dsm_valid && !fmt_hold_dsm),
      .o_dsm_ready       (dsm_job_ready),
      .i_dsm             (i_dsm),
      .o_done_valid      (o_dsm_done_valid),
      .i_done_ready      (i_dsm_done_ready),
      .o_done            (o_dsm_done),
      .o_drd_valid       (o_drd_valid),
      .i_drd_ready       (i_drd_ready),
      .o_drd             (o_drd),
      .i_drd_rvalid      (i_drd_rvalid),
      .i_drd_rdata       (i_drd_rdata),
      .o_hint_valid      (dsm_hint_valid),
      .i_hint_ready      (dsm_hint_ready),
      .o_hint            (dsm_hint),
      .o_ins_valid       (dsm_ins_valid),
      .i_ins_ready       (dsm_ins_ready),
      .o_ins             (dsm_ins),
      .i_dealloc_accepted(dealloc_accepted && !fmt_owns_port),
      .o_busy            (dsm_busy)
  );

  assign o_dsm_ready = dsm_job_ready && !fmt_hold_dsm;

  // Namespace format engine, which also passes the DSM engine's inserts and hints on
  logic fmt_busy;

  bnv_trk_fmt #(
      .NAMESPACES(NAMESPACES)
  ) u_fmt (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_shutdown        (i_ctrl.shutdown),
      .i_cfg_wr_valid    (i_cfg_wr_valid),
      .i_cfg_wr          (i_cfg_wr),
      .i_rd_addr         (fmt_rd_addr),
      .o_rd_hit          (fmt_rd_hit),
      .o_rd_data         (fmt_rd_data),
      .i_nsi             (i_nsi),
      .i_ns_active       (i_ns_active),
      .o_ns_lock_valid   (o_ns_lock_valid),
      .o_ns_lock_ns      (o_ns_lock_ns),
      .i_ns_wr_refused   (i_ns_wr_refused),
      .i_dsm_busy        (dsm_busy),
      .o_hold_dsm        (fmt_hold_dsm),
      .o_owns_port       (fmt_owns_port),
      .o_hint_valid      (o_hint_valid),
      .i_hint_ready      (i_hint_ready),
      .o_hint            (o_hint),
      .o_ins_valid       (ins_valid),
      .i_ins_ready       (ins_ready),
      .o_ins             (ins),
      .i_dsm_hint_valid  (dsm_hint_valid),
      .o_dsm_hint_ready  (dsm_hint_ready),
      .i_dsm_hint        (dsm_hint),
      .i_dsm_ins_valid   (dsm_ins_valid),
      .o_dsm_ins_ready   (dsm_ins_ready),
      .i_dsm_ins         (dsm_ins),
      .i_dealloc_accepted(dealloc_accepted && fmt_owns_port),
      .o_busy            (fmt_busy)
  );

  // Operation pipeline
  logic  breq_valid;
  logic  breq_ready;
  breq_t breq;
  logic  cop_valid;
  logic  cop_ready;
  cop_t  cop;
  logic  pipe_busy;

  bnv_trk_pipe #(
      .ENTRIES(ENTRIES)
  ) u_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_op_valid        (i_op_valid),
      .o_op_ready        (o_op_ready),
      .i_op              (i_op),
      .i_ins_valid       (ins_valid),
      .o_ins_ready       (ins_ready),
      .i_ins             (ins),
      .i_run             (i_ctrl.enable),
      .i_reload_req      (reload_req),
      .i_fwflush_req     (fwflush_req),
      .o_breq_valid      (breq_valid),
      .i_breq_ready      (breq_ready),
      .o_breq            (breq),
      .i_dealloc_accepted(dealloc_accepted),
      .o_cop_valid       (cop_valid),
      .i_cop_ready       (cop_ready),
      .o_cop             (cop),
      .o_used            (table_used),
      .o_busy            (pipe_busy)
  );

  assign used = (PT_IDX_W + 1)'(table_used);

  // Back-end request queue
  logic read_rsp_valid;
  logic read_rsp_ready;
  trk_rsp_t read_rsp;
  logic breq_empty;

  bnv_trk_breq u_breq (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_valid           (breq_valid),
      .o_ready           (breq_ready),
      .i_req             (breq),
      .o_be_req_valid    (o_be_req_valid),
      .i_be_req_ready    (i_be_req_ready),
      .o_be_req          (o_be_req),
      .o_rsp_valid       (read_rsp_valid),
      .i_rsp_ready       (read_rsp_ready),
      .o_rsp             (read_rsp),
      .o_dealloc_accepted(dealloc_accepted),
      .o_empty           (breq_empty)
  );

  // Bitmap cache
  logic lrsp_valid;
  logic lrsp_ready;
  trk_rsp_t lrsp;
  logic arsp_valid;
  logic arsp_ready;
  trk_rsp_t arsp;
  logic wr_valid;
  logic wr_ready;
  logic [DRAM_ADDR_W-1:0] wr_addr;
  logic [LINE_BITS-1:0] wr_data;
  logic [15:0] wr_count;
  logic [15:0] b_count;
  logic [DRAM_ADDR_W-1:0] query_addr;
  logic query_pending;
  logic rd_valid;
  logic rd_ready;
  logic [DRAM_ID_W-1:0] rd_id;
  logic [DRAM_ADDR_W-1:0] rd_addr;
  logic fill_valid;
  logic fill_ready;
  logic [DRAM_ID_W-1:0] fill_id;
  logic [LINE_BITS-1:0] fill_data;
  logic fill_err;
  logic cache_busy;
  logic rd_err;
  logic [DRAM_ADDR_W-1:0] rd_err_addr;

  bnv_trk_cache #(
      .SETS      (SETS),
      .PARK_DEPTH(PARK_DEPTH),
      .MISS_IDS  (MISS_IDS),
      .WAIT_DEPTH(WAIT_DEPTH)
  ) u_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_base         (base),
      .i_cop_valid    (cop_valid),
      .o_cop_ready    (cop_ready),
      .i_cop          (cop),
      .o_lrsp_valid   (lrsp_valid),
      .i_lrsp_ready   (lrsp_ready),
      .o_lrsp         (lrsp),
      .o_arsp_valid   (arsp_valid),
      .i_arsp_ready   (arsp_ready),
      .o_arsp         (arsp),
      .o_reload_done  (reload_done),
      .o_fwflush_done (fwflush_done),
      .o_wr_valid     (wr_valid),
      .i_wr_ready     (wr_ready),
      .o_wr_addr      (wr_addr),
      .o_wr_data      (wr_data),
      .i_wr_count     (wr_count),
      .i_b_count      (b_count),
      .o_query_addr   (query_addr),
      .i_query_pending(query_pending),
      .o_rd_valid     (rd_valid),
      .i_rd_ready     (rd_ready),
      .o_rd_id        (rd_id),
      .o_rd_addr      (rd_addr),
      .i_fill_valid   (fill_valid),
      .o_fill_ready   (fill_ready),
      .i_fill_id      (fill_id),
      .i_fill_data    (fill_data),
      .i_fill_err     (fill_err),
      .o_rd_err       (rd_err),
      .o_rd_err_addr  (rd_err_addr),
      .o_busy         (cache_busy)
  );

  // DRAM master
  logic dram_err;
  logic stale_rsp;
  logic dram_idle;
  logic wr_err;
  logic [DRAM_ADDR_W-1:0] wr_err_addr;

  bnv_trk_dram u_dram (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_wr_valid     (wr_valid),
      .o_wr_ready     (wr_ready),
      .i_wr_addr      (wr_addr),
      .i_wr_data      (wr_data),
      .o_wr_count     (wr_count),
      .o_b_count      (b_count),
      .i_query_addr   (query_addr),
      .o_query_pending(query_pending),
      .i_rd_valid     (rd_valid),
      .o_rd_ready     (rd_ready),
      .i_rd_id        (rd_id),
      .i_rd_addr      (rd_addr),
      .o_fill_valid   (fill_valid),
      .i_fill_ready   (fill_ready),
      .o_fill_id      (fill_id),
      .o_fill_data    (fill_data),
      .o_fill_err     (fill_err),
      .o_dram_awvalid (o_dram_awvalid),
      .i_dram_awready (i_dram_awready),
      .o_dram_awid    (o_dram_awid),
      .o_dram_awaddr  (o_dram_awaddr),
      .o_dram_awlen   (o_dram_awlen),
      .o_dram_awsize  (o_dram_awsize),
      .o_dram_awburst (o_dram_awburst),
      .o_dram_wvalid  (o_dram_wvalid),
      .i_dram_wready  (i_dram_wready),
      .o_dram_wdata   (o_dram_wdata),
      .o_dram_wstrb   (o_dram_wstrb),
      .o_dram_wlast   (o_dram_wlast),
      .i_dram_bvalid  (i_dram_bvalid),
      .o_dram_bready  (o_dram_bready),
      .i_dram_bid     (i_dram_bid),
      .i_dram_bresp   (i_dram_bresp),
      .o_dram_arvalid (o_dram_arvalid),
      .i_dram_arready (i_dram_arready),
      .o_dram_arid    (o_dram_arid),
      .o_dram_araddr  (o_dram_araddr),
      .o_dram_arlen   (o_dram_arlen),
      .o_dram_arsize  (o_dram_arsize),
      .o_dram_arburst (o_dram_arburst),
      .i_dram_rvalid  (i_dram_rvalid),
      .o_dram_rready  (o_dram_rready),
      .i_dram_rid     (i_dram_rid),
      .i_dram_rdata   (i_dram_rdata),
      .i_dram_rresp   (i_dram_rresp),
      .i_dram_rlast   (i_dram_rlast),
      .o_wr_err       (wr_err),
      .o_wr_err_addr  (wr_err_addr),
      .o_dram_err     (dram_err),
      .o_stale_rsp    (stale_rsp),
      .o_fatal        (o_fatal),
      .o_idle         (dram_idle),
      .o_fail_valid   (fail_valid),
      .o_fail_addr    (fail_addr),
      .o_fail_all     (fail_all)
  );

  // Answer stream and error log records
  logic out_empty;

  bnv_trk_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_arsp_valid (arsp_valid),
      .o_arsp_ready (arsp_ready),
      .i_arsp       (arsp),
      .i_lrsp_valid (lrsp_valid),
      .o_lrsp_ready (lrsp_ready),
      .i_lrsp       (lrsp),
      .i_read_valid (read_rsp_valid),
      .o_read_ready (read_rsp_ready),
      .i_read       (read_rsp),
      .o_rsp_valid  (o_rsp_valid),
      .i_rsp_ready  (i_rsp_ready),
      .o_rsp        (o_rsp),
      .i_rd_err     (rd_err),
      .i_rd_err_addr(rd_err_addr),
      .i_wr_err     (wr_err),
      .i_wr_err_addr(wr_err_addr),
      .o_err_valid  (o_err_valid),
      .i_err_ready  (i_err_ready),
      .o_err        (o_err),
      .o_empty      (out_empty)
  );

  // Events and idle
  always_comb begin
    o_evt = '0;
    o_evt.dram_err = dram_err;
    o_evt.stale_dram_rsp = stale_rsp;
  end

  assign o_idle = !pipe_busy && !cache_busy && dram_idle && breq_empty && !dsm_busy && !fmt_busy &&
      out_empty;

`ifndef SYNTHESIS
  // Namespaces of the operations and jobs lie below the size
  a_op_ns_below_size :
  assert property (@(posedge clk) disable iff (!rst_n) i_op_valid |-> (32'(i_op.ns) < NAMESPACES));
  a_dsm_ns_below_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_dsm_valid |-> (32'(i_dsm.ns) < NAMESPACES));
  a_be_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_be_req_valid && !i_be_req_ready |=> o_be_req_valid && $stable(
      o_be_req
  ));
  a_dsm_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_dsm_done_valid && !i_dsm_done_ready |=> o_dsm_done_valid && $stable(
      o_dsm_done
  ));
`endif

endmodule
