// Controller enable, disable and shutdown sequencing

module bnv_ctrl_fsm
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Controller configuration from BAR0
    input logic         i_cc_en,
    input logic         i_shn_req,
    input logic [ 11:0] i_asqs,
    input logic [ 11:0] i_acqs,
    input logic [63:12] i_asq,
    input logic [63:12] i_acq,

    // Firmware control
    input logic i_set_rdy,
    input logic i_clr_rdy,

    // Unit status
    input logic i_idle,
    input logic i_flush_done,

    // Admin queue forwarding on the configuration bus
    output logic    o_cfg_wr_valid,
    output cfg_wr_t o_cfg_wr,

    // Status
    output ctrl_t       o_ctrl,
    output logic        o_rdy,
    output logic  [1:0] o_shst,
    output logic        o_stopping,
    output logic        o_shutting_down
);

  localparam int unsigned FWD_WORDS = 8;
  localparam int unsigned FWD_IDX_W = 3;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = 2;

  localparam logic [1:0] SHST_NORMAL = 2'b00;
  localparam logic [1:0] SHST_BUSY = 2'b01;
  localparam logic [1:0] SHST_DONE = 2'b10;

  typedef enum logic [2:0] {
    ST_DISABLED,
    ST_ENABLING,
    ST_ENABLED,
    ST_STOPPING,
    ST_CLEARING
  } state_e;

  typedef enum logic [2:0] {
    SH_NONE,
    SH_WAIT_IDLE,
    SH_FLUSH,
    SH_WAIT_FLUSH,
    SH_DONE
  } sh_state_e;

  state_e                    state_r;
  state_e                    state_nxt;
  sh_state_e                 sh_state_r;
  sh_state_e                 sh_state_nxt;
  logic                      rdy_r;
  logic                      rdy_nxt;
  logic                      rdy_pending_r;
  logic                      rdy_pending_nxt;
  logic                      shn_pending_r;
  logic                      shn_pending_nxt;
  logic                      idle_r;
  logic      [ SETTLE_W-1:0] settle_r;
  logic      [ SETTLE_W-1:0] settle_nxt;
  logic      [FWD_IDX_W-1:0] fwd_idx_r;
  logic      [FWD_IDX_W-1:0] fwd_idx_nxt;
  logic                      settled;
  logic                      fwd_valid;
  cfg_wr_t                   fwd_word;

  // Idle is sampled a few cycles after stop or shutdown rises, so that a unit
  // that was starting work in the same cycle has had time to report it.
  assign settled = (settle_r == SETTLE_W'(SETTLE_CYCLES)) && idle_r;

  // Pick the admin queue word, CQ entry 0 ahead of SQ entry 0
  always_comb begin
    fwd_word = '0;
    unique case (fwd_idx_r)
      3'd0: begin
        fwd_word.addr = FW_CQT_BASE + 16'h0;
        fwd_word.data = {i_acq[31:12], 12'h000};
      end
      3'd1: begin
        fwd_word.addr = FW_CQT_BASE + 16'h4;
        fwd_word.data = i_acq[63:32];
      end
      3'd2: begin
        fwd_word.addr = FW_CQT_BASE + 16'h8;
        fwd_word.data = {7'd0, 1'b1, 8'h00, 4'd0, i_acqs};
      end
      3'd3: begin
        fwd_word.addr = FW_CQT_BASE + 16'hC;
        fwd_word.data = 32'h1;
      end
      3'd4: begin
        fwd_word.addr = FW_SQT_BASE + 16'h0;
        fwd_word.data = {i_asq[31:12], 12'h000};
      end
      3'd5: begin
        fwd_word.addr = FW_SQT_BASE + 16'h4;
        fwd_word.data = i_asq[63:32];
      end
      3'd6: begin
        fwd_word.addr = FW_SQT_BASE + 16'h8;
        fwd_word.data = {6'd0, 2'b00, 8'h00, 4'd0, i_asqs};
      end
      default: begin
        fwd_word.addr = FW_SQT_BASE + 16'hC;
        fwd_word.data = 32'h1;
      end
    endcase
  end

  assign fwd_valid = (state_r == ST_ENABLING);

  // Step the controller state
  always_comb begin
    state_nxt   = state_r;
    fwd_idx_nxt = fwd_idx_r;
    settle_nxt  = settle_r;
    rdy_nxt     = rdy_r;

    unique case (state_r)
      ST_DISABLED: begin
        if (i_cc_en) begin
          state_nxt   = ST_ENABLING;
          fwd_idx_nxt = '0;
        end
      end
      ST_ENABLING: begin
        fwd_idx_nxt = fwd_idx_r + 1'b1;
        if (fwd_idx_r == FWD_IDX_W'(FWD_WORDS - 1)) begin
          state_nxt = ST_ENABLED;
        end
      end
      ST_ENABLED: begin
        if (!i_cc_en) begin
          state_nxt  = ST_STOPPING;
          settle_nxt = '0;
        end else if ((sh_state_r == SH_NONE) && shn_pending_r) begin
          // Shutdown reuses the settle counter
          settle_nxt = '0;
        end else if ((sh_state_r == SH_WAIT_IDLE) && (settle_r != SETTLE_W'(SETTLE_CYCLES))) begin
          settle_nxt = settle_r + 1'b1;
        end
      end
      ST_STOPPING: begin
        if (settle_r != SETTLE_W'(SETTLE_CYCLES)) begin
          settle_nxt = settle_r + 1'b1;
        end
        if (settled) begin
          state_nxt = ST_CLEARING;
        end
      end
      ST_CLEARING: begin
        state_nxt = ST_DISABLED;
        rdy_nxt   = 1'b0;
      end
      default: begin
        state_nxt = ST_DISABLED;
      end
    endcase

    // Hold an early SET_RDY until the admin queues are forwarded
    rdy_pending_nxt = rdy_pending_r && (state_r == ST_ENABLING);
    if (i_set_rdy && (state_r == ST_ENABLING)) begin
      rdy_pending_nxt = 1'b1;
    end
    if ((i_set_rdy && (state_r == ST_ENABLED) && i_cc_en) ||
        (rdy_pending_r && (state_nxt == ST_ENABLED) && i_cc_en)) begin
      rdy_nxt = 1'b1;
    end
    if (i_clr_rdy) begin
      rdy_nxt         = 1'b0;
      rdy_pending_nxt = 1'b0;
    end

  end

  // Step the shutdown state
  always_comb begin
    sh_state_nxt    = sh_state_r;
    shn_pending_nxt = shn_pending_r;

    if (i_shn_req && i_cc_en) begin
      shn_pending_nxt = 1'b1;
    end

    unique case (sh_state_r)
      SH_NONE: begin
        if ((state_r == ST_ENABLED) && shn_pending_r) begin
          sh_state_nxt    = SH_WAIT_IDLE;
          shn_pending_nxt = 1'b0;
        end
      end
      SH_WAIT_IDLE: begin
        if ((state_r == ST_ENABLED) && i_cc_en && settled) begin
          sh_state_nxt = SH_FLUSH;
        end
      end
      SH_FLUSH: begin
        sh_state_nxt = SH_WAIT_FLUSH;
      end
      SH_WAIT_FLUSH: begin
        if (i_flush_done) begin
          sh_state_nxt = SH_DONE;
        end
      end
      SH_DONE: begin
      end
      default: begin
        sh_state_nxt = SH_NONE;
      end
    endcase

    // A controller reset ends any shutdown and drops a request not yet started
    if (state_r == ST_CLEARING) begin
      sh_state_nxt    = SH_NONE;
      shn_pending_nxt = 1'b0;
    end
  end

  // Register the state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r       <= ST_DISABLED;
      sh_state_r    <= SH_NONE;
      rdy_r         <= 1'b0;
      rdy_pending_r <= 1'b0;
      shn_pending_r <= 1'b0;
      idle_r        <= 1'b0;
      settle_r      <= '0;
      fwd_idx_r     <= '0;
    end else begin
      state_r       <= state_nxt;
      sh_state_r    <= sh_state_nxt;
      rdy_r         <= rdy_nxt;
      rdy_pending_r <= rdy_pending_nxt;
      shn_pending_r <= shn_pending_nxt;
      idle_r        <= i_idle;
      settle_r      <= settle_nxt;
      fwd_idx_r     <= fwd_idx_nxt;
    end
  end

  // Drive the controller state
  assign o_cfg_wr_valid = fwd_valid;
  assign o_cfg_wr = fwd_word;

  assign o_ctrl.enable = (state_r == ST_ENABLED);
  assign o_ctrl.stop = (state_r == ST_STOPPING) || (state_r == ST_CLEARING);
  assign o_ctrl.clear = (state_r == ST_CLEARING);
  assign o_ctrl.shutdown = (sh_state_r != SH_NONE);
  assign o_ctrl.flush = (sh_state_r == SH_FLUSH);
  assign o_ctrl.ready = rdy_r;

  assign o_rdy = rdy_r;
  assign o_stopping = o_ctrl.stop;
  assign o_shutting_down = (sh_state_r == SH_WAIT_IDLE) || (sh_state_r == SH_FLUSH) ||
                           (sh_state_r == SH_WAIT_FLUSH);

  always_comb begin
    unique case (sh_state_r)
      SH_NONE: o_shst = SHST_NORMAL;
      SH_DONE: o_shst = SHST_DONE;
      default: o_shst = SHST_BUSY;
    endcase
  end

`ifndef SYNTHESIS
  a_clear_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) o_ctrl.clear |=> !o_ctrl.clear);
  a_clear_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) o_ctrl.clear |-> o_ctrl.stop);
  a_clear_drops_rdy :
  assert property (@(posedge clk) disable iff (!rst_n) o_ctrl.clear |=> !o_ctrl.ready);
  a_enable_not_stop :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_ctrl.enable && o_ctrl.stop));
  a_flush_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) o_ctrl.flush |=> !o_ctrl.flush);
  a_ready_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_ctrl.ready |-> (o_ctrl.enable || o_ctrl.stop));
`endif

endmodule
