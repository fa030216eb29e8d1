// SQE fetch return buffer

module bnv_dma_fetch_buf
  import bnv_pkg::*;
#(
    parameter  int unsigned ENTRY_BEATS = 16,
    parameter  int unsigned RD_TAGS     = HOST_RD_TAGS,
    localparam int unsigned DEPTH       = FETCH_ENTRIES * ENTRY_BEATS,
    localparam int unsigned ADDR_W      = $clog2(DEPTH),
    localparam int unsigned BEAT_W      = $clog2(ENTRY_BEATS),
    localparam int unsigned TAG_ID_W    = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Read issued into an entry
    input logic i_issue,
    input logic [FETCH_ENTRY_W-1:0] i_issue_entry,
    input logic [TAG_ID_W-1:0] i_issue_tag,
    input logic [4:0] i_issue_beats,

    // Beats from the R channel
    input logic i_wr_valid,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [DATA_W-1:0] i_wr_data,

    // Last beat of an entry's read
    input logic i_done,
    input logic [FETCH_ENTRY_W-1:0] i_done_entry,
    input logic i_done_err,

    // Entries the client does not take yet
    input logic [FETCH_ENTRIES-1:0] i_hold,

    // Client beat stream
    output logic o_beat_valid,
    input logic i_beat_ready,
    output host_rd_beat_t o_beat,
    output logic [FETCH_ENTRY_W-1:0] o_beat_entry,

    // Tag release
    output logic o_tag_free,
    output logic [TAG_ID_W-1:0] o_tag_free_id,

    output logic o_idle
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_W = FETCH_ENTRY_W + DATA_W + 2;

  // Entry state
  logic [FETCH_ENTRIES-1:0] busy_r;
  logic [FETCH_ENTRIES-1:0] done_r;
  logic [FETCH_ENTRIES-1:0] err_r;
  logic [TAG_ID_W-1:0] tag_r[FETCH_ENTRIES];
  logic [4:0] beats_r[FETCH_ENTRIES];

  // Drain
  logic active_r;
  logic [FETCH_ENTRY_W-1:0] cur_r;
  logic [FETCH_ENTRY_W-1:0] last_pick_r;
  logic [BEAT_W-1:0] drain_index_r;
  logic [FETCH_ENTRIES-1:0] ready_mask;
  logic [FETCH_ENTRIES-1:0] upper_mask;
  logic pick_found;
  logic [FETCH_ENTRY_W-1:0] pick;
  logic pick_take;
  logic ram_read;
  logic drain_end;
  logic read_inflight_r;
  logic read_last_r;
  logic read_err_r;
  logic [FETCH_ENTRY_W-1:0] read_entry_r;
  logic [DATA_W-1:0] ram_rdata;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_push_ready;
  logic [OUT_W-1:0] out_in;
  logic [OUT_W-1:0] out_data;

  // Record each read in its entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_r <= '0;
      done_r <= '0;
      err_r  <= '0;
    end else begin
      if (i_issue) begin
        busy_r[i_issue_entry] <= 1'b1;
        done_r[i_issue_entry] <= 1'b0;
        err_r[i_issue_entry]  <= 1'b0;
      end
      if (i_done) begin
        done_r[i_done_entry] <= 1'b1;
        err_r[i_done_entry]  <= i_done_err;
      end
      if (drain_end) begin
        busy_r[cur_r] <= 1'b0;
        done_r[cur_r] <= 1'b0;
      end
    end
  end

  // Keep the tag and length of each read, which steer the drain and the tag release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < FETCH_ENTRIES; e++) begin
        tag_r[e]   <= '0;
        beats_r[e] <= '0;
      end
    end else if (i_issue) begin
      tag_r[i_issue_entry]   <= i_issue_tag;
      beats_r[i_issue_entry] <= i_issue_beats;
    end
  end

  // Pick a complete entry that is not held, in turn after the last one picked
  always_comb begin
    ready_mask = busy_r & done_r & ~i_hold;
    if (active_r) begin
      ready_mask[cur_r] = 1'b0;
    end
    for (int e = 0; e < FETCH_ENTRIES; e++) begin
      upper_mask[e] = (FETCH_ENTRY_W'(e) > last_pick_r);
    end
    pick_found = (ready_mask != '0);
    pick = '0;
    for (int e = FETCH_ENTRIES - 1; e >= 0; e--) begin
      if (ready_mask[e]) begin
        pick = FETCH_ENTRY_W'(e);
      end
    end
    if ((ready_mask & upper_mask) != '0) begin
      for (int e = FETCH_ENTRIES - 1; e >= 0; e--) begin
        if (ready_mask[e] && upper_mask[e]) begin
          pick = FETCH_ENTRY_W'(e);
        end
      end
    end
  end

  // Read one entry at a time, the next one starting in the cycle of the last read
  assign ram_read = active_r &&
      ((OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(read_inflight_r)
       < (OUT_CNT_W + 1)'(OUT_DEPTH) + (OUT_CNT_W + 1)'(o_beat_valid && i_beat_ready));
  assign drain_end = ram_read && (5'(drain_index_r) == beats_r[cur_r] - 1'b1);
  assign pick_take = pick_found && (!active_r || drain_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r        <= 1'b0;
      cur_r           <= '0;
      last_pick_r     <= '0;
      drain_index_r   <= '0;
      read_inflight_r <= 1'b0;
      read_last_r     <= 1'b0;
      read_err_r      <= 1'b0;
      read_entry_r    <= '0;
    end else begin
      if (pick_take) begin
        active_r    <= 1'b1;
        cur_r       <= pick;
        last_pick_r <= pick;
      end else if (drain_end) begin
        active_r <= 1'b0;
      end
      if (drain_end) begin
        drain_index_r <= '0;
      end else if (ram_read) begin
        drain_index_r <= drain_index_r + 1'b1;
      end
      read_inflight_r <= ram_read;
      read_last_r     <= drain_end;
      read_err_r      <= err_r[cur_r];
      read_entry_r    <= cur_r;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk    (clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_addr),
      .i_wdata(i_wr_data),
      .i_re   (ram_read),
      .i_raddr({cur_r, drain_index_r}),
      .o_rdata(ram_rdata)
  );

  assign o_tag_free = drain_end;
  assign o_tag_free_id = tag_r[cur_r];

  // Output FIFO, with room reserved before each read
  assign out_in = {read_entry_r, ram_rdata, read_last_r, read_err_r};

  bnv_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(read_inflight_r),
      .o_ready(out_push_ready),
      .i_data (out_in),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign o_beat_entry = out_data[OUT_W-1-:FETCH_ENTRY_W];
  assign o_beat.data = out_data[DATA_W+1:2];
  assign o_beat.last = out_data[1];
  assign o_beat.err = out_data[0];

  assign o_idle = (busy_r == '0) && !read_inflight_r && !o_beat_valid;

`ifndef SYNTHESIS
  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_issue |-> !busy_r[i_issue_entry]);
  a_issue_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_issue |-> i_issue_beats != '0 && i_issue_beats <= 5'(ENTRY_BEATS));
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_done |-> busy_r[i_done_entry] && !done_r[i_done_entry]);
  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_wr_valid |-> busy_r[i_wr_addr[ADDR_W-1-:FETCH_ENTRY_W]] &&
                   !done_r[i_wr_addr[ADDR_W-1-:FETCH_ENTRY_W]]);
  a_drain_done :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> busy_r[cur_r] && done_r[cur_r]);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight_r |-> out_push_ready);
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      {o_beat, o_beat_entry}
  ));
`endif

endmodule
