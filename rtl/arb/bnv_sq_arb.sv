// SQ arbiter and fetcher

module bnv_sq_arb
  import bnv_pkg::*;
#(
    parameter bit WRR_EN = 1'b1,
    parameter int unsigned MBOX_DEPTH = 4,
    parameter int unsigned QUEUES = NUM_QUEUES,
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned ENTRIES = FETCH_ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // Control, of which enable and flush are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  i_ams_wrr,

    // Configuration bus
    input logic i_cfg_wr_valid,
    input cfg_wr_t i_cfg_wr,
    input logic i_cfg_rd_valid,
    input logic [CFG_ADDR_W-1:0] i_cfg_rd_addr,
    output logic o_cfg_rd_valid,
    output logic [CFG_DATA_W-1:0] o_cfg_rd_data,

    // Doorbells
    input  logic i_sqdb_valid,
    output logic o_sqdb_ready,
    input  db_t  i_sqdb,

    // CQ reservation
    output logic o_cqres_valid,
    input logic i_cqres_ready,
    output cq_res_t o_cqres,
    input logic i_cqres_rsp_valid,
    input logic [FETCH_CNT_W-1:0] i_cqres_rsp_grant,

    // Tag credits
    input logic i_tag_free_valid,
    input logic [QID_W-1:0] i_tag_free_sqid,

    // SQE fetch reads
    output logic o_fetch_rd_valid,
    input logic i_fetch_rd_ready,
    output host_rd_req_t o_fetch_rd,
    output logic [FETCH_ENTRY_W-1:0] o_fetch_rd_entry,
    output logic [FETCH_ENTRIES-1:0] o_fetch_hold,
    input logic i_fetch_beat_valid,
    output logic o_fetch_beat_ready,
    input host_rd_beat_t i_fetch_beat,
    input logic [FETCH_ENTRY_W-1:0] i_fetch_beat_entry,

    // Fetched entries
    output logic o_sqe_valid,
    input logic i_sqe_ready,
    output sqe_t o_sqe,
    output logic o_asqe_valid,
    input logic i_asqe_ready,
    output sqe_t o_asqe,
    input logic i_mbox_pop,
    output logic o_sqhead_valid,
    input logic i_sqhead_ready,
    output sq_head_t o_sqhead,

    // SQ state for the command table
    output logic [NUM_QUEUES-1:0] o_sq_enabled,
    output logic o_sq_delete_valid,
    output logic [QID_W-1:0] o_sq_delete_qid,

    // Status
    output exc_evt_t o_evt,
    output logic o_idle
);

  localparam int unsigned Q_ADDR_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam int unsigned BASE_LO_W = 20;
  localparam int unsigned BASE_HI_W = 32;
  localparam int unsigned INFO_W = QID_W + QPTR_W;
  localparam int unsigned CREDIT_W = $clog2(TAGS + 1);
  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam logic [CFG_ADDR_W-1:0] ARB_ADDR = 16'h1FF0;
  localparam logic [3:0] SQT_PAGE = 4'h1;

  // Queue state in flops
  logic [QUEUES-1:0] enable_r;
  logic [QUEUES-1:0] work_r;
  logic [1:0] prio_r[QUEUES];
  logic [QPTR_W-1:0] tail_r[QUEUES];
  logic [QPTR_W-1:0] fetch_ptr_r[QUEUES];
  logic [QPTR_W-1:0] head_r[QUEUES];
  logic [CREDIT_W-1:0] busy_r[QUEUES];
  logic [CREDIT_W-1:0] credits_r;

  // Arbitration settings
  logic [2:0] burst_r;
  logic wrr_r;
  logic [7:0] weight_low_r;
  logic [7:0] weight_medium_r;
  logic [7:0] weight_high_r;

  // Queue table RAMs
  logic ram_re;
  logic [Q_ADDR_W-1:0] ram_raddr;
  logic [BASE_LO_W-1:0] base_lo_rdata;
  logic [BASE_HI_W-1:0] base_hi_rdata;
  logic [INFO_W-1:0] info_rdata;
  logic base_lo_we;
  logic base_hi_we;
  logic info_we;

  // Configuration decode
  logic cfg_wr_entry;
  logic [Q_ADDR_W-1:0] cfg_wr_qid;
  logic [1:0] cfg_wr_field;
  logic cfg_wr_arb;
  logic cfg_rd_pend_r;
  logic [CFG_ADDR_W-1:0] cfg_rd_addr_r;
  logic cfg_rd_issue;
  logic cfg_rd_data_r;
  logic cfg_rd_ours;
  logic [CFG_DATA_W-1:0] cfg_rd_value;
  logic [Q_ADDR_W-1:0] cfg_rd_qid;

  // Doorbell pipeline
  logic db_take;
  logic db_valid_r;
  db_t db_r;
  logic db_good;
  logic db_bad;
  logic inv_db_r;
  logic db_write;
  logic issue_same_queue;
  logic [Q_ADDR_W-1:0] db_qid;

  // Fetch control
  logic pick_valid;
  logic [QID_W-1:0] pick_qid;
  logic pick_take;
  logic pick_ready;
  logic issue_take;
  logic [QID_W-1:0] f_qid;
  logic f_admin;
  logic [FETCH_CNT_W-1:0] f_count;
  logic [QPTR_W-1:0] f_next;
  logic fetch_idle;
  logic fetch_skip;
  logic [QID_W-1:0] skip_qid;
  logic [QUEUES-1:0] inflight;
  logic [QUEUES-1:0] pick_work;
  logic [QUEUES-1:0] skip_r;
  logic [2:0] skip_age_r;
  logic skip_clear;

  // Fetch entries and return path
  localparam int unsigned BEAT_W = $bits(host_rd_beat_t) + FETCH_ENTRY_W;

  logic beat_valid;
  logic beat_ready;
  host_rd_beat_t beat;
  logic [FETCH_ENTRY_W-1:0] beat_entry;
  logic desc_ready;
  logic desc_valid;
  logic desc_wait;
  logic desc_pop;
  logic track_idle;
  logic [QID_W-1:0] desc_qid;
  logic desc_admin;
  logic [FETCH_CNT_W-1:0] desc_count;
  logic [QPTR_W-1:0] desc_head;
  logic fetch_err;
  logic io_drop;
  logic [QID_W-1:0] io_drop_qid;
  logic admin_drop;
  logic admin_busy;
  logic db_discard;
  logic fetch_busy_queue;
  logic ret_idle;

  // Tag and mailbox credits
  logic credit_take;
  logic credit_take_admin;
  logic [FETCH_CNT_W-1:0] credit_take_count;
  logic credit_shrink;
  logic credit_shrink_admin;
  logic [FETCH_CNT_W-1:0] credit_shrink_count;
  logic credit_drop;
  logic credit_drop_admin;
  logic [FETCH_CNT_W-1:0] credit_drop_count;
  logic [FETCH_CNT_W:0] io_credit_back;
  logic [FETCH_CNT_W-1:0] admin_credit_back;
  logic [FETCH_CNT_W-1:0] admin_credits_r;
  logic tag_free_r;
  logic [QID_W-1:0] tag_free_qid_r;
  logic [FETCH_CNT_W-1:0] busy_up[QUEUES];
  logic [QUEUES-1:0] busy_release;
  logic [QUEUES-1:0] busy_drop;

  // Reject sizes without an I/O queue or below one full burst of tags
  if (QUEUES < 2 || QUEUES > NUM_QUEUES) begin : g_bad_queues
    $error("bnv_sq_arb: QUEUES must be 2 to NUM_QUEUES");
  end
  if (TAGS < FETCH_MAX || TAGS > NUM_TAGS) begin : g_bad_tags
    $error("bnv_sq_arb: TAGS must be FETCH_MAX to NUM_TAGS");
  end
  if (ENTRIES < 2 || ENTRIES > FETCH_ENTRIES) begin : g_bad_entries
    $error("bnv_sq_arb: ENTRIES must be 2 to FETCH_ENTRIES");
  end

  // Decode configuration writes
  assign cfg_wr_entry = i_cfg_wr_valid && (i_cfg_wr.addr[15:12] == SQT_PAGE) &&
      (i_cfg_wr.addr[11:4] < 8'(QUEUES));
  assign cfg_wr_qid = Q_ADDR_W'(i_cfg_wr.addr[11:4]);
  assign cfg_wr_field = i_cfg_wr.addr[3:2];
  assign cfg_wr_arb = i_cfg_wr_valid && (i_cfg_wr.addr == ARB_ADDR);
  assign base_lo_we = cfg_wr_entry && (cfg_wr_field == 2'd0);
  assign base_hi_we = cfg_wr_entry && (cfg_wr_field == 2'd1);
  assign info_we = cfg_wr_entry && (cfg_wr_field == 2'd2);

  // Share the RAM read port: fetch first, then configuration reads, then doorbells
  assign cfg_rd_issue = cfg_rd_pend_r && !pick_take;
  assign db_take = i_sqdb_valid && o_sqdb_ready;
  assign o_sqdb_ready = rst_n && !pick_take && !cfg_rd_issue;
  assign ram_re = pick_take || cfg_rd_issue || db_take;
  assign cfg_rd_qid = Q_ADDR_W'(cfg_rd_addr_r[11:4]);
  always_comb begin
    if (pick_take) begin
      ram_raddr = Q_ADDR_W'(pick_qid);
    end else if (cfg_rd_issue) begin
      ram_raddr = (cfg_rd_addr_r[11:4] < 8'(QUEUES)) ? cfg_rd_qid : '0;
    end else begin
      ram_raddr = (i_sqdb.qid < 8'(QUEUES)) ? Q_ADDR_W'(i_sqdb.qid) : '0;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(BASE_LO_W)
  ) u_base_lo (
      .clk    (clk),
      .i_we   (base_lo_we),
      .i_waddr(cfg_wr_qid),
      .i_wdata(i_cfg_wr.data[31:12]),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(base_lo_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(BASE_HI_W)
  ) u_base_hi (
      .clk    (clk),
      .i_we   (base_hi_we),
      .i_waddr(cfg_wr_qid),
      .i_wdata(i_cfg_wr.data),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(base_hi_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(INFO_W)
  ) u_info (
      .clk    (clk),
      .i_we   (info_we),
      .i_waddr(cfg_wr_qid),
      .i_wdata(i_cfg_wr.data[INFO_W-1:0]),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(info_rdata)
  );

  // Check doorbells against the queue size
  assign db_qid = (db_r.qid < 8'(QUEUES)) ? Q_ADDR_W'(db_r.qid) : '0;
  assign db_good = (db_r.qid < 8'(QUEUES)) && enable_r[db_qid] && i_ctrl.ready &&
      (db_r.value <= info_rdata[QPTR_W-1:0]);
  assign db_bad = db_valid_r && !db_good && !db_discard;

  // Discard doorbells that reach the queue while the controller is not ready or stopping
  assign db_discard = !i_ctrl.ready || i_ctrl.stop;

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      db_valid_r <= 1'b0;
      db_r       <= '0;
      inv_db_r   <= 1'b0;
    end else begin
      db_valid_r <= db_take;
      if (db_take) begin
        db_r <= i_sqdb;
      end
      inv_db_r <= db_bad;
    end
  end

  // Hold configuration reads until the RAM port is free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_rd_pend_r <= 1'b0;
      cfg_rd_addr_r <= '0;
      cfg_rd_data_r <= 1'b0;
    end else begin
      if (i_cfg_rd_valid && (i_cfg_rd_addr[15:12] == SQT_PAGE)) begin
        cfg_rd_pend_r <= 1'b1;
        cfg_rd_addr_r <= i_cfg_rd_addr;
      end else if (cfg_rd_issue) begin
        cfg_rd_pend_r <= 1'b0;
      end
      cfg_rd_data_r <= cfg_rd_issue;
    end
  end

  // Answer configuration reads
  assign cfg_rd_ours = cfg_rd_addr_r[11:4] < 8'(QUEUES);
  always_comb begin
    cfg_rd_value = '0;
    if (cfg_rd_addr_r == ARB_ADDR) begin
      cfg_rd_value = {weight_high_r, weight_medium_r, weight_low_r, wrr_r, 4'b0, burst_r};
    end else if (cfg_rd_ours) begin
      case (cfg_rd_addr_r[3:2])
        2'd0: cfg_rd_value = {base_lo_rdata, 12'b0};
        2'd1: cfg_rd_value = base_hi_rdata;
        2'd2: cfg_rd_value = {6'b0, prio_r[cfg_rd_qid], info_rdata};
        default:
        cfg_rd_value = {
          head_r[cfg_rd_qid],
          14'b0,
          (busy_r[cfg_rd_qid] != '0) || fetch_busy_queue,
          enable_r[cfg_rd_qid]
        };
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_cfg_rd_valid <= 1'b0;
      o_cfg_rd_data  <= '0;
    end else begin
      o_cfg_rd_valid <= cfg_rd_data_r;
      o_cfg_rd_data  <= cfg_rd_data_r ? cfg_rd_value : '0;
    end
  end

  // Arbitration settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_r         <= 3'd7;
      wrr_r           <= 1'b0;
      weight_low_r    <= '0;
      weight_medium_r <= '0;
      weight_high_r   <= '0;
    end else if (cfg_wr_arb) begin
      burst_r         <= i_cfg_wr.data[2:0];
      wrr_r           <= WRR_EN && i_cfg_wr.data[7];
      weight_low_r    <= i_cfg_wr.data[15:8];
      weight_medium_r <= i_cfg_wr.data[23:16];
      weight_high_r   <= i_cfg_wr.data[31:24];
    end
  end

  // Enable and priority
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      enable_r <= '0;
      for (int q = 0; q < QUEUES; q++) begin
        prio_r[q] <= '0;
      end
    end else begin
      if (cfg_wr_entry && cfg_wr_field == 2'd3) begin
        enable_r[cfg_wr_qid] <= i_cfg_wr.data[0];
      end
      if (info_we) begin
        prio_r[cfg_wr_qid] <= i_cfg_wr.data[25:24];
      end
    end
  end

  // Tail, fetch pointer and head, all cleared when a queue is enabled
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      for (int q = 0; q < QUEUES; q++) begin
        tail_r[q]      <= '0;
        fetch_ptr_r[q] <= '0;
        head_r[q]      <= '0;
      end
    end else begin
      if (db_write) begin
        tail_r[db_qid] <= db_r.value;
      end
      if (issue_take) begin
        fetch_ptr_r[Q_ADDR_W'(f_qid)] <= f_next;
      end
      if (o_sqhead_valid && i_sqhead_ready) begin
        head_r[Q_ADDR_W'(o_sqhead.sqid)] <= o_sqhead.head;
      end
      if (cfg_wr_entry && cfg_wr_field == 2'd3 && i_cfg_wr.data[0] && !enable_r[cfg_wr_qid]) begin
        tail_r[cfg_wr_qid]      <= '0;
        fetch_ptr_r[cfg_wr_qid] <= '0;
        head_r[cfg_wr_qid]      <= '0;
      end
    end
  end

  // Mark queues with entries left to fetch, using the new tail or fetch pointer at once
  assign db_write = db_valid_r && db_good && !db_discard;
  assign issue_same_queue = issue_take && (f_qid == db_r.qid);

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      work_r <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        work_r[q] <= enable_r[q] && (tail_r[q] != fetch_ptr_r[q]);
      end
      if (issue_take) begin
        work_r[Q_ADDR_W'(f_qid)] <= enable_r[Q_ADDR_W'(f_qid)] &&
            ((db_write && issue_same_queue ? db_r.value : tail_r[Q_ADDR_W'(f_qid)]) != f_next);
      end
      if (db_write) begin
        work_r[db_qid] <= db_r.value != (issue_same_queue ? f_next : fetch_ptr_r[db_qid]);
      end
    end
  end

  // Pass over a queue whose CQ had no room, until eight fetches later or until nothing else
  // has work, so that a full admin CQ cannot hold back the I/O queues
  assign skip_clear = ((work_r & ~skip_r) == '0) || (issue_take && skip_age_r == 3'd7);

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      skip_r     <= '0;
      skip_age_r <= '0;
    end else begin
      if (skip_clear) begin
        skip_r <= '0;
      end else if (fetch_skip) begin
        skip_r[Q_ADDR_W'(skip_qid)] <= 1'b1;
      end
      if (skip_clear) begin
        skip_age_r <= '0;
      end else if (issue_take) begin
        skip_age_r <= skip_age_r + 1'b1;
      end
    end
  end

  // Pick among queues with work, and the admin SQ only with mailbox credit. A queue whose fetch
  // is still between pick and issue holds the pick rather than being passed over, so that round
  // robin order and class turns stay exact. While the admin SQ or an urgent SQ waits for its own
  // fetch to issue, lower classes are not picked either.
  always_comb begin
    logic [QUEUES-1:0] ready_work;
    logic urgent_waiting;
    ready_work = work_r & ~skip_r;
    if (admin_credits_r == '0) begin
      ready_work[0] = 1'b0;
    end
    urgent_waiting = 1'b0;
    for (int q = 1; q < QUEUES; q++) begin
      if (ready_work[q] && inflight[q] && prio_r[q] == 2'd0) begin
        urgent_waiting = 1'b1;
      end
    end
    pick_work = ready_work;
    for (int q = 1; q < QUEUES; q++) begin
      if ((ready_work[0] && inflight[0]) ||
          (WRR_EN && (wrr_r || i_ams_wrr) && urgent_waiting && prio_r[q] != 2'd0)) begin
        pick_work[q] = 1'b0;
      end
    end
  end

  // Hold a pick whose queue still has a fetch in flight
  assign pick_ready = pick_valid && !inflight[Q_ADDR_W'(pick_qid)];

  bnv_sq_pick #(
      .WRR_EN(WRR_EN),
      .QUEUES(QUEUES)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_clear        (i_ctrl.clear),
      .i_work         (pick_work),
      .i_prio         (prio_r),
      .i_io_ok        (credits_r != '0),
      .i_wrr          (wrr_r || i_ams_wrr),
      .i_weight_high  (weight_high_r),
      .i_weight_medium(weight_medium_r),
      .i_weight_low   (weight_low_r),
      .o_valid        (pick_valid),
      .o_qid          (pick_qid),
      .i_take         (pick_take)
  );

  // Pipeline fetches from pick to host read
  bnv_fetch_ctl #(
      .QUEUES(QUEUES),
      .TAGS  (TAGS)
  ) u_fetch_ctl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_clear              (i_ctrl.clear),
      .i_stop               (i_ctrl.stop),
      .i_shutdown           (i_ctrl.shutdown),
      .i_pick_valid         (pick_ready),
      .i_pick_qid           (pick_qid),
      .o_pick_take          (pick_take),
      .i_pick_ptr           (fetch_ptr_r[Q_ADDR_W'(pick_qid)]),
      .i_pick_tail          (tail_r[Q_ADDR_W'(pick_qid)]),
      .i_base               ({base_hi_rdata, base_lo_rdata}),
      .i_size               (info_rdata[QPTR_W-1:0]),
      .i_cqid               (info_rdata[INFO_W-1:QPTR_W]),
      .i_enable             (enable_r),
      .i_credits            (credits_r),
      .i_admin_credits      (admin_credits_r),
      .i_burst              (burst_r),
      .o_credit_take        (credit_take),
      .o_credit_take_admin  (credit_take_admin),
      .o_credit_take_count  (credit_take_count),
      .o_credit_shrink      (credit_shrink),
      .o_credit_shrink_admin(credit_shrink_admin),
      .o_credit_shrink_count(credit_shrink_count),
      .o_credit_drop        (credit_drop),
      .o_credit_drop_admin  (credit_drop_admin),
      .o_credit_drop_count  (credit_drop_count),
      .o_cqres_valid        (o_cqres_valid),
      .i_cqres_ready        (i_cqres_ready),
      .o_cqres              (o_cqres),
      .i_cqres_rsp_valid    (i_cqres_rsp_valid),
      .i_cqres_rsp_grant    (i_cqres_rsp_grant),
      .i_desc_ready         (desc_ready),
      .o_fetch_rd_valid     (o_fetch_rd_valid),
      .i_fetch_rd_ready     (i_fetch_rd_ready),
      .o_fetch_rd           (o_fetch_rd),
      .o_issue              (issue_take),
      .o_qid                (f_qid),
      .o_admin              (f_admin),
      .o_count              (f_count),
      .o_next               (f_next),
      .o_skip               (fetch_skip),
      .o_skip_qid           (skip_qid),
      .o_inflight           (inflight),
      .o_idle               (fetch_idle)
  );

  // Sum the credits that shrunk or dropped fetches give back
  always_comb begin
    io_credit_back = '0;
    admin_credit_back = '0;
    if (credit_shrink && credit_shrink_admin) begin
      admin_credit_back = admin_credit_back + credit_shrink_count;
    end else if (credit_shrink) begin
      io_credit_back = io_credit_back + (FETCH_CNT_W + 1)'(credit_shrink_count);
    end
    if (credit_drop && credit_drop_admin) begin
      admin_credit_back = admin_credit_back + credit_drop_count;
    end else if (credit_drop) begin
      io_credit_back = io_credit_back + (FETCH_CNT_W + 1)'(credit_drop_count);
    end
  end

  // Count tag credits, taken when a fetch is sized
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      tag_free_r     <= 1'b0;
      tag_free_qid_r <= '0;
      credits_r      <= CREDIT_W'(TAGS);
    end else begin
      tag_free_r <= i_tag_free_valid;
      tag_free_qid_r <= i_tag_free_sqid;
      credits_r <= credits_r + CREDIT_W'(tag_free_r) + CREDIT_W'(io_drop) +
          CREDIT_W'(io_credit_back) -
          ((credit_take && !credit_take_admin) ? CREDIT_W'(credit_take_count) : '0);
    end
  end

  // Count free mailbox entries less the admin SQEs already on their way to it. The mailbox is
  // cleared with the controller, so the count starts again from its depth.
  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      admin_credits_r <= FETCH_CNT_W'(MBOX_DEPTH);
    end else begin
      admin_credits_r <= admin_credits_r + FETCH_CNT_W'(i_mbox_pop) + FETCH_CNT_W'(admin_drop) +
          admin_credit_back -
          ((credit_take && credit_take_admin) ? credit_take_count : '0);
    end
  end

  // Count every I/O SQE from its fetch issue to its tag release or drop, for BUSY
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      busy_up[q] = (issue_take && !f_admin && (f_qid == QID_W'(q))) ? f_count : '0;
      busy_release[q] = tag_free_r && (tag_free_qid_r == QID_W'(q));
      busy_drop[q] = io_drop && (io_drop_qid == QID_W'(q));
    end
  end

  // A picked fetch that has not been issued yet also keeps its queue busy
  assign fetch_busy_queue = inflight[cfg_rd_qid];

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      for (int q = 0; q < QUEUES; q++) begin
        busy_r[q] <= '0;
      end
    end else begin
      for (int q = 1; q < QUEUES; q++) begin
        busy_r[q] <= busy_r[q] + CREDIT_W'(busy_up[q]) - CREDIT_W'(busy_release[q]) -
                     CREDIT_W'(busy_drop[q]);
      end
    end
  end

  // Register returning beats before their entry is looked up
  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy is not needed because o_ready already gives the stall
  bnv_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(2)
  ) u_beat (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(i_ctrl.clear),
      .i_valid(i_fetch_beat_valid),
      .o_ready(o_fetch_beat_ready),
      .i_data ({i_fetch_beat_entry, i_fetch_beat}),
      .o_valid(beat_valid),
      .i_ready(beat_ready),
      .o_data ({beat_entry, beat}),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Give each outstanding fetch an entry, and hold it behind older fetches of its queue
  bnv_fetch_track #(
      .QUEUES (QUEUES),
      .ENTRIES(ENTRIES)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_clear        (i_ctrl.clear),
      .o_ready        (desc_ready),
      .o_entry        (o_fetch_rd_entry),
      .i_issue        (issue_take),
      .i_issue_qid    (f_qid),
      .i_issue_admin  (f_admin),
      .i_issue_count  (f_count),
      .i_issue_head   (f_next),
      .i_look_entry   (ENTRY_W'(beat_entry)),
      .o_look_valid   (desc_valid),
      .o_look_wait    (desc_wait),
      .o_look_qid     (desc_qid),
      .o_look_admin   (desc_admin),
      .o_look_count   (desc_count),
      .o_look_head    (desc_head),
      .i_release      (desc_pop),
      .i_release_entry(ENTRY_W'(beat_entry)),
      .i_admin_busy   (admin_busy),
      .o_hold         (o_fetch_hold),
      .o_idle         (track_idle)
  );

  bnv_fetch_ret u_ret (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_clear       (i_ctrl.clear),
      .i_stop        (i_ctrl.stop),
      .i_desc_valid  (desc_valid),
      .i_desc_wait   (desc_wait),
      .o_desc_pop    (desc_pop),
      .i_desc_qid    (desc_qid),
      .i_desc_admin  (desc_admin),
      .i_desc_count  (desc_count),
      .i_desc_head   (desc_head),
      .i_beat_valid  (beat_valid),
      .o_beat_ready  (beat_ready),
      .i_beat        (beat),
      .i_beat_entry  (beat_entry),
      .o_sqe_valid   (o_sqe_valid),
      .i_sqe_ready   (i_sqe_ready),
      .o_sqe         (o_sqe),
      .o_asqe_valid  (o_asqe_valid),
      .i_asqe_ready  (i_asqe_ready),
      .o_asqe        (o_asqe),
      .o_sqhead_valid(o_sqhead_valid),
      .i_sqhead_ready(i_sqhead_ready),
      .o_sqhead      (o_sqhead),
      .o_fetch_err   (fetch_err),
      .o_io_drop     (io_drop),
      .o_io_drop_qid (io_drop_qid),
      .o_admin_drop  (admin_drop),
      .o_admin_busy  (admin_busy),
      .o_idle        (ret_idle)
  );

  // Report events and idle
  always_comb begin
    o_evt = '0;
    o_evt.inv_sq_db = inv_db_r;
    o_evt.host_fetch_err = fetch_err;
  end

  assign o_idle = fetch_idle && ret_idle && track_idle && !beat_valid && !db_valid_r;

  // Report queue enables and SQ deletions to the command table
  assign o_sq_enabled = NUM_QUEUES'(enable_r);

  always_ff @(posedge clk) begin
    if (!rst_n || i_ctrl.clear) begin
      o_sq_delete_valid <= 1'b0;
      o_sq_delete_qid   <= '0;
    end else begin
      o_sq_delete_valid <= cfg_wr_entry && (cfg_wr_field == 2'd3) && !i_cfg_wr.data[0] &&
                           enable_r[cfg_wr_qid];
      o_sq_delete_qid <= QID_W'(cfg_wr_qid);
    end
  end

`ifndef SYNTHESIS
  a_busy_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   tag_free_r |-> busy_r[Q_ADDR_W'(tag_free_qid_r)] != '0);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_r <= CREDIT_W'(TAGS));
  a_mbox_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   admin_credits_r <= FETCH_CNT_W'(MBOX_DEPTH));
  a_tag_free_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_tag_free_valid |-> 32'(i_tag_free_sqid) < QUEUES);
  a_fetch_beat_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_fetch_beat_valid |-> 32'(i_fetch_beat_entry) < ENTRIES);
  a_skip_queue :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_skip |-> 32'(skip_qid) < QUEUES);
  a_asqe_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || i_ctrl.clear)
                   o_asqe_valid |-> i_asqe_ready);
`endif

endmodule
