// Host read issue and return routing

module bnv_dma_rd
  import bnv_pkg::*;
#(
    parameter  int unsigned FETCH_ENTRY_BEATS = 16,
    parameter  int unsigned LIST_ROB_BEATS    = 256,
    parameter  int unsigned LAND_BEATS        = 512,
    parameter  int unsigned RD_TAGS           = HOST_RD_TAGS,
    localparam int unsigned TAG_ID_W          = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1,
    localparam int unsigned LAND_W            = TAG_ID_W + 4 + 1 + DATA_W
) (
    input logic clk,
    input logic rst_n,

    input logic i_stop,

    // Host AXI4 read channels
    output logic o_host_arvalid,
    input logic i_host_arready,
    output logic [HOST_ID_W-1:0] o_host_arid,
    output logic [HOST_ADDR_W-1:0] o_host_araddr,
    output logic [7:0] o_host_arlen,
    output logic [2:0] o_host_arsize,
    output logic [1:0] o_host_arburst,
    input logic i_host_rvalid,
    output logic o_host_rready,
    input logic [HOST_ID_W-1:0] i_host_rid,
    input logic [HOST_DATA_W-1:0] i_host_rdata,
    input logic [1:0] i_host_rresp,
    input logic i_host_rlast,

    // SQE fetch reads
    input logic i_fetch_rd_valid,
    output logic o_fetch_rd_ready,
    input host_rd_req_t i_fetch_rd,
    input logic [FETCH_ENTRY_W-1:0] i_fetch_rd_entry,
    input logic [FETCH_ENTRIES-1:0] i_fetch_hold,
    output logic o_fetch_beat_valid,
    input logic i_fetch_beat_ready,
    output host_rd_beat_t o_fetch_beat,
    output logic [FETCH_ENTRY_W-1:0] o_fetch_beat_entry,

    // List reads
    input logic i_list_rd_valid,
    output logic o_list_rd_ready,
    input host_rd_req_t i_list_rd,
    output logic o_list_beat_valid,
    input logic i_list_beat_ready,
    output host_rd_beat_t o_list_beat,

    // Placement reads
    input logic i_chunk_valid,
    input logic [HOST_ADDR_W-1:0] i_chunk_addr,
    input logic [4:0] i_chunk_beats,
    output logic o_chunk_issue,
    output logic [TAG_ID_W-1:0] o_chunk_tag,

    // Placement beats
    output logic o_land_valid,
    input logic i_land_ready,
    output logic [LAND_W-1:0] o_land,
    input logic i_tag_free,
    input logic [TAG_ID_W-1:0] i_tag_free_id,

    output logic o_stale_rsp,
    output logic o_idle
);

  localparam int unsigned NUM_SRC = 3;
  localparam int unsigned SRC_FETCH = 0;
  localparam int unsigned SRC_LIST = 1;
  localparam int unsigned SRC_SEG = 2;
  localparam int unsigned FETCH_ADDR_W = $clog2(FETCH_ENTRIES * FETCH_ENTRY_BEATS);
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_ROB_BEATS);
  localparam int unsigned BASE_W = (FETCH_ADDR_W > LIST_ADDR_W) ? FETCH_ADDR_W : LIST_ADDR_W;
  localparam int unsigned LIST_SPACE_W = $clog2(LIST_ROB_BEATS + 1);
  localparam int unsigned LAND_SPACE_W = $clog2(LAND_BEATS + 1);

  typedef enum logic [1:0] {
    KIND_FETCH = 2'd0,
    KIND_LIST  = 2'd1,
    KIND_SEG   = 2'd2
  } kind_e;

  typedef struct packed {
    kind_e             kind;
    logic [BASE_W-1:0] base;
  } tag_info_t;

  // Client splitters
  logic fetch_chunk_valid;
  logic [HOST_ADDR_W-1:0] fetch_chunk_addr;
  logic [4:0] fetch_chunk_beats;
  logic fetch_chunk_final;
  logic fetch_client_idle;
  logic list_chunk_valid;
  logic [HOST_ADDR_W-1:0] list_chunk_addr;
  logic [4:0] list_chunk_beats;
  logic list_chunk_final;
  logic list_client_idle;

  // Return buffers
  logic [FETCH_ENTRY_W-1:0] fetch_entry_r;
  logic [FETCH_ADDR_W-1:0] fetch_base;
  logic fetch_done;
  logic fetch_tag_free;
  logic [TAG_ID_W-1:0] fetch_tag_free_id;
  logic fetch_rob_idle;
  logic [LIST_SPACE_W-1:0] list_space;
  logic list_order_ready;
  logic [LIST_ADDR_W-1:0] list_base;
  logic list_tag_free;
  logic [TAG_ID_W-1:0] list_tag_free_id;
  logic list_rob_idle;
  logic [LAND_SPACE_W-1:0] land_space;
  logic land_empty;

  // Issue
  logic [NUM_SRC-1:0] src_eligible;
  logic [NUM_SRC-1:0] src_grant;
  logic [1:0] last_src_r;
  logic issue;
  logic [HOST_ADDR_W-1:0] issue_addr;
  logic [4:0] issue_beats;
  logic ar_free;

  // Tags
  logic [RD_TAGS-1:0] tag_free_r;
  logic [RD_TAGS-1:0] tag_busy_r;
  logic [RD_TAGS-1:0] tag_done_r;
  logic [RD_TAGS-1:0] tag_err_r;
  logic [RD_TAGS-1:0] tag_fresh_r;
  kind_e issue_kind;
  logic [BASE_W-1:0] issue_base;
  logic tag_found;
  logic [TAG_ID_W-1:0] tag_pick;

  // Registered R beat
  logic r_valid_r;
  logic [HOST_ID_W-1:0] r_id_r;
  logic [DATA_W-1:0] r_data_r;
  logic r_err_r;
  logic r_last_r;
  logic [TAG_ID_W-1:0] r_tag;
  logic [TAG_ID_W-1:0] rid_tag;
  tag_info_t info_rdata;
  logic [3:0] beat_rdata;
  logic [3:0] beat_next;
  logic [3:0] beat_bypass_r;
  logic beat_hit_r;
  logic fresh_r;
  logic r_unsent_r;
  logic r_stale;
  logic r_live;
  kind_e r_kind;
  logic [BASE_W-1:0] r_base;
  logic [3:0] r_beat;

  bnv_dma_rd_client u_fetch_client (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_stop       (i_stop),
      .i_req_valid  (i_fetch_rd_valid),
      .o_req_ready  (o_fetch_rd_ready),
      .i_req        (i_fetch_rd),
      .o_chunk_valid(fetch_chunk_valid),
      .o_chunk_addr (fetch_chunk_addr),
      .o_chunk_beats(fetch_chunk_beats),
      .o_chunk_final(fetch_chunk_final),
      .i_chunk_issue(src_grant[SRC_FETCH]),
      .o_idle       (fetch_client_idle)
  );

  bnv_dma_rd_client u_list_client (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_stop       (i_stop),
      .i_req_valid  (i_list_rd_valid),
      .o_req_ready  (o_list_rd_ready),
      .i_req        (i_list_rd),
      .o_chunk_valid(list_chunk_valid),
      .o_chunk_addr (list_chunk_addr),
      .o_chunk_beats(list_chunk_beats),
      .o_chunk_final(list_chunk_final),
      .i_chunk_issue(src_grant[SRC_LIST]),
      .o_idle       (list_client_idle)
  );

  // Keep the entry of the fetch request in the splitter, which never splits an aligned fetch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_entry_r <= '0;
    end else if (i_fetch_rd_valid && o_fetch_rd_ready) begin
      fetch_entry_r <= i_fetch_rd_entry;
    end
  end

  assign fetch_base = {fetch_entry_r, $clog2(FETCH_ENTRY_BEATS)'(0)};

  // Pick the lowest free tag
  always_comb begin
    tag_found = 1'b0;
    tag_pick  = '0;
    for (int t = RD_TAGS - 1; t >= 0; t--) begin
      if (tag_free_r[t]) begin
        tag_found = 1'b1;
        tag_pick  = TAG_ID_W'(t);
      end
    end
  end

  // Arbitrate among sources with return space reserved
  assign ar_free = !o_host_arvalid || i_host_arready;

  always_comb begin
    src_eligible[SRC_FETCH] = fetch_chunk_valid;
    src_eligible[SRC_LIST] = list_chunk_valid && list_order_ready &&
        (LIST_SPACE_W'(list_chunk_beats) <= list_space);
    src_eligible[SRC_SEG] = i_chunk_valid && (LAND_SPACE_W'(i_chunk_beats) <= land_space);
    if (!tag_found || !ar_free || !rst_n) begin
      src_eligible = '0;
    end
    src_grant = '0;
    case (last_src_r)
      2'd0: begin
        if (src_eligible[SRC_LIST]) src_grant[SRC_LIST] = 1'b1;
        else if (src_eligible[SRC_SEG]) src_grant[SRC_SEG] = 1'b1;
        else if (src_eligible[SRC_FETCH]) src_grant[SRC_FETCH] = 1'b1;
      end
      2'd1: begin
        if (src_eligible[SRC_SEG]) src_grant[SRC_SEG] = 1'b1;
        else if (src_eligible[SRC_FETCH]) src_grant[SRC_FETCH] = 1'b1;
        else if (src_eligible[SRC_LIST]) src_grant[SRC_LIST] = 1'b1;
      end
      default: begin
        if (src_eligible[SRC_FETCH]) src_grant[SRC_FETCH] = 1'b1;
        else if (src_eligible[SRC_LIST]) src_grant[SRC_LIST] = 1'b1;
        else if (src_eligible[SRC_SEG]) src_grant[SRC_SEG] = 1'b1;
      end
    endcase
  end

  assign issue = |src_grant;

  always_comb begin
    issue_addr  = i_chunk_addr;
    issue_beats = i_chunk_beats;
    if (src_grant[SRC_FETCH]) begin
      issue_addr  = fetch_chunk_addr;
      issue_beats = fetch_chunk_beats;
    end else if (src_grant[SRC_LIST]) begin
      issue_addr  = list_chunk_addr;
      issue_beats = list_chunk_beats;
    end
  end

  assign o_chunk_issue = src_grant[SRC_SEG];
  assign o_chunk_tag   = tag_pick;

  // Drive the AR channel from a register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_host_arvalid <= 1'b0;
      o_host_arid    <= '0;
      o_host_araddr  <= '0;
      o_host_arlen   <= '0;
      last_src_r     <= '0;
    end else begin
      if (issue) begin
        o_host_arvalid <= 1'b1;
        o_host_arid    <= HOST_ID_W'(tag_pick);
        o_host_araddr  <= {issue_addr[HOST_ADDR_W-1:5], 5'd0};
        o_host_arlen   <= 8'(issue_beats - 1'b1);
        last_src_r     <= src_grant[SRC_LIST] ? 2'd1 : (src_grant[SRC_SEG] ? 2'd2 : 2'd0);
      end else if (i_host_arready) begin
        o_host_arvalid <= 1'b0;
      end
    end
  end

  assign o_host_arsize  = 3'd5;
  assign o_host_arburst = 2'b01;

  // Register every R beat; the channel is never stalled
  assign o_host_rready  = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_r <= 1'b0;
      r_id_r    <= '0;
      r_err_r   <= 1'b0;
      r_last_r  <= 1'b0;
    end else begin
      r_valid_r <= i_host_rvalid;
      r_id_r    <= i_host_rid;
      r_err_r   <= i_host_rresp[1];
      r_last_r  <= i_host_rlast;
    end
  end

  always_ff @(posedge clk) begin
    r_data_r <= i_host_rdata;
  end

  // Read the kind, buffer base and beat count of each tag as its beat is registered
  assign rid_tag = i_host_rid[TAG_ID_W-1:0];

  bnv_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH($bits(tag_info_t))
  ) u_tag_info (
      .clk    (clk),
      .i_we   (issue),
      .i_waddr(tag_pick),
      .i_wdata({issue_kind, issue_base}),
      .i_re   (i_host_rvalid),
      .i_raddr(rid_tag),
      .o_rdata(info_rdata)
  );

  bnv_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH(4)
  ) u_tag_beat (
      .clk    (clk),
      .i_we   (r_live),
      .i_waddr(r_tag),
      .i_wdata(beat_next),
      .i_re   (i_host_rvalid),
      .i_raddr(rid_tag),
      .o_rdata(beat_rdata)
  );

  // Take a beat count written in the cycle of the read from a register, because the RAM returns
  // the old word. The tag info needs no such bypass, because a live beat comes at least two cycles
  // after its tag's issue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_hit_r <= 1'b0;
    end else begin
      beat_hit_r <= r_live && (r_tag == rid_tag);
    end
  end

  // Read the first-beat flag with the RAMs, with this cycle's update applied as in the flag vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= tag_fresh_r[rid_tag] && !(r_live && (r_tag == rid_tag));
    end
  end

  always_ff @(posedge clk) begin
    beat_bypass_r <= beat_next;
  end

  // Mark a beat whose tag is loaded into AR in its cycle or still waits there. A tag is busy from
  // issue, but its read is outstanding only after the AR handshake, so such a beat is stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_unsent_r <= 1'b0;
    end else begin
      r_unsent_r <= (issue && (tag_pick == rid_tag)) ||
          (o_host_arvalid && (o_host_arid == i_host_rid));
    end
  end

  // Route the beat by the kind of its tag
  // The first beat of a tag counts from zero, so the issue writes no beat count.
  always_comb begin
    r_tag   = r_id_r[TAG_ID_W-1:0];
    r_stale = r_valid_r && ((r_id_r >= HOST_ID_W'(RD_TAGS)) || !tag_busy_r[r_tag] || r_unsent_r);
    r_live  = r_valid_r && !r_stale;
    r_kind  = info_rdata.kind;
    r_base  = info_rdata.base;
    if (fresh_r) begin
      r_beat = '0;
    end else if (beat_hit_r) begin
      r_beat = beat_bypass_r;
    end else begin
      r_beat = beat_rdata;
    end
    beat_next = r_last_r ? '0 : r_beat + 1'b1;
  end

  assign o_stale_rsp = r_stale;

  // Keep per-tag state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_free_r <= '1;
      tag_busy_r <= '0;
      tag_done_r <= '0;
      tag_err_r  <= '0;
    end else begin
      if (r_live) begin
        if (r_err_r) begin
          tag_err_r[r_tag] <= 1'b1;
        end
        if (r_last_r) begin
          tag_busy_r[r_tag] <= 1'b0;
          tag_done_r[r_tag] <= 1'b1;
        end
      end
      if (issue) begin
        tag_free_r[tag_pick] <= 1'b0;
        tag_busy_r[tag_pick] <= 1'b1;
        tag_done_r[tag_pick] <= 1'b0;
        tag_err_r[tag_pick]  <= 1'b0;
      end
      if (fetch_tag_free) begin
        tag_free_r[fetch_tag_free_id] <= 1'b1;
      end
      if (list_tag_free) begin
        tag_free_r[list_tag_free_id] <= 1'b1;
      end
      if (i_tag_free) begin
        tag_free_r[i_tag_free_id] <= 1'b1;
      end
    end
  end

  // Mark tags whose first beat is still to come
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_fresh_r <= '0;
    end else begin
      if (r_live) begin
        tag_fresh_r[r_tag] <= 1'b0;
      end
      if (issue) begin
        tag_fresh_r[tag_pick] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (src_grant[SRC_FETCH]) begin
      issue_kind = KIND_FETCH;
      issue_base = BASE_W'(fetch_base);
    end else if (src_grant[SRC_LIST]) begin
      issue_kind = KIND_LIST;
      issue_base = BASE_W'(list_base);
    end else begin
      issue_kind = KIND_SEG;
      issue_base = '0;
    end
  end

  // Fetch reads leave as each completes, in any order except where the client holds an entry
  assign fetch_done = r_live && r_last_r && (r_kind == KIND_FETCH);

  bnv_dma_fetch_buf #(
      .ENTRY_BEATS(FETCH_ENTRY_BEATS),
      .RD_TAGS    (RD_TAGS)
  ) u_fetch_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_issue      (src_grant[SRC_FETCH]),
      .i_issue_entry(fetch_entry_r),
      .i_issue_tag  (tag_pick),
      .i_issue_beats(fetch_chunk_beats),
      .i_wr_valid   (r_live && r_kind == KIND_FETCH),
      .i_wr_addr    (FETCH_ADDR_W'(r_base) + FETCH_ADDR_W'(r_beat)),
      .i_wr_data    (r_data_r),
      .i_done       (fetch_done),
      .i_done_entry (r_base[FETCH_ADDR_W-1-:FETCH_ENTRY_W]),
      .i_done_err   (r_err_r || tag_err_r[r_tag]),
      .i_hold       (i_fetch_hold),
      .o_beat_valid (o_fetch_beat_valid),
      .i_beat_ready (i_fetch_beat_ready),
      .o_beat       (o_fetch_beat),
      .o_beat_entry (o_fetch_beat_entry),
      .o_tag_free   (fetch_tag_free),
      .o_tag_free_id(fetch_tag_free_id),
      .o_idle       (fetch_rob_idle)
  );

  // List reads are often a few descriptors each, so they are bounded by count before beats
  bnv_dma_rob #(
      .DEPTH  (LIST_ROB_BEATS),
      .ORDERS (32),
      .RD_TAGS(RD_TAGS)
  ) u_list_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .o_space      (list_space),
      .o_order_ready(list_order_ready),
      .o_base       (list_base),
      .i_issue      (src_grant[SRC_LIST]),
      .i_issue_tag  (tag_pick),
      .i_issue_beats(list_chunk_beats),
      .i_issue_final(list_chunk_final),
      .i_wr_valid   (r_live && r_kind == KIND_LIST),
      .i_wr_addr    (LIST_ADDR_W'(r_base) + LIST_ADDR_W'(r_beat)),
      .i_wr_data    (r_data_r),
      .i_tag_done   (tag_done_r),
      .i_tag_err    (tag_err_r),
      .o_beat_valid (o_list_beat_valid),
      .i_beat_ready (i_list_beat_ready),
      .o_beat       (o_list_beat),
      .o_tag_free   (list_tag_free),
      .o_tag_free_id(list_tag_free_id),
      .o_idle       (list_rob_idle)
  );

  bnv_dma_land_fifo #(
      .WIDTH(LAND_W),
      .DEPTH(LAND_BEATS),
      .RES_W(5)
  ) u_land (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_reserve      (src_grant[SRC_SEG]),
      .i_reserve_count(i_chunk_beats),
      .o_space        (land_space),
      .i_valid        (r_live && r_kind == KIND_SEG),
      .i_data         ({r_tag, r_beat, r_err_r, r_data_r}),
      .o_valid        (o_land_valid),
      .i_ready        (i_land_ready),
      .o_data         (o_land),
      .o_empty        (land_empty)
  );

  logic unused_bits;
  assign unused_bits = ^{i_host_rresp[0], issue_addr[4:0]};

  assign o_idle = (tag_busy_r == '0) && !o_host_arvalid && !r_valid_r && fetch_client_idle &&
      list_client_idle && fetch_rob_idle && list_rob_idle && land_empty;

`ifndef SYNTHESIS
  // Reads outstanding from their AR handshake to their last beat, sampled as each beat arrives
  logic [RD_TAGS-1:0] accepted_mirror_r;
  logic r_accepted_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_mirror_r <= '0;
      r_accepted_r <= 1'b0;
    end else begin
      if (r_live && r_last_r) begin
        accepted_mirror_r[r_tag] <= 1'b0;
      end
      if (o_host_arvalid && i_host_arready) begin
        accepted_mirror_r[o_host_arid[TAG_ID_W-1:0]] <= 1'b1;
      end
      r_accepted_r <= (i_host_rid < HOST_ID_W'(RD_TAGS)) && accepted_mirror_r[rid_tag] &&
          !(r_live && r_last_r && (r_tag == rid_tag));
    end
  end

  a_stale_exact :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_r |-> r_stale == !r_accepted_r);

  // Mirror of the per-tag fields in flops, to check the RAMs and their bypasses
  kind_e mirror_kind_r[RD_TAGS];
  logic [BASE_W-1:0] mirror_base_r[RD_TAGS];
  logic [3:0] mirror_beat_r[RD_TAGS];

  always_ff @(posedge clk) begin
    if (r_live) begin
      mirror_beat_r[r_tag] <= r_last_r ? '0 : mirror_beat_r[r_tag] + 1'b1;
    end
    if (issue) begin
      mirror_beat_r[tag_pick] <= '0;
      mirror_kind_r[tag_pick] <= issue_kind;
      mirror_base_r[tag_pick] <= issue_base;
    end
  end

  a_fresh_word :
  assert property (@(posedge clk) disable iff (!rst_n) r_live |-> fresh_r == tag_fresh_r[r_tag]);
  a_tag_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_live |-> r_kind == mirror_kind_r[r_tag] && r_base == mirror_base_r[r_tag] &&
                   r_beat == mirror_beat_r[r_tag]);
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_host_arvalid && !i_host_arready |=> o_host_arvalid && $stable(
      {o_host_arid, o_host_araddr, o_host_arlen}
  ));
  a_ar_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_host_arvalid |-> (13'(o_host_araddr[11:0]) + ((13'(o_host_arlen) + 1'b1) << 5))
                   <= 13'(HOST_PAGE_BYTES));
  a_ar_max_beats :
  assert property (@(posedge clk) disable iff (!rst_n) o_host_arvalid |-> o_host_arlen < 8'd16);
  a_fetch_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_fetch_rd_valid |-> (i_fetch_rd.addr[5:0] == '0) && (i_fetch_rd.len[5:0] == '0));
  a_fetch_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) src_grant[SRC_FETCH] |-> fetch_chunk_final);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_grant));
  a_free_only_used :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_tag_free |-> !tag_free_r[i_tag_free_id] && !tag_busy_r[i_tag_free_id]);
  a_free_sources_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(fetch_tag_free && list_tag_free && fetch_tag_free_id == list_tag_free_id) &&
                   !(fetch_tag_free && i_tag_free && fetch_tag_free_id == i_tag_free_id) &&
                   !(list_tag_free && i_tag_free && list_tag_free_id == i_tag_free_id));
`endif

endmodule
