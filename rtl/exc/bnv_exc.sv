// Exception path

module bnv_exc
  import bnv_pkg::*;
(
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

    // Error records and events
    input logic i_err_valid,
    output logic o_err_ready,
    input err_rec_t i_err,
    input exc_evt_t i_evt,

    // Watchdog
    input logic i_wd_arm_valid,
    input logic [SLOT_W-1:0] i_wd_arm_slot,
    input logic i_wd_disarm_valid,
    input logic [SLOT_W-1:0] i_wd_disarm_slot,
    output logic o_wd_timeout_valid,
    input logic i_wd_timeout_ready,
    output logic [SLOT_W-1:0] o_wd_timeout_slot,

    // Status
    output logic o_cfs,
    output logic o_irq
);

  assign o_cfg_rd_valid = '0;
  assign o_cfg_rd_data = '0;
  assign o_err_ready = '0;
  assign o_wd_timeout_valid = '0;
  assign o_wd_timeout_slot = '0;
  assign o_cfs = '0;
  assign o_irq = '0;

endmodule
