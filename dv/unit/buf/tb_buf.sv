// Data buffer testbench top

module tb_buf
  import bnv_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned BANKS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic i_stop,

    // Slot allocation
    output logic o_alloc_valid,
    input logic i_alloc_ready,
    output logic [SLOT_W-1:0] o_alloc_slot,
    output logic [GEN_W-1:0] o_alloc_gen,
    input logic i_free_valid,
    input logic [SLOT_W-1:0] i_free_slot,

    // Access ports
    input logic i_hwr_valid,
    output logic o_hwr_ready,
    input logic [SLOT_W-1:0] i_hwr_slot,
    input logic [WORD_W-1:0] i_hwr_word,
    input logic [DATA_W-1:0] i_hwr_data,
    input logic i_hwr_last,
    input logic i_bwr_valid,
    output logic o_bwr_ready,
    input logic [SLOT_W-1:0] i_bwr_slot,
    input logic [WORD_W-1:0] i_bwr_word,
    input logic [DATA_W-1:0] i_bwr_data,
    input logic i_bwr_last,
    input logic i_hrd_valid,
    output logic o_hrd_ready,
    input logic [SLOT_W-1:0] i_hrd_slot,
    input logic [WORD_W-1:0] i_hrd_word,
    output logic o_hrd_rvalid,
    output logic [DATA_W-1:0] o_hrd_rdata,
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
    input logic i_drd_valid,
    output logic o_drd_ready,
    input logic [SLOT_W-1:0] i_drd_slot,
    input logic [WORD_W-1:0] i_drd_word,
    output logic o_drd_rvalid,
    output logic [DATA_W-1:0] o_drd_rdata,

    // Status
    output logic o_idle
);

  ctrl_t   ctrl;
  slot_t   alloc;
  buf_wr_t hwr;
  buf_wr_t bwr;
  buf_rd_t hrd;
  buf_rd_t brd;
  buf_rd_t crd;
  buf_rd_t drd;

  // Flatten the port structures
  always_comb begin
    ctrl = '0;
    ctrl.stop = i_stop;
  end

  assign hwr.slot = i_hwr_slot;
  assign hwr.word = i_hwr_word;
  assign hwr.data = i_hwr_data;
  assign hwr.last = i_hwr_last;
  assign bwr.slot = i_bwr_slot;
  assign bwr.word = i_bwr_word;
  assign bwr.data = i_bwr_data;
  assign bwr.last = i_bwr_last;
  assign hrd.slot = i_hrd_slot;
  assign hrd.word = i_hrd_word;
  assign brd.slot = i_brd_slot;
  assign brd.word = i_brd_word;
  assign crd.slot = i_crd_slot;
  assign crd.word = i_crd_word;
  assign drd.slot = i_drd_slot;
  assign drd.word = i_drd_word;
  assign o_alloc_slot = alloc.slot;
  assign o_alloc_gen = alloc.gen;

  bnv_data_buf #(
      .SLOTS(SLOTS),
      .BANKS(BANKS)
  ) u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_ctrl       (ctrl),
      .o_alloc_valid(o_alloc_valid),
      .i_alloc_ready(i_alloc_ready),
      .o_alloc      (alloc),
      .i_free_valid (i_free_valid),
      .i_free_slot  (i_free_slot),
      .i_hwr_valid  (i_hwr_valid),
      .o_hwr_ready  (o_hwr_ready),
      .i_hwr        (hwr),
      .i_bwr_valid  (i_bwr_valid),
      .o_bwr_ready  (o_bwr_ready),
      .i_bwr        (bwr),
      .i_hrd_valid  (i_hrd_valid),
      .o_hrd_ready  (o_hrd_ready),
      .i_hrd        (hrd),
      .o_hrd_rvalid (o_hrd_rvalid),
      .o_hrd_rdata  (o_hrd_rdata),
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
      .i_drd_valid  (i_drd_valid),
      .o_drd_ready  (o_drd_ready),
      .i_drd        (drd),
      .o_drd_rvalid (o_drd_rvalid),
      .o_drd_rdata  (o_drd_rdata),
      .i_kept       ('0),
      .o_idle       (o_idle)
  );

endmodule
