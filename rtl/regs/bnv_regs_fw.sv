// Firmware AXI4-Lite port

module bnv_regs_fw
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Firmware AXI4-Lite slave
    input  logic                   i_fw_awvalid,
    output logic                   o_fw_awready,
    input  logic [  FW_ADDR_W-1:0] i_fw_awaddr,
    input  logic                   i_fw_wvalid,
    output logic                   o_fw_wready,
    input  logic [  FW_DATA_W-1:0] i_fw_wdata,
    input  logic [FW_DATA_W/8-1:0] i_fw_wstrb,
    output logic                   o_fw_bvalid,
    input  logic                   i_fw_bready,
    output logic [            1:0] o_fw_bresp,
    input  logic                   i_fw_arvalid,
    output logic                   o_fw_arready,
    input  logic [  FW_ADDR_W-1:0] i_fw_araddr,
    output logic                   o_fw_rvalid,
    input  logic                   i_fw_rready,
    output logic [  FW_DATA_W-1:0] o_fw_rdata,
    output logic [            1:0] o_fw_rresp,
    output logic                   o_fw_irq,

    // Configuration bus requests
    output logic                     o_cfg_wr_req,
    output cfg_wr_t                  o_cfg_wr,
    input  logic                     i_cfg_wr_grant,
    input  logic                     i_cfg_wr_refused,
    output logic                     o_cfg_rd_valid,
    output logic    [CFG_ADDR_W-1:0] o_cfg_rd_addr,
    input  logic                     i_cfg_rd_valid,
    input  logic    [CFG_DATA_W-1:0] i_cfg_rd_data,

    // Controller status and control
    input  logic       i_clear,
    input  logic       i_cc_en,
    input  logic       i_en_changed,
    input  logic       i_shn_req,
    input  logic       i_rdy,
    input  logic       i_stopping,
    input  logic       i_shutting_down,
    input  logic [1:0] i_shst,
    input  logic       i_cfs,
    input  logic       i_exc_irq,
    output logic       o_set_rdy,
    output logic       o_clr_rdy,

    // Admin mailbox
    input  logic  i_asqe_valid,
    output logic  o_asqe_ready,
    input  sqe_t  i_asqe,
    output logic  o_mbox_pop,
    output logic  o_acpl_valid,
    input  logic  i_acpl_ready,
    output acpl_t o_acpl
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [31:0] FW_ID_VALUE = 32'h424E_5631;
  localparam logic [7:0] ADDR_FW_ID = 8'h00;
  localparam logic [7:0] ADDR_FW_CTRL = 8'h04;
  localparam logic [7:0] ADDR_FW_STATUS = 8'h08;
  localparam logic [7:0] ADDR_IRQ_STATUS = 8'h0C;
  localparam logic [7:0] ADDR_IRQ_ENABLE = 8'h10;
  localparam int unsigned IRQ_BITS = 4;
  localparam int unsigned IRQ_ADMIN_SQE = 0;
  localparam int unsigned IRQ_EN_CHANGED = 1;
  localparam int unsigned IRQ_SHUTDOWN = 2;
  localparam int unsigned IRQ_EXCEPTION = 3;
  localparam int unsigned CFG_TIMEOUT = 16;
  localparam int unsigned TIMER_W = 5;

  typedef enum logic [2:0] {
    FW_IDLE,
    FW_WR_CFG,
    FW_WR_ANSWER,
    FW_BRESP,
    FW_RD_CFG,
    FW_RRESP
  } fw_state_e;

  fw_state_e                     state_r;
  logic                          aw_have_r;
  logic      [    FW_ADDR_W-1:0] aw_addr_r;
  logic                          w_have_r;
  logic      [    FW_DATA_W-1:0] w_data_r;
  logic      [  FW_DATA_W/8-1:0] w_strb_r;
  logic      [              1:0] bresp_r;
  logic      [    FW_DATA_W-1:0] rdata_r;
  logic      [              1:0] rresp_r;
  logic                          cfg_rd_valid_r;
  logic      [   CFG_ADDR_W-1:0] cfg_rd_addr_r;
  logic      [      TIMER_W-1:0] timer_r;
  logic      [IRQ_EXCEPTION-1:0] irq_status_r;
  logic      [     IRQ_BITS-1:0] irq_enable_r;
  logic                          irq_r;
  logic                          aw_take;
  logic                          w_take;
  logic                          ar_take;
  logic                          wr_start;
  logic                          wr_local;
  logic                          wr_full_word;
  logic                          rd_local;
  logic                          local_wr;
  logic      [              7:0] local_wr_addr;
  logic      [    FW_DATA_W-1:0] local_rd_data;
  logic      [    FW_DATA_W-1:0] mbox_rd_data;
  logic                          mbox_sq_push;
  logic      [     IRQ_BITS-1:0] irq_status;
  logic      [    FW_DATA_W-1:0] fw_status;

  // Accept transactions, writes ahead of reads
  assign o_fw_awready = rst_n && (state_r == FW_IDLE) && !aw_have_r;
  assign o_fw_wready = rst_n && (state_r == FW_IDLE) && !w_have_r;
  assign o_fw_arready = rst_n && (state_r == FW_IDLE) && !aw_have_r && !w_have_r &&
                        !i_fw_awvalid && !i_fw_wvalid;
  assign aw_take = i_fw_awvalid && o_fw_awready;
  assign w_take = i_fw_wvalid && o_fw_wready;
  assign ar_take = i_fw_arvalid && o_fw_arready;

  // Classify the pending access
  assign wr_start = (state_r == FW_IDLE) && aw_have_r && w_have_r;
  assign wr_local = (aw_addr_r < FW_VAL_BASE);
  assign wr_full_word = (w_strb_r == '1);
  assign rd_local = (i_fw_araddr < FW_VAL_BASE);
  assign local_wr = wr_start && wr_local && wr_full_word;
  assign local_wr_addr = {aw_addr_r[7:2], 2'b00};

  // Sequence transactions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r        <= FW_IDLE;
      aw_have_r      <= 1'b0;
      aw_addr_r      <= '0;
      w_have_r       <= 1'b0;
      w_data_r       <= '0;
      w_strb_r       <= '0;
      bresp_r        <= RESP_OKAY;
      rdata_r        <= '0;
      rresp_r        <= RESP_OKAY;
      cfg_rd_valid_r <= 1'b0;
      cfg_rd_addr_r  <= '0;
      timer_r        <= '0;
    end else begin
      cfg_rd_valid_r <= 1'b0;

      if (aw_take) begin
        aw_have_r <= 1'b1;
        aw_addr_r <= i_fw_awaddr;
      end
      if (w_take) begin
        w_have_r <= 1'b1;
        w_data_r <= i_fw_wdata;
        w_strb_r <= i_fw_wstrb;
      end

      unique case (state_r)
        FW_IDLE: begin
          if (wr_start) begin
            if (!wr_full_word) begin
              bresp_r <= RESP_SLVERR;
              state_r <= FW_BRESP;
            end else if (wr_local) begin
              bresp_r <= RESP_OKAY;
              state_r <= FW_BRESP;
            end else begin
              bresp_r <= RESP_OKAY;
              state_r <= FW_WR_CFG;
            end
          end else if (ar_take) begin
            if (rd_local) begin
              rdata_r <= local_rd_data;
              rresp_r <= RESP_OKAY;
              state_r <= FW_RRESP;
            end else begin
              cfg_rd_valid_r <= 1'b1;
              cfg_rd_addr_r  <= {i_fw_araddr[CFG_ADDR_W-1:2], 2'b00};
              timer_r        <= '0;
              state_r        <= FW_RD_CFG;
            end
          end
        end
        FW_WR_CFG: begin
          if (i_cfg_wr_grant) begin
            state_r <= FW_WR_ANSWER;
          end
        end
        // Take the owner's refusal while the write is on the bus
        FW_WR_ANSWER: begin
          bresp_r <= i_cfg_wr_refused ? RESP_SLVERR : RESP_OKAY;
          state_r <= FW_BRESP;
        end
        FW_BRESP: begin
          if (i_fw_bready) begin
            aw_have_r <= 1'b0;
            w_have_r  <= 1'b0;
            state_r   <= FW_IDLE;
          end
        end
        FW_RD_CFG: begin
          timer_r <= timer_r + 1'b1;
          if (i_cfg_rd_valid) begin
            rdata_r <= i_cfg_rd_data;
            rresp_r <= RESP_OKAY;
            state_r <= FW_RRESP;
          end else if (timer_r == TIMER_W'(CFG_TIMEOUT)) begin
            // Nobody owns the address
            rdata_r <= '0;
            rresp_r <= RESP_SLVERR;
            state_r <= FW_RRESP;
          end
        end
        FW_RRESP: begin
          if (i_fw_rready) begin
            state_r <= FW_IDLE;
          end
        end
        default: begin
          state_r <= FW_IDLE;
        end
      endcase
    end
  end

  assign o_fw_bvalid = rst_n && (state_r == FW_BRESP);
  assign o_fw_bresp = bresp_r;
  assign o_fw_rvalid = rst_n && (state_r == FW_RRESP);
  assign o_fw_rdata = rdata_r;
  assign o_fw_rresp = rresp_r;

  // Request bus transfers
  assign o_cfg_wr_req = (state_r == FW_WR_CFG);
  assign o_cfg_wr.addr = {aw_addr_r[CFG_ADDR_W-1:2], 2'b00};
  assign o_cfg_wr.data = w_data_r;
  assign o_cfg_rd_valid = cfg_rd_valid_r && rst_n;
  assign o_cfg_rd_addr = cfg_rd_addr_r;

  // Pulse RDY control
  assign o_set_rdy = local_wr && (local_wr_addr == ADDR_FW_CTRL) && w_data_r[0];
  assign o_clr_rdy = local_wr && (local_wr_addr == ADDR_FW_CTRL) && w_data_r[1];

  // Collect interrupt status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      if (local_wr && (local_wr_addr == ADDR_IRQ_STATUS)) begin
        irq_status_r <= irq_status_r & ~w_data_r[IRQ_EXCEPTION-1:0];
      end
      if (mbox_sq_push) begin
        irq_status_r[IRQ_ADMIN_SQE] <= 1'b1;
      end
      if (i_en_changed) begin
        irq_status_r[IRQ_EN_CHANGED] <= 1'b1;
      end
      if (i_shn_req) begin
        irq_status_r[IRQ_SHUTDOWN] <= 1'b1;
      end
      if (local_wr && (local_wr_addr == ADDR_IRQ_ENABLE)) begin
        irq_enable_r <= w_data_r[IRQ_BITS-1:0];
      end
      irq_r <= |(irq_status & irq_enable_r);
    end
  end

  assign irq_status = {i_exc_irq, irq_status_r};
  assign o_fw_irq   = irq_r;

  // Select local read data
  assign fw_status  = {25'd0, i_cfs, i_shst, i_shutting_down, i_stopping, i_rdy, i_cc_en};

  always_comb begin
    unique case ({
      i_fw_araddr[7:2], 2'b00
    })
      ADDR_FW_ID:      local_rd_data = FW_ID_VALUE;
      ADDR_FW_STATUS:  local_rd_data = fw_status;
      ADDR_IRQ_STATUS: local_rd_data = 32'(irq_status);
      ADDR_IRQ_ENABLE: local_rd_data = 32'(irq_enable_r);
      default:         local_rd_data = mbox_rd_data;
    endcase
  end

  bnv_mailbox u_mailbox (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_clear     (i_clear),
      .i_asqe_valid(i_asqe_valid),
      .o_asqe_ready(o_asqe_ready),
      .i_asqe      (i_asqe),
      .o_acpl_valid(o_acpl_valid),
      .i_acpl_ready(i_acpl_ready),
      .o_acpl      (o_acpl),
      .i_wr_valid  (local_wr),
      .i_wr_addr   (local_wr_addr),
      .i_wr_data   (w_data_r),
      .i_rd_addr   ({i_fw_araddr[7:2], 2'b00}),
      .o_rd_data   (mbox_rd_data),
      .o_sq_push   (mbox_sq_push),
      .o_sq_pop    (o_mbox_pop)
  );

`ifndef SYNTHESIS
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_fw_bvalid && !i_fw_bready |=> o_fw_bvalid && $stable(
      o_fw_bresp
  ));
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_fw_rvalid && !i_fw_rready |=> o_fw_rvalid && $stable(
      o_fw_rdata
  ));
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_take && (aw_take || w_take)));
  a_refusal_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_cfg_wr_refused |-> (state_r == FW_WR_ANSWER));
  a_cfg_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_cfg_rd_valid |-> (state_r == FW_RD_CFG));
`endif

endmodule
