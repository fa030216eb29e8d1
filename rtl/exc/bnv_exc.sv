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
    input hwr_id_t i_wr_err_id,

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

  localparam int unsigned ERRLOG_DEPTH = 16;
  localparam int unsigned ERRLOG_CNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int unsigned EVT_BITS = $bits(exc_evt_t);
  localparam int unsigned EVT_INC_W = $clog2(EVT_BITS + 1);
  localparam int unsigned EVT_COUNT_W = 32;
  localparam logic [31:0] WD_TIMEOUT_RESET = 32'h0100_0000;
  localparam int unsigned RANGE_LSB = 6;

  // Register offsets within the exception range
  localparam logic [5:0] REG_WD_TIMEOUT = 6'h00;
  localparam logic [5:0] REG_ERRLOG_COUNT = 6'h04;
  localparam logic [5:0] REG_ERRLOG_W0 = 6'h08;
  localparam logic [5:0] REG_ERRLOG_W1 = 6'h0C;
  localparam logic [5:0] REG_ERRLOG_LBA_LO = 6'h10;
  localparam logic [5:0] REG_ERRLOG_LBA_HI = 6'h14;
  localparam logic [5:0] REG_ERRLOG_POP = 6'h18;
  localparam logic [5:0] REG_EVENT_STATUS = 6'h1C;
  localparam logic [5:0] REG_EVENT_ENABLE = 6'h20;
  localparam logic [5:0] REG_EVENT_COUNT = 6'h24;

  logic                        cfg_wr_hit;
  logic     [             5:0] cfg_wr_reg;
  logic                        cfg_rd_hit;
  logic     [             5:0] cfg_rd_reg;
  logic     [            31:0] wd_timeout_r;
  logic     [    EVT_BITS-1:0] evt_status_r;
  logic     [    EVT_BITS-1:0] evt_enable_r;
  logic     [   EVT_INC_W-1:0] evt_inc_r;
  logic     [ EVT_COUNT_W-1:0] evt_count_r;
  logic     [   EVT_COUNT_W:0] evt_sum;
  logic                        cfs_r;
  logic                        irq_r;
  logic                        rd_valid_r;
  logic     [  CFG_DATA_W-1:0] rd_data_r;
  logic     [  CFG_DATA_W-1:0] rd_data;
  logic     [    EVT_BITS-1:0] evt_bits;
  exc_evt_t                    evt_merged;
  logic     [   EVT_INC_W-1:0] evt_inc;
  logic                        err_push;
  log_rec_t                    err_rec;
  log_rec_t                    cmd_err_rec;
  log_rec_t                    wr_err_rec;
  logic                        wr_err_pend_r;
  logic                        wr_err_take;
  hwr_id_t                     wr_err_id_r;
  logic                        errlog_pop;
  logic                        errlog_ovf_clear;
  log_rec_t                    errlog_head;
  logic     [ERRLOG_CNT_W-1:0] errlog_count;
  logic                        errlog_overflow;

  // Decode the configuration bus
  assign cfg_wr_hit = i_cfg_wr_valid &&
      (i_cfg_wr.addr[CFG_ADDR_W-1:RANGE_LSB] == FW_EXC_BASE[CFG_ADDR_W-1:RANGE_LSB]);
  assign cfg_wr_reg = {i_cfg_wr.addr[5:2], 2'b00};
  assign cfg_rd_hit = i_cfg_rd_valid &&
      (i_cfg_rd_addr[CFG_ADDR_W-1:RANGE_LSB] == FW_EXC_BASE[CFG_ADDR_W-1:RANGE_LSB]);
  assign cfg_rd_reg = {i_cfg_rd_addr[5:2], 2'b00};

  assign errlog_pop = cfg_wr_hit && (cfg_wr_reg == REG_ERRLOG_POP);
  assign errlog_ovf_clear = cfg_wr_hit && (cfg_wr_reg == REG_ERRLOG_COUNT) && i_cfg_wr.data[31];

  // Error records are always taken
  assign o_err_ready = rst_n;

  // Build the record of a posted-write error from the write that failed.
  // It waits while a command record is pushed, and later errors merge into a waiting one.
  assign wr_err_take = i_evt.host_wr_err && (!wr_err_pend_r || !i_err_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_err_pend_r <= 1'b0;
      wr_err_id_r   <= '0;
    end else begin
      wr_err_pend_r <= i_evt.host_wr_err || (wr_err_pend_r && i_err_valid);
      if (wr_err_take) begin
        wr_err_id_r <= i_wr_err_id;
      end
    end
  end

  // Name the command of a CQE, the vector of a message, the address of data
  always_comb begin
    wr_err_rec = '0;
    wr_err_rec.rec.status = ST_DATA_XFER_ERROR;
    wr_err_rec.kind = wr_err_id_r.kind;
    if (wr_err_id_r.kind == HWR_DATA) begin
      wr_err_rec.rec.sqid = '1;
      wr_err_rec.rec.cid  = '1;
      wr_err_rec.rec.lba  = {wr_err_id_r.info, 5'd0};
    end else begin
      wr_err_rec.rec.sqid = wr_err_id_r.info[23:16];
      wr_err_rec.rec.cid  = wr_err_id_r.info[15:0];
      wr_err_rec.index    = wr_err_id_r.info[31:24];
    end
  end

  always_comb begin
    cmd_err_rec      = '0;
    cmd_err_rec.rec  = i_err;
    cmd_err_rec.kind = HWR_NONE;
  end

  assign err_push = (i_err_valid && o_err_ready) || wr_err_pend_r;
  assign err_rec  = i_err_valid ? cmd_err_rec : wr_err_rec;

  bnv_exc_errlog #(
      .DEPTH(ERRLOG_DEPTH)
  ) u_errlog (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_push          (err_push),
      .i_rec           (err_rec),
      .i_pop           (errlog_pop),
      .i_overflow_clear(errlog_ovf_clear),
      .o_head          (errlog_head),
      .o_count         (errlog_count),
      .o_overflow      (errlog_overflow)
  );

  // Count event pulses
  // Raise be_timeout here when a watchdog report is taken
  always_comb begin
    evt_merged = i_evt;
    evt_merged.be_timeout = i_evt.be_timeout || (o_wd_timeout_valid && i_wd_timeout_ready);
  end

  assign evt_bits = evt_merged;

  always_comb begin
    evt_inc = '0;
    for (int b = 0; b < EVT_BITS; b++) begin
      evt_inc = evt_inc + EVT_INC_W'(evt_bits[b]);
    end
  end

  assign evt_sum = {1'b0, evt_count_r} + (EVT_COUNT_W + 1)'(evt_inc_r);

  // Update registers, event status and CFS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wd_timeout_r <= WD_TIMEOUT_RESET;
      evt_status_r <= '0;
      evt_enable_r <= '0;
      evt_inc_r    <= '0;
      evt_count_r  <= '0;
      cfs_r        <= 1'b0;
      irq_r        <= 1'b0;
    end else begin
      if (cfg_wr_hit && (cfg_wr_reg == REG_WD_TIMEOUT)) begin
        wd_timeout_r <= i_cfg_wr.data;
      end
      if (cfg_wr_hit && (cfg_wr_reg == REG_EVENT_ENABLE)) begin
        evt_enable_r <= i_cfg_wr.data[EVT_BITS-1:0];
      end

      // A new event wins over a clear of the same bit
      if (cfg_wr_hit && (cfg_wr_reg == REG_EVENT_STATUS)) begin
        evt_status_r <= (evt_status_r & ~i_cfg_wr.data[EVT_BITS-1:0]) | evt_bits;
      end else begin
        evt_status_r <= evt_status_r | evt_bits;
      end

      evt_inc_r   <= evt_inc;
      evt_count_r <= evt_sum[EVT_COUNT_W] ? '1 : evt_sum[EVT_COUNT_W-1:0];

      // The controller reset clears CFS even against an error in the same cycle
      if (i_ctrl.clear) begin
        cfs_r <= 1'b0;
      end else if (i_evt.host_wr_err || i_evt.host_fetch_err) begin
        cfs_r <= 1'b1;
      end

      irq_r <= (errlog_count != '0) || |(evt_status_r & evt_enable_r);
    end
  end

  assign o_cfs = cfs_r;
  assign o_irq = irq_r;

  // Answer reads one cycle after the request
  always_comb begin
    unique case (cfg_rd_reg)
      REG_WD_TIMEOUT:    rd_data = wd_timeout_r;
      REG_ERRLOG_COUNT:  rd_data = {errlog_overflow, 31'(errlog_count)};
      REG_ERRLOG_W0:     rd_data = {errlog_head.rec.cid, errlog_head.index, errlog_head.rec.sqid};
      REG_ERRLOG_W1: begin
        rd_data = {
          6'd0,
          errlog_head.kind,
          3'd0,
          errlog_head.rec.ns,
          errlog_head.rec.status.dnr,
          errlog_head.rec.status.more,
          3'd0,
          errlog_head.rec.status.sct,
          errlog_head.rec.status.sc
        };
      end
      REG_ERRLOG_LBA_LO: rd_data = errlog_head.rec.lba[31:0];
      REG_ERRLOG_LBA_HI: rd_data = errlog_head.rec.lba[63:32];
      REG_EVENT_STATUS:  rd_data = 32'(evt_status_r);
      REG_EVENT_ENABLE:  rd_data = 32'(evt_enable_r);
      REG_EVENT_COUNT:   rd_data = evt_count_r;
      default:           rd_data = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_r <= 1'b0;
      rd_data_r  <= '0;
    end else begin
      rd_valid_r <= cfg_rd_hit;
      rd_data_r  <= cfg_rd_hit ? rd_data : '0;
    end
  end

  assign o_cfg_rd_valid = rd_valid_r;
  assign o_cfg_rd_data  = rd_data_r;

  // Watch back-end requests
  bnv_exc_wdog u_wdog (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_clear        (i_ctrl.clear),
      .i_timeout      (wd_timeout_r),
      .i_arm_valid    (i_wd_arm_valid),
      .i_arm_slot     (i_wd_arm_slot),
      .i_disarm_valid (i_wd_disarm_valid),
      .i_disarm_slot  (i_wd_disarm_slot),
      .o_timeout_valid(o_wd_timeout_valid),
      .i_timeout_ready(i_wd_timeout_ready),
      .o_timeout_slot (o_wd_timeout_slot)
  );

  // Only the controller reset pulse and word addresses are used here
  logic unused_inputs;
  assign unused_inputs = ^{
    i_ctrl.enable, i_ctrl.stop, i_ctrl.shutdown, i_ctrl.flush, i_ctrl.ready, i_cfg_rd_addr[1:0]
  };

`ifndef SYNTHESIS
  a_rd_answer_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !o_cfg_rd_valid |-> (o_cfg_rd_data == '0));
  a_cfs_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_evt.host_wr_err || i_evt.host_fetch_err) && !i_ctrl.clear |=> o_cfs);
  a_wr_err_named :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_evt.host_wr_err |-> i_wr_err_id.kind != HWR_NONE);
  a_wr_err_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_err_pend_r && !i_err_valid |-> err_push && err_rec.kind != HWR_NONE);
  a_err_never_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) o_err_ready);
`endif

endmodule
