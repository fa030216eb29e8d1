// SQ arbiter and fetcher

module bnv_sq_arb
  import bnv_pkg::*;
#(
    parameter bit WRR_EN = 1'b1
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

    // Doorbells
    input  logic i_sqdb_valid,
    output logic o_sqdb_ready,
    input  db_t  i_sqdb,

    // CQ reservation
    output logic o_cqres_valid,
    input logic i_cqres_ready,
    output cq_res_t o_cqres,
    input logic i_cqres_rsp_valid,
    input logic [FETCH_CNT_W-1:0] i_cqres_rsp_grant,

    // Tag credits
    input logic i_tag_free_valid,
    input logic [QID_W-1:0] i_tag_free_sqid,

    // SQE fetch reads
    output logic o_fetch_rd_valid,
    input logic i_fetch_rd_ready,
    output host_rd_req_t o_fetch_rd,
    input logic i_fetch_beat_valid,
    output logic o_fetch_beat_ready,
    input host_rd_beat_t i_fetch_beat,

    // Fetched entries
    output logic o_sqe_valid,
    input logic i_sqe_ready,
    output sqe_t o_sqe,
    output logic o_asqe_valid,
    input logic i_asqe_ready,
    output sqe_t o_asqe,
    output logic o_sqhead_valid,
    input logic i_sqhead_ready,
    output sq_head_t o_sqhead,

    // Status
    output exc_evt_t o_evt,
    output logic o_idle
);

  assign o_cfg_rd_valid = '0;
  assign o_cfg_rd_data = '0;
  assign o_sqdb_ready = '0;
  assign o_cqres_valid = '0;
  assign o_cqres = '0;
  assign o_fetch_rd_valid = '0;
  assign o_fetch_rd = '0;
  assign o_fetch_beat_ready = '0;
  assign o_sqe_valid = '0;
  assign o_sqe = '0;
  assign o_asqe_valid = '0;
  assign o_asqe = '0;
  assign o_sqhead_valid = '0;
  assign o_sqhead = '0;
  assign o_evt = '0;
  assign o_idle = '0;

endmodule
