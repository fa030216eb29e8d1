// Dataset Management engine

module bnv_trk_dsm
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Limits and tables
    input logic [7:0] i_dmrl,
    input logic [31:0] i_dmrsl,
    input logic [63:0] i_dmsl,
    input logic i_variants,
    input logic [15:0][31:0] i_rule_mask,
    input logic [15:0][31:0] i_rule_value,
    input logic [7:0][GLBA_W-1:0] i_ro_start,
    input logic [7:0][GLBA_W-1:0] i_ro_end,

    // Jobs
    input  logic      i_dsm_valid,
    output logic      o_dsm_ready,
    input  dsm_job_t  i_dsm,
    output logic      o_done_valid,
    input  logic      i_done_ready,
    output dsm_done_t o_done,

    // Range list reads
    output logic                 o_drd_valid,
    input  logic                 i_drd_ready,
    output buf_rd_t              o_drd,
    input  logic                 i_drd_rvalid,
    input  logic    [DATA_W-1:0] i_drd_rdata,

    // Hints and inserts
    output logic  o_hint_valid,
    input  logic  i_hint_ready,
    output hint_t o_hint,
    output logic  o_ins_valid,
    input  logic  i_ins_ready,
    output pop_t  o_ins,
    input  logic  i_dealloc_accepted,

    output logic o_busy
);

  localparam int unsigned RET_DEPTH = 4;
  localparam int unsigned REM_W = 41;

  typedef enum logic [2:0] {
    S_IDLE,
    S_PASS1,
    S_PASS2,
    S_DRAIN,
    S_DONE
  } state_e;

  state_e state_r;
  // The slot generation of a job is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dsm_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  status_t status_r;

  // Word reads with room reserved for every return
  logic [WORD_W-1:0] rd_word_r;
  logic [WORD_W-1:0] last_word;
  logic rd_active_r;
  logic [2:0] rd_inflight_r;
  logic ret_valid;
  logic [DATA_W-1:0] ret_word;
  logic ret_pop;
  logic [$clog2(RET_DEPTH+1)-1:0] ret_count;
  logic rd_issue;
  logic ret_room_unused;

  assign last_word = WORD_W'(job_r.nr >> 1);
  assign o_drd_valid = rd_active_r && ((32'(rd_inflight_r) + 32'(ret_count)) < RET_DEPTH);
  assign o_drd.slot = job_r.slot;
  assign o_drd.word = rd_word_r;
  assign rd_issue = o_drd_valid && i_drd_ready;

  bnv_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(RET_DEPTH)
  ) u_ret (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(i_drd_rvalid),
      .o_ready(ret_room_unused),
      .i_data (i_drd_rdata),
      .o_valid(ret_valid),
      .i_ready(ret_pop),
      .o_data (ret_word),
      .o_count(ret_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_inflight_r <= '0;
    end else begin
      rd_inflight_r <= rd_inflight_r + 3'(rd_issue) - 3'(i_drd_rvalid);
    end
  end

  // Range pipeline, one range a cycle
  logic adv;
  logic feed;
  logic feed_half_r;
  logic [7:0] feed_index_r;
  logic feed_active_r;
  logic [127:0] feed_range;

  assign feed_range = feed_half_r ? ret_word[255:128] : ret_word[127:0];
  assign feed = feed_active_r && ret_valid && adv;
  assign ret_pop = feed && (feed_half_r || (feed_index_r == job_r.nr));

  // Range count and range size limits
  logic s0_valid_r;
  logic s0_last_r;
  logic s0_in_count_r;
  logic [31:0] s0_len_r;
  logic [31:0] s0_size_r;
  logic [63:0] s0_slba_r;
  logic [31:0] s0_cattr_r;

  // Total size limit
  logic s1_valid_r;
  logic s1_last_r;
  logic [31:0] s1_clip_r;
  logic s1_excluded_r;
  logic [63:0] s1_slba_r;
  logic [31:0] s1_cattr_r;
  logic [REM_W-1:0] remain_r;

  // Sums and attribute rules
  logic s2_valid_r;
  logic s2_last_r;
  logic [31:0] s2_clip_r;
  logic s2_excluded_r;
  logic [63:0] s2_slba_r;
  logic [32:0] s2_end_low_r;
  logic [GLBA_W-1:0] s2_gstart_r;
  logic s2_conflict_r;

  // Range ends
  logic s3_valid_r;
  logic s3_last_r;
  logic [31:0] s3_clip_r;
  logic s3_excluded_r;
  logic [63:0] s3_slba_r;
  logic [63:0] s3_end_r;
  logic [GLBA_W-1:0] s3_gstart_r;
  logic [END_W-1:0] s3_gend_r;
  logic s3_conflict_r;

  // Namespace size and read-only ranges
  logic s4_valid_r;
  logic s4_last_r;
  logic [31:0] s4_clip_r;
  logic s4_excluded_r;
  logic [63:0] s4_slba_r;
  logic [31:0] s4_cattr_r;
  logic [31:0] s3_cattr_r;
  logic [31:0] s2_cattr_r;
  logic [GLBA_W-1:0] s4_gstart_r;
  logic [END_W-1:0] s4_gend_r;
  logic s4_conflict_r;
  logic s4_range_err_r;
  logic s4_read_only_r;

  logic s0_in_count;
  logic [31:0] s0_size;
  logic [REM_W:0] remain_diff;
  logic [31:0] s1_clip;
  logic s1_excluded;
  logic s2_conflict;
  logic s4_range_err;
  logic s4_read_only;
  logic unlimited_total;

  assign s0_in_count = (i_dmrl == '0) || (feed_index_r < i_dmrl);
  assign s0_size = ((i_dmrsl != '0) && (feed_range[63:32] > i_dmrsl)) ? i_dmrsl : feed_range[63:32];
  assign unlimited_total = (i_dmsl == '0) || (i_dmsl[63:REM_W] != '0);

  // Blocks count against the total limit by their clipped lengths
  always_comb begin
    remain_diff = {1'b0, remain_r} - (REM_W + 1)'(s0_size_r);
    if (!s0_in_count_r) begin
      s1_clip = '0;
    end else if (unlimited_total || !remain_diff[REM_W]) begin
      s1_clip = s0_size_r;
    end else begin
      s1_clip = 32'(remain_r);
    end
    s1_excluded = !s0_in_count_r || (s1_clip != s0_len_r);
  end

  always_comb begin
    s2_conflict = 1'b0;
    for (int r = 0; r < 16; r++) begin
      if ((i_rule_mask[r] != '0) && ((s1_cattr_r & i_rule_mask[r]) == i_rule_value[r])) begin
        s2_conflict = 1'b1;
      end
    end
  end

  always_comb begin
    s4_range_err = (s3_end_r[63:NSZE_W] != '0) || (s3_end_r[NSZE_W-1:0] > job_r.nsi.nsze);
    s4_read_only = 1'b0;
    for (int j = 0; j < 8; j++) begin
      if ((END_W'(s3_gstart_r) < END_W'(i_ro_end[j])) && (END_W'(i_ro_start[j]) < s3_gend_r)) begin
        s4_read_only = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      remain_r   <= '0;
    end else begin
      if (state_r == S_IDLE || (state_r == S_PASS1 && s4_valid_r && s4_last_r)) begin
        remain_r <= i_dmsl[REM_W-1:0];
      end else if (adv && s0_valid_r && s0_in_count_r && !unlimited_total) begin
        remain_r <= remain_diff[REM_W] ? '0 : remain_diff[REM_W-1:0];
      end
      if (adv) begin
        s0_valid_r <= feed;
        s1_valid_r <= s0_valid_r;
        s2_valid_r <= s1_valid_r;
        s3_valid_r <= s2_valid_r;
        s4_valid_r <= s3_valid_r;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      s0_last_r <= (feed_index_r == job_r.nr);
      s0_in_count_r <= s0_in_count;
      s0_len_r <= feed_range[63:32];
      s0_size_r <= s0_size;
      s0_slba_r <= feed_range[127:64];
      s0_cattr_r <= feed_range[31:0];

      s1_last_r <= s0_last_r;
      s1_clip_r <= s1_clip;
      s1_excluded_r <= s1_excluded;
      s1_slba_r <= s0_slba_r;
      s1_cattr_r <= s0_cattr_r;

      s2_last_r <= s1_last_r;
      s2_clip_r <= s1_clip_r;
      s2_excluded_r <= s1_excluded_r;
      s2_slba_r <= s1_slba_r;
      s2_cattr_r <= s1_cattr_r;
      s2_end_low_r <= {1'b0, s1_slba_r[31:0]} + {1'b0, s1_clip_r};
      s2_gstart_r <= job_r.nsi.base + s1_slba_r[GLBA_W-1:0];
      s2_conflict_r <= s2_conflict;

      s3_last_r <= s2_last_r;
      s3_clip_r <= s2_clip_r;
      s3_excluded_r <= s2_excluded_r;
      s3_slba_r <= s2_slba_r;
      s3_cattr_r <= s2_cattr_r;
      s3_end_r <= {s2_slba_r[63:32] + 32'(s2_end_low_r[32]), s2_end_low_r[31:0]};
      s3_gstart_r <= s2_gstart_r;
      s3_gend_r <= END_W'(s2_gstart_r) + END_W'(s2_clip_r);
      s3_conflict_r <= s2_conflict_r;

      s4_last_r <= s3_last_r;
      s4_clip_r <= s3_clip_r;
      s4_excluded_r <= s3_excluded_r;
      s4_slba_r <= s3_slba_r;
      s4_cattr_r <= s3_cattr_r;
      s4_gstart_r <= s3_gstart_r;
      s4_gend_r <= s3_gend_r;
      s4_conflict_r <= s3_conflict_r;
      s4_range_err_r <= s4_range_err;
      s4_read_only_r <= s4_read_only;
    end
  end

  // Collect failures in pass 1, send hints and inserts in pass 2
  logic processed;
  logic hint_sent_r;
  logic ins_sent_r;
  logic need_hint;
  logic need_ins;
  logic sink_done;
  logic any_size_r;
  logic any_range_r;
  logic any_conflict_r;
  logic any_read_only_r;
  logic [8:0] ins_pending_r;

  assign processed = (s4_clip_r != '0);
  assign need_hint = (state_r == S_PASS2) && s4_valid_r && processed && !hint_sent_r;
  assign need_ins = (state_r == S_PASS2) && s4_valid_r && processed && job_r.ad && !ins_sent_r;
  assign o_hint_valid = need_hint;
  assign o_ins_valid = need_ins;
  assign sink_done = !s4_valid_r || ((!need_hint || i_hint_ready) && (!need_ins || i_ins_ready));
  assign adv = sink_done;

  always_comb begin
    o_hint = '0;
    o_hint.ns = job_r.ns;
    o_hint.slba = s4_slba_r;
    o_hint.nlb = s4_clip_r;
    o_hint.cattr = s4_cattr_r;
    o_hint.ad = job_r.ad;
    o_hint.idr = job_r.idr;
    o_hint.idw = job_r.idw;

    o_ins = '0;
    o_ins.kind = POP_INSERT;
    o_ins.ns = job_r.ns;
    o_ins.glba = s4_gstart_r;
    o_ins.glba_end = s4_gend_r;
    o_ins.len = s4_clip_r;
    o_ins.lbads4k = job_r.nsi.lbads4k;
    o_ins.meta8 = job_r.nsi.meta8;
  end

  // Control
  assign o_dsm_ready = rst_n && (state_r == S_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= S_IDLE;
      job_r <= '0;
      status_r <= ST_SUCCESS;
      rd_active_r <= 1'b0;
      rd_word_r <= '0;
      feed_active_r <= 1'b0;
      feed_half_r <= 1'b0;
      feed_index_r <= '0;
      hint_sent_r <= 1'b0;
      ins_sent_r <= 1'b0;
      any_size_r <= 1'b0;
      any_range_r <= 1'b0;
      any_conflict_r <= 1'b0;
      any_read_only_r <= 1'b0;
      ins_pending_r <= '0;
    end else begin
      // Reader and feeder of the current pass
      if (rd_issue) begin
        rd_word_r <= rd_word_r + 1'b1;
        if (rd_word_r == last_word) begin
          rd_active_r <= 1'b0;
        end
      end
      if (feed) begin
        feed_half_r  <= !feed_half_r;
        feed_index_r <= feed_index_r + 1'b1;
        if (feed_index_r == job_r.nr) begin
          feed_active_r <= 1'b0;
        end
      end

      // Track what the sink has sent
      if (adv) begin
        hint_sent_r <= 1'b0;
        ins_sent_r  <= 1'b0;
      end else begin
        if (o_hint_valid && i_hint_ready) begin
          hint_sent_r <= 1'b1;
        end
        if (o_ins_valid && i_ins_ready) begin
          ins_sent_r <= 1'b1;
        end
      end
      ins_pending_r <= ins_pending_r + 9'(o_ins_valid && i_ins_ready) - 9'(i_dealloc_accepted);

      case (state_r)
        S_IDLE: begin
          if (i_dsm_valid) begin
            job_r <= i_dsm;
            state_r <= S_PASS1;
            rd_active_r <= 1'b1;
            rd_word_r <= '0;
            feed_active_r <= 1'b1;
            feed_half_r <= 1'b0;
            feed_index_r <= '0;
            any_size_r <= 1'b0;
            any_range_r <= 1'b0;
            any_conflict_r <= 1'b0;
            any_read_only_r <= 1'b0;
          end
        end

        S_PASS1: begin
          if (s4_valid_r) begin
            any_size_r <= any_size_r || (s4_excluded_r && !i_variants);
            any_range_r <= any_range_r || (processed && s4_range_err_r);
            any_conflict_r <= any_conflict_r || (processed && s4_conflict_r);
            any_read_only_r <= any_read_only_r || (processed && job_r.ad && s4_read_only_r);
            if (s4_last_r) begin
              // Fail without touching any range, or read the list again
              if (any_size_r || (s4_excluded_r && !i_variants)) begin
                status_r <= ST_DSM_SIZE_LIMIT;
                state_r  <= S_DONE;
              end else if (any_range_r || (processed && s4_range_err_r)) begin
                status_r <= ST_LBA_RANGE;
                state_r  <= S_DONE;
              end else if (any_conflict_r || (processed && s4_conflict_r)) begin
                status_r <= ST_DSM_CONFLICT;
                state_r  <= S_DONE;
              end else if (any_read_only_r || (processed && job_r.ad && s4_read_only_r)) begin
                status_r <= ST_DSM_READ_ONLY;
                state_r  <= S_DONE;
              end else begin
                status_r <= ST_SUCCESS;
                state_r <= S_PASS2;
                rd_active_r <= 1'b1;
                rd_word_r <= '0;
                feed_active_r <= 1'b1;
                feed_half_r <= 1'b0;
                feed_index_r <= '0;
              end
            end
          end
        end

        S_PASS2: begin
          if (s4_valid_r && s4_last_r && adv) begin
            state_r <= S_DRAIN;
          end
        end

        S_DRAIN: begin
          if (ins_pending_r == '0) begin
            state_r <= S_DONE;
          end
        end

        S_DONE: begin
          if (i_done_ready) begin
            state_r <= S_IDLE;
          end
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  assign o_done_valid = (state_r == S_DONE);
  assign o_done.tag = job_r.tag;
  assign o_done.slot = job_r.slot;
  assign o_done.status = status_r;
  assign o_busy = (state_r != S_IDLE) || (rd_inflight_r != '0) || (ret_count != '0) ||
      (ins_pending_r != '0);

`ifndef SYNTHESIS
  a_return_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_drd_rvalid |-> ret_room_unused);
  a_drd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) o_drd_valid && !i_drd_ready |=> o_drd_valid);
  a_hint_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_hint_valid && !i_hint_ready |=> o_hint_valid);
  a_ins_hold :
  assert property (@(posedge clk) disable iff (!rst_n) o_ins_valid && !i_ins_ready |=> o_ins_valid);
  a_no_touch_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_hint_valid || o_ins_valid) |-> status_r == ST_SUCCESS);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_dsm_ready);
`endif

endmodule
