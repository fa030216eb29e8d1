// Walker list resolver

module bnv_walk_resolve
  import bnv_pkg::*;
  import bnv_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_drop,
    input logic i_new_cmd,
    input logic i_more_units,

    // Units from the front end
    input logic i_unit_valid,
    output logic o_unit_ready,
    input walk_unit_t i_unit,

    // PRP chain pointer and SGL position, exchanged with the front end
    output logic o_ptr_valid,
    output logic [ADDR_W-1:PAGE_W] o_ptr_page,
    output logic o_ptr_err,
    // The failure fields only travel back to the front end
    /* verilator lint_off UNUSEDSIGNAL */
    input sgl_pos_t i_sgl_pos,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_sgl_done,
    output sgl_pos_t o_sgl_pos,

    // Descriptor block reads for SGL units, and list beats
    output logic o_rd_valid,
    input logic i_rd_ready,
    output host_rd_req_t o_rd,
    input logic i_beat_valid,
    output logic o_beat_ready,
    input host_rd_beat_t i_beat,

    // Extents and resolved units
    output logic o_ext_valid,
    input logic i_ext_ready,
    output walk_ext_t o_ext,
    output logic o_done_valid,
    input logic i_done_ready,
    output walk_done_t o_done,
    output logic [EXT_CNT_W-1:0] o_done_reserve,
    output logic o_unit_sgl,
    output logic o_meta_owed,

    output logic o_busy
);


  localparam logic [PAGE_W:0] PAGE_BYTES = (PAGE_W + 1)'(HOST_PAGE_BYTES);
  localparam logic [3:0] SGL_DATA = 4'h0;
  localparam logic [3:0] SGL_BUCKET = 4'h1;
  localparam logic [3:0] SGL_SEGMENT = 4'h2;
  localparam logic [3:0] SGL_LAST_SEGMENT = 4'h3;
  localparam int unsigned EMPTY_MAX = 1024;
  localparam int unsigned EMPTY_W = $clog2(EMPTY_MAX + 1);

  typedef enum logic [3:0] {
    R_IDLE,
    R_DIRECT,
    R_PRP1,
    R_PRP2,
    R_LIST1,
    R_LIST2,
    R_META,
    R_DONE,
    R_SGL_HEAD,
    R_SGL_EVAL,
    R_SGL_TAKE,
    R_SGL_NEXT,
    R_SGL_FAIL,
    R_SGL_END
  } state_e;

  state_e state_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Error, status, length and first qword are taken from i_unit when it is loaded
  walk_unit_t unit_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ULEN_W-1:0] rem_r;
  logic first_r;
  logic [EXT_CNT_W-1:0] ext_count_r;
  logic err_xfer_r;
  logic err_other_r;
  status_t status_r;
  logic [1:0] qword_r;
  logic [ENT_CNT_W-1:0] left_r;

  // SGL walk state
  logic [DESC_W-1:0] desc_r;
  logic [ADDR_W-1:0] next_r;
  logic [AUX_CNT_W-1:0] remaining_r;
  logic seg_last_r;
  logic [ULEN_W-1:0] need_r;
  logic [ULEN_W-1:0] take_r;
  logic [ADDR_W-1:0] desc_addr;
  logic [31:0] desc_len;
  logic [3:0] desc_type;
  logic desc_empty;
  logic [EMPTY_W-1:0] empty_r;

  // Descriptor prefetch
  logic fetch_init;
  logic fetch_enable;
  logic segment_accept;
  logic beat_owned;
  logic prp_beat_valid;
  logic next_valid;
  logic next_err;
  logic [DESC_W-1:0] next_desc;
  logic next_take;
  logic next_fail;
  logic desc_exhausted;
  logic desc_busy;

  // PRP entry to extent
  logic [ADDR_W-1:0] entry;
  logic entry_from_list;
  logic [PAGE_W:0] page_room;
  logic [PAGE_W:0] first_room_r;
  logic [ULEN_W-1:0] entry_len;
  logic [QWORD_W-1:0] qword;
  logic is_ptr;
  logic list_state;
  logic list_step;
  logic prp_push;
  logic entry_bad;

  status_t unit_status;
  logic flag_valid;
  status_t flag_status;

  assign desc_addr = desc_r[63:0];
  assign desc_len = desc_r[95:64];
  assign desc_type = desc_r[127:124];
  assign desc_empty = (desc_type == SGL_SEGMENT) || (desc_type == SGL_LAST_SEGMENT) ||
      (desc_len == '0);

  // Pick the entry being turned into an extent
  assign list_state = (state_r == R_LIST1) || (state_r == R_LIST2);
  assign qword = i_beat.data[qword_r*QWORD_W+:QWORD_W];
  assign is_ptr = (state_r == R_LIST1) && unit_r.chain && (left_r == ENT_CNT_W'(1));

  always_comb begin
    entry = qword;
    entry_from_list = 1'b1;
    if (state_r == R_PRP1) begin
      entry = unit_r.prp1;
      entry_from_list = 1'b0;
    end else if (state_r == R_PRP2) begin
      entry = unit_r.prp2;
    end
  end

  assign page_room = first_r ? first_room_r : PAGE_BYTES;
  assign entry_len = (ULEN_W'(page_room) < rem_r) ? ULEN_W'(page_room) : rem_r;
  assign entry_bad = entry_from_list && (entry[PAGE_W-1:0] != '0);

  // Beats of descriptor block reads go to the prefetch, the rest are PRP list entries
  assign prp_beat_valid = i_beat_valid && !beat_owned;
  assign list_step = list_state && prp_beat_valid && (is_ptr || i_ext_ready);
  assign prp_push = (state_r == R_PRP1 && unit_r.use_prp1) ||
      (state_r == R_PRP2 && unit_r.use_prp2) || (list_state && prp_beat_valid && !is_ptr);

  // Report transfer errors ahead of descriptor errors
  always_comb begin
    unit_status = status_r;
    if (err_xfer_r) begin
      unit_status = ST_DATA_XFER_ERROR;
    end
  end

  // Drive extents
  always_comb begin
    o_ext_valid = 1'b0;
    o_ext = '0;
    if (prp_push) begin
      o_ext_valid = 1'b1;
      o_ext.addr  = {entry[ADDR_W-1:PAGE_W], first_r ? unit_r.page_off : '0};
      o_ext.len   = entry_len;
      o_ext.last  = (entry_len == rem_r) && !unit_r.sep_meta;
    end else if (state_r == R_DIRECT) begin
      o_ext_valid = 1'b1;
      o_ext.addr = unit_r.prp1;
      o_ext.len = unit_r.len;
      o_ext.bucket = unit_r.bucket;
      o_ext.last = !unit_r.sep_meta;
    end else if (state_r == R_META && unit_r.sep_meta) begin
      o_ext_valid = 1'b1;
      o_ext.addr  = unit_r.meta_addr;
      o_ext.len   = ULEN_W'(unit_r.meta_len);
      o_ext.meta  = 1'b1;
      o_ext.last  = 1'b1;
    end else if (state_r == R_SGL_TAKE) begin
      o_ext_valid = 1'b1;
      o_ext.addr = desc_addr;
      o_ext.len = take_r;
      o_ext.bucket = (desc_type == SGL_BUCKET);
      o_ext.last = (need_r == take_r) && !unit_r.sep_meta;
    end else if (state_r == R_SGL_FAIL) begin
      o_ext_valid = 1'b1;
      o_ext.addr  = ADDR_W'(unit_status);
      o_ext.fail  = 1'b1;
    end
  end

  assign o_beat_ready = beat_owned || (list_step && (qword_r == 2'd3 || left_r == ENT_CNT_W'(1)));

  assign o_unit_ready = rst_n && (state_r == R_IDLE) && !i_drop;

  // Read descriptor blocks ahead of the walk
  assign fetch_init = (state_r == R_IDLE) && i_unit_valid && i_unit.sgl && !i_unit.err;

  // Read ahead only for a unit being walked or a later unit of the command already in the lane,
  // so a command about to lose its lane starts no read it may never use
  assign fetch_enable = i_more_units || (state_r != R_IDLE && unit_r.sgl);
  assign segment_accept = (state_r == R_SGL_EVAL) && !flag_valid &&
      (desc_type == SGL_SEGMENT || desc_type == SGL_LAST_SEGMENT);

  bnv_walk_desc u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_drop         (i_drop),
      .i_new_cmd      (i_new_cmd),
      .i_fetch_enable (fetch_enable),
      .i_init_valid   (fetch_init),
      .i_init_addr    (i_sgl_pos.next_addr),
      .i_init_left    (i_sgl_pos.remaining),
      .i_init_last_seg(i_sgl_pos.seg_last),
      .i_segment_valid(segment_accept),
      .i_segment_addr (desc_addr),
      .i_segment_left (AUX_CNT_W'(desc_len >> 4)),
      .i_segment_last (desc_type == SGL_LAST_SEGMENT),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd           (o_rd),
      .i_beat_valid   (i_beat_valid),
      .o_beat_owned   (beat_owned),
      .i_beat         (i_beat),
      .o_next_valid   (next_valid),
      .o_next_err     (next_err),
      .o_next         (next_desc),
      .i_next_take    (next_take),
      .o_busy         (desc_busy)
  );

  // Take the next descriptor of the segment as soon as the current one is used up
  assign desc_exhausted = ((state_r == R_SGL_TAKE) && i_ext_ready && (need_r != take_r)) ||
      (state_r == R_SGL_NEXT);
  assign next_take = desc_exhausted && (remaining_r != '0) && next_valid && !next_err;
  assign next_fail = (state_r == R_SGL_NEXT) && (remaining_r != '0) && next_valid && next_err;

  assign o_done_valid = (state_r == R_DONE) || (state_r == R_SGL_HEAD);
  assign o_done = '{
          tag: unit_r.tag,
          slot: unit_r.slot,
          c2h: unit_r.c2h,
          lbads4k: unit_r.lbads4k,
          ext: unit_r.ext,
          err: err_xfer_r || err_other_r,
          status: unit_status,
          ext_count: ext_count_r,
          stream: (state_r == R_SGL_HEAD)
      };

  assign o_done_reserve = unit_r.reserve;
  assign o_unit_sgl = unit_r.sgl;
  assign o_meta_owed = (state_r == R_META) && unit_r.sgl && unit_r.sep_meta;

  assign o_ptr_valid = list_step && is_ptr;
  assign o_ptr_page = qword[ADDR_W-1:PAGE_W];
  assign o_ptr_err = i_beat.err;
  assign o_sgl_done = (state_r == R_SGL_END);
  assign o_sgl_pos = '{
          desc: desc_r,
          next_addr: next_r,
          remaining: remaining_r,
          seg_last: seg_last_r,
          failed: err_xfer_r || err_other_r,
          status: unit_status
      };
  assign o_busy = (state_r != R_IDLE) || desc_busy;

  // Find descriptor and entry errors in the current step
  always_comb begin
    flag_valid  = 1'b0;
    flag_status = ST_INVALID_SGL_DESC;
    case (state_r)
      R_PRP2: begin
        flag_valid  = unit_r.use_prp2 && i_ext_ready && entry_bad;
        flag_status = ST_INVALID_PRP_OFFSET;
      end
      R_LIST1, R_LIST2: begin
        flag_valid  = list_step && entry_bad;
        flag_status = ST_INVALID_PRP_OFFSET;
      end
      R_SGL_EVAL: begin
        // Bound a run of descriptors that map no data, such as a chain of segments that loops
        case (desc_type)
          SGL_DATA, SGL_BUCKET: flag_valid = (desc_type == SGL_BUCKET) && !unit_r.c2h;
          SGL_SEGMENT, SGL_LAST_SEGMENT: begin
            flag_valid = (remaining_r != '0) || seg_last_r || (desc_len == '0) ||
                (desc_len[3:0] != '0) || (desc_addr[3:0] != '0);
          end
          default: begin
            flag_valid  = 1'b1;
            flag_status = ST_SGL_TYPE;
          end
        endcase
        if (desc_empty && empty_r == EMPTY_W'(EMPTY_MAX)) begin
          flag_valid = 1'b1;
        end
      end
      R_SGL_NEXT: begin
        flag_valid  = (remaining_r == '0);
        flag_status = ST_DATA_SGL_LEN;
      end
      default: ;
    endcase
  end

  // Walk the unit
  always_ff @(posedge clk) begin
    if (!rst_n || i_drop) begin
      state_r <= R_IDLE;
      err_xfer_r <= 1'b0;
      err_other_r <= 1'b0;
      status_r <= ST_SUCCESS;
      ext_count_r <= '0;
    end else begin
      if (o_ext_valid && i_ext_ready) begin
        ext_count_r <= ext_count_r + 1'b1;
      end
      if (flag_valid && !err_other_r) begin
        err_other_r <= 1'b1;
        status_r <= flag_status;
      end
      if (next_fail) begin
        err_xfer_r <= 1'b1;
      end
      case (state_r)
        R_IDLE: begin
          if (i_unit_valid) begin
            ext_count_r <= '0;
            err_xfer_r <= 1'b0;
            err_other_r <= i_unit.err;
            status_r <= i_unit.err ? i_unit.status : ST_SUCCESS;
            if (i_unit.err) begin
              state_r <= R_DONE;
            end else if (i_unit.direct) begin
              state_r <= R_DIRECT;
            end else if (i_unit.sgl) begin
              state_r <= R_SGL_HEAD;
            end else begin
              state_r <= R_PRP1;
            end
          end
        end
        R_DIRECT: begin
          if (i_ext_ready) begin
            state_r <= R_META;
          end
        end
        R_PRP1: begin
          if (!unit_r.use_prp1 || i_ext_ready) begin
            state_r <= R_PRP2;
          end
        end
        R_PRP2: begin
          if (!unit_r.use_prp2 || i_ext_ready) begin
            state_r <= (unit_r.read1_entries != '0) ? R_LIST1 : R_META;
          end
        end
        R_LIST1, R_LIST2: begin
          if (list_step) begin
            if (i_beat.err) begin
              err_xfer_r <= 1'b1;
            end
            if (left_r == ENT_CNT_W'(1)) begin
              // A failed read gives no chain pointer, so the second list page is never read
              if (state_r == R_LIST1 && unit_r.chain && !i_beat.err) begin
                state_r <= R_LIST2;
              end else begin
                state_r <= R_META;
              end
            end
          end
        end
        R_META: begin
          if (!unit_r.sep_meta || i_ext_ready) begin
            state_r <= unit_r.sgl ? R_IDLE : R_DONE;
          end
        end
        R_DONE: begin
          if (i_done_ready) begin
            state_r <= R_IDLE;
          end
        end
        R_SGL_HEAD: begin
          if (i_done_ready) begin
            state_r <= R_SGL_EVAL;
          end
        end
        R_SGL_EVAL: begin
          if (flag_valid) begin
            state_r <= R_SGL_FAIL;
          end else if (desc_type == SGL_SEGMENT || desc_type == SGL_LAST_SEGMENT ||
                       desc_len == '0) begin
            state_r <= R_SGL_NEXT;
          end else begin
            state_r <= R_SGL_TAKE;
          end
        end
        R_SGL_TAKE: begin
          if (i_ext_ready) begin
            if (need_r == take_r) begin
              state_r <= R_SGL_END;
            end else begin
              state_r <= next_take ? R_SGL_EVAL : R_SGL_NEXT;
            end
          end
        end
        R_SGL_NEXT: begin
          if (flag_valid || next_fail) begin
            state_r <= R_SGL_FAIL;
          end else if (next_take) begin
            state_r <= R_SGL_EVAL;
          end
        end
        R_SGL_FAIL: begin
          if (i_ext_ready) begin
            state_r <= R_SGL_END;
          end
        end
        R_SGL_END: begin
          if (err_xfer_r || err_other_r || !unit_r.sep_meta) begin
            state_r <= R_IDLE;
          end else begin
            state_r <= R_META;
          end
        end
        default: state_r <= R_IDLE;
      endcase
    end
  end

  // Load the unit and follow its PRP entries
  always_ff @(posedge clk) begin
    if (state_r == R_IDLE && i_unit_valid) begin
      unit_r <= i_unit;
      rem_r <= i_unit.len;
      first_r <= 1'b1;
      first_room_r <= PAGE_BYTES - {1'b0, i_unit.page_off};
      qword_r <= i_unit.first_qword;
      left_r <= i_unit.read1_entries;
    end
    if (prp_push && i_ext_ready) begin
      rem_r   <= rem_r - entry_len;
      first_r <= 1'b0;
    end
    if (list_step) begin
      qword_r <= qword_r + 1'b1;
      left_r  <= left_r - 1'b1;
      if (state_r == R_LIST1 && left_r == ENT_CNT_W'(1)) begin
        qword_r <= '0;
        left_r  <= unit_r.read2_entries;
      end
    end
  end

  // Follow the SGL
  always_ff @(posedge clk) begin
    if (state_r == R_IDLE && i_unit_valid) begin
      empty_r <= '0;
      desc_r <= i_sgl_pos.desc;
      next_r <= i_sgl_pos.next_addr;
      remaining_r <= i_sgl_pos.remaining;
      seg_last_r <= i_sgl_pos.seg_last;
      need_r <= i_unit.len;
    end
    if (state_r == R_SGL_EVAL) begin
      take_r <= (desc_len < 32'(need_r)) ? desc_len[ULEN_W-1:0] : need_r;
      empty_r <= desc_empty ? (empty_r + 1'b1) : '0;
      if ((desc_type == SGL_SEGMENT || desc_type == SGL_LAST_SEGMENT) && remaining_r == '0) begin
        next_r <= desc_addr;
        remaining_r <= AUX_CNT_W'(desc_len >> 4);
        seg_last_r <= (desc_type == SGL_LAST_SEGMENT);
      end
    end
    if (state_r == R_SGL_TAKE && i_ext_ready) begin
      desc_r[63:0] <= desc_addr + ADDR_W'(take_r);
      desc_r[95:64] <= desc_len - 32'(take_r);
      need_r <= need_r - take_r;
    end
    if (next_take) begin
      desc_r <= next_desc;
      next_r <= next_r + ADDR_W'(16);
      remaining_r <= remaining_r - 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_unit_ready);
  a_ext_hold :
  assert property (@(posedge clk) disable iff (!rst_n || i_drop)
                   o_ext_valid && !i_ext_ready |=> o_ext_valid && $stable(
      o_ext
  ));
  a_prp_covers_unit :
  assert property (@(posedge clk) disable iff (!rst_n || i_drop)
                   state_r == R_META && !err_xfer_r && !err_other_r && !unit_r.sgl && !unit_r.direct
                   |-> rem_r == '0);
  a_read_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_beat_ready && list_state && prp_beat_valid |->
                   i_beat.last == (left_r == ENT_CNT_W'(1)));
  a_no_stray_beat :
  assert property (@(posedge clk) disable iff (!rst_n || i_drop)
                   o_beat_ready && !beat_owned |-> list_state);
  a_owned_beats_flow :
  assert property (@(posedge clk) disable iff (!rst_n) i_beat_valid && beat_owned |-> o_beat_ready);
  a_walk_no_prefetch_beat :
  assert property (@(posedge clk) disable iff (!rst_n) list_step |-> !beat_owned);
`endif

endmodule
