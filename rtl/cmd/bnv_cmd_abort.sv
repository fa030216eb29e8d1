// Abort request from firmware

module bnv_cmd_abort
  import bnv_pkg::*;
#(
    parameter int unsigned QUEUES = NUM_QUEUES
) (
    input logic clk,
    input logic rst_n,

    // Control, of which enable, stop and clear are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    input logic [QUEUES-1:0] i_sq_enabled,

    // Key table lookup
    input logic i_key_free,
    output logic o_key_claim,
    output logic o_key_read,
    output logic [QID_W-1:0] o_key_sqid,
    output logic [CID_W-1:0] o_key_cid,
    input logic i_key_hit,
    input logic [TAG_W-1:0] i_key_tag,

    // Completion stage
    output logic [TAG_W-1:0] o_query_tag,
    input logic i_query_hit,
    input logic i_fail_end_valid,
    input logic [TAG_W-1:0] i_fail_end_tag,
    input logic i_done_end_valid,
    input logic [TAG_W-1:0] i_done_end_tag,

    // Probes of the validator, the dispatch queue and the scheduler
    output logic o_probe_arm,
    input logic i_probe_ready,
    output logic o_probe_valid,
    output logic o_probe_cancel,
    output logic [TAG_W-1:0] o_probe_tag,
    input logic i_probe_hit,
    input logic i_probe_marked,
    input logic i_cancel_ready,
    input logic i_cancel_rsp_valid,
    input cancel_rsp_e i_cancel_rsp
);

  localparam logic [CFG_ADDR_W-1:0] ABORT_ADDR = 16'h0104;
  localparam logic [CFG_ADDR_W-1:0] STATUS_ADDR = 16'h0108;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned Q_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;

  // Give up probing here, so that the answer still comes within 64 cycles
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(48);

  typedef enum logic [2:0] {
    AB_IDLE,
    AB_LOOKUP,
    AB_COMPARE,
    AB_TAG,
    AB_PROBE,
    AB_WAIT
  } abort_state_e;

  abort_state_e state_r;
  logic busy_r;
  logic done_r;
  logic not_aborted_r;
  logic [QID_W-1:0] sqid_r;
  logic [CID_W-1:0] cid_r;
  logic [TAG_W-1:0] tag_r;
  logic [AGE_W-1:0] age_r;
  logic ended_r;

  logic start;
  logic stopping;
  logic sqid_bad;
  logic ended_now;
  logic finish;
  logic finish_value;

  assign start = i_cfg_wr_valid && (i_cfg_wr.addr == ABORT_ADDR) && !busy_r;
  assign stopping = i_ctrl.stop || !i_ctrl.enable;
  assign sqid_bad = (sqid_r == '0) || (32'(sqid_r) >= QUEUES) ||
                    !i_sq_enabled[(32'(sqid_r) < QUEUES) ? Q_W'(sqid_r) : '0];

  // Claim the key RAM port for the whole lookup, and read the key set once the key stage is
  // empty
  assign o_key_claim = (state_r == AB_LOOKUP);
  assign o_key_read = (state_r == AB_LOOKUP) && !stopping && !sqid_bad && (age_r < AGE_LIMIT) &&
                      i_key_free;
  assign o_key_sqid = sqid_r;
  assign o_key_cid = cid_r;

  // Check the completion stage once the tag is registered
  assign o_query_tag = tag_r;

  // Notice the command entering the completion stage
  assign ended_now = (i_fail_end_valid && (i_fail_end_tag == tag_r)) ||
                     (i_done_end_valid && (i_done_end_tag == tag_r));

  // Let the dispatch queue load the flags of the tag, then probe the validator, the queue and
  // the scheduler together. A command whose end enters the completion stage in this cycle is
  // in neither the validator nor the queue, so only the cancel to the scheduler waits for
  // that check, which keeps the command end ports off the probe paths.
  assign o_probe_arm = (state_r == AB_TAG);
  assign o_probe_valid = (state_r == AB_PROBE) && !stopping && !ended_r && (age_r < AGE_LIMIT) &&
                         i_cancel_ready && i_probe_ready;
  assign o_probe_cancel = o_probe_valid && !ended_now;
  assign o_probe_tag = tag_r;

  // Decide the answer
  always_comb begin
    finish = 1'b0;
    finish_value = 1'b1;
    unique case (state_r)
      AB_LOOKUP: begin
        finish = stopping || sqid_bad || (age_r >= AGE_LIMIT);
      end
      AB_COMPARE: begin
        finish = stopping || !i_key_hit;
      end
      AB_TAG: begin
        finish = stopping || i_query_hit || ended_now;
      end
      AB_PROBE: begin
        if (stopping || ended_r || ended_now || (age_r >= AGE_LIMIT)) begin
          finish = 1'b1;
        end else if (o_probe_valid && i_probe_marked) begin
          finish = 1'b1;
        end else if (o_probe_valid && i_probe_hit) begin
          finish = 1'b1;
          finish_value = 1'b0;
        end
      end
      AB_WAIT: begin
        if (stopping) begin
          finish = 1'b1;
        end else if (i_cancel_rsp_valid) begin
          if (i_cancel_rsp == CANCEL_DONE) begin
            finish = 1'b1;
            finish_value = 1'b0;
          end else if (i_cancel_rsp == CANCEL_STARTED) begin
            finish = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= AB_IDLE;
      busy_r <= 1'b0;
      done_r <= 1'b0;
      not_aborted_r <= 1'b0;
      age_r <= '0;
      ended_r <= 1'b0;
    end else if (i_ctrl.clear) begin
      state_r <= AB_IDLE;
      busy_r  <= 1'b0;
      if (busy_r) begin
        done_r <= 1'b1;
        not_aborted_r <= 1'b1;
      end
    end else if (start) begin
      state_r <= AB_LOOKUP;
      busy_r <= 1'b1;
      done_r <= 1'b0;
      not_aborted_r <= 1'b0;
      age_r <= '0;
      ended_r <= 1'b0;
    end else if (finish) begin
      state_r <= AB_IDLE;
      busy_r <= 1'b0;
      done_r <= 1'b1;
      not_aborted_r <= finish_value;
    end else begin
      if (busy_r && (age_r != '1)) begin
        age_r <= age_r + 1'b1;
      end
      if (ended_now && ((state_r == AB_PROBE) || (state_r == AB_WAIT))) begin
        ended_r <= 1'b1;
      end
      unique case (state_r)
        AB_LOOKUP: begin
          if (o_key_read) begin
            state_r <= AB_COMPARE;
          end
        end
        AB_COMPARE: begin
          state_r <= AB_TAG;
        end
        AB_TAG: begin
          state_r <= AB_PROBE;
        end
        AB_PROBE: begin
          if (o_probe_valid) begin
            state_r <= AB_WAIT;
          end
        end
        AB_WAIT: begin
          if (i_cancel_rsp_valid) begin
            state_r <= AB_PROBE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sqid_r <= '0;
      cid_r  <= '0;
    end else if (start) begin
      sqid_r <= i_cfg_wr.data[QID_W-1:0];
      cid_r  <= i_cfg_wr.data[16+:CID_W];
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == AB_COMPARE) begin
      tag_r <= i_key_tag;
    end
  end

  // Answer register reads one cycle after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_cfg_rd_data <= '0;
    end else if (i_cfg_rd_valid && (i_cfg_rd_addr == ABORT_ADDR)) begin
      o_cfg_rd_data <= {cid_r, 8'b0, sqid_r};
    end else if (i_cfg_rd_valid && (i_cfg_rd_addr == STATUS_ADDR)) begin
      o_cfg_rd_data <= {29'b0, not_aborted_r, done_r, busy_r};
    end else begin
      o_cfg_rd_data <= '0;
    end
  end

`ifndef SYNTHESIS
  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) busy_r == (state_r != AB_IDLE));
  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy_r |-> age_r < AGE_W'(63));
  a_probe_known_tag :
  assert property (@(posedge clk) disable iff (!rst_n) o_probe_valid |-> !ended_r);
  a_no_hit_on_end :
  assert property (@(posedge clk) disable iff (!rst_n) o_probe_valid && ended_now |-> !i_probe_hit);
  a_hit_or_marked :
  assert property (@(posedge clk) disable iff (!rst_n) o_probe_valid |-> !(i_probe_hit && i_probe_marked));
`endif

endmodule
