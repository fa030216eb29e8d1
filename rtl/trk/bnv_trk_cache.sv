// Bitmap line cache and bitmap operations

module bnv_trk_cache
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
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

    output logic o_busy
);

  localparam int unsigned OPQ_DEPTH = 4;
  localparam int unsigned PARK_DEPTH = 32;
  localparam int unsigned MISS_IDS = 32;
  localparam int unsigned MISS_ID_W = 5;
  localparam logic [DRAM_ID_W-1:0] RELOAD_ID_BASE = 6'd32;

  typedef enum logic [3:0] {
    S_IDLE,
    S_LOAD,
    S_PROBE,
    S_HIT_CAPTURE,
    S_ALLOC,
    S_VICTIM_WRITE,
    S_DECIDE,
    S_EXEC,
    S_WRITE,
    S_TOP,
    S_ACK,
    S_SCAN,
    S_SCAN_WRITE,
    S_RELOAD,
    S_RELOAD_WAIT
  } state_e;

  // Operation queue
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
      .i_valid(i_cop_valid),
      .o_ready(o_cop_ready),
      .i_data (i_cop),
      .o_valid(opq_valid),
      .i_ready(opq_pop),
      .o_data (opq_head),
      .o_count(opq_count)
  );

  // Tags in flops
  logic [CACHE_LINES-1:0] tag_valid_r;
  logic [CACHE_LINES-1:0] tag_dirty_r;
  logic [CACHE_LINES-1:0] fill_out_r;
  logic [1:0] tag_level_r[CACHE_LINES];
  logic [LINE_IDX_W-1:0] tag_line_r[CACHE_LINES];
  logic [WAY_W-1:0] victim_ptr_r[CACHE_SETS];

  // Miss identifiers, one DRAM read ID each
  logic [MISS_IDS-1:0] id_busy_r;
  logic [CLINE_W-1:0] id_cline_r[MISS_IDS];
  logic id_free;
  logic [MISS_ID_W-1:0] free_id;

  always_comb begin
    id_free = 1'b0;
    free_id = '0;
    for (int i = MISS_IDS - 1; i >= 0; i--) begin
      if (!id_busy_r[i]) begin
        id_free = 1'b1;
        free_id = MISS_ID_W'(i);
      end
    end
  end

  // Level 3 in flops
  logic [LINE_BITS-1:0] top_r[L3_LINES];

  // Line data
  logic ram_en;
  logic ram_we;
  logic [CLINE_W-1:0] ram_addr;
  logic [LINE_BITS-1:0] ram_wdata;
  logic [LINE_BITS-1:0] ram_rdata;

  bnv_ram_sp #(
      .DEPTH(CACHE_LINES),
      .WIDTH(LINE_BITS)
  ) u_lines (
      .clk    (clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Operation state
  state_e state_r;
  // Drain and level are used before an operation is latched here
  /* verilator lint_off UNUSEDSIGNAL */
  cop_t cur_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic replay_r;
  logic park_r;
  logic [1:0] level_r;
  logic [2:0] use_r;
  logic [2:0] zero_r;
  logic [2:0] ram_write_r;
  logic [2:0] dram_write_r;
  logic top_write_r;
  logic path_zero_r;
  logic path_unknown_r;
  logic [2:0][LINE_BITS-1:0] line_r;
  logic [2:0][CLINE_W-1:0] cline_r;
  logic [2:0] lock_r;
  logic [CLINE_W:0] scan_r;
  logic [4:0] reload_issue_r;
  logic [4:0] reload_fill_r;

  // Parked operations
  logic park_push;
  logic park_full;
  logic park_empty;
  logic head_ready;
  logic head_read;
  cop_t head_op;
  logic head_done;
  logic [CACHE_LINES-1:0] pinned;

  bnv_trk_park #(
      .DEPTH(PARK_DEPTH)
  ) u_park (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_park      (park_push),
      .i_park_op   (cur_r),
      .i_park_use  (use_r),
      .i_park_cline(cline_r),
      .o_full      (park_full),
      .o_empty     (park_empty),
      .i_fill_out  (fill_out_r),
      .o_head_ready(head_ready),
      .i_head_read (head_read),
      .o_head_op   (head_op),
      .i_head_done (head_done),
      .o_pinned    (pinned)
  );

  // Line of each level on the path of a block
  function automatic logic [LINE_IDX_W-1:0] path_line(input logic [GLBA_W-1:0] glba,
                                                      input logic [1:0] level);
    case (level)
      2'd0: return LINE_IDX_W'(glba >> 8);
      2'd1: return LINE_IDX_W'(glba >> 16);
      default: return LINE_IDX_W'(glba >> 24);
    endcase
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [1:0] level,
                                              input logic [SET_W-1:0] line_low);
    return line_low ^ {level, 4'b0};
  endfunction

  // Tag match and victim for the level under probe
  logic [1:0] probe_level;
  logic [LINE_IDX_W-1:0] probe_line;
  logic [SET_W-1:0] probe_set;
  logic probe_hit;
  logic [WAY_W-1:0] probe_hit_way;
  logic [CLINE_W-1:0] hit_cline;
  logic probe_blocked;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic [CLINE_W-1:0] victim_cline;

  assign probe_level = level_r;
  assign probe_line = (cur_r.kind == POP_STEP) ? cur_r.line : path_line(cur_r.glba, level_r);
  assign probe_set = set_of(probe_level, probe_line[SET_W-1:0]);
  assign hit_cline = {probe_set, probe_hit_way};

  // A replay holds its own lines, so only pending fills block it
  assign probe_blocked = fill_out_r[hit_cline] || (pinned[hit_cline] && !replay_r);

  always_comb begin
    logic [CACHE_WAYS-1:0] usable;
    probe_hit = 1'b0;
    probe_hit_way = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      logic [CLINE_W-1:0] idx;
      idx = {probe_set, WAY_W'(w)};
      if (tag_valid_r[idx] && (tag_level_r[idx] == probe_level) &&
          (tag_line_r[idx] == probe_line)) begin
        probe_hit = 1'b1;
        probe_hit_way = WAY_W'(w);
      end
    end

    // Never evict a line that this or a parked operation holds, or a line being filled
    for (int w = 0; w < CACHE_WAYS; w++) begin
      logic [CLINE_W-1:0] idx;
      idx = {probe_set, WAY_W'(w)};
      usable[w] = !fill_out_r[idx] && !pinned[idx];
      for (int l = 0; l < 3; l++) begin
        if (lock_r[l] && (cline_r[l] == idx)) begin
          usable[w] = 1'b0;
        end
      end
    end
    victim_found = 1'b0;
    victim_way   = victim_ptr_r[probe_set];
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (!victim_found && usable[w] && !tag_valid_r[{probe_set, WAY_W'(w)}]) begin
        victim_found = 1'b1;
        victim_way   = WAY_W'(w);
      end
    end
    for (int i = 0; i < CACHE_WAYS; i++) begin
      logic [WAY_W-1:0] w;
      w = victim_ptr_r[probe_set] + WAY_W'(i);
      if (!victim_found && usable[w]) begin
        victim_found = 1'b1;
        victim_way   = w;
      end
    end
  end

  assign victim_cline = {probe_set, victim_way};

  // Path bits of the operation block
  logic [BIT_W-1:0] bit_l2;
  logic [BIT_W-1:0] bit_l1;
  logic [11:0] top_bit;
  logic top_set;

  assign bit_l2  = cur_r.glba[23:16];
  assign bit_l1  = cur_r.glba[15:8];
  assign top_bit = cur_r.glba[35:24];
  assign top_set = top_r[top_bit[11:8]][top_bit[7:0]];

  // Level 3 line written through by a mark or a walker step
  logic [3:0] top_line;

  assign top_line = (cur_r.kind == POP_STEP) ? cur_r.line[3:0] : top_bit[11:8];

  // Bitmap update of the whole path
  logic [2:0][LINE_BITS-1:0] upd;
  logic [UNIT_MASK_W-1:0] written_mask;
  logic [2:0] parent_set;
  logic [2:0] changed;

  bnv_trk_path u_path (
      .i_kind        (cur_r.kind),
      .i_glba        (cur_r.glba[23:0]),
      .i_nblocks     (cur_r.nblocks),
      .i_lo          (cur_r.lo),
      .i_hi          (cur_r.hi),
      .i_lines       (line_r),
      .i_use         (use_r),
      .i_top_set     (top_set),
      .o_upd         (upd),
      .o_changed     (changed),
      .o_parent_set  (parent_set),
      .o_written_mask(written_mask)
  );

  // Answer queues
  logic lrsp_push;
  trk_rsp_t lrsp_in;
  logic lrsp_room;
  logic ackq_push;
  ack_t ackq_in;
  logic ackq_room;
  logic answers_empty;

  bnv_trk_answer u_answer (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_lrsp_push   (lrsp_push),
      .i_lrsp        (lrsp_in),
      .o_lrsp_room   (lrsp_room),
      .o_lrsp_valid  (o_lrsp_valid),
      .i_lrsp_ready  (i_lrsp_ready),
      .o_lrsp        (o_lrsp),
      .i_ack_push    (ackq_push),
      .i_ack         (ackq_in),
      .o_ack_room    (ackq_room),
      .i_b_count     (i_b_count),
      .o_arsp_valid  (o_arsp_valid),
      .i_arsp_ready  (i_arsp_ready),
      .o_arsp        (o_arsp),
      .o_fwflush_done(o_fwflush_done),
      .o_empty       (answers_empty)
  );

  // Start conditions
  logic quiet;
  logic new_ok;
  logic replay_ok;
  logic fill_take;
  logic probe_kind;

  assign quiet = park_empty && (fill_out_r == '0);
  assign probe_kind = (opq_head.kind == POP_LOOKUP) || (opq_head.kind == POP_MARK) ||
      ((opq_head.kind == POP_STEP) && (opq_head.level != 2'd3));

  always_comb begin
    case (opq_head.kind)
      POP_LOOKUP: new_ok = lrsp_room && !park_full;
      POP_MARK: new_ok = ackq_room && !park_full;
      POP_STEP: new_ok = !park_full;
      POP_FLUSH, POP_FWFLUSH: new_ok = ackq_room && quiet;
      default: new_ok = quiet;
    endcase
  end

  assign replay_ok = head_ready && lrsp_room && ackq_room;
  assign fill_take = (state_r == S_IDLE) && i_fill_valid && (i_fill_id < RELOAD_ID_BASE);
  assign o_fill_ready = fill_take || (((state_r == S_RELOAD) || (state_r == S_RELOAD_WAIT)) &&
                                      (i_fill_id >= RELOAD_ID_BASE));
  assign head_read = (state_r == S_IDLE) && !fill_take && replay_ok;
  assign head_done = (state_r == S_DECIDE) && replay_r;
  assign park_push = (state_r == S_DECIDE) && park_r;

  // Level write order
  logic [1:0] write_level;
  logic write_any;

  always_comb begin
    write_level = 2'd0;
    write_any   = 1'b0;
    for (int l = 2; l >= 0; l--) begin
      if (ram_write_r[l]) begin
        write_level = 2'(l);
        write_any   = 1'b1;
      end
    end
  end

  // Datapath requests of each state
  logic [DRAM_ADDR_W-1:0] probe_addr;
  logic [DRAM_ADDR_W-1:0] victim_addr;
  logic [CLINE_W-1:0] scan_cline;
  logic victim_dirty;
  logic fetch_go;

  assign probe_addr = line_addr(i_base, probe_level, probe_line);
  assign victim_addr = line_addr(i_base, tag_level_r[victim_cline], tag_line_r[victim_cline]);
  assign scan_cline = scan_r[CLINE_W-1:0];
  // A reload must not read a level 3 line ahead of its write-through
  assign o_query_addr = (state_r == S_RELOAD) ? line_addr(
      i_base, 2'd3, LINE_IDX_W'(reload_issue_r[3:0])
  ) : probe_addr;
  assign victim_dirty = tag_valid_r[victim_cline] && tag_dirty_r[victim_cline];
  assign fetch_go = !path_zero_r && victim_found && !victim_dirty && id_free && i_rd_ready &&
      !i_query_pending;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    o_wr_valid = 1'b0;
    o_wr_addr = '0;
    o_wr_data = '0;
    o_rd_valid = 1'b0;
    o_rd_id = '0;
    o_rd_addr = '0;
    opq_pop = 1'b0;
    lrsp_push = 1'b0;
    lrsp_in = '0;
    ackq_push = 1'b0;
    ackq_in = '0;
    case (state_r)
      S_IDLE: begin
        if (fill_take) begin
          ram_en = 1'b1;
          ram_we = 1'b1;
          ram_addr = id_cline_r[i_fill_id[MISS_ID_W-1:0]];
          ram_wdata = i_fill_err ? '1 : i_fill_data;
        end else if (!replay_ok && opq_valid && new_ok && !probe_kind) begin
          opq_pop = 1'b1;
        end
      end
      S_PROBE: begin
        if (use_r[level_r] && probe_hit && !probe_blocked && !path_zero_r) begin
          ram_en   = 1'b1;
          ram_addr = hit_cline;
        end
      end
      S_ALLOC: begin
        if (victim_found && victim_dirty) begin
          ram_en   = 1'b1;
          ram_addr = victim_cline;
        end else if (victim_found && path_zero_r) begin
          ram_en   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = victim_cline;
        end
        o_rd_valid = fetch_go;
        o_rd_id = DRAM_ID_W'(free_id);
        o_rd_addr = probe_addr;
      end
      S_VICTIM_WRITE: begin
        o_wr_valid = 1'b1;
        o_wr_addr  = victim_addr;
        o_wr_data  = ram_rdata;
      end
      S_DECIDE: begin
        opq_pop = !replay_r;
      end
      S_EXEC: begin
        if (cur_r.kind == POP_LOOKUP) begin
          lrsp_push = 1'b1;
          lrsp_in.op = TRK_LOOKUP;
          lrsp_in.uid = cur_r.uid;
          lrsp_in.slot = cur_r.slot;
          lrsp_in.dealloc = cur_r.tmask |
              (~written_mask & UNIT_MASK_W'((9'd1 << cur_r.nblocks) - 9'd1));
        end
      end
      S_WRITE: begin
        if (write_any) begin
          ram_en = 1'b1;
          ram_we = !dram_write_r[write_level] || i_wr_ready;
          ram_addr = cline_r[write_level];
          ram_wdata = line_r[write_level];
          o_wr_valid = dram_write_r[write_level];
          o_wr_addr = line_addr(i_base, write_level, path_line(cur_r.glba, write_level));
          o_wr_data = line_r[write_level];
        end
      end
      S_TOP: begin
        o_wr_valid = 1'b1;
        o_wr_addr  = line_addr(i_base, 2'd3, LINE_IDX_W'(top_line));
        o_wr_data  = top_r[top_line];
      end
      S_ACK: begin
        ackq_push = 1'b1;
        ackq_in.uid = cur_r.uid;
        ackq_in.slot = cur_r.slot;
        ackq_in.respond = cur_r.respond;
        ackq_in.mark = (cur_r.kind == POP_MARK);
        ackq_in.seq = i_wr_count;
      end
      S_SCAN: begin
        if (!scan_r[CLINE_W] && tag_valid_r[scan_cline] && tag_dirty_r[scan_cline]) begin
          ram_en   = 1'b1;
          ram_addr = scan_cline;
        end
      end
      S_SCAN_WRITE: begin
        o_wr_valid = 1'b1;
        o_wr_addr  = line_addr(i_base, tag_level_r[scan_cline], tag_line_r[scan_cline]);
        o_wr_data  = ram_rdata;
      end
      S_RELOAD: begin
        o_rd_valid = !i_query_pending;
        o_rd_id = RELOAD_ID_BASE + DRAM_ID_W'(reload_issue_r[3:0]);
        o_rd_addr = line_addr(i_base, 2'd3, LINE_IDX_W'(reload_issue_r[3:0]));
      end
      default: begin
      end
    endcase
  end

  // Next step after one level of a path walk
  state_e after_level;

  always_comb begin
    if ((cur_r.kind == POP_STEP) || (level_r == 2'd0)) begin
      after_level = S_DECIDE;
    end else begin
      after_level = S_PROBE;
    end
  end

  // Operation that starts a path walk this cycle
  logic walk_start;
  cop_t walk_op;

  assign walk_start = ((state_r == S_LOAD) ||
                       ((state_r == S_IDLE) && !fill_take && !replay_ok && opq_valid && new_ok &&
                        probe_kind));
  assign walk_op = (state_r == S_LOAD) ? head_op : opq_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= S_IDLE;
      cur_r <= '0;
      replay_r <= 1'b0;
      park_r <= 1'b0;
      level_r <= '0;
      use_r <= '0;
      zero_r <= '0;
      ram_write_r <= '0;
      dram_write_r <= '0;
      top_write_r <= 1'b0;
      path_zero_r <= 1'b0;
      path_unknown_r <= 1'b0;
      lock_r <= '0;
      cline_r <= '0;
      scan_r <= '0;
      reload_issue_r <= '0;
      reload_fill_r <= '0;
      tag_valid_r <= '0;
      tag_dirty_r <= '0;
      fill_out_r <= '0;
      id_busy_r <= '0;
      o_reload_done <= 1'b0;
      for (int s = 0; s < CACHE_SETS; s++) begin
        victim_ptr_r[s] <= '0;
      end
      for (int l = 0; l < L3_LINES; l++) begin
        top_r[l] <= '0;
      end
    end else begin
      o_reload_done <= 1'b0;

      case (state_r)
        S_IDLE: begin
          if (fill_take) begin
            // Fills land in the line array, never in an operation
            fill_out_r[id_cline_r[i_fill_id[MISS_ID_W-1:0]]] <= 1'b0;
            id_busy_r[i_fill_id[MISS_ID_W-1:0]] <= 1'b0;
          end else if (replay_ok) begin
            state_r <= S_LOAD;
          end else if (opq_valid && new_ok) begin
            replay_r <= 1'b0;
            case (opq_head.kind)
              POP_LOOKUP, POP_MARK: begin
              end
              POP_STEP: begin
                if (opq_head.level == 2'd3) begin
                  cur_r <= opq_head;
                  top_r[opq_head.line[3:0]] <= top_r[opq_head.line[3:0]] & ~range_bits(
                      opq_head.lo, opq_head.hi
                  );
                  state_r <= S_TOP;
                end
              end
              POP_RELOAD: begin
                cur_r <= opq_head;
                reload_issue_r <= '0;
                reload_fill_r <= '0;
                state_r <= S_RELOAD;
              end
              default: begin
                cur_r   <= opq_head;
                scan_r  <= '0;
                state_r <= (opq_head.drain || (opq_head.kind == POP_FWFLUSH)) ? S_SCAN : S_ACK;
              end
            endcase
          end
        end

        S_LOAD: begin
          replay_r <= 1'b1;
        end

        S_PROBE: begin
          if (!use_r[level_r]) begin
            state_r <= after_level;
            level_r <= level_r - 1'b1;
          end else if (path_zero_r && (cur_r.kind == POP_LOOKUP) && !park_r) begin
            // Skip lines under a cleared parent
            use_r[level_r] <= 1'b0;
            state_r <= after_level;
            level_r <= level_r - 1'b1;
          end else if (probe_hit) begin
            cline_r[level_r] <= hit_cline;
            lock_r[level_r]  <= 1'b1;
            if (probe_blocked) begin
              park_r <= 1'b1;
              path_unknown_r <= 1'b1;
              state_r <= after_level;
              level_r <= level_r - 1'b1;
            end else if (path_zero_r) begin
              // Start over a stale copy
              line_r[level_r] <= '0;
              zero_r[level_r] <= 1'b1;
              state_r <= after_level;
              level_r <= level_r - 1'b1;
            end else begin
              state_r <= S_HIT_CAPTURE;
            end
          end else begin
            state_r <= S_ALLOC;
          end
        end

        S_HIT_CAPTURE: begin
          line_r[level_r] <= ram_rdata;
          if (!path_unknown_r && (level_r != 2'd0)) begin
            path_zero_r <= !ram_rdata[(level_r==2'd2)?bit_l2 : bit_l1];
          end
          state_r <= after_level;
          level_r <= level_r - 1'b1;
        end

        S_ALLOC: begin
          if (!victim_found || (!path_zero_r && !id_free)) begin
            // Give the operation back to its queue and retry after parked work drains
            state_r <= S_IDLE;
          end else if (victim_dirty) begin
            state_r <= S_VICTIM_WRITE;
          end else if (path_zero_r || fetch_go) begin
            tag_valid_r[victim_cline] <= 1'b1;
            tag_dirty_r[victim_cline] <= 1'b0;
            tag_level_r[victim_cline] <= probe_level;
            tag_line_r[victim_cline] <= probe_line;
            victim_ptr_r[probe_set] <= victim_way + 1'b1;
            cline_r[level_r] <= victim_cline;
            lock_r[level_r] <= 1'b1;
            state_r <= after_level;
            level_r <= level_r - 1'b1;
            if (path_zero_r) begin
              // Materialize a line under a cleared parent without reading it
              line_r[level_r] <= '0;
              zero_r[level_r] <= 1'b1;
            end else begin
              fill_out_r[victim_cline] <= 1'b1;
              id_busy_r[free_id] <= 1'b1;
              id_cline_r[free_id] <= victim_cline;
              park_r <= 1'b1;
              path_unknown_r <= 1'b1;
            end
          end
        end

        S_VICTIM_WRITE: begin
          if (i_wr_ready) begin
            tag_dirty_r[victim_cline] <= 1'b0;
            state_r <= S_ALLOC;
          end
        end

        S_DECIDE: begin
          state_r <= park_r ? S_IDLE : S_EXEC;
        end

        S_EXEC: begin
          // Compute the new lines and which of them must be written
          for (int l = 0; l < 3; l++) begin
            if (cur_r.kind != POP_LOOKUP) begin
              if (use_r[l]) begin
                line_r[l] <= upd[l];
              end
              ram_write_r[l] <= use_r[l];
              dram_write_r[l] <= (cur_r.kind == POP_MARK) && use_r[l] &&
                  (changed[l] || zero_r[l] || !parent_set[l]);
              if ((cur_r.kind == POP_STEP) && changed[l]) begin
                tag_dirty_r[cline_r[l]] <= 1'b1;
              end
            end
          end
          top_write_r <= (cur_r.kind == POP_MARK) && !top_set;
          if (cur_r.kind == POP_MARK) begin
            top_r[top_bit[11:8]][top_bit[7:0]] <= 1'b1;
          end
          state_r <= S_WRITE;
        end

        S_WRITE: begin
          if (!write_any) begin
            if (top_write_r) begin
              state_r <= S_TOP;
            end else if (cur_r.kind == POP_MARK) begin
              state_r <= S_ACK;
            end else begin
              state_r <= S_IDLE;
            end
          end else if (!dram_write_r[write_level] || i_wr_ready) begin
            ram_write_r[write_level]  <= 1'b0;
            dram_write_r[write_level] <= 1'b0;
            if (dram_write_r[write_level]) begin
              tag_dirty_r[cline_r[write_level]] <= 1'b0;
            end
          end
        end

        S_TOP: begin
          if (i_wr_ready) begin
            state_r <= (cur_r.kind == POP_MARK) ? S_ACK : S_IDLE;
          end
        end

        S_ACK: begin
          state_r <= S_IDLE;
        end

        S_SCAN: begin
          if (scan_r[CLINE_W]) begin
            state_r <= S_ACK;
          end else if (tag_valid_r[scan_cline] && tag_dirty_r[scan_cline]) begin
            state_r <= S_SCAN_WRITE;
          end else begin
            scan_r <= scan_r + 1'b1;
          end
        end

        S_SCAN_WRITE: begin
          if (i_wr_ready) begin
            tag_dirty_r[scan_cline] <= 1'b0;
            scan_r <= scan_r + 1'b1;
            state_r <= S_SCAN;
          end
        end

        S_RELOAD: begin
          if (i_rd_ready && !i_query_pending) begin
            reload_issue_r <= reload_issue_r + 1'b1;
            if (reload_issue_r == 5'(L3_LINES - 1)) begin
              state_r <= S_RELOAD_WAIT;
            end
          end
        end

        S_RELOAD_WAIT: begin
          if (reload_fill_r == 5'(L3_LINES)) begin
            o_reload_done <= 1'b1;
            state_r <= S_IDLE;
          end
        end

        default: state_r <= S_IDLE;
      endcase

      // Set up a path walk
      if (walk_start) begin
        cur_r <= walk_op;
        park_r <= 1'b0;
        lock_r <= '0;
        zero_r <= '0;
        ram_write_r <= '0;
        dram_write_r <= '0;
        top_write_r <= 1'b0;
        path_unknown_r <= 1'b0;
        state_r <= S_PROBE;
        if (walk_op.kind == POP_STEP) begin
          level_r <= walk_op.level;
          use_r <= 3'b001 << walk_op.level;
          path_zero_r <= 1'b0;
        end else begin
          level_r <= 2'd2;
          use_r <= 3'b111;
          path_zero_r <= !top_r[walk_op.glba[35:32]][walk_op.glba[31:24]];
        end
      end

      // Level 3 lines arrive in any order during a reload
      if (i_fill_valid && o_fill_ready && (i_fill_id >= RELOAD_ID_BASE)) begin
        top_r[i_fill_id[3:0]] <= i_fill_err ? '0 : i_fill_data;
        reload_fill_r <= reload_fill_r + 1'b1;
      end
    end
  end

  assign o_busy = (state_r != S_IDLE) || (opq_count != '0) || !answers_empty || !park_empty ||
      (fill_out_r != '0);

`ifndef SYNTHESIS
  a_cop_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_cop_valid && !o_cop_ready |=> i_cop_valid);
  a_lrsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) lrsp_push |-> lrsp_room);
  a_ackq_room :
  assert property (@(posedge clk) disable iff (!rst_n) ackq_push |-> ackq_room);
  a_fill_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_take |-> id_busy_r[i_fill_id[MISS_ID_W-1:0]]);
  // A replay finds every line it holds, so it never gives up or parks again
  a_replay_completes :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_r && (state_r == S_ALLOC)));
  a_replay_no_park :
  assert property (@(posedge clk) disable iff (!rst_n) replay_r |-> !park_push);
`endif

endmodule
