// Command table and validator

module bnv_cmd_table
  import bnv_pkg::*;
#(
    parameter bit PI_EN = 1'b1,
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned NAMESPACES = NUM_NS
) (
    input logic clk,
    input logic rst_n,

    // Control, of which stop and clear are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Namespace table to the format engine
    output ns_info_t o_ns_info[NUM_NS],
    output logic [NUM_NS-1:0] o_ns_active,
    input logic i_ns_lock_valid,
    input logic [NS_W-1:0] i_ns_lock_ns,
    output logic o_ns_wr_refused,

    // Submission entries
    input  logic i_sqe_valid,
    output logic o_sqe_ready,
    input  sqe_t i_sqe,

    // Tag credits
    output logic o_tag_free_valid,
    output logic [QID_W-1:0] o_tag_free_sqid,

    // Walker context
    output logic      o_walk_ctx_valid,
    input  logic      i_walk_ctx_ready,
    output walk_ctx_t o_walk_ctx,

    // Dispatch
    output logic  o_disp_valid,
    input  logic  i_disp_ready,
    output disp_t o_disp,

    // Command end
    input  logic  i_done_valid,
    output logic  o_done_ready,
    input  done_t i_done,

    // SQ state from the arbiter
    input logic [NUM_QUEUES-1:0] i_sq_enabled,
    input logic i_sq_delete_valid,
    input logic [QID_W-1:0] i_sq_delete_qid,

    // Cancel requests to the scheduler
    output logic o_cancel_valid,
    output cancel_req_t o_cancel,
    input logic i_cancel_rsp_valid,
    input cancel_rsp_e i_cancel_rsp,

    // Completions
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_t o_cpl,
    output logic o_err_valid,
    input logic i_err_ready,
    output err_rec_t o_err,

    // Status
    output logic o_idle
);

  // Give the key table eight ways in a quarter as many sets as there are tags
  localparam int unsigned T_W = $clog2(TAGS);
  localparam int unsigned SETS = TAGS / 4;
  localparam int unsigned WAYS = 8;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);

  // Check the sizes
  // The flag RAMs of the dispatch queue need two rows of 64 tags, and the key set hash
  // spreads four SQID bits over the set index.
  if (TAGS < 128 || TAGS > NUM_TAGS || (TAGS & (TAGS - 1)) != 0) begin : g_bad_tags
    $error("bnv_cmd_table: TAGS must be a power of two from 128 to NUM_TAGS");
  end
  if (QUEUES < 2 || QUEUES > NUM_QUEUES) begin : g_bad_queues
    $error("bnv_cmd_table: QUEUES must be from 2 to NUM_QUEUES");
  end
  if (NAMESPACES < 1 || NAMESPACES > NUM_NS) begin : g_bad_namespaces
    $error("bnv_cmd_table: NAMESPACES must be from 1 to NUM_NS");
  end

  // SQ state of the queues below the size
  logic [QUEUES-1:0] sq_enabled;

  assign sq_enabled = i_sq_enabled[QUEUES-1:0];

  // Namespace table
  ns_info_t ns_info[NAMESPACES];
  epoch_t ns_epoch[NAMESPACES];
  logic [NAMESPACES-1:0] ns_written;
  logic [NAMESPACES-1:0] ns_active;
  logic ns_claim_valid;
  logic [NS_W-1:0] ns_claim_ns;
  logic [3:0] mdts;

  // Tags and keys
  logic tag_valid;
  logic [T_W-1:0] pool_tag;
  logic [TAG_W-1:0] tag_next;
  logic sqe_take;
  logic key_conflict;
  logic key_full;
  logic [SET_W-1:0] key_set;
  logic [WAY_W-1:0] key_way;
  logic key_insert;

  // Entry stage, which holds an SQE until the key stage is free
  logic s0_valid_r;
  logic [TAG_W-1:0] s0_tag_r;
  sqe_t s0_sqe_r;
  logic s0_move;

  // Key stage
  logic s1_valid_r;
  logic [TAG_W-1:0] s1_tag_r;
  sqe_t s1_sqe_r;
  logic s1_move;

  // Checked commands
  logic check_valid;
  logic check_ready;
  logic check_busy;
  logic check_ready_out;
  cmd_t check_cmd;
  logic check_ns_changed;
  status_t check_status;
  logic check_success;
  logic check_keyed;
  logic [SET_W-1:0] check_set;
  logic [WAY_W-1:0] check_way;
  logic route_dispatch;
  logic data_cmd;
  logic push_valid;
  logic push_ready;
  logic push;
  disp_cmd_t push_cmd;
  logic check_fail_valid;
  logic check_fail_ready;

  // Dispatch queue
  logic queue_fail_valid;
  logic queue_fail_ready;
  done_t queue_fail;
  logic queue_probe_hit;
  logic queue_probe_marked;
  logic queue_idle;

  // Command ends from the scheduler and the queue
  logic end_valid;
  logic end_ready;
  done_t end_data;
  logic end_take_queue_r;

  // Releases
  logic release_valid;
  logic [T_W-1:0] release_tag;
  logic [QID_W-1:0] release_sqid;
  logic release_keyed;
  logic [SET_W-1:0] release_set;
  logic [WAY_W-1:0] release_way;
  logic cpl_idle;

  // Abort and SQ deletion
  logic [CFG_DATA_W-1:0] ns_rd_data;
  logic [CFG_DATA_W-1:0] abort_rd_data;
  logic abort_key_claim;
  logic abort_key_read;
  logic [QID_W-1:0] abort_sqid;
  logic [CID_W-1:0] abort_cid;
  logic abort_hit;
  logic [TAG_W-1:0] abort_tag;
  logic [TAG_W-1:0] query_tag;
  logic query_hit;
  logic probe_arm;
  logic probe_ready;
  logic probe_valid;
  logic probe_cancel;
  logic [TAG_W-1:0] probe_tag;
  logic probe_hit;
  logic validator_probe_hit;
  logic sweep_valid_r;
  logic [QID_W-1:0] sweep_qid_r;
  logic cancel_valid_r;
  cancel_req_t cancel_nxt;
  cancel_req_t cancel_r;

  bnv_ns_table #(
      .NAMESPACES(NAMESPACES)
  ) u_ns_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_cfg_wr_valid(i_cfg_wr_valid),
      .i_cfg_wr      (i_cfg_wr),
      .i_cfg_rd_valid(i_cfg_rd_valid),
      .i_cfg_rd_addr (i_cfg_rd_addr),
      .o_cfg_rd_valid(o_cfg_rd_valid),
      .o_cfg_rd_data (ns_rd_data),
      .i_lock_valid  (i_ns_lock_valid),
      .i_lock_ns     (i_ns_lock_ns),
      .o_wr_refused  (o_ns_wr_refused),
      .i_claim_valid (ns_claim_valid),
      .i_claim_ns    (ns_claim_ns),
      .o_nsi         (ns_info),
      .o_epoch       (ns_epoch),
      .o_written     (ns_written),
      .o_active      (ns_active),
      .o_mdts        (mdts)
  );

  // Show entries past the table as zero
  always_comb begin
    o_ns_active = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      o_ns_info[n] = '0;
    end
    for (int n = 0; n < NAMESPACES; n++) begin
      o_ns_info[n]   = ns_info[n];
      o_ns_active[n] = ns_active[n];
    end
  end

  bnv_tag_pool #(
      .TAGS(TAGS)
  ) u_tag_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_clear     (i_ctrl.clear),
      .o_valid     (tag_valid),
      .o_tag       (pool_tag),
      .i_take      (sqe_take),
      .i_free_valid(release_valid),
      .i_free_tag  (release_tag)
  );

  assign tag_next = TAG_W'(pool_tag);

  // Take an SQE into the entry stage and move it into the key stage once that is empty, reading
  // its key set on the way. The entry stage keeps the set hash and the Abort port choice off
  // the key RAM address, and the key stage still takes one entry every two cycles while the
  // set compare stays off the ready path. While the controller stops, an entry passes a full
  // set without a key, because it will be dropped and the commands holding that set may
  // never end.
  assign o_sqe_ready = rst_n && tag_valid && !s0_valid_r;
  assign sqe_take = i_sqe_valid && o_sqe_ready;
  assign s0_move = s0_valid_r && !s1_valid_r && !abort_key_claim;
  assign s1_move = s1_valid_r && (!key_full || i_ctrl.stop) && check_ready;
  assign key_insert = s1_move && !key_conflict && !key_full;

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      s0_valid_r <= 1'b0;
    end else if (sqe_take) begin
      s0_valid_r <= 1'b1;
    end else if (s0_move) begin
      s0_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sqe_take) begin
      s0_tag_r <= tag_next;
      s0_sqe_r <= i_sqe;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      s1_valid_r <= 1'b0;
    end else if (s0_move) begin
      s1_valid_r <= 1'b1;
    end else if (s1_move) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_move) begin
      s1_tag_r <= s0_tag_r;
      s1_sqe_r <= s0_sqe_r;
    end
  end

  // Look up (SQID, CID), stalling while the set is full
  bnv_key_table #(
      .SETS(SETS),
      .WAYS(WAYS),
      .TAGS(TAGS)
  ) u_key_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_clear      (i_ctrl.clear),
      .i_read       (s0_move),
      .i_read_sqid  (s0_sqe_r.sqid),
      .i_read_cid   (s0_sqe_r.sqe[31:16]),
      .i_check_sqid (s1_sqe_r.sqid),
      .i_check_cid  (s1_sqe_r.sqe[31:16]),
      .o_conflict   (key_conflict),
      .o_full       (key_full),
      .o_set        (key_set),
      .o_way        (key_way),
      .i_insert     (key_insert),
      .i_insert_tag (T_W'(s1_tag_r)),
      .i_release    (release_valid && release_keyed),
      .i_release_set(release_set),
      .i_release_way(release_way),
      .i_abort_claim(abort_key_claim),
      .i_abort_read (abort_key_read),
      .i_abort_sqid (abort_sqid),
      .i_abort_cid  (abort_cid),
      .o_abort_hit  (abort_hit),
      .o_abort_tag  (abort_tag)
  );

  bnv_validator #(
      .PI_EN     (PI_EN),
      .SGL_EN    (SGL_EN),
      .SET_W     (SET_W),
      .WAY_W     (WAY_W),
      .QUEUES    (QUEUES),
      .NAMESPACES(NAMESPACES)
  ) u_validator (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_clear      (i_ctrl.clear),
      .i_valid      (s1_valid_r && (!key_full || i_ctrl.stop)),
      .o_ready      (check_ready),
      .i_tag        (s1_tag_r),
      .i_sqe        (s1_sqe_r),
      .i_conflict   (key_conflict),
      .i_keyed      (key_insert),
      .i_set        (key_set),
      .i_way        (key_way),
      .i_nsi        (ns_info),
      .i_epoch      (ns_epoch),
      .i_written    (ns_written),
      .i_active     (ns_active),
      .i_mdts       (mdts),
      .i_sq_enabled (sq_enabled),
      .i_probe_valid(probe_valid),
      .i_probe_tag  (probe_tag),
      .o_probe_hit  (validator_probe_hit),
      .o_valid      (check_valid),
      .i_ready      (check_ready_out),
      .o_cmd        (check_cmd),
      .o_ns_changed (check_ns_changed),
      .o_status     (check_status),
      .o_success    (check_success),
      .o_keyed      (check_keyed),
      .o_set        (check_set),
      .o_way        (check_way),
      .o_busy       (check_busy),
      .o_claim_valid(ns_claim_valid),
      .o_claim_ns   (ns_claim_ns)
  );

  // Queue good commands for the scheduler, and drop them while the controller stops. A good
  // command writes its walker context, its completion context and its queue entry in the
  // same cycle, so each unit's fields are stored once and before the command can dispatch.
  assign route_dispatch = check_success && !i_ctrl.stop;
  assign data_cmd = (check_cmd.opcode == OPC_READ) || (check_cmd.opcode == OPC_WRITE) ||
                    (check_cmd.opcode == OPC_COMPARE) || (check_cmd.opcode == OPC_DSM);
  assign push_valid = check_valid && route_dispatch && (!data_cmd || i_walk_ctx_ready);
  assign push = push_valid && push_ready;
  assign check_ready_out = route_dispatch ? (push_ready && (!data_cmd || i_walk_ctx_ready)) :
                           check_fail_ready;

  // Offer the walker context of every good data command, and hold a command dropped by a stop
  // until the walker takes its context, so that the offer is never withdrawn. The dispatch
  // queue cannot be full here, because it holds fewer commands than there are tags.
  assign o_walk_ctx_valid = check_valid && check_success && data_cmd;
  assign check_fail_valid = check_valid && !route_dispatch &&
                            (!o_walk_ctx_valid || i_walk_ctx_ready);

  always_comb begin
    o_walk_ctx.tag = check_cmd.tag;
    o_walk_ctx.psdt = check_cmd.psdt;
    o_walk_ctx.dptr1 = check_cmd.dptr1;
    o_walk_ctx.dptr2 = check_cmd.dptr2;
    o_walk_ctx.mptr = check_cmd.mptr;
    o_walk_ctx.lbads4k = check_cmd.nsi.lbads4k;
    o_walk_ctx.host_meta = check_cmd.nsi.meta8 &&
                           !(check_cmd.pract && (check_cmd.nsi.pi_type != 2'd0));
    o_walk_ctx.ext_lba = check_cmd.nsi.ext_lba;
    o_walk_ctx.nlb = check_cmd.nlb;
    o_walk_ctx.dsm = (check_cmd.opcode == OPC_DSM);
    o_walk_ctx.dsm_nr = check_cmd.dsm_nr;
  end

  // Keep the fields the scheduler reads at dispatch
  always_comb begin
    push_cmd.tag = check_cmd.tag;
    push_cmd.sqid = check_cmd.sqid;
    push_cmd.opcode = check_cmd.opcode;
    push_cmd.ns = check_cmd.ns;
    push_cmd.ns_all = check_cmd.ns_all;
    push_cmd.ns_epoch = check_cmd.ns_epoch;
    push_cmd.slba = check_cmd.slba[GLBA_W-1:0];
    push_cmd.nlb = check_cmd.nlb;
    push_cmd.fua = check_cmd.fua;
    push_cmd.deac = check_cmd.deac;
    push_cmd.pract = check_cmd.pract;
    push_cmd.prchk = check_cmd.prchk;
    push_cmd.eilbrt = check_cmd.eilbrt;
    push_cmd.elbat = check_cmd.elbat;
    push_cmd.elbatm = check_cmd.elbatm;
    push_cmd.dsm_nr = check_cmd.dsm_nr;
    push_cmd.dsm_ad = check_cmd.dsm_ad;
    push_cmd.dsm_idw = check_cmd.dsm_idw;
    push_cmd.dsm_idr = check_cmd.dsm_idr;
  end

  bnv_cmd_queue #(
      .DEPTH     (TAGS),
      .TAGS      (TAGS),
      .QUEUES    (QUEUES),
      .NAMESPACES(NAMESPACES)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_clear       (i_ctrl.clear),
      .i_stop        (i_ctrl.stop),
      .i_push_valid  (push_valid),
      .o_push_ready  (push_ready),
      .i_push        (push_cmd),
      .i_ns_changed  (check_ns_changed),
      .i_nsi         (ns_info),
      .i_epoch       (ns_epoch),
      .i_active      (ns_active),
      .o_disp_valid  (o_disp_valid),
      .i_disp_ready  (i_disp_ready),
      .o_disp        (o_disp),
      .o_fail_valid  (queue_fail_valid),
      .i_fail_ready  (queue_fail_ready),
      .o_fail        (queue_fail),
      .i_sq_enabled  (sq_enabled),
      .i_probe_arm   (probe_arm),
      .o_probe_ready (probe_ready),
      .i_probe_valid (probe_valid),
      .i_probe_tag   (probe_tag),
      .o_probe_hit   (queue_probe_hit),
      .o_probe_marked(queue_probe_marked),
      .o_idle        (queue_idle)
  );

  // Merge commands ended in the queue with the scheduler's ends. The turn is a flop, because
  // it steers every bit of the merged end into the completion stage. A waiting failure takes
  // the next cycle, and a scheduler end takes the cycle after it, so neither waits long. The
  // queue keeps the turn while no scheduler end waits, so its failures leave at one a cycle.
  assign end_valid = end_take_queue_r ? queue_fail_valid : i_done_valid;
  assign end_data = end_take_queue_r ? queue_fail : i_done;
  assign queue_fail_ready = end_take_queue_r && end_ready;
  assign o_done_ready = !end_take_queue_r && end_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      end_take_queue_r <= 1'b0;
    end else if (end_take_queue_r) begin
      end_take_queue_r <= queue_fail_valid && (!end_ready || !i_done_valid);
    end else begin
      end_take_queue_r <= queue_fail_valid;
    end
  end

  assign probe_hit = validator_probe_hit || queue_probe_hit;

  bnv_cmd_cpl #(
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .TAGS (TAGS)
  ) u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_clear        (i_ctrl.clear),
      .i_stop         (i_ctrl.stop),
      .i_ctx_we       (push),
      .i_ctx_cmd      (check_cmd),
      .i_ctx_keyed    (check_keyed),
      .i_ctx_set      (check_set),
      .i_ctx_way      (check_way),
      .i_fail_valid   (check_fail_valid),
      .o_fail_ready   (check_fail_ready),
      .i_fail_cmd     (check_cmd),
      .i_fail_status  (check_status),
      .i_fail_keyed   (check_keyed),
      .i_fail_set     (check_set),
      .i_fail_way     (check_way),
      .i_done_valid   (end_valid),
      .o_done_ready   (end_ready),
      .i_done         (end_data),
      .o_cpl_valid    (o_cpl_valid),
      .i_cpl_ready    (i_cpl_ready),
      .o_cpl          (o_cpl),
      .o_err_valid    (o_err_valid),
      .i_err_ready    (i_err_ready),
      .o_err          (o_err),
      .o_release      (release_valid),
      .o_release_tag  (release_tag),
      .o_release_sqid (release_sqid),
      .o_release_keyed(release_keyed),
      .o_release_set  (release_set),
      .o_release_way  (release_way),
      .i_query_tag    (query_tag),
      .o_query_hit    (query_hit),
      .o_idle         (cpl_idle)
  );

  // Answer Abort requests
  bnv_cmd_abort #(
      .QUEUES(QUEUES)
  ) u_abort (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_ctrl            (i_ctrl),
      .i_cfg_wr_valid    (i_cfg_wr_valid),
      .i_cfg_wr          (i_cfg_wr),
      .i_cfg_rd_valid    (i_cfg_rd_valid),
      .i_cfg_rd_addr     (i_cfg_rd_addr),
      .o_cfg_rd_data     (abort_rd_data),
      .i_sq_enabled      (sq_enabled),
      .i_key_free        (!s1_valid_r),
      .o_key_claim       (abort_key_claim),
      .o_key_read        (abort_key_read),
      .o_key_sqid        (abort_sqid),
      .o_key_cid         (abort_cid),
      .i_key_hit         (abort_hit),
      .i_key_tag         (abort_tag),
      .o_query_tag       (query_tag),
      .i_query_hit       (query_hit),
      .i_fail_end_valid  (check_fail_valid && check_fail_ready),
      .i_fail_end_tag    (check_cmd.tag),
      .i_done_end_valid  (end_valid && end_ready),
      .i_done_end_tag    (end_data.tag),
      .o_probe_arm       (probe_arm),
      .i_probe_ready     (probe_ready),
      .o_probe_valid     (probe_valid),
      .o_probe_cancel    (probe_cancel),
      .o_probe_tag       (probe_tag),
      .i_probe_hit       (probe_hit),
      .i_probe_marked    (queue_probe_marked),
      .i_cancel_ready    (!sweep_valid_r),
      .i_cancel_rsp_valid(i_cancel_rsp_valid),
      .i_cancel_rsp      (i_cancel_rsp)
  );

  assign o_cfg_rd_data = ns_rd_data | abort_rd_data;

  // Forward an SQ deletion to the scheduler ahead of an Abort probe
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      sweep_valid_r <= 1'b0;
      sweep_qid_r   <= '0;
    end else begin
      sweep_valid_r <= i_sq_delete_valid;
      sweep_qid_r   <= i_sq_delete_qid;
    end
  end

  // Register the cancel requests, so that no Abort probe reaches the port in the cycle it is
  // decided. A probe that finds a queued command, marked now or earlier, is not passed on.
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      cancel_valid_r <= 1'b0;
    end else begin
      cancel_valid_r <= sweep_valid_r || (probe_cancel && !queue_probe_hit && !queue_probe_marked);
    end
  end

  always_comb begin
    cancel_nxt = '0;
    if (sweep_valid_r) begin
      cancel_nxt.by_sq  = 1'b1;
      cancel_nxt.sqid   = sweep_qid_r;
      cancel_nxt.status = ST_ABORT_SQ_DEL;
    end else begin
      cancel_nxt.tag    = probe_tag;
      cancel_nxt.status = ST_ABORT_REQ;
    end
  end

  always_ff @(posedge clk) begin
    cancel_r <= cancel_nxt;
  end

  assign o_cancel_valid = cancel_valid_r;
  assign o_cancel = cancel_r;

  // Return the tag credit to the arbiter
  assign o_tag_free_valid = release_valid;
  assign o_tag_free_sqid = release_sqid;

  assign o_idle = !s0_valid_r && !s1_valid_r && !check_busy && cpl_idle && queue_idle;

