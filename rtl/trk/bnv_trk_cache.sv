// Bitmap line cache and bitmap operations

module bnv_trk_cache
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS       = CACHE_SETS,
    parameter  int unsigned PARK_DEPTH = CACHE_PARK_DEPTH,
    parameter  int unsigned MISS_IDS   = CACHE_MISS_IDS,
    parameter  int unsigned WAIT_DEPTH = CACHE_WAIT_DEPTH,
    localparam int unsigned SET_BITS   = $clog2(SETS),
    localparam int unsigned LINES      = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W     = SET_BITS + WAY_W,
    localparam int unsigned PARK_W     = (PARK_DEPTH > 1) ? $clog2(PARK_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [DRAM_ADDR_W-1:0] i_base,

    // Operations from the table stage
    input  logic i_cop_valid,
    output logic o_cop_ready,
    input  cop_t i_cop,

    // Lookup answers
    output logic     o_lrsp_valid,
    input  logic     i_lrsp_ready,
    output trk_rsp_t o_lrsp,

    // Mark and flush answers after their writes are acknowledged
    output logic     o_arsp_valid,
    input  logic     i_arsp_ready,
    output trk_rsp_t o_arsp,

    // Firmware commands
    output logic o_reload_done,
    output logic o_fwflush_done,

    // DRAM master
    output logic                   o_wr_valid,
    input  logic                   i_wr_ready,
    output logic [DRAM_ADDR_W-1:0] o_wr_addr,
    output logic [  LINE_BITS-1:0] o_wr_data,
    input  logic [           15:0] i_wr_count,
    input  logic [           15:0] i_b_count,
    output logic [DRAM_ADDR_W-1:0] o_query_addr,
    input  logic                   i_query_pending,
    output logic                   o_rd_valid,
    input  logic                   i_rd_ready,
    output logic [  DRAM_ID_W-1:0] o_rd_id,
    output logic [DRAM_ADDR_W-1:0] o_rd_addr,
    input  logic                   i_fill_valid,
    output logic                   o_fill_ready,
    input  logic [  DRAM_ID_W-1:0] i_fill_id,
    input  logic [  LINE_BITS-1:0] i_fill_data,
    input  logic                   i_fill_err,

    // Failed line read
    output logic                   o_rd_err,
    output logic [DRAM_ADDR_W-1:0] o_rd_err_addr,

    output logic o_busy
);

  // Reject a size that breaks the set ranges of the levels or the DRAM read identifiers
  if ((SETS < 8) || ((SETS & (SETS - 1)) != 0)) begin : g_sets_size
    $error("SETS must be a power of two of at least 8");
  end
  if ((MISS_IDS < 3) || (MISS_IDS > 32'(RELOAD_ID_BASE))) begin : g_miss_size
    $error("MISS_IDS must lie between 3 and the first reload identifier");
  end
  if (PARK_DEPTH < 2) begin : g_park_size
    $error("PARK_DEPTH must be at least 2");
  end

  // Level of the lines of a set. Level 0 owns the lower half of the sets, level 1 the third
  // quarter and level 2 the last quarter.
  function automatic logic [1:0] line_level(input logic [LINE_W-1:0] cline);
    return !cline[LINE_W-1] ? 2'd0 : (!cline[LINE_W-2] ? 2'd1 : 2'd2);
  endfunction

  // Operation queues in front of the compare stage
  logic opq_valid;
  cop_t opq_head;
  logic opq_pop;
  logic queue_busy;

  bnv_trk_queue #(
      .WAIT_DEPTH(WAIT_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_valid(i_cop_valid),
      .o_ready(o_cop_ready),
      .i_op   (i_cop),
      .o_valid(opq_valid),
      .o_head (opq_head),
      .i_pop  (opq_pop),
      .o_busy (queue_busy)
  );

  // Tags, fills, parked lines and level 3
  logic [LINES-1:0] tag_valid;
  logic [LINES-1:0] tag_dirty;
  logic [LINES-1:0] fill_out;
  logic [LINES-1:0][LINE_IDX_W-1:0] tag_line;
  logic [SETS-1:0][WAY_W-1:0] victim_ptr;
  logic [LINES-1:0] held;
  logic [LINES-1:0][PARK_W-1:0] tail;
  logic [1:0][10:0] decide_top_addr;
  logic [1:0][1:0] decide_top_bit;
  logic [2:0] stage_top_line;
  logic [1:0][LINE_BITS-1:0] stage_top_data;
  logic [10:0] stage_top_addr;
  logic [1:0] stage_top_bit;
  logic [1:0][2:0] top_half_bit;

  // Replay stage
  logic rp_valid_r;
  logic [PARK_W-1:0] rp_slot_r;
  logic [2:0] rp_use_r;
  logic [2:0][LINE_W-1:0] rp_cline_r;
  cop_t rp_op;

  // Read, update and write stages
  logic r_free;
  logic lines_empty;
  logic answers_empty;
  logic [LINES-1:0] busy_lines;
  logic [14:0] flight_valid;
  logic [14:0][LINE_W-1:0] flight;
  logic [L3_LINES-1:0] busy_top;
  logic [LINES-1:0] write_lines;
  logic [2:0] write_match;
  logic rp_write;
  logic top_we;
  logic [3:0] top_line;
  logic [LINE_BITS-1:0] top_data;
  logic line_written;
  logic [LINE_W-1:0] line_cline;
  logic line_through;
  logic line_dirty;
  logic fill_valid;
  logic fill_ready;
  logic [LINE_W-1:0] fill_cline;
  logic [LINE_BITS-1:0] fill_data;
  logic fill_event;
  logic [LINE_W-1:0] filled_cline;
  logic fill_pend;
  logic [LINE_W-1:0] fill_pend_cline;
  logic [LINE_BITS-1:0] wb_rdata;
  logic r_read;
  logic [2:0] r_read_use;
  logic [2:0][LINE_W-1:0] r_read_cline;

  // Decide stage
  logic b_valid;
  cop_t b_op;
  logic [2:0] b_use;
  logic [2:0] b_miss;
  logic [2:0][LINE_W-1:0] b_cline;
  logic [2:0][LINE_IDX_W-1:0] b_line;
  logic [2:0][LINE_W-1:0] victim_cline;
  logic [2:0][WAY_W-1:0] victim_way;
  logic b_load;
  logic b_leave;
  logic r_take_t;
  logic r_take_rp;
  logic park_push;
  logic [2:0][LINE_W-1:0] park_cline;
  logic [2:0] park_fill;
  logic [2:0] park_pred_valid;
  logic [2:0][PARK_W-1:0] park_pred;
  logic alloc_go;
  logic alloc_zero;
  logic [2:0] alloc_lanes;
  logic [2:0][LINE_W-1:0] lane_cline;
  logic [2:0][DRAM_ADDR_W-1:0] lane_addr;
  logic wb_start;
  logic [LINE_W-1:0] evict_cline;
  logic read_valid;
  cop_t read_op;
  logic [2:0] read_use;
  logic [2:0][LINE_W-1:0] read_cline;

  // Parked operations
  logic park_full;
  logic [PARK_W-1:0] park_slot;
  logic park_empty;
  logic ready_valid;
  logic [PARK_W-1:0] ready_slot;
  logic [2:0] ready_use;
  logic [2:0][LINE_W-1:0] ready_cline;
  logic rp_take;
  logic rp_done;

  // Fills
  logic zero_busy;
  logic miss_fill_done;
  logic reload_we;
  logic [3:0] reload_line;
  logic [LINE_BITS-1:0] reload_data;

  // Write-back, drain and reload
  logic wb_busy;
  logic wb_grant;
  logic [LINE_W-1:0] wb_cline;
  logic wb_bank_free;
  logic wb_wr_valid;
  logic [DRAM_ADDR_W-1:0] wb_wr_addr;
  logic [LINE_BITS-1:0] wb_wr_data;
  logic wb_write_done;
  logic wr_free;
  logic fw_rd_valid;
  logic [DRAM_ID_W-1:0] fw_rd_id;
  logic [DRAM_ADDR_W-1:0] fw_rd_addr;
  logic reloading;
  logic fw_idle;
  logic scan_done;
  logic reload_ready;
  logic quiet;

  // Miss identifiers and line reads
  logic [2:0] miss_room;
  logic [LINE_W-1:0] miss_fill_cline;
  logic miss_fill_known;
  logic miss_idle;

  assign quiet = park_empty && (fill_out == '0) && !rp_valid_r && lines_empty && !zero_busy &&
      !wb_busy;

  //--------------------------------------------------------------------------------------------
  // Compare and decide stages
  //--------------------------------------------------------------------------------------------

  assign opq_pop = b_load;

  bnv_trk_decide #(
      .SETS  (SETS),
      .PARK_W(PARK_W)
  ) u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_base           (i_base),
      .i_head_valid     (opq_valid),
      .i_head           (opq_head),
      .o_load           (b_load),
      .i_tag_valid      (tag_valid),
      .i_tag_dirty      (tag_dirty),
      .i_tag_line       (tag_line),
      .i_victim_ptr     (victim_ptr),
      .i_fill_out       (fill_out),
      .i_held           (held),
      .i_tail           (tail),
      .o_top_bit_addr   (decide_top_addr),
      .i_top_bit        (decide_top_bit),
      .i_busy_lines     (busy_lines),
      .i_flight_valid   (flight_valid),
      .i_flight         (flight),
      .i_busy_top       (busy_top),
      .i_write_lines    (write_lines),
      .i_write_match    (write_match),
      .i_rp_valid       (rp_valid_r),
      .i_rp_use         (rp_use_r),
      .i_rp_cline       (rp_cline_r),
      .i_rp_pass        (r_take_rp),
      .i_rp_op          (rp_op),
      .i_park_full      (park_full),
      .i_miss_room      (miss_room),
      .i_zero_busy      (zero_busy),
      .i_read_free      (r_free),
      .i_wb_busy        (wb_busy),
      .i_wb_cline       (wb_cline),
      .i_fill_pend      (fill_pend),
      .i_fill_pend_cline(fill_pend_cline),
      .i_reload_ready   (reload_ready),
      .i_scan_done      (scan_done),
      .i_quiet          (quiet),
      .i_fw_idle        (fw_idle),
      .o_valid          (b_valid),
      .o_op             (b_op),
      .o_use            (b_use),
      .o_miss           (b_miss),
      .o_cline          (b_cline),
      .o_line           (b_line),
      .o_victim_cline   (victim_cline),
      .o_victim_way     (victim_way),
      .o_pass           (r_take_t),
      .o_leave          (b_leave),
      .o_park           (park_push),
      .o_park_cline     (park_cline),
      .o_park_fill      (park_fill),
      .o_park_pred_valid(park_pred_valid),
      .o_park_pred      (park_pred),
      .o_alloc          (alloc_go),
      .o_alloc_zero     (alloc_zero),
      .o_lanes          (alloc_lanes),
      .o_lane_cline     (lane_cline),
      .o_lane_addr      (lane_addr),
      .o_evict          (wb_start),
      .o_evict_cline    (evict_cline),
      .o_read_valid     (read_valid),
      .o_read_op        (read_op),
      .o_read_use       (read_use),
      .o_read_cline     (read_cline)
  );

  bnv_trk_park #(
      .DEPTH(PARK_DEPTH),
      .SETS (SETS)
  ) u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_park           (park_push),
      .i_park_op        (b_op),
      .i_park_use       (b_use),
      .i_park_cline     (park_cline),
      .i_park_fill      (park_fill),
      .i_park_pred_valid(park_pred_valid),
      .i_park_pred      (park_pred),
      .o_full           (park_full),
      .o_free_slot      (park_slot),
      .o_empty          (park_empty),
      .i_fill           (fill_event),
      .i_fill_cline     (filled_cline),
      .o_ready          (ready_valid),
      .o_ready_slot     (ready_slot),
      .o_ready_use      (ready_use),
      .o_ready_cline    (ready_cline),
      .i_take           (rp_take),
      .o_take_op        (rp_op),
      .i_done           (rp_done),
      .i_done_slot      (rp_slot_r)
  );

  bnv_trk_miss #(
      .IDS (MISS_IDS),
      .SETS(SETS)
  ) u_miss (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_alloc        (alloc_lanes),
      .i_alloc_cline  (lane_cline),
      .i_alloc_addr   (lane_addr),
      .o_room         (miss_room),
      .i_reloading    (reloading),
      .i_reload_valid (fw_rd_valid),
      .i_reload_id    (fw_rd_id),
      .i_reload_addr  (fw_rd_addr),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_id        (o_rd_id),
      .o_rd_addr      (o_rd_addr),
      .o_query_addr   (o_query_addr),
      .i_query_pending(i_query_pending),
      .i_fill_id      (i_fill_id),
      .o_fill_cline   (miss_fill_cline),
      .o_fill_known   (miss_fill_known),
      .i_fill_done    (miss_fill_done),
      .o_idle         (miss_idle)
  );

  bnv_trk_tags #(
      .SETS  (SETS),
      .PARK_W(PARK_W)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_alloc          (alloc_go),
      .i_alloc_miss     (b_miss),
      .i_alloc_cline    (victim_cline),
      .i_alloc_way      (victim_way),
      .i_alloc_line     (b_line),
      .i_park           (park_push),
      .i_park_use       (b_use),
      .i_park_cline     (park_cline),
      .i_park_slot      (park_slot),
      .i_unpark         (rp_done),
      .i_unpark_use     (rp_use_r),
      .i_unpark_cline   (rp_cline_r),
      .i_unpark_slot    (rp_slot_r),
      .i_fill           (fill_event),
      .i_fill_cline     (filled_cline),
      .i_written        (line_written),
      .i_written_cline  (line_cline),
      .i_written_through(line_through),
      .i_written_dirty  (line_dirty),
      .i_wb_done        (wb_write_done),
      .i_wb_cline       (wb_cline),
      .o_tag_valid      (tag_valid),
      .o_tag_dirty      (tag_dirty),
      .o_tag_line       (tag_line),
      .o_victim_ptr     (victim_ptr),
      .o_fill_out       (fill_out),
      .o_held           (held),
      .o_tail           (tail)
  );

  // Level 3 is held in two alike halves of eight lines, so that one layout serves both. The
  // decide and update stages pick the half of each read.
  for (genvar h = 0; h < 2; h++) begin : g_top
    bnv_trk_top u_top (
        .clk          (clk),
        .rst_n        (rst_n),
        .i_we         (top_we && (top_line[3] == 1'(h))),
        .i_line       (top_line[2:0]),
        .i_data       (top_data),
        .i_reload_we  (reload_we && (reload_line[3] == 1'(h))),
        .i_reload_line(reload_line[2:0]),
        .i_reload_data(reload_data),
        .i_bit_addr   ({stage_top_addr, decide_top_addr}),
        .o_bit        (top_half_bit[h]),
        .i_line_addr  (stage_top_line),
        .o_line       (stage_top_data[h])
    );
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      decide_top_bit[0][h] = top_half_bit[h][0];
      decide_top_bit[1][h] = top_half_bit[h][1];
      stage_top_bit[h] = top_half_bit[h][2];
    end
  end

  //--------------------------------------------------------------------------------------------
  // Replay stage
  //--------------------------------------------------------------------------------------------

  assign r_take_rp = rp_valid_r && !rp_write && r_free;
  assign rp_done   = r_take_rp;
  assign rp_take   = ready_valid && (!rp_valid_r || rp_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rp_valid_r <= 1'b0;
    end else if (rp_take) begin
      rp_valid_r <= 1'b1;
    end else if (rp_done) begin
      rp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rp_take) begin
      rp_slot_r  <= ready_slot;
      rp_use_r   <= ready_use;
      rp_cline_r <= ready_cline;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Fills, and the read, update and write stages
  //--------------------------------------------------------------------------------------------

  bnv_trk_fill #(
      .SETS(SETS)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_base        (i_base),
      .i_zero        (alloc_go && alloc_zero),
      .i_zero_miss   (b_miss),
      .i_zero_cline  (victim_cline),
      .o_zero_busy   (zero_busy),
      .i_fill_valid  (i_fill_valid),
      .o_fill_ready  (o_fill_ready),
      .i_fill_id     (i_fill_id),
      .i_fill_data   (i_fill_data),
      .i_fill_err    (i_fill_err),
      .i_miss_cline  (miss_fill_cline),
      .o_miss_done   (miss_fill_done),
      .i_reloading   (reloading),
      .o_reload_we   (reload_we),
      .o_reload_line (reload_line),
      .o_reload_data (reload_data),
      .o_write_valid (fill_valid),
      .i_write_ready (fill_ready),
      .o_write_cline (fill_cline),
      .o_write_data  (fill_data),
      .o_filled      (fill_event),
      .o_filled_cline(filled_cline),
      .o_pend_valid  (fill_pend),
      .o_pend_cline  (fill_pend_cline),
      .i_tag_line    (tag_line),
      .o_rd_err      (o_rd_err),
      .o_rd_err_addr (o_rd_err_addr)
  );

  bnv_trk_lines #(
      .SETS(SETS)
  ) u_stages (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_base         (i_base),
      .i_op_valid     (read_valid),
      .o_op_ready     (r_free),
      .i_op           (read_op),
      .i_op_use       (read_use),
      .i_op_cline     (read_cline),
      .o_busy_lines   (busy_lines),
      .o_flight_valid (flight_valid),
      .o_flight       (flight),
      .o_busy_top     (busy_top),
      .o_write_lines  (write_lines),
      .i_held_cline   (b_cline),
      .o_write_match  (write_match),
      .i_rp_use       (rp_use_r),
      .i_rp_cline     (rp_cline_r),
      .o_rp_write     (rp_write),
      .o_empty        (lines_empty),
      .o_top_rd_line  (stage_top_line),
      .i_top_rd_data  (stage_top_data),
      .o_top_rd_bit   (stage_top_addr),
      .i_top_bit      (stage_top_bit),
      .o_top_we       (top_we),
      .o_top_line     (top_line),
      .o_top_data     (top_data),
      .o_line_written (line_written),
      .o_line_cline   (line_cline),
      .o_line_through (line_through),
      .o_line_dirty   (line_dirty),
      .i_fill_valid   (fill_valid),
      .o_fill_ready   (fill_ready),
      .i_fill_cline   (fill_cline),
      .i_fill_data    (fill_data),
      .i_pend_valid   (fill_pend),
      .i_pend_cline   (fill_pend_cline),
      .i_wb_cline     (wb_cline),
      .o_wb_bank_free (wb_bank_free),
      .i_wb_read      (wb_grant),
      .o_wb_rdata     (wb_rdata),
      .i_wb_wr_valid  (wb_wr_valid),
      .i_wb_wr_addr   (wb_wr_addr),
      .i_wb_wr_data   (wb_wr_data),
      .o_wr_free      (wr_free),
      .o_read         (r_read),
      .o_read_use     (r_read_use),
      .o_read_cline   (r_read_cline),
      .o_lrsp_valid   (o_lrsp_valid),
      .i_lrsp_ready   (i_lrsp_ready),
      .o_lrsp         (o_lrsp),
      .o_arsp_valid   (o_arsp_valid),
      .i_arsp_ready   (i_arsp_ready),
      .o_arsp         (o_arsp),
      .o_fwflush_done (o_fwflush_done),
      .o_answers_empty(answers_empty),
      .o_wr_valid     (o_wr_valid),
      .i_wr_ready     (i_wr_ready),
      .o_wr_addr      (o_wr_addr),
      .o_wr_data      (o_wr_data),
      .i_wr_count     (i_wr_count),
      .i_b_count      (i_b_count)
  );


  bnv_trk_flush #(
      .SETS(SETS)
  ) u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_base         (i_base),
      .i_op_valid     (b_valid),
      .i_op_kind      (b_op.kind),
      .i_op_drain     (b_op.drain),
      .i_quiet        (quiet),
      .i_pass         (r_take_t),
      .i_pop          (b_leave),
      .i_evict        (wb_start),
      .i_evict_cline  (evict_cline),
      .i_tag_valid    (tag_valid),
      .i_tag_dirty    (tag_dirty),
      .i_tag_line     (tag_line),
      .o_cline        (wb_cline),
      .i_bank_free    (wb_bank_free),
      .o_read         (wb_grant),
      .i_rdata        (wb_rdata),
      .i_wr_free      (wr_free),
      .i_wr_ready     (i_wr_ready),
      .o_wr_valid     (wb_wr_valid),
      .o_wr_addr      (wb_wr_addr),
      .o_wr_data      (wb_wr_data),
      .o_wr_done      (wb_write_done),
      .o_rd_valid     (fw_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_id        (fw_rd_id),
      .o_rd_addr      (fw_rd_addr),
      .i_query_pending(i_query_pending),
      .i_fill_taken   (reload_we),
      .o_reloading    (reloading),
      .o_idle         (fw_idle),
      .o_wb_busy      (wb_busy),
      .o_scan_done    (scan_done),
      .o_reload_ready (reload_ready),
      .o_reload_done  (o_reload_done)
  );

  assign o_busy = queue_busy || b_valid || !answers_empty || !quiet || !fw_idle || !miss_idle;

`ifndef SYNTHESIS
  a_fill_known :
  assert property (@(posedge clk) disable iff (!rst_n) miss_fill_done |-> miss_fill_known);
  // A fill is written to a line that still waits for it
  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fill_event |-> fill_out[filled_cline]);
  // A line under write-back is neither allocated nor replayed until its write is accepted
  a_wb_line_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_busy |-> !(alloc_go && (b_miss != '0) &&
                                 ((victim_cline[0] == wb_cline && b_miss[0]) ||
                                  (victim_cline[1] == wb_cline && b_miss[1]) ||
                                  (victim_cline[2] == wb_cline && b_miss[2]))));
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_take_rp && r_take_t));
  // A line read by the read stage is present and no fill is pending for it
  a_read_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_read |-> ((r_read_use & {fill_out[r_read_cline[2]], fill_out[r_read_cline[1]],
                                              fill_out[r_read_cline[0]]}) == '0) &&
                   !(fill_pend && ((r_read_use & {r_read_cline[2] == fill_pend_cline,
                                                  r_read_cline[1] == fill_pend_cline,
                                                  r_read_cline[0] == fill_pend_cline}) != '0)));
  a_replay_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rp_valid_r |-> ((rp_use_r & {!tag_valid[rp_cline_r[2]],
                                                !tag_valid[rp_cline_r[1]],
                                                !tag_valid[rp_cline_r[0]]}) == '0));
  // A parked operation not yet taken finds its lines held
  logic [PARK_DEPTH-1:0] park_unheld;

  always_comb begin
    for (int i = 0; i < PARK_DEPTH; i++) begin
      park_unheld[i] = 1'b0;
      for (int l = 0; l < 3; l++) begin
        if (u_park.valid_r[i] && !u_park.taken_r[i] && u_park.use_r[i][l] &&
            !held[u_park.cline_r[i][l]]) begin
          park_unheld[i] = 1'b1;
        end
      end
    end
  end

  a_parked_held :
  assert property (@(posedge clk) disable iff (!rst_n) park_unheld == '0);
  a_one_top_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(top_we && reload_we));
  a_replay_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rp_valid_r |-> rp_write == ((rp_use_r & {write_lines[rp_cline_r[2]],
                                                             write_lines[rp_cline_r[1]],
                                                             write_lines[rp_cline_r[0]]}) != '0));
  // Every level replays lines of its own sets only
  for (genvar l = 0; l < 3; l++) begin : g_level_sets
    a_replay_level :
    assert property (@(posedge clk) disable iff (!rst_n) rp_valid_r && rp_use_r[l] |-> line_level(
        rp_cline_r[l]
    ) == 2'(l));
  end
`endif

endmodule
