// Completion engine

module bnv_cpl_engine
  import bnv_pkg::*;
#(
    parameter int unsigned QUEUES  = NUM_QUEUES,
    parameter int unsigned VECTORS = MSIX_VECTORS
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
    input logic [NUM_QUEUES-1:0] i_sq_enabled,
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

  localparam int unsigned BASE_W = HOST_ADDR_W - 12;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned Q_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  // Check the sizes
  // The SQ to CQ map and the vector tables need two entries, the admin
  // queue and one I/O queue, and the ports limit both sizes from above.
  if (QUEUES < 2 || QUEUES > NUM_QUEUES) begin : g_bad_queues
    $error("bnv_cpl_engine: QUEUES must be from 2 to NUM_QUEUES");
  end
  if (VECTORS < 2 || VECTORS > MSIX_VECTORS) begin : g_bad_vectors
    $error("bnv_cpl_engine: VECTORS must be from 2 to MSIX_VECTORS");
  end

  // Keep CQ state
  logic cq_rd_valid;
  logic [CFG_DATA_W-1:0] cq_rd_data;
  logic inv_cq_db;
  logic map_re;
  logic [Q_W-1:0] map_raddr;
  logic [QID_W-1:0] map_sqid;
  logic [QID_W-1:0] map_cqid;
  logic look_stall;
  logic look_valid;
  logic [QID_W-1:0] look_cqid;
  logic [QID_W-1:0] cur_cqid;
  logic cur_enable;
  logic [QPTR_W-1:0] cur_tail;
  logic cur_phase;
  logic [VEC_W-1:0] cur_iv;
  logic cur_ien;
  logic [BASE_W-1:0] cur_base;
  logic adv_valid;
  logic adv_stall;
  logic cq_idle;

  bnv_cq_state #(
      .QUEUES(QUEUES)
  ) u_cq_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_clear          (i_ctrl.clear),
      .i_cfg_wr_valid   (i_cfg_wr_valid),
      .i_cfg_wr         (i_cfg_wr),
      .i_cfg_rd_valid   (i_cfg_rd_valid),
      .i_cfg_rd_addr    (i_cfg_rd_addr),
      .o_cfg_rd_valid   (cq_rd_valid),
      .o_cfg_rd_data    (cq_rd_data),
      .i_cqdb_valid     (i_cqdb_valid),
      .o_cqdb_ready     (o_cqdb_ready),
      .i_cqdb           (i_cqdb),
      .i_db_discard     (!i_ctrl.ready || i_ctrl.stop),
      .o_inv_cq_db      (inv_cq_db),
      .i_cqres_valid    (i_cqres_valid),
      .o_cqres_ready    (o_cqres_ready),
      .i_cqres          (i_cqres),
      .o_cqres_rsp_valid(o_cqres_rsp_valid),
      .o_cqres_rsp_grant(o_cqres_rsp_grant),
      .i_map_re         (map_re),
      .i_map_raddr      (map_raddr),
      .i_map_sqid       (map_sqid),
      .o_map_cqid       (map_cqid),
      .o_look_stall     (look_stall),
      .i_look_valid     (look_valid),
      .i_look_cqid      (look_cqid),
      .i_cur_cqid       (cur_cqid),
      .o_cur_enable     (cur_enable),
      .o_cur_tail       (cur_tail),
      .o_cur_phase      (cur_phase),
      .o_cur_iv         (cur_iv),
      .o_cur_ien        (cur_ien),
      .o_cur_base       (cur_base),
      .i_adv_valid      (adv_valid),
      .o_adv_stall      (adv_stall),
      .o_idle           (cq_idle)
  );

  // Build CQEs
  logic cqe_valid;
  logic cqe_ready;
  cpl_wr_t cqe;
  logic irq_valid;
  logic [VEC_W-1:0] irq_vec;
  logic [VEC_W-1:0] irq_next_vec;
  logic build_idle;

  bnv_cqe_build #(
      .QUEUES(QUEUES)
  ) u_cqe_build (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_stop        (i_ctrl.stop),
      .i_clear       (i_ctrl.clear),
      .i_cpl_valid   (i_cpl_valid),
      .o_cpl_ready   (o_cpl_ready),
      .i_cpl         (i_cpl),
      .i_acpl_valid  (i_acpl_valid),
      .o_acpl_ready  (o_acpl_ready),
      .i_acpl        (i_acpl),
      .i_sqhead_valid(i_sqhead_valid),
      .o_sqhead_ready(o_sqhead_ready),
      .i_sqhead      (i_sqhead),
      .i_sq_enabled  (i_sq_enabled[QUEUES-1:0]),
      .o_map_re      (map_re),
      .o_map_raddr   (map_raddr),
      .o_map_sqid    (map_sqid),
      .i_map_cqid    (map_cqid),
      .i_look_stall  (look_stall),
      .o_look_valid  (look_valid),
      .o_look_cqid   (look_cqid),
      .o_cur_cqid    (cur_cqid),
      .i_cur_enable  (cur_enable),
      .i_cur_tail    (cur_tail),
      .i_cur_phase   (cur_phase),
      .i_cur_iv      (cur_iv),
      .i_cur_ien     (cur_ien),
      .i_cur_base    (cur_base),
      .o_adv_valid   (adv_valid),
      .i_adv_stall   (adv_stall),
      .o_cqe_valid   (cqe_valid),
      .i_cqe_ready   (cqe_ready),
      .o_cqe         (cqe),
      .o_irq_valid   (irq_valid),
      .o_irq_vec     (irq_vec),
      .o_irq_next_vec(irq_next_vec),
      .o_idle        (build_idle)
  );

  // Aggregate interrupts
  logic coal_rd_valid;
  logic [CFG_DATA_W-1:0] coal_rd_data;
  logic [VECTORS-1:0] fire;
  logic [VECTORS-1:0] fire_clr;

  bnv_coalesce #(
      .VECTORS(VECTORS)
  ) u_coalesce (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_clear       (i_ctrl.clear),
      .i_cfg_wr_valid(i_cfg_wr_valid),
      .i_cfg_wr      (i_cfg_wr),
      .i_cfg_rd_valid(i_cfg_rd_valid),
      .i_cfg_rd_addr (i_cfg_rd_addr),
      .o_cfg_rd_valid(coal_rd_valid),
      .o_cfg_rd_data (coal_rd_data),
      .i_irq_valid   (irq_valid),
      .i_irq_vec     (irq_vec),
      .i_irq_next_vec(irq_next_vec),
      .o_fire        (fire),
      .i_fire_clr    (fire_clr)
  );

  // Deliver messages
  logic msg_valid;
  logic msg_ready;
  cpl_wr_t msg;
  logic msg_busy;
  logic msix_idle;

  bnv_msix_table #(
      .VECTORS(VECTORS)
  ) u_msix_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_stop       (i_ctrl.stop),
      .i_msix_valid (i_msix_valid),
      .o_msix_ready (o_msix_ready),
      .i_msix       (i_msix),
      .o_msix_rvalid(o_msix_rvalid),
      .o_msix_rdata (o_msix_rdata),
      .i_msix_enable(i_msix_enable),
      .i_func_mask  (i_func_mask),
      .i_fire       (fire),
      .o_fire_clr   (fire_clr),
      .o_msg_valid  (msg_valid),
      .i_msg_ready  (msg_ready),
      .o_msg        (msg),
      .o_msg_busy   (msg_busy),
      .o_idle       (msix_idle)
  );

  // Queue posted writes in issue order, messages first
  logic out_in_valid;
  logic out_in_ready;
  cpl_wr_t out_in;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  // Hold CQEs back while a message is in its last stage, whether or not it
  // can be sent. Waiting on the message's own valid would put the MSI-X
  // enable and function mask ports on the path into the CQ tail.
  assign out_in_valid = msg_valid || (cqe_valid && !msg_busy);
  assign out_in = msg_valid ? msg : cqe;
  assign msg_ready = out_in_ready;
  assign cqe_ready = out_in_ready && !msg_busy;

  bnv_fifo #(
      .WIDTH($bits(cpl_wr_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(out_in_valid),
      .o_ready(out_in_ready),
      .i_data (out_in),
      .o_valid(o_cplwr_valid),
      .i_ready(i_cplwr_ready),
      .o_data (o_cplwr),
      .o_count(out_count)
  );

  // Merge read answers and status
  assign o_cfg_rd_valid = cq_rd_valid || coal_rd_valid;
  assign o_cfg_rd_data  = cq_rd_data | coal_rd_data;

  always_comb begin
    o_evt = '0;
    o_evt.inv_cq_db = inv_cq_db;
  end

  logic unused_ctrl;
  assign unused_ctrl = ^{i_ctrl.enable, i_ctrl.shutdown, i_ctrl.flush};

  assign o_idle = cq_idle && build_idle && msix_idle && (out_count == '0);

`ifndef SYNTHESIS
  a_cplwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_cplwr_valid && !i_cplwr_ready |=> o_cplwr_valid && $stable(
      o_cplwr
  ));
  a_cqe_after_msg :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg_busy);
  a_sqhead_sqid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_sqhead_valid |-> 32'(i_sqhead.sqid) < QUEUES);
  if (QUEUES < NUM_QUEUES) begin : g_sq_enabled_check
    a_sq_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) i_sq_enabled[NUM_QUEUES-1:QUEUES] == '0);
  end
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(cq_rd_valid && coal_rd_valid));
  // Allow the bus limit, because CQ table writes can hold a read back
  a_cfg_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_cfg_rd_valid && ((i_cfg_rd_addr[15:12] == FW_CQT_BASE[15:12]) ||
                   (i_cfg_rd_addr[15:6] == FW_CPL_BASE[15:6])) |-> ##[1:16] o_cfg_rd_valid);
`endif

endmodule
