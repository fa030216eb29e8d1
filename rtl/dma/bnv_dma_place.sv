// Host-to-slot placement

module bnv_dma_place
  import bnv_pkg::*;
#(
    parameter  int unsigned SLOTS         = NUM_SLOTS,
    parameter  int unsigned RD_TAGS       = HOST_RD_TAGS,
    parameter  int unsigned MERGE_ENTRIES = 16,
    localparam int unsigned TAG_ID_W      = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1,
    localparam int unsigned LAND_W        = TAG_ID_W + 4 + 1 + DATA_W
) (
    input logic clk,
    input logic rst_n,

    input logic i_clear,

    // Host-to-slot segments
    input  logic i_seg_valid,
    output logic o_seg_ready,
    input  seg_t i_seg,

    // Host reads
    output logic o_chunk_valid,
    output logic [HOST_ADDR_W-1:0] o_chunk_addr,
    output logic [4:0] o_chunk_beats,
    input logic i_chunk_issue,
    input logic [TAG_ID_W-1:0] i_chunk_tag,

    // Returned beats
    input logic i_land_valid,
    output logic o_land_ready,
    input logic [LAND_W-1:0] i_land,
    output logic o_tag_free,
    output logic [TAG_ID_W-1:0] o_tag_free_id,

    // Slot writes
    output logic o_hwr_valid,
    input logic i_hwr_ready,
    output buf_wr_t o_hwr,

    // Unit events
    output logic o_placed_valid,
    input logic i_placed_ready,
    output xfer_evt_t o_placed,

    output logic o_idle
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned CHUNK_W = RD_LEN_W + 1;
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word_base;
    logic [4:0]        rotate;
    logic [4:0]        head;
    logic [3:0]        last_beat;
    logic [4:0]        tail;
  } ctx_t;

  typedef struct packed {
    logic [CHUNK_W-1:0] len;
    logic               final_read;
    logic [4:0]         beats;
    ctx_t               ctx;
  } chunk_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  mask;
  } carry_t;

  // The marker flag sits in the low bit, which the write queue resets
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WORD_W-1:0] word;
    logic [DATA_W-1:0] data;
    logic [TAG_W-1:0]  tag;
    logic              err;
    logic              marker;
  } wq_t;

  typedef struct packed {
    logic [WORD_W-1:0] first_word;
    logic [WORD_W-1:0] final_word;
    logic              first_partial;
    logic              final_partial;
  } seg_ends_t;

  // Segment queue and merge allocation
  seg_ends_t seg_in_ends;
  seg_ends_t seg_head_ends_r;
  seg_t seg_head_r;
  logic seg_head_valid_r;
  logic seg_pop;
  logic seg_take;
  logic seg_spare_valid_r;
  seg_t seg_spare_r;
  seg_ends_t seg_spare_ends_r;
  logic [SLOT_BYTE_W:0] seg_end;
  logic seg_fits;

  // Segment being split into reads
  logic cur_valid_r;
  logic [HOST_ADDR_W-1:0] cur_addr_r;
  logic [SEG_LEN_W-1:0] cur_remain_r;
  logic [SLOT_BYTE_W-1:0] cur_offset_r;
  logic [SLOT_W-1:0] cur_slot_r;
  logic cur_last_r;
  chunk_t chunk_r;
  chunk_t chunk_first;
  chunk_t chunk_next;
  logic [HOST_ADDR_W-1:0] next_addr;
  logic [SEG_LEN_W-1:0] next_remain;
  logic [SLOT_BYTE_W-1:0] next_offset;

  // Unit accounting
  logic flush_active;
  logic [SLOT_W-1:0] flush_slot;
  logic [TAG_W-1:0] flush_tag;
  logic flush_err;
  logic flush_end;
  logic unit_done_any;
  logic open_valid_r;
  logic [SLOT_W-1:0] open_slot_r;
  logic [TAG_W-1:0] open_tag_r;
  logic open_last_r;

  // Pipeline
  logic adv;
  logic [TAG_ID_W-1:0] land_tag;
  logic b_valid_r;
  logic [TAG_ID_W-1:0] b_tag_r;
  logic [3:0] b_beat_r;
  logic b_err_r;
  logic [DATA_W-1:0] b_data_r;
  logic bypass_r;
  carry_t bypass_carry_r;
  ctx_t b_ctx;
  carry_t carry_rd;
  carry_t carry_prev;
  carry_t carry_new;
  logic [BYTES-1:0] host_mask;
  logic [BYTES-1:0] low_sel;
  logic [4:0] mask_lo;
  logic [4:0] mask_hi;
  logic [DATA_W-1:0] main_data;
  logic [BYTES-1:0] main_mask;
  logic b_final;
  logic c_valid_r;
  logic c_phase_r;
  logic [TAG_ID_W-1:0] c_tag_r;
  logic [SLOT_W-1:0] c_slot_r;
  logic [WORD_W-1:0] c_word_r;
  logic [DATA_W-1:0] c_data_r;
  logic [BYTES-1:0] c_mask_r;
  logic [DATA_W-1:0] c_tail_data_r;
  logic [BYTES-1:0] c_tail_mask_r;
  logic c_final_r;
  logic c_err_r;
  logic [WORD_W-1:0] step_word;
  logic [DATA_W-1:0] step_data;
  logic [BYTES-1:0] step_mask;
  logic step_go;
  logic step_last;
  logic step_room;
  logic merge_idle;


  // Write queue
  logic wq_push;
  wq_t wq_in;
  logic wq_ready;
  logic wq_valid;
  wq_t wq_head;
  logic wq_pop;
  logic [WQ_CNT_W-1:0] wq_count;
  logic placed_push_ready;
  logic [$bits(xfer_evt_t)-1:0] placed_data;
  logic [1:0] placed_count;


  // Find the partly covered words before the segment is queued
  always_comb begin
    seg_end = (SLOT_BYTE_W + 1)'(i_seg.slot_off) + (SLOT_BYTE_W + 1)'(i_seg.len);
    seg_in_ends.first_word = WORD_W'(i_seg.slot_off >> 5);
    seg_in_ends.final_word = WORD_W'((seg_end - 1'b1) >> 5);
    seg_in_ends.first_partial = (i_seg.slot_off[4:0] != '0) ||
        (seg_in_ends.first_word == seg_in_ends.final_word && seg_end[4:0] != '0);
    seg_in_ends.final_partial = (seg_end[4:0] != '0) &&
        (seg_in_ends.final_word != seg_in_ends.first_word);
  end

  // Queue segments in two registers, the head of which drives the merge lookup without a mux
  assign o_seg_ready = rst_n && !seg_spare_valid_r;
  assign seg_take = i_seg_valid && o_seg_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_head_valid_r  <= 1'b0;
      seg_spare_valid_r <= 1'b0;
    end else if (seg_pop) begin
      seg_head_valid_r  <= seg_spare_valid_r || seg_take;
      seg_spare_valid_r <= 1'b0;
    end else if (seg_take) begin
      seg_head_valid_r  <= 1'b1;
      seg_spare_valid_r <= seg_head_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_pop) begin
      seg_head_r      <= seg_spare_valid_r ? seg_spare_r : i_seg;
      seg_head_ends_r <= seg_spare_valid_r ? seg_spare_ends_r : seg_in_ends;
    end else if (seg_take && !seg_head_valid_r) begin
      seg_head_r      <= i_seg;
      seg_head_ends_r <= seg_in_ends;
    end
    if (seg_take && seg_head_valid_r && !seg_pop) begin
      seg_spare_r      <= i_seg;
      seg_spare_ends_r <= seg_in_ends;
    end
  end

  assign seg_pop = seg_head_valid_r && !cur_valid_r && seg_fits;

  // Size each read so that later reads start on a slot word
  function automatic chunk_t size_chunk(
      input logic [4:0] head, input logic [SLOT_BYTE_W-1:0] offset,
      input logic [SEG_LEN_W-1:0] remain, input logic [SLOT_W-1:0] slot);
    chunk_t chunk;
    logic [4:0] lead;
    logic [CHUNK_W-1:0] len_max;
    logic [CHUNK_W-1:0] span;
    lead = offset[4:0];
    if (head <= lead) begin
      len_max = CHUNK_W'(HOST_RD_MAX_BYTES) - CHUNK_W'(lead);
    end else begin
      len_max = CHUNK_W'(HOST_RD_MAX_BYTES - BYTES) - CHUNK_W'(lead);
    end
    if (remain <= SEG_LEN_W'(len_max)) begin
      chunk.len = CHUNK_W'(remain);
      chunk.final_read = 1'b1;
    end else begin
      chunk.len = len_max;
      chunk.final_read = 1'b0;
    end
    span = CHUNK_W'(head) + chunk.len - 1'b1;
    chunk.beats = 5'(span >> 5) + 1'b1;
    chunk.ctx.slot = slot;
    chunk.ctx.word_base = WORD_W'(((SLOT_BYTE_W + 1)'(offset) + (SLOT_BYTE_W + 1)'(BYTES) -
                                   (SLOT_BYTE_W + 1)'(head)) >> 5);
    chunk.ctx.rotate = lead - head;
    chunk.ctx.head = head;
    chunk.ctx.last_beat = 4'(span >> 5);
    chunk.ctx.tail = span[4:0];
    return chunk;
  endfunction

  // Size the first read of the queued segment and the read after the current one, so that
  // the read offered to the host side comes from a register
  always_comb begin
    next_addr = cur_addr_r + HOST_ADDR_W'(chunk_r.len);
    next_remain = cur_remain_r - SEG_LEN_W'(chunk_r.len);
    next_offset = cur_offset_r + SLOT_BYTE_W'(chunk_r.len);
    chunk_first =
        size_chunk(seg_head_r.addr[4:0], seg_head_r.slot_off, seg_head_r.len, seg_head_r.slot);
    chunk_next = size_chunk(next_addr[4:0], next_offset, next_remain, cur_slot_r);
  end

  assign o_chunk_valid = cur_valid_r;
  assign o_chunk_addr  = {cur_addr_r[HOST_ADDR_W-1:5], 5'd0};
  assign o_chunk_beats = chunk_r.beats;

  // Advance through the current segment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_r  <= 1'b0;
      cur_addr_r   <= '0;
      cur_remain_r <= '0;
      cur_offset_r <= '0;
      cur_slot_r   <= '0;
      cur_last_r   <= 1'b0;
      chunk_r      <= '0;
    end else if (seg_pop) begin
      cur_valid_r  <= !seg_head_r.bucket;
      cur_addr_r   <= seg_head_r.addr;
      cur_remain_r <= seg_head_r.len;
      cur_offset_r <= seg_head_r.slot_off;
      cur_slot_r   <= seg_head_r.slot;
      cur_last_r   <= seg_head_r.last;
      chunk_r      <= chunk_first;
    end else if (i_chunk_issue) begin
      cur_valid_r  <= !chunk_r.final_read;
      cur_addr_r   <= next_addr;
      cur_remain_r <= next_remain;
      cur_offset_r <= next_offset;
      chunk_r      <= chunk_next;
    end
  end

  // Per-read context, written at issue
  bnv_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH($bits(ctx_t))
  ) u_ctx_ram (
      .clk    (clk),
      .i_we   (i_chunk_issue),
      .i_waddr(i_chunk_tag),
      .i_wdata(chunk_r.ctx),
      .i_re   (adv && i_land_valid),
      .i_raddr(land_tag),
      .o_rdata(b_ctx)
  );

  // Carry of the previous beat of each read
  bnv_ram_1r1w #(
      .DEPTH(RD_TAGS),
      .WIDTH($bits(carry_t))
  ) u_carry_ram (
      .clk    (clk),
      .i_we   (adv && b_valid_r),
      .i_waddr(b_tag_r),
      .i_wdata(carry_new),
      .i_re   (adv && i_land_valid),
      .i_raddr(land_tag),
      .o_rdata(carry_rd)
  );

  // Take a returned beat
  assign land_tag = i_land[LAND_W-1-:TAG_ID_W];
  assign o_land_ready = adv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_r <= 1'b0;
      bypass_r  <= 1'b0;
    end else if (adv) begin
      b_valid_r <= i_land_valid;
      bypass_r  <= b_valid_r && i_land_valid && (b_tag_r == land_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      b_tag_r <= land_tag;
      b_beat_r <= i_land[DATA_W+1+:4];
      b_err_r <= i_land[DATA_W];
      b_data_r <= i_land[DATA_W-1:0];
      bypass_carry_r <= carry_new;
    end
  end

  // Rotate the beat into slot alignment and join it with the carry
  always_comb begin
    mask_lo = (b_beat_r == '0) ? b_ctx.head : '0;
    mask_hi = (b_beat_r == b_ctx.last_beat) ? b_ctx.tail : 5'd31;
    for (int j = 0; j < BYTES; j++) begin
      host_mask[j] = (5'(j) >= mask_lo) && (5'(j) <= mask_hi);
      low_sel[j]   = (5'(j) < b_ctx.rotate);
    end
    carry_new.data = (b_data_r << (8 * b_ctx.rotate)) | (b_data_r >> (DATA_W - 8 * b_ctx.rotate));
    carry_new.mask = (host_mask << b_ctx.rotate) | (host_mask >> (BYTES - 32'(b_ctx.rotate)));
    if (b_ctx.rotate == '0) begin
      carry_new.data = b_data_r;
      carry_new.mask = host_mask;
    end
    carry_prev = bypass_r ? bypass_carry_r : carry_rd;
    if (b_beat_r == '0) begin
      carry_prev.mask = '0;
    end
    for (int j = 0; j < BYTES; j++) begin
      if (low_sel[j]) begin
        main_data[8*j+:8] = carry_prev.data[8*j+:8];
        main_mask[j] = carry_prev.mask[j];
      end else begin
        main_data[8*j+:8] = carry_new.data[8*j+:8];
        main_mask[j] = carry_new.mask[j];
      end
    end
    b_final = (b_beat_r == b_ctx.last_beat);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid_r <= 1'b0;
      c_phase_r <= 1'b0;
    end else begin
      if (adv) begin
        c_valid_r <= b_valid_r;
        c_phase_r <= 1'b0;
      end else if (step_go) begin
        c_phase_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      c_tag_r   <= b_tag_r;
      c_slot_r  <= b_ctx.slot;
      c_word_r  <= b_ctx.word_base + WORD_W'(b_beat_r) - 1'b1;
      c_data_r  <= main_data;
      c_mask_r  <= main_mask;
      c_final_r <= b_final;
      c_err_r   <= b_err_r;
      for (int j = 0; j < BYTES; j++) begin
        c_tail_data_r[8*j+:8] <= low_sel[j] ? carry_new.data[8*j+:8] : 8'd0;
        c_tail_mask_r[j] <= low_sel[j] && carry_new.mask[j] && b_final;
      end
    end
  end

  // Place one word per step, the tail word of a read in a second step
  always_comb begin
    if (c_phase_r) begin
      step_word = c_word_r + 1'b1;
      step_data = c_tail_data_r;
      step_mask = c_tail_mask_r;
    end else begin
      step_word = c_word_r;
      step_data = c_data_r;
      step_mask = c_mask_r;
    end
    step_go   = c_valid_r && step_room && !flush_active;
    step_last = c_phase_r || (c_tail_mask_r == '0);
  end

  assign adv = !c_valid_r || (step_go && step_last);

  bnv_dma_merge #(
      .SLOTS   (SLOTS),
      .ENTRIES (MERGE_ENTRIES),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_clear        (i_clear),
      .i_seg_slot     (seg_head_r.slot),
      .i_seg_bucket   (seg_head_r.bucket),
      .i_first_word   (seg_head_ends_r.first_word),
      .i_final_word   (seg_head_ends_r.final_word),
      .i_first_partial(seg_head_ends_r.first_partial),
      .i_final_partial(seg_head_ends_r.final_partial),
      .o_seg_fits     (seg_fits),
      .i_seg_pop      (seg_pop),
      .o_step_room    (step_room),
      .i_step_valid   (step_go),
      .i_step_slot    (c_slot_r),
      .i_step_word    (step_word),
      .i_step_data    (step_data),
      .i_step_mask    (step_mask),
      .i_flush_active (flush_active),
      .i_flush_slot   (flush_slot),
      .i_flush_tag    (flush_tag),
      .i_flush_err    (flush_err),
      .o_flush_end    (flush_end),
      .i_wq_count     (wq_count),
      .o_wq_push      (wq_push),
      .o_wq_marker    (wq_in.marker),
      .o_wq_slot      (wq_in.slot),
      .o_wq_word      (wq_in.word),
      .o_wq_data      (wq_in.data),
      .o_wq_tag       (wq_in.tag),
      .o_wq_err       (wq_in.err),
      .o_idle         (merge_idle)
  );

  // Pass the accepted segment to the unit accounting a cycle later, off the merge lookup path.
  // A unit ends only after its last segment is accepted, so the delay only postpones its flush.
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      open_valid_r <= 1'b0;
    end else begin
      open_valid_r <= seg_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_pop) begin
      open_slot_r <= seg_head_r.slot;
      open_tag_r  <= seg_head_r.tag;
      open_last_r <= seg_head_r.bucket && seg_head_r.last;
    end
  end

  bnv_dma_units #(
      .SLOTS  (SLOTS),
      .RD_TAGS(RD_TAGS)
  ) u_units (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_clear       (i_clear),
      .i_open_valid  (open_valid_r),
      .i_open_slot   (open_slot_r),
      .i_open_tag    (open_tag_r),
      .i_open_last   (open_last_r),
      .i_issue       (i_chunk_issue),
      .i_issue_slot  (cur_slot_r),
      .i_issue_last  (chunk_r.final_read && cur_last_r),
      .i_retire      (step_go && step_last && c_final_r),
      .i_retire_slot (c_slot_r),
      .i_err_valid   (step_go && c_err_r),
      .i_err_slot    (c_slot_r),
      .o_flush_active(flush_active),
      .o_flush_slot  (flush_slot),
      .o_flush_tag   (flush_tag),
      .o_flush_err   (flush_err),
      .i_flush_end   (flush_end),
      .o_done_any    (unit_done_any)
  );

  assign o_tag_free = step_go && step_last && c_final_r;
  assign o_tag_free_id = c_tag_r;

  bnv_fifo #(
      .WIDTH ($bits(wq_t)),
      .DEPTH (WQ_DEPTH),
      .CTRL_W(1)
  ) u_write_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(wq_push),
      .o_ready(wq_ready),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  // Write words to the slot; a marker becomes the unit event
  assign o_hwr_valid = wq_valid && !wq_head.marker;
  assign o_hwr.slot = wq_head.slot;
  assign o_hwr.word = wq_head.word;
  assign o_hwr.data = wq_head.data;
  assign o_hwr.last = 1'b0;
  assign wq_pop = wq_valid && (wq_head.marker ? placed_push_ready : i_hwr_ready);

  bnv_fifo #(
      .WIDTH($bits(xfer_evt_t)),
      .DEPTH(2)
  ) u_placed (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(wq_valid && wq_head.marker),
      .o_ready(placed_push_ready),
      .i_data ({wq_head.slot, wq_head.tag, wq_head.err}),
      .o_valid(o_placed_valid),
      .i_ready(i_placed_ready),
      .o_data (placed_data),
      .o_count(placed_count)
  );

  assign o_placed = placed_data;

  logic unused_bits;
  assign unused_bits = ^{seg_head_r.c2h, placed_count};

  // Open words of a unit still waiting for segments are not work in flight
  assign o_idle = !seg_head_valid_r && !open_valid_r && !cur_valid_r && !b_valid_r && !c_valid_r && merge_idle &&
      !unit_done_any && !flush_active && !wq_valid && !o_placed_valid;

`ifndef SYNTHESIS
  a_seg_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_seg_valid && !i_seg.bucket |->
                   (13'(i_seg.addr[11:0]) + 13'(i_seg.len)) <= 13'(HOST_PAGE_BYTES));
  a_seg_len :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_seg_valid |-> i_seg.len != '0 &&
                   (14'(i_seg.slot_off) + 14'(i_seg.len)) <= 14'(SLOT_WORDS * BYTES));
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_ready);
  a_hwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_hwr_valid && !i_hwr_ready |=> o_hwr_valid && $stable(
      o_hwr
  ));
  a_placed_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_placed_valid && !i_placed_ready |=> o_placed_valid && $stable(
      o_placed
  ));
`endif

endmodule
