// Walker descriptor prefetch

module bnv_walk_desc
  import bnv_pkg::*;
  import bnv_walk_pkg::*;
#(
    parameter int unsigned DROP_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic i_drop,
    input logic i_new_cmd,
    input logic i_fetch_enable,

    // Fetch position from the walk
    input logic i_init_valid,
    input logic [ADDR_W-1:0] i_init_addr,
    input logic [AUX_CNT_W-1:0] i_init_left,
    input logic i_init_last_seg,
    input logic i_segment_valid,
    input logic [ADDR_W-1:0] i_segment_addr,
    input logic [AUX_CNT_W-1:0] i_segment_left,
    input logic i_segment_last,

    // Block reads and their beats
    output logic o_rd_valid,
    input logic i_rd_ready,
    output host_rd_req_t o_rd,
    input logic i_beat_valid,
    output logic o_beat_owned,
    input host_rd_beat_t i_beat,

    // Next descriptor for the walk
    output logic o_next_valid,
    output logic o_next_err,
    output logic [DESC_W-1:0] o_next,
    input logic i_next_take,

    output logic o_busy
);

  localparam int unsigned BLOCK_W = SGL_BLOCK_W;
  localparam int unsigned POS_W = BLOCK_W + 2;
  localparam int unsigned RAM_W = BLOCK_W + FRAME_W;
  localparam int unsigned PEND_W = $clog2(SGL_FRAMES + 1);
  localparam int unsigned AHEAD_W = $clog2(SGL_FRAMES + 2);
  localparam logic [POS_W-1:0] BLOCK_DESCS = POS_W'(2 * SGL_BLOCK_BEATS);
  localparam logic [3:0] SGL_SEGMENT = 4'h2;
  localparam logic [3:0] SGL_LAST_SEGMENT = 4'h3;

  typedef enum logic [1:0] {
    FR_EMPTY,
    FR_PEND,
    FR_READY,
    FR_FAILED
  } frame_e;

  // Fetch position
  logic [ADDR_W-1:0] fetch_addr_r;
  logic [AUX_CNT_W-1:0] fetch_left_r;
  logic fetch_last_seg_r;
  logic init_r;
  logic [AHEAD_W-1:0] ahead_r;
  logic final_pend_r;
  logic final_half_r;

  // Frames, filled and drained in turn
  frame_e frame_r[SGL_FRAMES];
  logic [POS_W-1:0] count_r[SGL_FRAMES];
  logic [POS_W-1:0] pos_r[SGL_FRAMES];
  logic [FRAME_W-1:0] issue_frame_r;
  logic [FRAME_W-1:0] write_frame_r;
  logic [FRAME_W-1:0] read_frame_r;

  // Reads outstanding, kept and discarded
  logic [PEND_W-1:0] pend_r;
  logic [DROP_W-1:0] drop_r;
  logic [BLOCK_W-1:0] beat_r;
  logic beat_err_r;

  // Look-ahead descriptor
  logic next_valid_r;
  logic next_err_r;
  logic [DESC_W-1:0] next_r;
  logic ram_pend_r;
  logic ram_half_r;

  logic [POS_W-1:0] block_descs;
  logic rd_fire;
  logic beat_drop;
  logic beat_keep;
  logic keep_last;
  logic final_beat;
  // Only the type, length and address of the segment descriptor are checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DESC_W-1:0] final_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic follow;
  logic next_free;
  logic ram_read;
  logic next_fail;
  logic ram_we;
  logic [RAM_W-1:0] ram_waddr;
  logic [RAM_W-1:0] ram_raddr;
  logic [HOST_DATA_W-1:0] ram_rdata;
  logic [PEND_W-1:0] pend_nxt;
  logic [DROP_W-1:0] drop_nxt;

  // Read up to the end of the list or of its aligned block, whichever comes first
  always_comb begin
    block_descs = BLOCK_DESCS - POS_W'(fetch_addr_r[BLOCK_W+4:4]);
    if (fetch_left_r < AUX_CNT_W'(block_descs)) begin
      block_descs = POS_W'(fetch_left_r);
    end
  end

  assign o_rd_valid = init_r && i_fetch_enable && (fetch_left_r != '0) &&
      (frame_r[issue_frame_r] == FR_EMPTY) && !i_new_cmd && !i_drop;
  assign o_rd = '{addr: fetch_addr_r, len: RD_LEN_W'({block_descs, 4'd0})};
  assign rd_fire = o_rd_valid && i_rd_ready;

  // Take beats of kept reads into their frame and discard those of a previous command
  assign o_beat_owned = (drop_r != '0) || (pend_r != '0);
  assign beat_drop = i_beat_valid && (drop_r != '0);
  assign beat_keep = i_beat_valid && (drop_r == '0) && (pend_r != '0);
  assign keep_last = beat_keep && i_beat.last;
  assign final_beat = keep_last && final_pend_r && (pend_r == PEND_W'(1));
  assign final_desc = final_half_r ? i_beat.data[2*QWORD_W+:DESC_W] : i_beat.data[0+:DESC_W];

  // Follow a valid segment descriptor that ends the fetched segment
  assign follow = final_beat && !i_beat.err && !beat_err_r && !fetch_last_seg_r &&
      (final_desc[127:124] == SGL_SEGMENT || final_desc[127:124] == SGL_LAST_SEGMENT) &&
      (final_desc[95:64] != '0) && (final_desc[67:64] == '0) && (final_desc[3:0] == '0);

  assign ram_we = beat_keep;
  assign ram_waddr = {write_frame_r, beat_r};

  always_comb begin
    pend_nxt = pend_r + PEND_W'(rd_fire) - PEND_W'(keep_last);
    drop_nxt = drop_r - DROP_W'(beat_drop && i_beat.last);
    if (i_new_cmd) begin
      drop_nxt = drop_nxt + DROP_W'(pend_nxt);
      pend_nxt = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_drop) begin
      pend_r <= '0;
      drop_r <= '0;
    end else begin
      pend_r <= pend_nxt;
      drop_r <= drop_nxt;
    end
  end

  // Move the fetch position
  always_ff @(posedge clk) begin
    if (!rst_n || i_drop || i_new_cmd) begin
      init_r <= 1'b0;
      ahead_r <= '0;
      final_pend_r <= 1'b0;
      fetch_left_r <= '0;
    end else begin
      if (i_init_valid && !init_r) begin
        init_r <= 1'b1;
        fetch_addr_r <= i_init_addr;
        fetch_left_r <= i_init_left;
        fetch_last_seg_r <= i_init_last_seg;
      end
      // Count segments followed ahead of the walk, at most one per frame and the look-ahead
      ahead_r <= ahead_r + AHEAD_W'(follow) - AHEAD_W'(i_segment_valid && ahead_r != '0);
      if (i_segment_valid && ahead_r == '0) begin
        fetch_addr_r <= i_segment_addr;
        fetch_left_r <= i_segment_left;
        fetch_last_seg_r <= i_segment_last;
      end
      if (rd_fire) begin
        fetch_addr_r <= fetch_addr_r + ADDR_W'({block_descs, 4'd0});
        fetch_left_r <= fetch_left_r - AUX_CNT_W'(block_descs);
        if (fetch_left_r == AUX_CNT_W'(block_descs)) begin
          final_pend_r <= 1'b1;
          final_half_r <= fetch_addr_r[4] ^ block_descs[0] ^ 1'b1;
        end
      end
      if (final_beat) begin
        final_pend_r <= 1'b0;
      end
      // Stop reading after a failed block, whose descriptors the walk cannot pass
      if (keep_last && (i_beat.err || beat_err_r)) begin
        fetch_left_r <= '0;
      end
      if (follow) begin
        fetch_addr_r <= final_desc[63:0];
        fetch_left_r <= AUX_CNT_W'(final_desc[95:68]);
        fetch_last_seg_r <= (final_desc[127:124] == SGL_LAST_SEGMENT);
      end
    end
  end

  // Fill the frames
  always_ff @(posedge clk) begin
    if (!rst_n || i_drop || i_new_cmd) begin
      for (int f = 0; f < SGL_FRAMES; f++) begin
        frame_r[f] <= FR_EMPTY;
      end
      issue_frame_r <= '0;
      write_frame_r <= '0;
      read_frame_r <= '0;
      beat_r <= '0;
      beat_err_r <= 1'b0;
    end else begin
      if (rd_fire) begin
        frame_r[issue_frame_r] <= FR_PEND;
        count_r[issue_frame_r] <= block_descs;
        pos_r[issue_frame_r] <= POS_W'(fetch_addr_r[4]);
        issue_frame_r <= issue_frame_r + 1'b1;
      end
      if (beat_keep) begin
        beat_r <= beat_r + 1'b1;
        if (i_beat.err) begin
          beat_err_r <= 1'b1;
        end
      end
      if (keep_last) begin
        frame_r[write_frame_r] <= (i_beat.err || beat_err_r) ? FR_FAILED : FR_READY;
        write_frame_r <= write_frame_r + 1'b1;
        beat_r <= '0;
        beat_err_r <= 1'b0;
      end
      if (ram_read) begin
        pos_r[read_frame_r]   <= pos_r[read_frame_r] + 1'b1;
        count_r[read_frame_r] <= count_r[read_frame_r] - 1'b1;
        if (count_r[read_frame_r] == POS_W'(1)) begin
          frame_r[read_frame_r] <= FR_EMPTY;
          read_frame_r <= read_frame_r + 1'b1;
        end
      end
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(SGL_FRAMES * SGL_BLOCK_BEATS),
      .WIDTH(HOST_DATA_W)
  ) u_frame_ram (
      .clk    (clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(i_beat.data),
      .i_re   (ram_read),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // Keep the next descriptor ready for the walk
  // A failed frame is handed on as an error in place of its descriptors, and it
  // stays failed, so the walk sees the error however often it asks.
  assign next_free = !next_valid_r || i_next_take;
  assign ram_read = next_free && !ram_pend_r && (frame_r[read_frame_r] == FR_READY);
  assign next_fail = next_free && !ram_pend_r && (frame_r[read_frame_r] == FR_FAILED);
  assign ram_raddr = {read_frame_r, pos_r[read_frame_r][BLOCK_W:1]};

  always_ff @(posedge clk) begin
    if (!rst_n || i_drop || i_new_cmd) begin
      next_valid_r <= 1'b0;
      next_err_r <= 1'b0;
      ram_pend_r <= 1'b0;
    end else begin
      ram_pend_r <= ram_read;
      if (ram_pend_r) begin
        next_valid_r <= 1'b1;
        next_err_r <= 1'b0;
      end else if (next_fail) begin
        next_valid_r <= 1'b1;
        next_err_r <= 1'b1;
      end else if (i_next_take) begin
        next_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      ram_half_r <= pos_r[read_frame_r][0];
    end
    if (ram_pend_r) begin
      next_r <= ram_half_r ? ram_rdata[2*QWORD_W+:DESC_W] : ram_rdata[0+:DESC_W];
    end
  end

  assign o_next_valid = next_valid_r;
  assign o_next_err = next_err_r;
  assign o_next = next_r;
  assign o_busy = (pend_r != '0) || (drop_r != '0);

`ifndef SYNTHESIS
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_drop || i_new_cmd || !i_fetch_enable)
                   o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd
  ));
  a_rd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) o_rd_valid |-> o_rd.addr[3:0] == '0);
  a_block_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_rd_valid |-> block_descs != '0 &&
                   ({1'b0, fetch_addr_r[BLOCK_W+4:0]} + {block_descs, 4'd0}) <=
                   (BLOCK_W + 6)'(SGL_BLOCK_BEATS * 32));
  a_block_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_keep && !i_beat.last |-> beat_r != BLOCK_W'(SGL_BLOCK_BEATS - 1));
  a_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pend_r <= PEND_W'(SGL_FRAMES));
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_next_take |-> o_next_valid);
  a_segment_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_segment_valid && ahead_r == '0 |-> fetch_left_r == '0 && pend_r == '0);
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) follow |-> ahead_r <= AHEAD_W'(SGL_FRAMES));
  a_not_both_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_pend_r && next_valid_r));
`endif

endmodule
