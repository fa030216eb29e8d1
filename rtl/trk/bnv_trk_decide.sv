// Bitmap cache compare and decide stages

module bnv_trk_decide
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS     = CACHE_SETS,
    parameter  int unsigned PARK_W   = 6,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned LINES    = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W   = SET_BITS + WAY_W
) (
    input logic clk,
    input logic rst_n,

    input logic [DRAM_ADDR_W-1:0] i_base,

    // Head of the operation queue, which is the compare stage
    input  logic i_head_valid,
    input  cop_t i_head,
    output logic o_load,

    // Tags, fills, parked lines and level 3
    input  logic [LINES-1:0]                 i_tag_valid,
    input  logic [LINES-1:0]                 i_tag_dirty,
    input  logic [LINES-1:0][LINE_IDX_W-1:0] i_tag_line,
    input  logic [ SETS-1:0][     WAY_W-1:0] i_victim_ptr,
    input  logic [LINES-1:0]                 i_fill_out,
    input  logic [LINES-1:0]                 i_held,
    input  logic [LINES-1:0][    PARK_W-1:0] i_tail,
    output logic [      1:0][          10:0] o_top_bit_addr,
    input  logic [      1:0][           1:0] i_top_bit,

    // Lines in flight
    input logic [   LINES-1:0]             i_busy_lines,
    input logic [        14:0]             i_flight_valid,
    input logic [        14:0][LINE_W-1:0] i_flight,
    input logic [L3_LINES-1:0]             i_busy_top,
    input logic [   LINES-1:0]             i_write_lines,
    input logic [         2:0]             i_write_match,

    // Replay stage
    input logic                   i_rp_valid,
    input logic [2:0]             i_rp_use,
    input logic [2:0][LINE_W-1:0] i_rp_cline,
    input logic                   i_rp_pass,
    input cop_t                   i_rp_op,

    // Resources
    input logic              i_park_full,
    input logic [       2:0] i_miss_room,
    input logic              i_zero_busy,
    input logic              i_read_free,
    input logic              i_wb_busy,
    input logic [LINE_W-1:0] i_wb_cline,
    input logic              i_fill_pend,
    input logic [LINE_W-1:0] i_fill_pend_cline,

    // Firmware command state
    input logic i_reload_ready,
    input logic i_scan_done,
    input logic i_quiet,
    input logic i_fw_idle,

    // Operation at the decide stage
    output logic                       o_valid,
    output cop_t                       o_op,
    output logic [2:0]                 o_use,
    output logic [2:0]                 o_miss,
    output logic [2:0][    LINE_W-1:0] o_cline,
    output logic [2:0][LINE_IDX_W-1:0] o_line,
    output logic [2:0][    LINE_W-1:0] o_victim_cline,
    output logic [2:0][     WAY_W-1:0] o_victim_way,

    // Decisions
    output logic                               o_pass,
    output logic                               o_leave,
    output logic                               o_park,
    output logic [       2:0][     LINE_W-1:0] o_park_cline,
    output logic [       2:0]                  o_park_fill,
    output logic [       2:0]                  o_park_pred_valid,
    output logic [       2:0][     PARK_W-1:0] o_park_pred,
    output logic                               o_alloc,
    output logic                               o_alloc_zero,
    output logic [       2:0]                  o_lanes,
    output logic [       2:0][     LINE_W-1:0] o_lane_cline,
    output logic [       2:0][DRAM_ADDR_W-1:0] o_lane_addr,
    output logic                               o_evict,
    output logic [LINE_W-1:0]                  o_evict_cline,

    // Operation into the read intake, replayed or passed
    output logic                   o_read_valid,
    output cop_t                   o_read_op,
    output logic [2:0]             o_read_use,
    output logic [2:0][LINE_W-1:0] o_read_cline
);

  // Level of the lines of a set. Level 0 owns the lower half of the sets, level 1 the third
  // quarter and level 2 the last quarter.
  function automatic logic [1:0] line_level(input logic [LINE_W-1:0] cline);
    return !cline[LINE_W-1] ? 2'd0 : (!cline[LINE_W-2] ? 2'd1 : 2'd2);
  endfunction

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
      .i_op       (i_head),
      .i_tag_valid(i_tag_valid),
      .i_tag_line (i_tag_line),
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

  assign o_valid = b_valid_r;
  assign o_op = b_op_r;
  assign o_cline = b_cline_r;
  assign o_line = b_line_r;
  assign o_leave = b_leave;
  assign o_load = b_load;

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

  assign o_use = b_use;
  assign o_miss = b_miss;
  assign o_victim_cline = victim_cline;
  assign o_victim_way = victim_way_r;

  // Lines held by a stage, the replay stage, a fill on its way to its bank or the write-back in
  // this cycle stay out of the victim choice, even if they leave in this cycle
  localparam int unsigned FLIGHT = 20;

  logic [FLIGHT-1:0] flight_valid;
  logic [FLIGHT-1:0][LINE_W-1:0] flight;

  always_comb begin
    flight_valid[14:0] = i_flight_valid;
    flight[14:0] = i_flight;
    for (int l = 0; l < 3; l++) begin
      flight_valid[15+l] = i_rp_valid && i_rp_use[l];
      flight[15+l] = i_rp_cline[l];
    end
    flight_valid[18] = i_fill_pend;
    flight[18] = i_fill_pend_cline;
    flight_valid[19] = i_wb_busy;
    flight[19] = i_wb_cline;
  end

  bnv_trk_hazard #(
      .SETS(SETS)
  ) u_hazard (
      .i_op         (b_op_r),
      .i_hit        (b_hit_r),
      .i_cline      (b_cline_r),
      .i_top_bit    (b_top_bit_r),
      .i_top_busy   (i_busy_top[b_op_r.glba[35:32]]),
      .i_fill_out   (i_fill_out),
      .i_held       (i_held),
      .i_write_match(i_write_match),
      .o_use        (b_use),
      .o_miss       (b_miss),
      .o_wait_fill  (b_wait_fill),
      .o_wait_held  (b_wait_held),
      .o_hazard     (b_hazard)
  );

  // Victim ways are chosen a cycle ahead from registers, for the operation that the decide stage
  // holds next. A way can only become unusable in between through an operation that enters the
  // read stages (the decide stage's own, whose lines are spared when the next one loads, or the
  // replay stage's, which is held) or a park of the decide stage's own lines, so the choice still
  // holds in the decide cycle. A way released in this cycle is used from the next.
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
      .i_set         (next_set),
      .i_tag_valid   (i_tag_valid),
      .i_tag_dirty   (i_tag_dirty),
      .i_victim_ptr  (i_victim_ptr),
      .i_fill_out    (i_fill_out),
      .i_held        (i_held),
      .i_flight_valid(flight_valid),
      .i_flight      (flight),
      .i_spare_valid (spare_valid),
      .i_spare       (spare),
      .o_found       (next_found),
      .o_way         (next_way),
      .o_dirty       (next_dirty)
  );

  bnv_trk_victim #(
      .SETS(SETS)
  ) u_victim_held (
      .i_set         (held_set),
      .i_tag_valid   (i_tag_valid),
      .i_tag_dirty   (i_tag_dirty),
      .i_victim_ptr  (i_victim_ptr),
      .i_fill_out    (i_fill_out),
      .i_held        (i_held),
      .i_flight_valid(flight_valid),
      .i_flight      (flight),
      .i_spare_valid ('0),
      .i_spare       ('0),
      .o_found       (held_found),
      .o_way         (held_way),
      .o_dirty       (held_dirty)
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

  always_comb begin
    miss_count = 2'(b_miss[0]) + 2'(b_miss[1]) + 2'(b_miss[2]);
    lanes = 3'((4'd1 << miss_count) - 4'd1);
    lane_level[0] = b_miss[0] ? 2'd0 : (b_miss[1] ? 2'd1 : 2'd2);
    lane_level[1] = (b_miss[0] && b_miss[1]) ? 2'd1 : 2'd2;
    lane_level[2] = 2'd2;
    for (int k = 0; k < 3; k++) begin
      o_lane_cline[k] = victim_cline[lane_level[k]];
      o_lane_addr[k]  = b_addr_r[lane_level[k]];
    end
  end

  // Decision
  logic fw_op;
  logic fw_ready;
  logic alloc_need;
  logic alloc_zero;
  logic alloc_go;
  logic victims_ok;
  logic lines_ok;
  logic b_go;
  logic park_push;
  logic r_take_t;

  assign fw_op = (b_op_r.kind == POP_FLUSH) || (b_op_r.kind == POP_FWFLUSH) ||
      (b_op_r.kind == POP_RELOAD);

  always_comb begin
    case (b_op_r.kind)
      POP_RELOAD: fw_ready = i_reload_ready;
      POP_FWFLUSH: fw_ready = i_scan_done;
      POP_FLUSH: fw_ready = b_op_r.drain ? i_scan_done : i_quiet;
      default: fw_ready = 1'b1;
    endcase
  end

  // A mark under a cleared level 3 bit starts its lines at zero without a DRAM read
  assign alloc_zero = (b_op_r.kind == POP_MARK) && !b_top_bit_r;
  assign alloc_need = (b_miss != '0);
  assign victims_ok = ((b_miss & ~victim_found_r) == '0) && ((b_miss & victim_dirty_r) == '0);
  assign lines_ok = alloc_zero ? !i_zero_busy :
      ((miss_count == 2'd0) || i_miss_room[miss_count-2'd1]);
  // An operation on a line whose write-back is in flight holds until the write is accepted.
  // Its write-through could otherwise reach DRAM ahead of the older line.
  logic wb_hold;

  always_comb begin
    wb_hold = 1'b0;
    for (int l = 0; l < 3; l++) begin
      if (i_wb_busy && b_use[l] && b_hit_r[l] && (b_cline_r[l] == i_wb_cline)) begin
        wb_hold = 1'b1;
      end
    end
  end

  assign b_go = b_valid_r && !fw_op && !b_hazard && !wb_hold;

  // Every missing line is allocated and the operation parked in the same cycle
  assign park_push = b_go && !i_park_full &&
      (alloc_need ? (victims_ok && lines_ok) : ((b_wait_fill | b_wait_held) != '0));
  assign alloc_go = park_push && alloc_need;
  assign r_take_t = b_valid_r && (b_op_r.kind != POP_RELOAD) && !b_hazard && !wb_hold && !alloc_need &&
      ((b_wait_fill | b_wait_held) == '0) && i_read_free && !i_rp_pass && fw_ready && i_fw_idle;
  assign b_leave = park_push || r_take_t ||
      (b_valid_r && (b_op_r.kind == POP_RELOAD) && i_reload_ready);
  assign b_load = i_head_valid && (!b_valid_r || b_leave);

  assign o_pass = r_take_t;

  // Give the read intake the replayed operation, or this stage's own when it passes
  assign o_read_valid = i_rp_pass || r_take_t;
  assign o_read_op = i_rp_pass ? i_rp_op : b_op_r;
  assign o_read_use = i_rp_pass ? i_rp_use : b_use;
  assign o_read_cline = i_rp_pass ? i_rp_cline : b_cline_r;
  assign o_park = park_push;
  assign o_alloc = alloc_go;
  assign o_alloc_zero = alloc_zero;
  assign o_lanes = (alloc_go && !alloc_zero) ? lanes : 3'b000;

  // A dirty victim is written back first, lowest level first
  logic [2:0] dirty_victims;
  logic [1:0] wb_level;

  assign dirty_victims = b_miss & victim_found_r & victim_dirty_r;
  assign wb_level = dirty_victims[0] ? 2'd0 : (dirty_victims[1] ? 2'd1 : 2'd2);
  assign o_evict = b_go && (dirty_victims != '0) && !i_wb_busy;
  assign o_evict_cline = victim_cline[wb_level];

  // Parked lines and the operations ahead on them
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      o_park_cline[l] = b_miss[l] ? victim_cline[l] : b_cline_r[l];
      o_park_fill[l] = b_miss[l] || b_wait_fill[l];
      o_park_pred_valid[l] = b_wait_held[l];
      o_park_pred[l] = i_tail[b_cline_r[l]];
    end
  end

  // Load the decide stage. The tags change only when the decide stage allocates, and that write
  // lands at the edge where the next operation loads, so its compare results are corrected for
  // the lines allocated in this cycle.
  logic [2:0] load_hit;
  logic [2:0][LINE_W-1:0] load_cline;
  logic top_bit_head;
  logic top_bit_held;

  // Read the level 3 bits of the head and of the held operation
  assign o_top_bit_addr[0] = i_head.glba[34:24];
  assign o_top_bit_addr[1] = b_op_r.glba[34:24];

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      load_hit[l]   = a_hit[l];
      load_cline[l] = a_cline[l];
      if (alloc_go && b_miss[l]) begin
        if (a_line[l] == b_line_r[l]) begin
          load_hit[l]   = 1'b1;
          load_cline[l] = victim_cline[l];
        end else if (a_hit[l] && (a_cline[l] == victim_cline[l])) begin
          load_hit[l] = 1'b0;
        end
      end
    end
    top_bit_head = i_top_bit[0][i_head.glba[35]];
    top_bit_held = i_top_bit[1][b_op_r.glba[35]];
  end

  // Level 3 bit of the operation, one cycle old, read for both operations that may be there
  // next. A write of it in the cycle before is still in the write stage and stops the decide
  // stage through the busy level 3 lines.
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
      b_op_r    <= i_head;
      b_hit_r   <= load_hit;
      b_cline_r <= load_cline;
      b_line_r  <= a_line;
      b_addr_r  <= a_addr;
    end
    b_top_bit_r <= b_load ? top_bit_head : top_bit_held;
  end

`ifndef SYNTHESIS
  // Lines in flight as a line set, for the checks
  logic [LINES-1:0] in_flight;

  always_comb begin
    in_flight = i_busy_lines;
    for (int l = 0; l < 3; l++) begin
      if (i_rp_valid && i_rp_use[l]) begin
        in_flight[i_rp_cline[l]] = 1'b1;
      end
    end
    if (i_fill_pend) begin
      in_flight[i_fill_pend_cline] = 1'b1;
    end
  end

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_go |-> park_push && victims_ok);
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_go |-> ((b_miss & {i_fill_out[victim_cline[2]] || i_held[victim_cline[2]],
                                           i_fill_out[victim_cline[1]] || i_held[victim_cline[1]],
                                           i_fill_out[victim_cline[0]] || i_held[victim_cline[0]]})
                                 == '0));
  // The victim chosen a cycle ahead is still free of every operation, and no dirtier than seen
  for (genvar l = 0; l < 3; l++) begin : g_victim_check
    a_victim_usable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     b_valid_r && b_miss[l] && victim_found_r[l] |->
                     !i_fill_out[victim_cline[l]] && !i_held[victim_cline[l]] &&
                     !in_flight[victim_cline[l]] &&
                     (victim_dirty_r[l] || !i_tag_valid[victim_cline[l]] ||
                      !i_tag_dirty[victim_cline[l]]));
  end
  // The write hazard matched level by level equals the one read from the line sets
  for (genvar l = 0; l < 3; l++) begin : g_ahead_check
    a_write_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
                     b_valid_r && b_use[l] && b_hit_r[l] |->
                     i_write_match[l] == i_write_lines[b_cline_r[l]]);
  end
  // Every level allocates and parks lines of its own sets only
  for (genvar l = 0; l < 3; l++) begin : g_level_sets
    a_alloc_level :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_go && b_miss[l] |-> line_level(
        victim_cline[l]
    ) == 2'(l));
    a_park_level :
    assert property (@(posedge clk) disable iff (!rst_n) park_push && b_use[l] |-> line_level(
        o_park_cline[l]
    ) == 2'(l));
  end
  // A line held by the decide stage is present and tagged with its own line
  a_decide_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid_r && b_hit_r[0] |-> i_tag_valid[b_cline_r[0]] &&
                                               (i_tag_line[b_cline_r[0]] == b_line_r[0]) &&
                                               (line_level(
      b_cline_r[0]
  ) == 2'd0));
`endif

endmodule
