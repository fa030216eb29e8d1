// Admin mailbox between the arbiter, firmware and the completion engine

module bnv_mailbox
  import bnv_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Admin SQEs from the arbiter
    input  logic i_asqe_valid,
    output logic o_asqe_ready,
    input  sqe_t i_asqe,

    // Admin completions to the completion engine
    output logic  o_acpl_valid,
    input  logic  i_acpl_ready,
    output acpl_t o_acpl,

    // Firmware register access
    input  logic                 i_wr_valid,
    input  logic [          7:0] i_wr_addr,
    input  logic [FW_DATA_W-1:0] i_wr_data,
    input  logic [          7:0] i_rd_addr,
    output logic [FW_DATA_W-1:0] o_rd_data,
    output logic                 o_sq_push,
    output logic                 o_sq_pop
);

  localparam logic [7:0] ADDR_SQ_COUNT = 8'h20;
  localparam logic [7:0] ADDR_SQ_POP = 8'h24;
  localparam logic [7:0] ADDR_SQ_DATA = 8'h40;
  localparam logic [7:0] ADDR_CQ_DW0 = 8'h80;
  localparam logic [7:0] ADDR_CQ_DW1 = 8'h84;
  localparam logic [7:0] ADDR_CQ_DW3 = 8'h88;
  localparam logic [7:0] ADDR_CQ_PUSH = 8'h8C;
  localparam logic [7:0] ADDR_CQ_SPACE = 8'h90;
  localparam int unsigned SQE_DWORDS = SQE_W / 32;

  logic              sq_fifo_ready;
  logic              sq_valid;
  logic  [SQE_W-1:0] sq_head;
  logic  [CNT_W-1:0] sq_count;
  logic              sq_pop;
  logic              cq_fifo_ready;
  logic              cq_fifo_valid;
  logic  [CNT_W-1:0] cq_count;
  logic              cq_push;
  acpl_t             cq_entry;
  logic  [     31:0] cq_dw0_r;
  logic  [     31:0] cq_dw1_r;
  logic  [     31:0] cq_dw3_r;
  logic  [     31:0] sq_dwords     [SQE_DWORDS];

  // Decode firmware writes
  assign sq_pop  = i_wr_valid && (i_wr_addr == ADDR_SQ_POP) && sq_valid;
  assign cq_push = i_wr_valid && (i_wr_addr == ADDR_CQ_PUSH) && cq_fifo_ready;

  // Queue admin SQEs
  bnv_fifo #(
      .WIDTH(SQE_W),
      .DEPTH(DEPTH)
  ) u_sq_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(i_asqe_valid && rst_n),
      .o_ready(sq_fifo_ready),
      .i_data (i_asqe.sqe),
      .o_valid(sq_valid),
      .i_ready(sq_pop),
      .o_data (sq_head),
      .o_count(sq_count)
  );

  assign o_asqe_ready = sq_fifo_ready && rst_n && !i_clear;
  assign o_sq_push = i_asqe_valid && o_asqe_ready;
  assign o_sq_pop = sq_pop;

  // Hold the completion staging words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_dw0_r <= '0;
      cq_dw1_r <= '0;
      cq_dw3_r <= '0;
    end else if (i_wr_valid) begin
      if (i_wr_addr == ADDR_CQ_DW0) begin
        cq_dw0_r <= i_wr_data;
      end
      if (i_wr_addr == ADDR_CQ_DW1) begin
        cq_dw1_r <= i_wr_data;
      end
      if (i_wr_addr == ADDR_CQ_DW3) begin
        cq_dw3_r <= i_wr_data;
      end
    end
  end

  // Build the completion from DW3 in CQE layout
  always_comb begin
    cq_entry             = '0;
    cq_entry.cid         = cq_dw3_r[15:0];
    cq_entry.status.sc   = cq_dw3_r[24:17];
    cq_entry.status.sct  = cq_dw3_r[27:25];
    cq_entry.status.more = cq_dw3_r[30];
    cq_entry.status.dnr  = cq_dw3_r[31];
    cq_entry.dw0         = cq_dw0_r;
    cq_entry.dw1         = cq_dw1_r;
  end

  // Queue admin completions
  bnv_fifo #(
      .WIDTH($bits(acpl_t)),
      .DEPTH(DEPTH)
  ) u_cq_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_clear),
      .i_valid(cq_push),
      .o_ready(cq_fifo_ready),
      .i_data (cq_entry),
      .o_valid(cq_fifo_valid),
      .i_ready(i_acpl_ready && rst_n),
      .o_data (o_acpl),
      .o_count(cq_count)
  );

  assign o_acpl_valid = cq_fifo_valid && rst_n;

  // Split the head SQE into dwords
  for (genvar d = 0; d < SQE_DWORDS; d++) begin : g_dwords
    assign sq_dwords[d] = sq_valid ? sq_head[32*d+:32] : '0;
  end

  // Select read data
  always_comb begin
    o_rd_data = '0;
    if (i_rd_addr[7:6] == ADDR_SQ_DATA[7:6]) begin
      o_rd_data = sq_dwords[i_rd_addr[5:2]];
    end else begin
      unique case (i_rd_addr)
        ADDR_SQ_COUNT: o_rd_data = 32'(sq_count);
        ADDR_CQ_DW0:   o_rd_data = cq_dw0_r;
        ADDR_CQ_DW1:   o_rd_data = cq_dw1_r;
        ADDR_CQ_DW3:   o_rd_data = cq_dw3_r;
        ADDR_CQ_SPACE: o_rd_data = 32'(CNT_W'(DEPTH) - cq_count);
        default:       o_rd_data = '0;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_asqe_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_asqe_valid && !o_asqe_ready |=> i_asqe_valid && $stable(
      i_asqe
  ));
  a_acpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   o_acpl_valid && !i_acpl_ready |=> o_acpl_valid && $stable(
      o_acpl
  ));
  a_sq_admin_only :
  assert property (@(posedge clk) disable iff (!rst_n) i_asqe_valid |-> (i_asqe.sqid == '0));
`endif

endmodule
