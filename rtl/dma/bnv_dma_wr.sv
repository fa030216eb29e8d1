// Ordered host write path

module bnv_dma_wr
  import bnv_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH  = 2,
    parameter int unsigned POSTED_DEPTH = 4,
    parameter int unsigned DATA_DEPTH   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic i_stop,

    // Slot-to-host segments and posted writes
    input logic i_seg_valid,
    output logic o_seg_ready,
    input seg_t i_seg,
    input logic i_cplwr_valid,
    output logic o_cplwr_ready,
    input cpl_wr_t i_cplwr,

    // Host AXI4 write channels
    output logic o_host_awvalid,
    input logic i_host_awready,
    output logic [HOST_ID_W-1:0] o_host_awid,
    output logic [HOST_ADDR_W-1:0] o_host_awaddr,
    output logic [7:0] o_host_awlen,
    output logic [2:0] o_host_awsize,
    output logic [1:0] o_host_awburst,
    output logic o_host_wvalid,
    input logic i_host_wready,
    output logic [HOST_DATA_W-1:0] o_host_wdata,
    output logic [HOST_DATA_W/8-1:0] o_host_wstrb,
    output logic o_host_wlast,
    input logic i_host_bvalid,
    output logic o_host_bready,
    input logic [HOST_ID_W-1:0] i_host_bid,
    input logic [1:0] i_host_bresp,

    // Slot reads
    output logic o_brd_valid,
    input logic i_brd_ready,
    output buf_rd_t o_brd,
    input logic i_brd_rvalid,
    input logic [DATA_W-1:0] i_brd_rdata,

    // Unit events
    output logic o_sent_valid,
    input logic i_sent_ready,
    output xfer_evt_t o_sent,

    output logic o_wr_err,
    output hwr_id_t o_wr_err_id,
    output logic o_stale_rsp,
    output logic o_idle
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned POSTED_CNT_W = $clog2(POSTED_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = QUEUE_DEPTH + POSTED_DEPTH;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned DCNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned BEAT_W = 8;
  localparam int unsigned BURST_BEATS = HOST_RD_MAX_BYTES / BYTES;
  localparam int unsigned OUTSTANDING_W = 10;
  localparam int unsigned WRITES = 2 ** OUTSTANDING_W;

  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;
    logic [SEG_LEN_W-1:0]   len;
    logic [SLOT_W-1:0]      slot;
    logic [SLOT_BYTE_W-1:0] slot_off;
    logic [TAG_W-1:0]       tag;
  } wseg_t;

  // Segment flags steer both heads, so they are kept apart and reset
  typedef struct packed {
    logic bucket;
    logic last;
  } wflags_t;

  // The flags sit in the low bits, which the beat FIFO resets
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    logic              last;
    logic              evt;
    logic              nobeat;
  } wbeat_t;

  localparam int unsigned WBEAT_CTRL_W = 3;

  typedef struct packed {
    logic [HOST_ADDR_W-1:0] addr;
    logic [7:0]             len;
    hwr_id_t                id;
  } aw_t;

  // Segment queue with a reader head and a sequencer head
  wseg_t queue_r[QUEUE_DEPTH];
  wflags_t queue_flags_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic [QUEUE_PTR_W-1:0] queue_seq_r;
  logic [QUEUE_CNT_W-1:0] queue_count_r;
  logic [QUEUE_CNT_W-1:0] queue_unread_r;
  logic take_seg;
  logic take_cpl;
  logic queue_free;

  // Posted writes and the order of acceptance
  logic posted_ready;
  logic posted_valid;
  cpl_wr_t posted_head;
  logic posted_pop;
  logic order_ready;
  logic order_valid;
  logic order_posted;
  logic [POSTED_CNT_W-1:0] posted_count_unused;
  logic [ORDER_CNT_W-1:0] order_count_unused;

  // Slot reader and the segment queued behind it
  wseg_t rd_cmd;
  wflags_t rd_flags;
  logic rd_active_r;
  logic [WORD_W-1:0] rd_word_r;
  logic [WORD_W-1:0] rd_final_word_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic rd_next_valid_r;
  logic [WORD_W-1:0] rd_next_word_r;
  logic [WORD_W-1:0] rd_next_final_word_r;
  logic [SLOT_W-1:0] rd_next_slot_r;
  logic [WORD_W-1:0] rd_first_word;
  logic [WORD_W-1:0] rd_final_word;
  logic rd_skip;
  logic rd_start;
  logic rd_last;
  logic rd_advance;
  logic [DCNT_W-1:0] data_owed_r;
  logic hrd_load;
  logic data_valid;
  logic data_pop;
  logic [DATA_W-1:0] data_word;
  logic data_push_ready;

  // Sequencer
  wseg_t seq_cmd;
  wflags_t seq_flags;
  logic seq_active_r;
  logic seq_posted_r;
  logic seq_msix_r;
  logic [31:0] seq_posted_info_r;
  logic [BEAT_W-1:0] seq_beat_r;
  logic [BEAT_W-1:0] seq_beats_r;
  logic [BEAT_W-1:0] seq_words_r;
  logic [BEAT_W-1:0] seq_taken_r;
  logic seq_extra_r;
  logic [5:0] seq_window_r;
  logic [4:0] seq_head_r;
  logic [4:0] seq_tail_r;
  logic [HOST_ADDR_W-1:0] seq_addr_r;
  logic [SLOT_W-1:0] seq_slot_r;
  logic [TAG_W-1:0] seq_tag_r;
  logic seq_last_r;
  logic [DATA_W-1:0] word_lo_r;
  logic [DATA_W-1:0] word_hi_r;
  logic seq_entry;
  logic seq_final;
  logic seq_free;
  logic seq_load;
  logic seq_load_posted;
  logic seq_skip;
  logic [BEAT_W-1:0] seq_need;
  logic seq_shift;
  logic seq_have;
  logic [DATA_W-1:0] shift_word;
  logic [2*DATA_W-1:0] window;
  logic [DATA_W-1:0] seg_beat_data;
  logic [BYTES-1:0] seg_beat_strb;
  logic [3:0] burst_pos;
  logic burst_first;
  logic burst_final;
  logic seg_emit;
  logic seq_done;
  logic [SEG_LEN_W:0] load_span_host;
  logic [SEG_LEN_W:0] load_span_slot;
  logic [5:0] posted_end;
  logic [DATA_W-1:0] posted_data;

  // Output queues
  logic wbeat_push;
  wbeat_t wbeat_in;
  logic wbeat_ready;
  logic wbeat_valid;
  wbeat_t wbeat_head;
  logic wbeat_pop;
  logic aw_push;
  aw_t aw_in;
  logic aw_ready;
  aw_t aw_head;
  logic sent_push_ready;
  logic [$bits(xfer_evt_t)-1:0] sent_data;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic b_stale;
  logic aw_fire;
  logic aw_valid;

  // Write table, one entry per burst from AW to B
  logic [OUTSTANDING_W-1:0] issue_ptr_r;
  logic [OUTSTANDING_W-1:0] return_ptr_r;
  logic b_take;
  logic wr_err_r;
  hwr_id_t id_rdata;

  // Reject sizes that the queue pointers cannot wrap
  if (QUEUE_DEPTH < 2 || (QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0) begin : g_queue_check
    $error("bnv_dma_wr: QUEUE_DEPTH must be a power of two of at least 2");
  end

  // Accept segments and posted writes, one a cycle, and keep their order
  // Give posted writes the cycle before a segment, and hold twice as many of
  // them. A read's CQE and message are two writes against its one segment,
  // so with less room the posted writes fall behind the data and then leave
  // in batches.
  assign queue_free = (queue_count_r != QUEUE_CNT_W'(QUEUE_DEPTH)) && rst_n;
  assign take_cpl = posted_ready && i_cplwr_valid;
  assign take_seg = queue_free && i_seg_valid && !take_cpl;
  assign o_seg_ready = take_seg;
  assign o_cplwr_ready = take_cpl;

  always_ff @(posedge clk) begin
    if (take_seg) begin
      queue_r[queue_wr_r] <= '{
          addr: i_seg.addr,
          len: i_seg.len,
          slot: i_seg.slot,
          slot_off: i_seg.slot_off,
          tag: i_seg.tag
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_flags_r[i] <= '0;
      end
    end else if (take_seg) begin
      queue_flags_r[queue_wr_r] <= '{bucket: i_seg.bucket, last: i_seg.last};
    end
  end

  bnv_fifo #(
      .WIDTH($bits(cpl_wr_t)),
      .DEPTH(POSTED_DEPTH)
  ) u_posted (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(take_cpl),
      .o_ready(posted_ready),
      .i_data (i_cplwr),
      .o_valid(posted_valid),
      .i_ready(posted_pop),
      .o_data (posted_head),
      .o_count(posted_count_unused)
  );

  // Note one bit per accepted write, set for a posted write
  bnv_fifo #(
      .WIDTH (1),
      .DEPTH (ORDER_DEPTH),
      .CTRL_W(1)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(take_cpl || take_seg),
      .o_ready(order_ready),
      .i_data (take_cpl),
      .o_valid(order_valid),
      .i_ready(seq_done),
      .o_data (order_posted),
      .o_count(order_count_unused)
  );

  assign rd_cmd = queue_r[queue_rd_r];
  assign rd_flags = queue_flags_r[queue_rd_r];
  assign seq_cmd = queue_r[queue_seq_r];
  assign seq_flags = queue_flags_r[queue_seq_r];

  // Read the slot words of each segment ahead of the sequencer
  // Buckets pass the reader head in any cycle. A segment waits behind the
  // active one, so that the first read of the next slot follows the last read
  // of the active segment with no gap.
  assign rd_skip = (queue_unread_r != '0) && rd_flags.bucket;
  assign rd_start = (queue_unread_r != '0) && !rd_flags.bucket && !rd_next_valid_r;
  assign rd_first_word = WORD_W'(rd_cmd.slot_off >> 5);
  assign rd_final_word = WORD_W'(((SLOT_BYTE_W + 1)'(rd_cmd.slot_off) +
                                  (SLOT_BYTE_W + 1)'(rd_cmd.len) - 1'b1) >> 5);
  assign hrd_load = rd_active_r && (!o_brd_valid || i_brd_ready) &&
      (data_owed_r != DCNT_W'(DATA_DEPTH));
  assign rd_last = hrd_load && (rd_word_r == rd_final_word_r);
  assign rd_advance = rd_next_valid_r && (!rd_active_r || rd_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active_r <= 1'b0;
      rd_word_r <= '0;
      rd_final_word_r <= '0;
      rd_slot_r <= '0;
      rd_next_valid_r <= 1'b0;
      rd_next_word_r <= '0;
      rd_next_final_word_r <= '0;
      rd_next_slot_r <= '0;
      o_brd_valid <= 1'b0;
      o_brd <= '0;
      data_owed_r <= '0;
    end else begin
      // Start an idle reader at once, otherwise queue the segment behind it
      if (rd_advance) begin
        rd_active_r <= 1'b1;
        rd_slot_r <= rd_next_slot_r;
        rd_word_r <= rd_next_word_r;
        rd_final_word_r <= rd_next_final_word_r;
      end else if (rd_start && !rd_active_r) begin
        rd_active_r <= 1'b1;
        rd_slot_r <= rd_cmd.slot;
        rd_word_r <= rd_first_word;
        rd_final_word_r <= rd_final_word;
      end else if (hrd_load) begin
        rd_word_r <= rd_word_r + 1'b1;
        if (rd_last) begin
          rd_active_r <= 1'b0;
        end
      end
      if (rd_start && rd_active_r) begin
        rd_next_valid_r <= 1'b1;
        rd_next_slot_r <= rd_cmd.slot;
        rd_next_word_r <= rd_first_word;
        rd_next_final_word_r <= rd_final_word;
      end else if (rd_advance) begin
        rd_next_valid_r <= 1'b0;
      end
      if (hrd_load) begin
        o_brd_valid <= 1'b1;
        o_brd.slot  <= rd_slot_r;
        o_brd.word  <= rd_word_r;
      end else if (i_brd_ready) begin
        o_brd_valid <= 1'b0;
      end
      data_owed_r <= data_owed_r + DCNT_W'(hrd_load) - DCNT_W'(data_pop);
    end
  end

  logic [3:0] data_count_unused;
  logic [1:0] wbeat_count_unused;
  logic [2:0] aw_count_unused;
  logic [1:0] sent_count_unused;

  bnv_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(i_brd_rvalid),
      .o_ready(data_push_ready),
      .i_data (i_brd_rdata),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data (data_word),
      .o_count(data_count_unused)
  );

  // Advance the queue heads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_r <= '0;
      queue_rd_r <= '0;
      queue_seq_r <= '0;
      queue_count_r <= '0;
      queue_unread_r <= '0;
    end else begin
      if (take_seg) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (rd_skip || rd_start) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      if (seq_done && !order_posted) begin
        queue_seq_r <= queue_seq_r + 1'b1;
      end
      queue_count_r <= queue_count_r + QUEUE_CNT_W'(take_seg) -
          QUEUE_CNT_W'(seq_done && !order_posted);
      queue_unread_r <= queue_unread_r + QUEUE_CNT_W'(take_seg) - QUEUE_CNT_W'(rd_skip || rd_start);
    end
  end

  // Load the next write into the sequencer in acceptance order
  // A segment is taken once the reader has passed it. The next write is
  // loaded in the cycle of the last beat of the one ahead, so that its first
  // beat follows in the next cycle. A posted write is loaded as a one-beat
  // item with its data in the window.
  assign seq_entry = order_valid && (order_posted || (queue_count_r != queue_unread_r));
  assign seq_final = seg_emit && (seq_beat_r == seq_beats_r - 1'b1);
  assign seq_free = !seq_active_r || seq_final;
  assign seq_skip = !seq_active_r && seq_entry && !order_posted && seq_flags.bucket;
  assign seq_load = seq_free && seq_entry && (order_posted || !seq_flags.bucket);
  assign seq_load_posted = seq_load && order_posted;
  assign load_span_host = (SEG_LEN_W + 1)'(seq_cmd.addr[4:0]) +
      (SEG_LEN_W + 1)'(seq_cmd.len) - 1'b1;
  assign load_span_slot = (SEG_LEN_W + 1)'(seq_cmd.slot_off[4:0]) +
      (SEG_LEN_W + 1)'(seq_cmd.len) - 1'b1;

  // Strobe a posted write up to the end of its beat at most
  assign posted_end = 6'(posted_head.addr[4:0]) + (posted_head.msix ? 6'd3 : 6'd15);
  assign posted_data = DATA_W'({128'd0, posted_head.data} << (8 * posted_head.addr[4:0]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_active_r <= 1'b0;
      seq_posted_r <= 1'b0;
      seq_msix_r <= 1'b0;
      seq_posted_info_r <= '0;
      seq_beat_r <= '0;
      seq_beats_r <= '0;
      seq_words_r <= '0;
      seq_taken_r <= '0;
      seq_extra_r <= 1'b0;
      seq_window_r <= '0;
      seq_head_r <= '0;
      seq_tail_r <= '0;
      seq_addr_r <= '0;
      seq_slot_r <= '0;
      seq_tag_r <= '0;
      seq_last_r <= 1'b0;
    end else if (seq_load_posted) begin
      seq_active_r <= 1'b1;
      seq_posted_r <= 1'b1;
      seq_msix_r <= posted_head.msix;
      seq_posted_info_r <= {
        posted_head.index,
        posted_head.msix ? QID_W'('1) : posted_head.data[87:80],
        posted_head.msix ? CID_W'('1) : posted_head.data[111:96]
      };
      seq_beat_r <= '0;
      seq_beats_r <= BEAT_W'(1);
      seq_words_r <= '0;
      seq_taken_r <= '0;
      seq_extra_r <= 1'b0;
      seq_window_r <= '0;
      seq_head_r <= posted_head.addr[4:0];
      seq_tail_r <= posted_end[5] ? 5'd31 : posted_end[4:0];
      seq_addr_r <= posted_head.addr;
      seq_last_r <= 1'b0;
    end else if (seq_load) begin
      seq_active_r <= 1'b1;
      seq_posted_r <= 1'b0;
      seq_beat_r   <= '0;
      seq_beats_r  <= BEAT_W'(load_span_host >> 5) + 1'b1;
      seq_words_r  <= BEAT_W'(load_span_slot >> 5) + 1'b1;
      seq_taken_r  <= '0;
      seq_extra_r  <= (seq_cmd.addr[4:0] < seq_cmd.slot_off[4:0]);
      if (seq_cmd.addr[4:0] < seq_cmd.slot_off[4:0]) begin
        seq_window_r <= 6'(seq_cmd.slot_off[4:0]) - 6'(seq_cmd.addr[4:0]);
      end else begin
        seq_window_r <= 6'd32 + 6'(seq_cmd.slot_off[4:0]) - 6'(seq_cmd.addr[4:0]);
      end
      seq_head_r <= seq_cmd.addr[4:0];
      seq_tail_r <= load_span_host[4:0];
      seq_addr_r <= seq_cmd.addr;
      seq_slot_r <= seq_cmd.slot;
      seq_tag_r  <= seq_cmd.tag;
      seq_last_r <= seq_flags.last;
    end else if (seq_active_r) begin
      if (seq_shift) begin
        seq_taken_r <= seq_taken_r + 1'b1;
      end
      if (seg_emit) begin
        seq_beat_r <= seq_beat_r + 1'b1;
        if (seq_final) begin
          seq_active_r <= 1'b0;
        end
      end
    end
  end

  // Keep the last two slot words of the segment in a window
  // Past the final word the window shifts in zeros; those bytes are never strobed.
  always_comb begin
    seq_need   = seq_beat_r + 1'b1 + BEAT_W'(seq_extra_r);
    seq_shift  = 1'b0;
    shift_word = '0;
    if (seq_active_r && seq_taken_r < seq_need) begin
      if (seq_taken_r < seq_words_r) begin
        seq_shift  = data_valid;
        shift_word = data_word;
      end else begin
        seq_shift = 1'b1;
      end
    end
    // Compare the fill with and without this cycle's word, so that the data FIFO's valid
    // enters late on the path to the next entry's load
    seq_have = seq_active_r && ((seq_taken_r >= seq_need) ||
                                (seq_shift && ((seq_taken_r + 1'b1) >= seq_need)));
    window = seq_shift ? {shift_word, word_hi_r} : {word_hi_r, word_lo_r};
    seg_beat_data = DATA_W'(window >> (8 * seq_window_r));
    for (int j = 0; j < BYTES; j++) begin
      seg_beat_strb[j] = !((seq_beat_r == '0) && (5'(j) < seq_head_r)) &&
          !((seq_beat_r == seq_beats_r - 1'b1) && (5'(j) > seq_tail_r));
    end
    burst_pos   = 4'(seq_addr_r[8:5]) + 4'(seq_beat_r);
    burst_first = (seq_beat_r == '0) || (burst_pos == '0);
    burst_final = (seq_beat_r == seq_beats_r - 1'b1) || (burst_pos == 4'(BURST_BEATS - 1));
  end

  assign data_pop = seq_shift && (seq_taken_r < seq_words_r);

  always_ff @(posedge clk) begin
    if (seq_load) begin
      word_lo_r <= '0;
      word_hi_r <= order_posted ? posted_data : '0;
    end else if (seq_shift) begin
      word_lo_r <= word_hi_r;
      word_hi_r <= shift_word;
    end
  end

  assign seg_emit   = seq_have && wbeat_ready && (!burst_first || aw_ready);
  assign seq_done   = seq_load || (seq_skip && wbeat_ready);
  assign posted_pop = seq_load_posted;

  // Build W beats and AW bursts
  always_comb begin
    wbeat_push = 1'b0;
    wbeat_in = '0;
    aw_push = 1'b0;
    aw_in = '0;
    if (seq_skip) begin
      wbeat_push = wbeat_ready && seq_flags.last;
      wbeat_in.nobeat = 1'b1;
      wbeat_in.evt = 1'b1;
      wbeat_in.slot = seq_cmd.slot;
      wbeat_in.tag = seq_cmd.tag;
    end else if (seg_emit) begin
      // Clear the data strobes during stop, since the slot data may be stale then
      wbeat_push = 1'b1;
      wbeat_in.data = seg_beat_data;
      wbeat_in.strb = (i_stop && !seq_posted_r) ? '0 : seg_beat_strb;
      wbeat_in.last = burst_final;
      wbeat_in.evt = seq_last_r && (seq_beat_r == seq_beats_r - 1'b1);
      wbeat_in.slot = seq_slot_r;
      wbeat_in.tag = seq_tag_r;
      aw_push = burst_first;
      if (seq_beat_r == '0) begin
        aw_in.addr = seq_addr_r;
      end else begin
        aw_in.addr = {seq_addr_r[HOST_ADDR_W-1:5] + (HOST_ADDR_W - 5)'(seq_beat_r), 5'd0};
      end
      if (seq_posted_r) begin
        aw_in.id.kind = seq_msix_r ? HWR_MSIX : HWR_CQE;
        aw_in.id.info = HWR_INFO_W'(seq_posted_info_r);
      end else begin
        aw_in.id.kind = HWR_DATA;
        aw_in.id.info = aw_in.addr[HOST_ADDR_W-1:5];
      end
      if (seq_beats_r - seq_beat_r < BEAT_W'(BURST_BEATS) - BEAT_W'(burst_pos)) begin
        aw_in.len = 8'(seq_beats_r - seq_beat_r - 1'b1);
      end else begin
        aw_in.len = 8'(BEAT_W'(BURST_BEATS - 1) - BEAT_W'(burst_pos));
      end
    end
  end

  bnv_fifo #(
      .WIDTH ($bits(wbeat_t)),
      .DEPTH (2),
      .CTRL_W(WBEAT_CTRL_W)
  ) u_wbeat (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(wbeat_push),
      .o_ready(wbeat_ready),
      .i_data (wbeat_in),
      .o_valid(wbeat_valid),
      .i_ready(wbeat_pop),
      .o_data (wbeat_head),
      .o_count(wbeat_count_unused)
  );

  bnv_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(4)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(aw_push),
      .o_ready(aw_ready),
      .i_data (aw_in),
      .o_valid(aw_valid),
      .i_ready(aw_fire),
      .o_data (aw_head),
      .o_count(aw_count_unused)
  );

  // Hold AW when the outstanding count is saturated
  assign o_host_awvalid = aw_valid && (outstanding_r != '1);
  assign aw_fire = o_host_awvalid && i_host_awready;
  assign o_host_awid = '0;
  assign o_host_awaddr = aw_head.addr;
  assign o_host_awlen = aw_head.len;
  assign o_host_awsize = 3'd5;
  assign o_host_awburst = 2'b01;

  // Issue W beats; the unit event leaves with the final beat
  assign o_host_wvalid = wbeat_valid && !wbeat_head.nobeat && (!wbeat_head.evt || sent_push_ready);
  assign o_host_wdata = wbeat_head.data;
  assign o_host_wstrb = wbeat_head.strb;
  assign o_host_wlast = wbeat_head.last;
  assign wbeat_pop = wbeat_valid && (wbeat_head.nobeat ? sent_push_ready :
                                     (o_host_wvalid && i_host_wready));

  bnv_fifo #(
      .WIDTH($bits(xfer_evt_t)),
      .DEPTH(2)
  ) u_sent (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(wbeat_pop && wbeat_head.evt),
      .o_ready(sent_push_ready),
      .i_data ({wbeat_head.slot, wbeat_head.tag, 1'b0}),
      .o_valid(o_sent_valid),
      .i_ready(i_sent_ready),
      .o_data (sent_data),
      .o_count(sent_count_unused)
  );

  assign o_sent = sent_data;

  // Count bursts awaiting B
  assign o_host_bready = rst_n;
  assign b_stale = i_host_bvalid && ((i_host_bid != '0) || (outstanding_r == '0));
  assign o_stale_rsp = rst_n && b_stale;
  assign b_take = i_host_bvalid && !b_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(aw_fire) -
          OUTSTANDING_W'(i_host_bvalid && !b_stale);
    end
  end

  // Keep each burst's kind and source from AW to its B response
  // Bursts share AWID 0, so B responses return in AW order and the table is a ring.
  bnv_ram_1r1w #(
      .DEPTH(WRITES),
      .WIDTH($bits(hwr_id_t))
  ) u_write_table (
      .clk    (clk),
      .i_we   (aw_fire),
      .i_waddr(issue_ptr_r),
      .i_wdata(aw_head.id),
      .i_re   (b_take),
      .i_raddr(return_ptr_r),
      .o_rdata(id_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr_r <= '0;
      return_ptr_r <= '0;
      wr_err_r <= 1'b0;
    end else begin
      if (aw_fire) begin
        issue_ptr_r <= issue_ptr_r + 1'b1;
      end
      if (b_take) begin
        return_ptr_r <= return_ptr_r + 1'b1;
      end
      wr_err_r <= b_take && i_host_bresp[1];
    end
  end

  // Report an error one cycle after its B response, when the entry has been read
  assign o_wr_err = wr_err_r;
  assign o_wr_err_id = id_rdata;

  logic unused_bits;
  assign unused_bits = ^{i_seg.c2h, i_host_bresp[0], rd_cmd, rd_flags.last};

  assign o_idle = !order_valid && !rd_active_r && !rd_next_valid_r &&
      !o_brd_valid && (data_owed_r == '0) && !seq_active_r && !wbeat_valid && !aw_valid &&
      !o_sent_valid && (outstanding_r == '0);

`ifndef SYNTHESIS
  // Track live table entries
  logic [WRITES-1:0] entry_live_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_live_r <= '0;
    end else begin
      if (aw_fire) begin
        entry_live_r[issue_ptr_r] <= 1'b1;
      end
      if (b_take) begin
        entry_live_r[return_ptr_r] <= 1'b0;
      end
    end
  end

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_brd_rvalid |-> data_push_ready);
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) take_cpl || take_seg |-> order_ready);
  a_order_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_valid && order_posted |-> posted_valid);
  a_order_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
                   order_valid && !order_posted |-> queue_count_r != '0);
  a_reader_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) queue_unread_r <= queue_count_r);
  a_words_taken_at_final :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_final |-> (seq_taken_r + BEAT_W'(seq_shift)) >= seq_words_r);
  a_posted_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_active_r && seq_posted_r |-> seq_beats_r == BEAT_W'(1) &&
                   seq_words_r == '0);
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_host_awvalid && !i_host_awready |=> o_host_awvalid && $stable(
      {o_host_awaddr, o_host_awlen}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_host_wvalid && !i_host_wready |=> o_host_wvalid && $stable(
      {o_host_wdata, o_host_wstrb, o_host_wlast}
  ));
  a_brd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_brd_valid && !i_brd_ready |=> o_brd_valid && $stable(
      o_brd
  ));
  a_aw_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_host_awvalid |-> (13'(o_host_awaddr[11:5]) + 13'(o_host_awlen)) < 13'(128));
  a_outstanding_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> outstanding_r != '1);
  a_entry_free_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !entry_live_r[issue_ptr_r]);
  a_entry_written_before_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> entry_live_r[return_ptr_r]);
  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   outstanding_r == OUTSTANDING_W'(issue_ptr_r - return_ptr_r));
  a_err_has_kind :
  assert property (@(posedge clk) disable iff (!rst_n) o_wr_err |-> o_wr_err_id.kind != HWR_NONE);
  a_seg_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_seg_valid && !i_seg.bucket |->
                   (13'(i_seg.addr[11:0]) + 13'(i_seg.len)) <= 13'(HOST_PAGE_BYTES));
`endif

endmodule
