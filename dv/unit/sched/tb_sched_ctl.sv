// Command splitter testbench harness

module tb_sched_ctl
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned QUEUES   = 4,
    parameter int unsigned CONTEXTS = 8
) (
    input logic clk,
    input logic rst_n,
    input ctrl_t i_ctrl,
    input logic i_disp_valid,
    output logic o_disp_ready,
    input disp_t i_disp,
    output logic o_done_valid,
    input logic i_done_ready,
    output done_t o_done,
    output logic o_unit_valid,
    input logic i_unit_ready,
    output unit_t o_unit,
    input logic i_fin_slot_valid,
    output logic o_fin_slot_ready,
    input fin_t i_fin_slot,
    input logic i_fin_none_valid,
    output logic o_fin_none_ready,
    input fin_t i_fin_none,
    input logic i_cancel_valid,
    input cancel_req_t i_cancel,
    output logic o_cancel_rsp_valid,
    output logic [1:0] o_cancel_rsp,
    input logic [NUM_QUEUES-1:0] i_sq_enabled,
    input logic i_bind_valid,
    input logic [CTX_W-1:0] i_bind_ctx,
    input logic [CTX_W-1:0] i_head_ctx,
    input logic [QID_W-1:0] i_head_sqid,
    input logic [EPOCH_W-1:0] i_head_epoch,
    output logic o_head_cancel,
    input logic i_dsm_req_valid,
    output logic o_dsm_req_ready,
    input slot_t i_dsm_req,
    input logic [CTX_W-1:0] i_dsm_req_ctx,
    output logic o_dsm_valid,
    input logic i_dsm_ready,
    output dsm_job_t o_dsm,
    output logic o_idle
);

  cancel_rsp_e cancel_rsp;

  assign o_cancel_rsp = cancel_rsp;

  bnv_sched_ctl #(
      .QUEUES  (QUEUES),
      .CONTEXTS(CONTEXTS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (i_ctrl),
      .i_disp_valid      (i_disp_valid),
      .o_disp_ready      (o_disp_ready),
      .i_disp            (i_disp),
      .o_done_valid      (o_done_valid),
      .i_done_ready      (i_done_ready),
      .o_done            (o_done),
      .o_unit_valid      (o_unit_valid),
      .i_unit_ready      (i_unit_ready),
      .o_unit            (o_unit),
      .i_fin_slot_valid  (i_fin_slot_valid),
      .o_fin_slot_ready  (o_fin_slot_ready),
      .i_fin_slot        (i_fin_slot),
      .i_fin_none_valid  (i_fin_none_valid),
      .o_fin_none_ready  (o_fin_none_ready),
      .i_fin_none        (i_fin_none),
      .i_cancel_valid    (i_cancel_valid),
      .i_cancel          (i_cancel),
      .o_cancel_rsp_valid(o_cancel_rsp_valid),
      .o_cancel_rsp      (cancel_rsp),
      .i_sq_enabled      (i_sq_enabled),
      .i_bind_valid      (i_bind_valid),
      .i_bind_ctx        (i_bind_ctx),
      .i_head_ctx        (i_head_ctx),
      .i_head_sqid       (i_head_sqid),
      .i_head_epoch      (i_head_epoch),
      .o_head_cancel     (o_head_cancel),
      .i_dsm_req_valid   (i_dsm_req_valid),
      .o_dsm_req_ready   (o_dsm_req_ready),
      .i_dsm_req         (i_dsm_req),
      .i_dsm_req_ctx     (i_dsm_req_ctx),
      .o_dsm_valid       (o_dsm_valid),
      .i_dsm_ready       (i_dsm_ready),
      .o_dsm             (o_dsm),
      .o_idle            (o_idle)
  );

endmodule