`ifndef SYNTHESIS
  // Check the indices that a correct system keeps below the sizes
  a_sqe_sqid :
  assert property (@(posedge clk) disable iff (!rst_n) i_sqe_valid |-> 32'(i_sqe.sqid) < QUEUES);
  a_delete_qid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_sq_delete_valid |-> 32'(i_sq_delete_qid) < QUEUES);
  localparam logic [NUM_QUEUES-1:0] SQ_SIZE_MASK = {NUM_QUEUES{1'b1}} >> (NUM_QUEUES - QUEUES);

  a_sq_enabled_size :
  assert property (@(posedge clk) disable iff (!rst_n) (i_sq_enabled & ~SQ_SIZE_MASK) == '0);
  a_done_tag :
  assert property (@(posedge clk) disable iff (!rst_n) i_done_valid |-> 32'(i_done.tag) < TAGS);
  a_lock_ns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_ns_lock_valid |-> 32'(i_ns_lock_ns) < NAMESPACES);
  a_probe_not_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_valid_r && probe_valid));
  a_sqe_tag :
  assert property (@(posedge clk) disable iff (!rst_n) i_sqe_valid |-> tag_valid);
  a_entry_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   s0_valid_r && !s0_move |=> s0_valid_r && $stable(
      s0_sqe_r
  ));
  a_key_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   s1_valid_r && !s1_move |=> s1_valid_r && $stable(
      s1_sqe_r
  ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_sqe_ready);
  a_walk_ctx_with_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_walk_ctx_valid && i_walk_ctx_ready && !i_ctrl.stop |-> push);
  a_walk_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   o_walk_ctx_valid && !i_walk_ctx_ready |=> o_walk_ctx_valid && $stable(
      o_walk_ctx
  ));

  // Keep the entry each queued command was checked with, which its walker context holds, and
  // compare it with the entry handed to the scheduler
  ns_info_t checked_nsi_mirror_r[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (push) begin
      checked_nsi_mirror_r[check_cmd.tag] <= check_cmd.nsi;
    end
  end

  a_disp_entry_checked :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   o_disp_valid && i_disp_ready |->
                   o_disp.nsi == checked_nsi_mirror_r[o_disp.cmd.tag]);
  a_data_push_with_walk_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push && data_cmd |-> o_walk_ctx_valid && i_walk_ctx_ready);
`endif

endmodule
