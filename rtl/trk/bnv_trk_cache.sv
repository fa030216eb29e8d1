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
    localparam int unsigned PARK_W     = (PARK_DEPTH > 1) ? $clog2(PARK_DEPTH) : 1,
    localparam int unsigned MISS_ID_W  = $clog2(MISS_IDS)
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

  localparam int unsigned OPQ_DEPTH = 4;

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

  // Operations wait here while the compare stage is held, so that the table stage keeps moving
  // reads past cold lookups. Only the short queue behind it feeds the compare stage, which keeps
  // its head a four-way select.
  logic waitq_valid;
  logic waitq_ready;
  cop_t waitq_head;
  logic waitq_push;
  logic waitq_pop;
  logic [$clog2(WAIT_DEPTH+1)-1:0] waitq_count;
  logic opq_in_valid;
  logic opq_in_ready;
  cop_t opq_in;
  logic to_opq;

  // Go straight to the head queue while nothing waits
  assign to_opq = (waitq_count == '0) && opq_in_ready;
  assign waitq_push = i_cop_valid && !to_opq;
  assign waitq_pop = !to_opq && waitq_valid && opq_in_ready;
  assign o_cop_ready = to_opq || waitq_ready;
  assign opq_in_valid = to_opq ? i_cop_valid : waitq_valid;
  assign opq_in = to_opq ? i_cop : waitq_head;

  bnv_fifo #(
      .WIDTH($bits(cop_t)),
      .DEPTH(WAIT_DEPTH)
  ) u_waitq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(waitq_push),
      .o_ready(waitq_ready),
      .i_data (i_cop),
      .o_valid(waitq_valid),
      .i_ready(waitq_pop),
      .o_data (waitq_head),
      .o_count(waitq_count)
  );

  // Operation queue, whose head is the compare stage
  logic opq_valid;
  cop_t opq_head;
  logic opq_pop;
  logic [$clog2(OPQ_DEPTH+1)-1:0] opq_count;

  bnv_fifo #(
      .WIDTH($bits(cop_t)),
      .DEPTH(OPQ_DEPTH)
  ) u_opq (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(opq_in_valid),
      .o_ready(opq_in_ready),
      .i_data (opq_in),
      .o_valid(opq_valid),
      .i_ready(opq_pop),
      .o_data (opq_head),
      .o_count(opq_count)
  );

  // Tags in flops, because the compare stage reads three sets in every cycle
  logic [LINES-1:0] tag_valid_r;
  logic [LINES-1:0] tag_dirty_r;
  logic [LINES-1:0] fill_out_r;
  logic [LINES-1:0][LINE_IDX_W-1:0] tag_line_r;
  logic [SETS-1:0][WAY_W-1:0] victim_ptr_r;

  // Youngest parked operation on each line
  logic [LINES-1:0] tail_valid_r;
  logic [LINES-1:0][PARK_W-1:0] tail_r;


  // Level 3 in flops
  logic [L3_LINES-1:0][LINE_BITS-1:0] top_r;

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
  logic [LINES-1:0] busy_next;
  logic [L3_LINES-1:0] busy_top;
  logic [LINES-1:0] write_lines;
  logic [2:0] write_match;
  logic rp_write;
  logic [2:0] load_alloc;
  logic top_we;
  logic [3:0] top_line;
  logic [LINE_BITS-1:0] top_data;
  logic line_written;
  logic [LINE_W-1:0] line_cline;
  logic line_through;
  logic line_dirty;
  logic fill_valid;
  logic fill_ready;
  logic fill_dram;
  logic [LINE_BITS-1:0] fill_data;
  logic [LINE_BITS-1:0] wb_rdata;
  logic r_read;
  logic [2:0] r_read_use;
  logic [2:0][LINE_W-1:0] r_read_cline;

  //--------------------------------------------------------------------------------------------
  // Compare stage
  //--------------------------------------------------------------------------------------------

  logic [2:0] a_hit;
  logic [2:0][LINE_W-1:0] a_cline;
  logic [2:0][LINE_IDX_W-1:0] a_line;
  logic [2:0][DRAM_ADDR_W-1:0] a_addr;

  bnv_trk_probe #(
      .SETS(SETS)
  ) u_probe (
      .i_op       (opq_head),
      .i_tag_valid(tag_valid_r),
      .i_tag_line (tag_line_r),
      .o_hit      (a_hit),
      .o_cline    (a_cline),
      .o_line     (a_line)
  );

  // Add the line addresses here, away from the decide stage
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      a_addr[l] = line_addr(i_base, 2'(l), a_line[l]);
    end
  end

  //--------------------------------------------------------------------------------------------
  // Decide stage
  //--------------------------------------------------------------------------------------------

  logic b_valid_r;
  cop_t b_op_r;
  logic [2:0] b_hit_r;
  logic [2:0][LINE_W-1:0] b_cline_r;
  logic [2:0][LINE_IDX_W-1:0] b_line_r;
  logic [2:0][DRAM_ADDR_W-1:0] b_addr_r;
  logic b_top_bit_r;
  logic b_leave;
  logic b_load;

  // Parked operations
  logic park_push;
  logic park_full;
  logic [PARK_W-1:0] park_slot;
  logic park_empty;
  logic [2:0][LINE_W-1:0] park_cline;
  logic [2:0] park_fill;
  logic [2:0] park_pred_valid;
  logic [2:0][PARK_W-1:0] park_pred;
  logic ready_valid;
  logic [PARK_W-1:0] ready_slot;
  logic [2:0] ready_use;
  logic [2:0][LINE_W-1:0] ready_cline;
  logic rp_take;
  logic rp_done;
  logic fill_event;
  logic [LINE_W-1:0] fill_cline;

  // Hazards and victims
  logic [2:0] b_use;
  logic [2:0] b_miss;
  logic [2:0] b_wait_fill;
  logic [2:0] b_wait_held;
  logic b_hazard;
  logic [2:0] victim_found_r;
  logic [2:0][WAY_W-1:0] victim_way_r;
  logic [2:0] victim_dirty_r;
  logic [2:0][LINE_W-1:0] victim_cline;
  logic [LINES-1:0] no_evict;
  logic [LINES-1:0] no_evict_next;

  always_comb begin
    no_evict = busy_lines;
    no_evict_next = busy_next;
    for (int l = 0; l < 3; l++) begin
      if (rp_valid_r && rp_use_r[l]) begin
        no_evict[rp_cline_r[l]] = 1'b1;
        no_evict_next[rp_cline_r[l]] = 1'b1;
      end
    end
  end

  bnv_trk_hazard #(
      .SETS(SETS)
  ) u_hazard (
      .i_op         (b_op_r),
      .i_hit        (b_hit_r),
      .i_cline      (b_cline_r),
      .i_top_bit    (b_top_bit_r),
      .i_top_busy   (busy_top[b_op_r.glba[35:32]]),
      .i_fill_out   (fill_out_r),
      .i_held       (tail_valid_r),
      .i_write_match(write_match),
      .o_use        (b_use),
      .o_miss       (b_miss),
      .o_wait_fill  (b_wait_fill),
      .o_wait_held  (b_wait_held),
      .o_hazard     (b_hazard)
  );

  // Victim ways are chosen a cycle ahead, for the operation that the decide stage holds next,
  // from the lines still in flight after this cycle. A way can only become unusable through the
  // decide stage's own operation, whose lines are spared when the next one loads, so the choice
  // still holds in the decide cycle. Fills, releases and write-backs that end in between are seen
  // a cycle late.
  logic [2:0][SET_BITS-1:0] next_set;
  logic [2:0][SET_BITS-1:0] held_set;
  logic [5:0] spare_valid;
  logic [5:0][LINE_W-1:0] spare;
  logic [2:0] next_found;
  logic [2:0][WAY_W-1:0] next_way;
  logic [2:0] next_dirty;
  logic [2:0] held_found;
  logic [2:0][WAY_W-1:0] held_way;
  logic [2:0] held_dirty;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      next_set[l] = a_cline[l][LINE_W-1-:SET_BITS];
      held_set[l] = b_cline_r[l][LINE_W-1-:SET_BITS];
      spare_valid[l] = b_valid_r;
      spare_valid[3+l] = b_valid_r;
      spare[l] = b_cline_r[l];
      spare[3+l] = victim_cline[l];
    end
  end

  bnv_trk_victim #(
      .SETS(SETS)
  ) u_victim_next (
      .i_set        (next_set),
      .i_tag_valid  (tag_valid_r),
      .i_tag_dirty  (tag_dirty_r),
      .i_victim_ptr (victim_ptr_r),
      .i_fill_out   (fill_out_r),
      .i_held       (tail_valid_r),
      .i_no_evict   (no_evict_next),
      .i_spare_valid(spare_valid),
      .i_spare      (spare),
      .o_found      (next_found),
      .o_way        (next_way),
      .o_dirty      (next_dirty)
  );

  bnv_trk_victim #(
      .SETS(SETS)
  ) u_victim_held (
      .i_set        (held_set),
      .i_tag_valid  (tag_valid_r),
      .i_tag_dirty  (tag_dirty_r),
      .i_victim_ptr (victim_ptr_r),
      .i_fill_out   (fill_out_r),
      .i_held       (tail_valid_r),
      .i_no_evict   (no_evict_next),
      .i_spare_valid('0),
      .i_spare      ('0),
      .o_found      (held_found),
      .o_way        (held_way),
      .o_dirty      (held_dirty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_found_r <= '0;
      victim_way_r   <= '0;
      victim_dirty_r <= '0;
    end else if (b_load) begin
      victim_found_r <= next_found;
      victim_way_r   <= next_way;
      victim_dirty_r <= next_dirty;
    end else begin
      victim_found_r <= held_found;
      victim_way_r   <= held_way;
      victim_dirty_r <= held_dirty;
    end
  end

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      victim_cline[l] = {b_cline_r[l][LINE_W-1-:SET_BITS], victim_way_r[l]};
    end
  end

  // Pack the missing lines into lanes, lowest level first
  logic [1:0] miss_count;
  logic [2:0] lanes;
  logic [2:0][1:0] lane_level;
  logic [2:0][LINE_W-1:0] lane_cline;
  logic [2:0][DRAM_ADDR_W-1:0] lane_addr;

  always_comb begin
    miss_count = 2'(b_miss[0]) + 2'(b_miss[1]) + 2'(b_miss[2]);
    lanes = 3'((4'd1 << miss_count) - 4'd1);
    lane_level[0] = b_miss[0] ? 2'd0 : (b_miss[1] ? 2'd1 : 2'd2);
    lane_level[1] = (b_miss[0] && b_miss[1]) ? 2'd1 : 2'd2;
    lane_level[2] = 2'd2;
    for (int k = 0; k < 3; k++) begin
      lane_cline[k] = victim_cline[lane_level[k]];
      lane_addr[k]  = b_addr_r[lane_level[k]];
    end
  end

  // Zero fills wait here for a bank write port, one line of each level
  logic [2:0] zq_valid_r;
  logic [2:0][LINE_W-1:0] zq_cline_r;
  logic [1:0] zq_level;
  logic zq_take;

  always_comb begin
    zq_level = zq_valid_r[0] ? 2'd0 : (zq_valid_r[1] ? 2'd1 : 2'd2);
  end

  // Write-back, drain and reload
  logic wb_busy;
  logic wb_start;
  logic [1:0] wb_level;
  logic [2:0] dirty_victims;
  logic wb_want;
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
  logic reload_fill;
  logic reloading;
  logic fw_idle;
  logic scan_done;
  logic reload_ready;

  logic quiet;
  logic fw_op;

  assign quiet = park_empty && (fill_out_r == '0) && !rp_valid_r && lines_empty &&
      (zq_valid_r == '0) && !wb_busy;
  assign fw_op = (b_op_r.kind == POP_FLUSH) || (b_op_r.kind == POP_FWFLUSH) ||
      (b_op_r.kind == POP_RELOAD);

  // Miss identifiers and line reads
  logic [2:0] miss_room;
  logic mq_valid;
  logic mq_take;
  logic [MISS_ID_W-1:0] mq_id;
  logic [DRAM_ADDR_W-1:0] mq_addr;
  logic [LINE_W-1:0] miss_fill_cline;
  logic miss_fill_known;
  logic miss_idle;
  logic fill_take;

  // Decision
  logic r_take_rp;
  logic r_take_t;
  logic alloc_need;
  logic alloc_zero;
  logic alloc_go;
  logic victims_ok;
  logic lines_ok;
  logic b_go;
  logic fw_ready;

  always_comb begin
    case (b_op_r.kind)
      POP_RELOAD: fw_ready = reload_ready;
      POP_FWFLUSH: fw_ready = scan_done;
      POP_FLUSH: fw_ready = b_op_r.drain ? scan_done : quiet;
      default: fw_ready = 1'b1;
    endcase
  end

  // A mark under a cleared level 3 bit starts its lines at zero without a DRAM read
  assign alloc_zero = (b_op_r.kind == POP_MARK) && !b_top_bit_r;
  assign alloc_need = (b_miss != '0);
  assign victims_ok = ((b_miss & ~victim_found_r) == '0) && ((b_miss & victim_dirty_r) == '0);
  assign lines_ok = alloc_zero ? (zq_valid_r == '0) : ((miss_count == 2'd0) || miss_room[miss_count-2'd1]);
  assign b_go = b_valid_r && !fw_op && !b_hazard;

  // Every missing line is allocated and the operation parked in the same cycle
  assign park_push = b_go && !park_full &&
      (alloc_need ? (victims_ok && lines_ok) : ((b_wait_fill | b_wait_held) != '0));
  assign alloc_go = park_push && alloc_need;
  assign r_take_t = b_valid_r && (b_op_r.kind != POP_RELOAD) && !b_hazard && !alloc_need &&
      ((b_wait_fill | b_wait_held) == '0) && r_free && !r_take_rp && fw_ready && fw_idle;
  assign b_leave = park_push || r_take_t ||
      (b_valid_r && (b_op_r.kind == POP_RELOAD) && reload_ready);
  assign b_load = opq_valid && (!b_valid_r || b_leave);
  assign opq_pop = b_load;

  // A dirty victim is written back first, lowest level first
  assign dirty_victims = b_miss & victim_found_r & victim_dirty_r;
  assign wb_level = dirty_victims[0] ? 2'd0 : (dirty_victims[1] ? 2'd1 : 2'd2);
  assign wb_start = b_go && (dirty_victims != '0) && !wb_busy;

  // Parked lines and the operations ahead on them
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      park_cline[l] = b_miss[l] ? victim_cline[l] : b_cline_r[l];
      park_fill[l] = b_miss[l] || b_wait_fill[l];
      park_pred_valid[l] = b_wait_held[l];
      park_pred[l] = tail_r[b_cline_r[l]];
    end
  end

  bnv_trk_park #(
      .DEPTH(PARK_DEPTH),
      .SETS (SETS)
  ) u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_park           (park_push),
      .i_park_op        (b_op_r),
      .i_park_use       (b_use),
      .i_park_cline     (park_cline),
      .i_park_fill      (park_fill),
      .i_park_pred_valid(park_pred_valid),
      .i_park_pred      (park_pred),
      .o_full           (park_full),
      .o_free_slot      (park_slot),
      .o_empty          (park_empty),
      .i_fill           (fill_event),
      .i_fill_cline     (fill_cline),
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
      .clk          (clk),
      .rst_n        (rst_n),
      .i_alloc      ((alloc_go && !alloc_zero) ? lanes : 3'b000),
      .i_alloc_cline(lane_cline),
      .i_alloc_addr (lane_addr),
      .o_room       (miss_room),
      .o_rd_valid   (mq_valid),
      .i_rd_take    (mq_take),
      .o_rd_id      (mq_id),
      .o_rd_addr    (mq_addr),
      .i_fill_id    (i_fill_id),
      .o_fill_cline (miss_fill_cline),
      .o_fill_known (miss_fill_known),
      .i_fill_done  (fill_take),
      .o_idle       (miss_idle)
  );

  // Load the decide stage. The tags change only when the decide stage allocates, so the compare
  // results are corrected for the lines it allocates in the same cycle.
  logic [2:0] load_hit;
  logic [2:0][LINE_W-1:0] load_cline;
  logic top_bit_head;
  logic top_bit_held;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      load_hit[l]   = a_hit[l];
      load_cline[l] = a_cline[l];
      load_alloc[l] = alloc_go && b_miss[l] && (a_line[l] == b_line_r[l]);
      if (alloc_go && b_miss[l]) begin
        if (a_line[l] == b_line_r[l]) begin
          load_hit[l]   = 1'b1;
          load_cline[l] = victim_cline[l];
        end else if (a_hit[l] && (a_cline[l] == victim_cline[l])) begin
          load_hit[l] = 1'b0;
        end
      end
    end
    top_bit_head = top_r[opq_head.glba[35:32]][opq_head.glba[31:24]];
    top_bit_held = top_r[b_op_r.glba[35:32]][b_op_r.glba[31:24]];
  end

  // Level 3 bit of the operation, one cycle old, read for both operations that may be there next. A write of it in the cycle before is still in
  // the write stage and stops the decide stage through busy_top.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_r <= 1'b0;
    end else if (b_load) begin
      b_valid_r <= 1'b1;
    end else if (b_leave) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_op_r    <= opq_head;
      b_hit_r   <= load_hit;
      b_cline_r <= load_cline;
      b_line_r  <= a_line;
      b_addr_r  <= a_addr;
    end
    b_top_bit_r <= b_load ? top_bit_head : top_bit_held;
  end

  //--------------------------------------------------------------------------------------------
  // Replay stage
  //--------------------------------------------------------------------------------------------

  logic rp_hazard;

  assign rp_hazard = rp_write;

  assign r_take_rp = rp_valid_r && !rp_hazard && r_free;
  assign rp_done = r_take_rp;
  assign rp_take = ready_valid && (!rp_valid_r || rp_done);

  //--------------------------------------------------------------------------------------------
  // Read, update and write stages
  //--------------------------------------------------------------------------------------------

  // Zero fills go ahead of DRAM fills
  assign fill_dram = (zq_valid_r == '0) && i_fill_valid && (i_fill_id < RELOAD_ID_BASE);
  assign fill_cline = (zq_valid_r != '0) ? zq_cline_r[zq_level] : miss_fill_cline;
  assign fill_data = (zq_valid_r != '0) ? '0 : (i_fill_err ? '1 : i_fill_data);
  assign fill_valid = (zq_valid_r != '0) || fill_dram;
  assign zq_take = (zq_valid_r != '0) && fill_ready;
  assign fill_take = fill_dram && fill_ready;
  assign fill_event = zq_take || fill_take;
  assign o_fill_ready = fill_take || (reloading && (i_fill_id >= RELOAD_ID_BASE));

  bnv_trk_lines #(
      .SETS(SETS)
  ) u_stages (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_base         (i_base),
      .i_op_valid     (r_take_rp || r_take_t),
      .o_op_ready     (r_free),
      .i_op           (r_take_rp ? rp_op : b_op_r),
      .i_op_use       (r_take_rp ? rp_use_r : b_use),
      .i_op_cline     (r_take_rp ? rp_cline_r : b_cline_r),
      .o_busy_lines   (busy_lines),
      .o_busy_next    (busy_next),
      .o_busy_top     (busy_top),
      .o_write_lines  (write_lines),
      .i_load         (b_load),
      .i_load_alloc   (load_alloc),
      .i_head_cline   (a_cline),
      .i_alloc_cline  (victim_cline),
      .i_held_cline   (b_cline_r),
      .o_write_match  (write_match),
      .i_rp_use       (rp_use_r),
      .i_rp_cline     (rp_cline_r),
      .o_rp_write     (rp_write),
      .o_empty        (lines_empty),
      .i_top          (top_r),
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
      .i_wb_cline     (wb_cline),
      .o_wb_bank_free (wb_bank_free),
      .i_wb_want      (wb_want),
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

  //--------------------------------------------------------------------------------------------
  // DRAM reads
  //--------------------------------------------------------------------------------------------

  always_comb begin
    o_rd_valid = 1'b0;
    o_rd_id = '0;
    o_rd_addr = '0;
    if (reloading) begin
      o_rd_valid = fw_rd_valid;
      o_rd_id = fw_rd_id;
      o_rd_addr = fw_rd_addr;
    end else begin
      o_rd_valid = mq_valid && !i_query_pending;
      o_rd_id = DRAM_ID_W'(mq_id);
      o_rd_addr = mq_addr;
    end
  end

  // A line read waits at the queue head while a write of its line is outstanding
  assign mq_take = !reloading && mq_valid && !i_query_pending && i_rd_ready;
  assign o_query_addr = reloading ? fw_rd_addr : mq_addr;

  //--------------------------------------------------------------------------------------------
  // State
  //--------------------------------------------------------------------------------------------

  // Replay stage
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

  // Tags, fills, parked lines and level 3. A line of a set is only ever allocated and parked by
  // the level that owns the set, so every line takes its tag from that one level.
  logic [LINES-1:0] alloc_line;
  logic [LINES-1:0] park_line;
  logic [LINES-1:0] unpark_line;

  always_comb begin
    for (int k = 0; k < LINES; k++) begin
      logic [1:0] level;
      level = line_level(LINE_W'(k));
      alloc_line[k] = alloc_go && b_miss[level] && (victim_cline[level] == LINE_W'(k));
      park_line[k] = park_push && b_use[level] && (park_cline[level] == LINE_W'(k));
      unpark_line[k] = rp_done && rp_use_r[level] && (rp_cline_r[level] == LINE_W'(k)) &&
          (tail_r[k] == rp_slot_r);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_r <= '0;
      tag_dirty_r <= '0;
      fill_out_r <= '0;
      tail_valid_r <= '0;
      victim_ptr_r <= '0;
      top_r <= '0;
      zq_valid_r <= '0;
    end else begin
      for (int k = 0; k < LINES; k++) begin
        // Fills land in the line banks, never in an operation
        if ((zq_take && (zq_cline_r[zq_level] == LINE_W'(k))) ||
            (fill_take && (fill_cline == LINE_W'(k)))) begin
          fill_out_r[k] <= 1'b0;
        end

        // Allocate every missing line of the operation
        if (alloc_line[k]) begin
          tag_valid_r[k] <= 1'b1;
          fill_out_r[k]  <= 1'b1;
        end

        // A replay that leaves drops its hold, then a new park takes the line
        if (unpark_line[k]) begin
          tail_valid_r[k] <= 1'b0;
        end
        if (park_line[k]) begin
          tail_valid_r[k] <= 1'b1;
        end

        // Dirty after a walker clear, clean after an allocation, a write-through or a write-back
        if (alloc_line[k]) begin
          tag_dirty_r[k] <= 1'b0;
        end
        if (line_written && (line_cline == LINE_W'(k))) begin
          if (line_through) begin
            tag_dirty_r[k] <= 1'b0;
          end else if (line_dirty) begin
            tag_dirty_r[k] <= 1'b1;
          end
        end
        if (wb_write_done && (wb_cline == LINE_W'(k))) begin
          tag_dirty_r[k] <= 1'b0;
        end
      end

      for (int set = 0; set < SETS; set++) begin
        logic [1:0] level;
        level = line_level(LINE_W'(set << WAY_W));
        if (alloc_go && b_miss[level] &&
            (victim_cline[level][LINE_W-1-:SET_BITS] == SET_BITS'(set))) begin
          victim_ptr_r[set] <= victim_way_r[level] + 1'b1;
        end
      end

      for (int l = 0; l < 3; l++) begin
        if (zq_take && (zq_level == 2'(l))) begin
          zq_valid_r[l] <= 1'b0;
        end
        if (alloc_go && alloc_zero && b_miss[l]) begin
          zq_valid_r[l] <= 1'b1;
        end
      end

      // Level 3 changes in pipeline order at the update stage
      for (int i = 0; i < L3_LINES; i++) begin
        if (top_we && (top_line == 4'(i))) begin
          top_r[i] <= top_data;
        end
        if (i_fill_valid && o_fill_ready && (i_fill_id >= RELOAD_ID_BASE) &&
            (i_fill_id[3:0] == 4'(i))) begin
          top_r[i] <= i_fill_err ? '0 : i_fill_data;
        end
      end
    end
  end

  // Tag lines and hold tails carry no control state
  always_ff @(posedge clk) begin
    for (int k = 0; k < LINES; k++) begin
      if (alloc_line[k]) begin
        tag_line_r[k] <= b_line_r[line_level(LINE_W'(k))];
      end
      if (park_line[k]) begin
        tail_r[k] <= park_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) begin
      if (alloc_go && alloc_zero && b_miss[l]) begin
        zq_cline_r[l] <= victim_cline[l];
      end
    end
  end

  // Report a failed fill with the address of its line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_rd_err <= 1'b0;
      o_rd_err_addr <= '0;
    end else begin
      o_rd_err <= i_fill_valid && o_fill_ready && i_fill_err;
      if (fill_take) begin
        o_rd_err_addr <= line_addr(i_base, line_level(fill_cline), tag_line_r[fill_cline]);
      end else begin
        o_rd_err_addr <= line_addr(i_base, 2'd3, LINE_IDX_W'(i_fill_id[3:0]));
      end
    end
  end

  assign reload_fill = i_fill_valid && o_fill_ready && (i_fill_id >= RELOAD_ID_BASE);

  bnv_trk_flush #(
      .SETS(SETS)
  ) u_flush (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_base         (i_base),
      .i_op_valid     (b_valid_r),
      .i_op_kind      (b_op_r.kind),
      .i_op_drain     (b_op_r.drain),
      .i_quiet        (quiet),
      .i_pass         (r_take_t),
      .i_pop          (b_leave),
      .i_evict        (wb_start),
      .i_evict_cline  (victim_cline[wb_level]),
      .i_tag_valid    (tag_valid_r),
      .i_tag_dirty    (tag_dirty_r),
      .i_tag_line     (tag_line_r),
      .o_cline        (wb_cline),
      .i_bank_free    (wb_bank_free),
      .o_read_want    (wb_want),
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
      .i_fill_taken   (reload_fill),
      .o_reloading    (reloading),
      .o_idle         (fw_idle),
      .o_wb_busy      (wb_busy),
      .o_scan_done    (scan_done),
      .o_reload_ready (reload_ready),
      .o_reload_done  (o_reload_done)
  );

  assign o_busy = (opq_count != '0) || (waitq_count != '0) || b_valid_r || !answers_empty ||
      !quiet || !fw_idle || !miss_idle;

`ifndef SYNTHESIS
  a_waitq_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) waitq_valid |-> !to_opq);
  a_cop_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_cop_valid && !o_cop_ready |=> i_cop_valid);
  a_fill_known :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> miss_fill_known);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_take_rp && r_take_t));
  // A line read by the read stage is present and no fill is pending for it
  a_read_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_read |-> ((r_read_use & {fill_out_r[r_read_cline[2]], fill_out_r[r_read_cline[1]],
                                              fill_out_r[r_read_cline[0]]}) == '0));
  a_replay_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rp_valid_r |-> ((rp_use_r & {!tag_valid_r[rp_cline_r[2]],
                                                !tag_valid_r[rp_cline_r[1]],
                                                !tag_valid_r[rp_cline_r[0]]}) == '0));
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_go |-> ((b_miss & {fill_out_r[victim_cline[2]] || tail_valid_r[victim_cline[2]],
                                           fill_out_r[victim_cline[1]] || tail_valid_r[victim_cline[1]],
                                           fill_out_r[victim_cline[0]] || tail_valid_r[victim_cline[0]]})
                                 == '0));
  // A park holds every line it uses, and a parked operation not yet taken finds its lines held
  logic [PARK_DEPTH-1:0] park_unheld;

  always_comb begin
    for (int i = 0; i < PARK_DEPTH; i++) begin
      park_unheld[i] = 1'b0;
      for (int l = 0; l < 3; l++) begin
        if (u_park.valid_r[i] && !u_park.taken_r[i] && u_park.use_r[i][l] &&
            !tail_valid_r[u_park.cline_r[i][l]]) begin
          park_unheld[i] = 1'b1;
        end
      end
    end
  end

  a_parked_held :
  assert property (@(posedge clk) disable iff (!rst_n) park_unheld == '0);
  for (genvar l = 0; l < 3; l++) begin : g_park_check
    a_park_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
                     park_push && b_use[l] |=> tail_valid_r[$past(
        park_cline[l]
    )]);
  end

  // The victim chosen a cycle ahead is still free of every operation, and no dirtier than seen
  for (genvar l = 0; l < 3; l++) begin : g_victim_check
    a_victim_usable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     b_valid_r && b_miss[l] && victim_found_r[l] |->
                     !fill_out_r[victim_cline[l]] && !tail_valid_r[victim_cline[l]] &&
                     !no_evict[victim_cline[l]] &&
                     (victim_dirty_r[l] || !tag_valid_r[victim_cline[l]] ||
                      !tag_dirty_r[victim_cline[l]]));
  end
  // The write hazard matched a cycle ahead and level by level equals the one read from the line
  // sets in this cycle
  for (genvar l = 0; l < 3; l++) begin : g_ahead_check
    a_write_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
                     b_valid_r && b_use[l] && b_hit_r[l] |->
                     write_match[l] == write_lines[b_cline_r[l]]);
  end
  a_replay_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rp_valid_r |-> rp_write == ((rp_use_r & {write_lines[rp_cline_r[2]],
                                                             write_lines[rp_cline_r[1]],
                                                             write_lines[rp_cline_r[0]]}) != '0));
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_go |-> park_push && victims_ok);
  // Every level allocates, parks and replays lines of its own sets only
  for (genvar l = 0; l < 3; l++) begin : g_level_sets
    a_alloc_level :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_go && b_miss[l] |-> line_level(
        victim_cline[l]
    ) == 2'(l));
    a_park_level :
    assert property (@(posedge clk) disable iff (!rst_n) park_push && b_use[l] |-> line_level(
        park_cline[l]
    ) == 2'(l));
    a_replay_level :
    assert property (@(posedge clk) disable iff (!rst_n) rp_valid_r && rp_use_r[l] |-> line_level(
        rp_cline_r[l]
    ) == 2'(l));
  end
  // A line held by the decide stage is present and tagged with its own line
  a_decide_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid_r && b_hit_r[0] |-> tag_valid_r[b_cline_r[0]] &&
                                               (tag_line_r[b_cline_r[0]] == b_line_r[0]) &&
                                               (line_level(
      b_cline_r[0]
  ) == 2'd0));
`endif

endmodule
