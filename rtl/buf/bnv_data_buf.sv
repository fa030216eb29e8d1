// Data buffer manager

module bnv_data_buf
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control
    input ctrl_t i_ctrl,

    // Slot allocation
    output logic o_alloc_valid,
    input logic i_alloc_ready,
    output slot_t o_alloc,
    input logic i_free_valid,
    input logic [SLOT_W-1:0] i_free_slot,

    // Write ports
    input logic i_hwr_valid,
    output logic o_hwr_ready,
    input buf_wr_t i_hwr,
    input logic i_bwr_valid,
    output logic o_bwr_ready,
    input buf_wr_t i_bwr,

    // Read ports
    input logic i_hrd_valid,
    output logic o_hrd_ready,
    input buf_rd_t i_hrd,
    output logic o_hrd_rvalid,
    output logic [DATA_W-1:0] o_hrd_rdata,
    input logic i_brd_valid,
    output logic o_brd_ready,
    input buf_rd_t i_brd,
    output logic o_brd_rvalid,
    output logic [DATA_W-1:0] o_brd_rdata,
    input logic i_crd_valid,
    output logic o_crd_ready,
    input buf_rd_t i_crd,
    output logic o_crd_rvalid,
    output logic [DATA_W-1:0] o_crd_rdata,
    input logic i_drd_valid,
    output logic o_drd_ready,
    input buf_rd_t i_drd,
    output logic o_drd_rvalid,
    output logic [DATA_W-1:0] o_drd_rdata,

    // Status
    output logic o_idle
);

  assign o_alloc_valid = '0;
  assign o_alloc = '0;
  assign o_hwr_ready = '0;
  assign o_bwr_ready = '0;
  assign o_hrd_ready = '0;
  assign o_hrd_rvalid = '0;
  assign o_hrd_rdata = '0;
  assign o_brd_ready = '0;
  assign o_brd_rvalid = '0;
  assign o_brd_rdata = '0;
  assign o_crd_ready = '0;
  assign o_crd_rvalid = '0;
  assign o_crd_rdata = '0;
  assign o_drd_ready = '0;
  assign o_drd_rvalid = '0;
  assign o_drd_rdata = '0;
  assign o_idle = '0;

endmodule
