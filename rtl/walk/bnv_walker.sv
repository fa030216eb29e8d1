// PRP and SGL walker

module bnv_walker
  import bnv_pkg::*;
  import bnv_walk_pkg::*;
#(
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned LANES = 8,
    parameter int unsigned TAGS = NUM_TAGS,
    parameter int unsigned EXT_DEPTH = EXT_FIFO_DEPTH,
    parameter int unsigned UNIT_DEPTH = UNIT_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Control, of which only stop and clear act on the walker
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walk context and unit requests
    // Tag bits from the tag count up are unused at a reduced size.
    input logic i_ctx_valid,
    output logic o_ctx_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_ctx_t i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_xfer_valid,
    output logic o_xfer_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input xfer_req_t i_xfer,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_xerr_valid,
    input logic i_xerr_ready,
    output xfer_err_t o_xerr,

    // DMA segments
    output logic o_seg_valid,
    input  logic i_seg_ready,
    output seg_t o_seg,

    // List reads
    output logic o_list_rd_valid,
    input logic i_list_rd_ready,
    output host_rd_req_t o_list_rd,
    input logic i_list_beat_valid,
    output logic o_list_beat_ready,
    input host_rd_beat_t i_list_beat,

    // Status
    output logic o_idle
);

  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned LIST_READS = 32;
  localparam int unsigned READ_CNT_W = $clog2(LIST_READS + 1);
  localparam int unsigned ORDER_DEPTH = 64;
  localparam int unsigned OUTSTANDING_W = 10;
  localparam logic [PAGE_W:0] PAGE_BYTES = (PAGE_W + 1)'(HOST_PAGE_BYTES);
  localparam int unsigned TAG_IDX_W = (TAGS > 1) ? $clog2(TAGS) : 1;
  localparam int unsigned CTX_BANK_ROWS = 512;
  localparam int unsigned CTX_BANKS = (TAGS > CTX_BANK_ROWS) ? TAGS / CTX_BANK_ROWS : 1;
  localparam int unsigned BANK_W = (CTX_BANKS > 1) ? $clog2(CTX_BANKS) : 1;
  localparam int unsigned ROW_W = (CTX_BANKS > 1) ? TAG_IDX_W - BANK_W : TAG_IDX_W;

  typedef enum logic [1:0] {
    D_IDLE,
    D_HELD,
    D_LOAD,
    D_DROP
  } disp_state_e;

  logic drop_in;
  logic drop_r;
  logic [TAG_IDX_W-1:0] ctx_tag;
  logic [TAG_IDX_W-1:0] xfer_tag;
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] xfer_bank;
  logic [BANK_W-1:0] held_bank;
  xfer_req_t xfer_in;
  logic ctx_push;
  walk_state_t ctx_init;

  // Context RAM write stage and banks
  logic wr_valid_nxt;
  logic [TAG_IDX_W-1:0] wr_tag_nxt;
  walk_state_t wr_data_nxt;
  logic wr_valid_r;
  logic [TAG_IDX_W-1:0] wr_tag_r;
  walk_state_t wr_data_r;
  logic [CTX_BANKS-1:0] bank_read;
  walk_state_t bank_rdata[CTX_BANKS];
  walk_state_t ram_rdata;
  logic bypass_r;
  walk_state_t bypass_data_r;
  walk_state_t load_state;

  // Dispatch
  disp_state_e disp_r;
  xfer_req_t xfer_r;
  logic [LANE_W-1:0] disp_lane_r;
  logic [LANES-1:0] lane_valid_r;
  logic [TAG_IDX_W-1:0] lane_tag_r[LANES];
  logic [LANES-1:0] hit;
  logic [LANES-1:0] hit_r;
  logic [LANES-1:0] free;
  logic [LANES-1:0] free_r;
  logic [LANE_W-1:0] hit_lane;
  logic [LANE_W-1:0] free_lane;
  logic any_free;
  logic disp_hit;
  logic disp_miss;
  logic order_ready;

  // Write-back of lane state
  logic [LANES-1:0] wb_want;
  logic [LANES-1:0] wb_want_r;
  logic [LANES-1:0] wb_ok;
  logic [LANE_W-1:0] wb_lane;
  logic wb_any;

  // Lane ports
  logic [LANES-1:0] lane_load;
  walk_state_t lane_state[LANES];
  logic [LANES-1:0] lane_dirty;
  logic [LANES-1:0] lane_clean;
  logic [LANES-1:0] lane_free;
  logic [LANES-1:0] lane_idle;
  logic [LANES-1:0] lane_xfer_valid;
  logic [LANES-1:0] lane_xfer_ready;
  logic [LANES-1:0] lane_rd_valid;
  logic [LANES-1:0] lane_rd_ack;
  host_rd_req_t lane_rd[LANES];
  logic [LANES-1:0] lane_beat_valid;
  logic [LANES-1:0] lane_beat_ready;
  logic [LANES-1:0] lane_done_valid;
  logic [LANES-1:0] lane_done_ready;
  walk_done_t lane_done[LANES];
  logic [LANES-1:0] lane_ext_valid;
  logic [LANES-1:0] lane_ext_ready;
  walk_ext_t lane_ext[LANES];

  // List read issue and return
  logic rd_valid_r;
  host_rd_req_t rd_r;
  logic [LANE_W-1:0] rd_lane_r;
  // The round robin pointer is unused with one lane
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANE_W-1:0] rd_rr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_load;
  logic rd_pick_valid;
  logic [LANE_W-1:0] rd_pick;
  logic [READ_CNT_W-1:0] reads_r;
  logic rd_accept;
  logic owner_valid;
  logic [LANE_W-1:0] owner;
  logic owner_pop;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] rd_beats;
  logic beat_accept;

  // Unit order toward the segmenter
  logic order_valid;
  logic [LANE_W-1:0] order_lane;
  logic order_push;
  logic order_pop;
  logic [LANE_W-1:0] seg_lane_r;
  logic done_valid;
  logic done_ready;
  walk_done_t done_data;
  logic ext_valid;
  logic ext_ready;
  walk_ext_t ext_data;
  logic seg_busy;
  logic seg_valid;
  logic xerr_valid;

  // Lane numbers wrap in the round robin, so the count must be a power of two
  if (LANES < 1 || (LANES > 1 && LANES != (1 << LANE_W))) begin : g_lanes_check
    $error("LANES must be a power of two");
  end

  // Check the tag count, which also sets the RAM banks
  if (TAGS < 2 || TAGS > NUM_TAGS || TAGS != (1 << TAG_IDX_W)) begin : g_tags_check
    $error("TAGS must be a power of two from 2 to NUM_TAGS");
  end

  // Take tags below the tag count only
  assign ctx_tag  = i_ctx.tag[TAG_IDX_W-1:0];
  assign xfer_tag = i_xfer.tag[TAG_IDX_W-1:0];

  always_comb begin
    xfer_in = i_xfer;
    xfer_in.tag = TAG_W'(xfer_tag);
  end

  assign drop_in = i_ctrl.stop || i_ctrl.clear;

  // Register stop and clear
  // The lanes and the segmenter keep their own copies, so the control input
  // drives only these flops and the accept of a unit request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_r <= 1'b0;
    end else begin
      drop_r <= drop_in;
    end
  end

  // Store each command's context, giving lane write-backs the port first
  assign o_ctx_ready = rst_n && !wb_any;
  assign ctx_push = i_ctx_valid && o_ctx_ready;

  always_comb begin
    ctx_init = '0;
    ctx_init.psdt = i_ctx.psdt;
    ctx_init.dptr1 = i_ctx.dptr1;
    ctx_init.dptr2 = i_ctx.dptr2;
    ctx_init.mptr = i_ctx.mptr;
    ctx_init.lbads4k = i_ctx.lbads4k;
    ctx_init.host_meta = i_ctx.host_meta;
    ctx_init.ext_lba = i_ctx.ext_lba;
    ctx_init.nlb = i_ctx.nlb;
    ctx_init.dsm = i_ctx.dsm;
    ctx_init.dsm_nr = i_ctx.dsm_nr;
  end

  always_comb begin
    wr_valid_nxt = ctx_push;
    wr_tag_nxt   = ctx_tag;
    wr_data_nxt  = ctx_init;
    if (wb_any) begin
      wr_valid_nxt = 1'b1;
      wr_tag_nxt   = lane_tag_r[wb_lane];
      wr_data_nxt  = lane_state[wb_lane];
    end
  end

  // Register every RAM write
  // Only reset clears the stage, so a context taken during a stop is still stored.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= wr_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_nxt) begin
      wr_tag_r  <= wr_tag_nxt;
      wr_data_r <= wr_data_nxt;
    end
  end

  // Pick the bank of each tag
  if (CTX_BANKS > 1) begin : g_bank_sel
    assign wr_bank   = wr_tag_nxt[TAG_IDX_W-1:ROW_W];
    assign xfer_bank = xfer_tag[TAG_IDX_W-1:ROW_W];
    assign held_bank = xfer_r.tag[TAG_IDX_W-1:ROW_W];
  end else begin : g_bank_one
    assign wr_bank   = '0;
    assign xfer_bank = '0;
    assign held_bank = '0;
  end

  // Split the walk state RAM into banks of 512 rows by the upper tag bits
  // Each bank has its own write and read address registers, loaded only on
  // its own accesses, so synthesis keeps the copies apart and no address
  // flop drives more than the 20 macros of one bank. With 512 tags or fewer
  // there is one bank.
  for (genvar bank = 0; bank < CTX_BANKS; bank++) begin : g_ctx_bank
    logic we_r;
    logic [ROW_W-1:0] waddr_r;
    logic re_r;
    logic [ROW_W-1:0] raddr_r;
    logic write_here;
    logic take_here;

    assign write_here = wr_valid_nxt && (wr_bank == BANK_W'(bank));
    assign take_here  = (disp_r == D_IDLE) && i_xfer_valid && (xfer_bank == BANK_W'(bank));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        we_r <= 1'b0;
      end else begin
        we_r <= write_here;
      end
    end

    always_ff @(posedge clk) begin
      if (write_here) begin
        waddr_r <= wr_tag_nxt[ROW_W-1:0];
      end
    end

    // Read the held request's row in every cycle until it has loaded a lane
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        re_r <= 1'b0;
      end else if (disp_r == D_IDLE) begin
        re_r <= take_here;
      end else if (disp_r != D_HELD) begin
        re_r <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (take_here) begin
        raddr_r <= xfer_tag[ROW_W-1:0];
      end
    end

    assign bank_read[bank] = re_r;

    bnv_ram_1r1w #(
        .DEPTH(TAGS / CTX_BANKS),
        .WIDTH($bits(walk_state_t))
    ) u_ram (
        .clk    (clk),
        .i_we   (we_r),
        .i_waddr(waddr_r),
        .i_wdata(wr_data_r),
        .i_re   (re_r),
        .i_raddr(raddr_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Select the bank read for the held request
  always_comb begin
    ram_rdata = '0;
    for (int bank = 0; bank < CTX_BANKS; bank++) begin
      if (bank_read[bank]) begin
        ram_rdata = ram_rdata | bank_rdata[bank];
      end
    end
  end

  // Bypass a write still in the write stage
  // The request's state is read in the cycle after the request is taken, so
  // a context taken with the request reaches its bank in the cycle of the
  // read, and the RAM returns the old word then. The last held cycle is the
  // read that the lane loads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_r <= 1'b0;
    end else if (disp_r == D_HELD) begin
      bypass_r <= wr_valid_r && (wr_tag_r == xfer_r.tag[TAG_IDX_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (disp_r == D_HELD) begin
      bypass_data_r <= wr_data_r;
    end
  end

  assign load_state   = bypass_r ? bypass_data_r : ram_rdata;

  // Accept unit requests into one holding register
  // A request taken during stop passes through D_DROP, so requests are taken
  // every other cycle at most also while they are discarded. The accept
  // looks at stop itself, because the registered copy is a cycle late and
  // would discard a request taken in the first cycle after a stop.
  assign o_xfer_ready = rst_n && (disp_r == D_IDLE);

  // Look the tag up among the lanes as the request is taken
  // Lane tags change only when this same request loads a lane, so the match
  // stays right while the request is held. A lane dropped since then is
  // masked by its valid bit.
  always_ff @(posedge clk) begin
    if (o_xfer_ready && i_xfer_valid) begin
      xfer_r <= xfer_in;
      for (int lane = 0; lane < LANES; lane++) begin
        hit_r[lane] <= lane_valid_r[lane] && (lane_tag_r[lane] == xfer_tag);
      end
    end
  end

  // Find the lane that holds the unit's command, or a lane to load it into
  // Free lanes and write-backs are taken from the previous cycle to keep the
  // lane FIFO counts off the RAM ports. A lane only becomes busy or dirty
  // through the held request, so a lane free one cycle ago is still free.
  always_comb begin
    free = '0;
    wb_want = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      free[lane] = lane_free[lane] && (!lane_valid_r[lane] || !lane_dirty[lane]);
      wb_want[lane] = lane_valid_r[lane] && lane_free[lane] && lane_dirty[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      free_r <= '0;
      wb_want_r <= '0;
    end else begin
      free_r <= free;
      wb_want_r <= wb_want;
    end
  end

  assign hit   = hit_r & lane_valid_r;
  assign wb_ok = wb_want_r & lane_valid_r & lane_dirty & {LANES{!drop_r}};

  always_comb begin
    hit_lane  = '0;
    free_lane = '0;
    wb_lane   = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (hit_r[lane]) begin
        hit_lane = LANE_W'(lane);
      end
      if (free_r[lane]) begin
        free_lane = LANE_W'(lane);
      end
      if (wb_ok[lane]) begin
        wb_lane = LANE_W'(lane);
      end
    end
  end

  assign any_free = |free_r;
  assign wb_any = |wb_ok;
  assign disp_hit = (disp_r == D_HELD) && !drop_r && (|(hit & lane_xfer_ready)) && order_ready;
  assign disp_miss = (disp_r == D_HELD) && !drop_r && !(|hit) && order_ready && any_free;
  assign order_push = disp_hit || disp_miss;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disp_r <= D_IDLE;
    end else begin
      case (disp_r)
        D_IDLE: begin
          if (i_xfer_valid) begin
            disp_r <= drop_in ? D_DROP : D_HELD;
          end
        end
        D_HELD: begin
          if (drop_r || disp_hit) begin
            disp_r <= D_IDLE;
          end else if (disp_miss) begin
            disp_r <= D_LOAD;
          end
        end
        D_LOAD:  disp_r <= D_IDLE;
        default: disp_r <= D_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (disp_miss) begin
      disp_lane_r <= free_lane;
    end
  end

  // Track which command each lane holds
  // A new context for a held tag drops the lane's copy, because the old
  // command has finished and its state must not be written back.
  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      lane_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (ctx_push && lane_valid_r[lane] && lane_tag_r[lane] == ctx_tag) begin
          lane_valid_r[lane] <= 1'b0;
        end
      end
      if (disp_miss) begin
        lane_valid_r[free_lane] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (disp_miss) begin
      lane_tag_r[free_lane] <= xfer_r.tag[TAG_IDX_W-1:0];
    end
  end

  always_comb begin
    lane_load = '0;
    lane_xfer_valid = '0;
    lane_clean = '0;
    if (disp_r == D_LOAD && !drop_r) begin
      lane_load[disp_lane_r] = 1'b1;
      lane_xfer_valid[disp_lane_r] = 1'b1;
    end
    if (disp_hit) begin
      lane_xfer_valid = hit;
    end
    if (wb_any) begin
      lane_clean[wb_lane] = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (ctx_push && lane_tag_r[lane] == ctx_tag) begin
        lane_clean[lane] = 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bnv_walk_lane #(
        .SGL_EN    (SGL_EN),
        .EXT_DEPTH (EXT_DEPTH),
        .UNIT_DEPTH(UNIT_DEPTH)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .i_drop      (drop_in),
        .i_load      (lane_load[lane]),
        .i_load_state(load_state),
        .o_state     (lane_state[lane]),
        .o_dirty     (lane_dirty[lane]),
        .i_clean     (lane_clean[lane]),
        .o_free      (lane_free[lane]),
        .o_idle      (lane_idle[lane]),
        .i_xfer_valid(lane_xfer_valid[lane]),
        .o_xfer_ready(lane_xfer_ready[lane]),
        .i_xfer      (xfer_r),
        .o_rd_valid  (lane_rd_valid[lane]),
        .i_rd_ack    (lane_rd_ack[lane]),
        .o_rd        (lane_rd[lane]),
        .i_beat_valid(lane_beat_valid[lane]),
        .o_beat_ready(lane_beat_ready[lane]),
        .i_beat      (i_list_beat),
        .o_done_valid(lane_done_valid[lane]),
        .i_done_ready(lane_done_ready[lane]),
        .o_done      (lane_done[lane]),
        .o_ext_valid (lane_ext_valid[lane]),
        .i_ext_ready (lane_ext_ready[lane]),
        .o_ext       (lane_ext[lane])
    );
  end

  // Pick the next lane's list read in round robin
  if (LANES > 1) begin : g_rd_rr
    always_comb begin
      rd_pick_valid = 1'b0;
      rd_pick = '0;
      for (int step = LANES; step >= 1; step--) begin
        if (lane_rd_valid[rd_rr_r+LANE_W'(step)]) begin
          rd_pick_valid = 1'b1;
          rd_pick = rd_rr_r + LANE_W'(step);
        end
      end
    end
  end else begin : g_rd_one
    assign rd_pick_valid = lane_rd_valid[0];
    assign rd_pick = '0;
  end

  // Hold at most the DMA's list reads outstanding, counting the one offered
  assign rd_load = (!rd_valid_r || i_list_rd_ready) && rd_pick_valid && !drop_r &&
      (reads_r < READ_CNT_W'(LIST_READS));
  assign rd_accept = o_list_rd_valid && i_list_rd_ready;

  always_comb begin
    lane_rd_ack = '0;
    if (rd_load) begin
      lane_rd_ack[rd_pick] = 1'b1;
    end
  end

  // A stop withdraws a list read that is still offered, because the DMA takes no
  // request during stop. A read taken in the same cycle is counted and drained.
  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      rd_valid_r <= 1'b0;
      rd_rr_r <= '0;
    end else if (rd_load) begin
      rd_valid_r <= 1'b1;
      rd_rr_r <= rd_pick;
    end else if (i_list_rd_ready) begin
      rd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      rd_r <= lane_rd[rd_pick];
      rd_lane_r <= rd_pick;
    end
  end

  assign o_list_rd_valid = rd_valid_r && !drop_r;
  assign o_list_rd = rd_r;

  // Count reads from offer to last beat
  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      reads_r <= '0;
    end else begin
      reads_r <= reads_r + READ_CNT_W'(rd_load) - READ_CNT_W'(owner_pop);
    end
  end

  // Route returned beats to the lane of the oldest read, since they come back in order
  /* verilator lint_off PINCONNECTEMPTY */
  bnv_fifo #(
      .WIDTH(LANE_W),
      .DEPTH(LIST_READS)
  ) u_owner_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop_r),
      .i_valid(rd_accept),
      .o_ready(),
      .i_data (rd_lane_r),
      .o_valid(owner_valid),
      .i_ready(owner_pop),
      .o_data (owner),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    lane_beat_valid = '0;
    if (i_list_beat_valid && owner_valid && !drop_r) begin
      lane_beat_valid[owner] = 1'b1;
    end
  end

  assign o_list_beat_ready = rst_n &&
      (drop_r ? (outstanding_r != '0) : (owner_valid && lane_beat_ready[owner]));
  assign beat_accept = i_list_beat_valid && o_list_beat_ready;
  assign owner_pop = beat_accept && !drop_r && i_list_beat.last;
  assign rd_beats = OUTSTANDING_W'((RD_LEN_W'(o_list_rd.addr[4:0]) + o_list_rd.len - 1'b1) >> 5) +
      1'b1;

  // Count beats still to come, so a stop can drain them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + (rd_accept ? rd_beats : '0) - OUTSTANDING_W'(beat_accept);
    end
  end

  // Keep the units in acceptance order toward the segmenter
  /* verilator lint_off PINCONNECTEMPTY */
  bnv_fifo #(
      .WIDTH(LANE_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop_r),
      .i_valid(order_push),
      .o_ready(order_ready),
      .i_data (disp_hit ? hit_lane : free_lane),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_lane),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign done_valid = order_valid && lane_done_valid[order_lane];
  assign done_data  = lane_done[order_lane];
  assign order_pop  = done_valid && done_ready;

  always_ff @(posedge clk) begin
    if (order_pop) begin
      seg_lane_r <= order_lane;
    end
  end

  assign ext_valid = lane_ext_valid[seg_lane_r];
  assign ext_data  = lane_ext[seg_lane_r];

  always_comb begin
    lane_done_ready = '0;
    lane_ext_ready  = '0;
    if (order_valid) begin
      lane_done_ready[order_lane] = done_ready;
    end
    lane_ext_ready[seg_lane_r] = ext_ready;
  end

  bnv_walk_seg u_seg (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_drop      (drop_in),
      .i_done_valid(done_valid),
      .o_done_ready(done_ready),
      .i_done      (done_data),
      .i_ext_valid (ext_valid),
      .o_ext_ready (ext_ready),
      .i_ext       (ext_data),
      .o_seg_valid (seg_valid),
      .i_seg_ready (i_seg_ready),
      .o_seg       (o_seg),
      .o_xerr_valid(xerr_valid),
      .i_xerr_ready(i_xerr_ready),
      .o_xerr      (o_xerr),
      .o_busy      (seg_busy)
  );

  // Withdraw segments and errors once the stop is registered, as the segmenter empties
  assign o_seg_valid = seg_valid && !drop_r;
  assign o_xerr_valid = xerr_valid && !drop_r;

  // Leave the write stage out of idle
  // A write in the stage reaches its bank at the next edge even when reset
  // is asserted in that cycle, and stop and clear never drop it.
  assign o_idle = (disp_r == D_IDLE) && (&lane_idle) && !(|lane_done_valid) &&
      !(|lane_ext_valid) && !wb_any && !(|wb_want) && !seg_busy && !order_valid && !rd_valid_r &&
      (outstanding_r == '0);

`ifndef SYNTHESIS
  logic [LANES-1:0] hit_live;
  walk_state_t mirror[TAGS];
  logic [TAGS-1:0] mirror_set;
  walk_state_t mirror_word_r;
  logic mirror_known_r;

  // Mirror the walk state RAM without its write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mirror_set <= '0;
    end else if (wr_valid_nxt) begin
      mirror_set[wr_tag_nxt] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid_nxt) begin
      mirror[wr_tag_nxt] <= wr_data_nxt;
    end
    if (disp_r == D_HELD) begin
      mirror_word_r  <= mirror[xfer_r.tag[TAG_IDX_W-1:0]];
      mirror_known_r <= mirror_set[xfer_r.tag[TAG_IDX_W-1:0]];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hit_live[lane] = lane_valid_r[lane] && (lane_tag_r[lane] == xfer_r.tag[TAG_IDX_W-1:0]);
    end
  end

  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_ctx_valid && !o_ctx_ready |=> i_ctx_valid && $stable(
      i_ctx
  ));
  a_list_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r)
                   o_list_rd_valid && !i_list_rd_ready |=> o_list_rd_valid && $stable(
      o_list_rd
  ));
  a_list_rd_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_list_rd_valid |-> o_list_rd.len != '0 &&
                   o_list_rd.len <= RD_LEN_W'(HOST_RD_MAX_BYTES) &&
                   ({1'b0, o_list_rd.addr[PAGE_W-1:0]} + (PAGE_W + 1)'(o_list_rd.len)) <=
                   PAGE_BYTES);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_accept |-> outstanding_r != '0);
  a_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r) i_list_beat_valid |-> owner_valid);
  a_one_lane_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit));
  a_hit_current :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r) disp_r == D_HELD |-> hit == hit_live);
  a_free_lane_clean :
  assert property (@(posedge clk) disable iff (!rst_n) disp_miss |-> free[free_lane]);
  a_xfer_pacing :
  assert property (@(posedge clk) disable iff (!rst_n) i_xfer_valid && o_xfer_ready |=> !o_xfer_ready);
  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_r == D_HELD |-> bank_read == (CTX_BANKS'(1) << held_bank));
  a_load_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_r == D_LOAD && !drop_r && mirror_known_r |-> load_state == mirror_word_r);
  a_ctx_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_ctx_valid |-> 32'(i_ctx.tag) < TAGS);
  a_xfer_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_xfer_valid |-> 32'(i_xfer.tag) < TAGS);
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_r <= READ_CNT_W'(LIST_READS));
`endif

endmodule
