// Walker lane

module bnv_walk_lane
  import bnv_pkg::*;
  import bnv_walk_pkg::*;
#(
    parameter bit SGL_EN = 1'b1,
    parameter int unsigned EXT_DEPTH = EXT_FIFO_DEPTH,
    parameter int unsigned UNIT_DEPTH = UNIT_FIFO_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic i_drop,

    // Walk state of the command held by the lane
    input logic i_load,
    input walk_state_t i_load_state,
    output walk_state_t o_state,
    output logic o_dirty,
    input logic i_clean,
    output logic o_free,
    output logic o_idle,

    // Units of the held command
    input logic i_xfer_valid,
    output logic o_xfer_ready,
    input xfer_req_t i_xfer,

    // List reads
    output logic o_rd_valid,
    input logic i_rd_ack,
    output host_rd_req_t o_rd,
    input logic i_beat_valid,
    output logic o_beat_ready,
    input host_rd_beat_t i_beat,

    // Resolved units and their extents
    output logic o_done_valid,
    input logic i_done_ready,
    output walk_done_t o_done,
    output logic o_ext_valid,
    input logic i_ext_ready,
    output walk_ext_t o_ext
);

  localparam int unsigned PG_W = OFF_W - PAGE_W;
  localparam int unsigned SLOT_IDX_W = 10;
  localparam int unsigned XFER_DEPTH = 4;
  localparam int unsigned UNIT_CREDIT_W = $clog2(UNIT_DEPTH + 1);
  localparam logic [SLOT_IDX_W-1:0] LIST_SLOTS = SLOT_IDX_W'(HOST_PAGE_BYTES / 8);
  localparam int unsigned RESERVE_MAX = 3;

  typedef enum logic [3:0] {
    F_IDLE,
    F_CALC1,
    F_CALC2,
    F_CALC3,
    F_CALC4,
    F_CALC5,
    F_PUSH,
    F_READ1,
    F_WAIT_PTR,
    F_CHAIN,
    F_READ2,
    F_WAIT_SGL,
    F_SAVE,
    F_ADVANCE
  } fe_state_e;

  // Check the queue depths
  // A unit holds up to three page extents, or two and its metadata extent,
  // so a shallower extent FIFO could never take it.
  if (EXT_DEPTH < RESERVE_MAX || EXT_DEPTH >= (1 << EXT_CNT_W)) begin : g_ext_depth_check
    $error("EXT_DEPTH must be at least 3 and below 2**EXT_CNT_W");
  end
  if (UNIT_DEPTH < 1) begin : g_unit_depth_check
    $error("UNIT_DEPTH must be at least 1");
  end

  logic drop_r;
  fe_state_e state_r;
  xfer_req_t xfer_r;
  walk_state_t ctx_r;
  logic dirty_r;

  // Unit requests
  logic xq_valid;
  logic xq_pop;
  xfer_req_t xq_data;

  // Unit geometry
  logic sgl;
  logic ext;
  logic sep_meta;
  logic [OFF_W-1:0] first_r;
  logic [ULEN_W-1:0] len_r;
  logic [NLB_W:0] blocks_r;
  logic [OFF_W-1:0] total_r;
  logic [OFF_W-1:0] start_r;
  logic [OFF_W-1:0] span_r;
  logic [OFF_W:0] meta_low_r;
  logic [ADDR_W-1:0] meta_addr_r;
  logic [PG_W-1:0] entries_r;
  logic one_page_r;
  logic two_page_r;
  logic [PG_W-1:0] page_first_r;
  logic [PG_W-1:0] page_last_r;

  // PRP list position of the unit
  logic [PG_W-1:0] entry_base;
  logic [SLOT_IDX_W-1:0] room_r;
  logic last_list_page_r;
  logic [PG_W-1:0] rel_first_r;
  logic [PG_W-1:0] rel_last_r;
  logic [SLOT_IDX_W-1:0] data_slots;
  logic need_list;
  logic chain;
  logic [ENT_CNT_W-1:0] read1_entries;
  logic [ENT_CNT_W-1:0] read2_entries;
  logic [ADDR_W-1:0] read1_addr;
  logic [ADDR_W-1:0] read2_addr;
  walk_unit_t unit_r;
  logic [ADDR_W-1:PAGE_W] ptr_page_r;
  sgl_pos_t sgl_pos_r;

  // SGL units that the current data block covers
  logic [3:0] desc_type;
  logic [31:0] desc_len;
  logic direct_r;
  logic [ADDR_W-1:0] desc_addr_nxt_r;
  logic [31:0] desc_len_nxt_r;

  // Internal streams
  logic uq_push;
  logic uq_ready;
  logic uq_valid;
  logic uq_pop;
  walk_unit_t uq_data;
  logic fe_rd_valid;
  host_rd_req_t fe_rd;
  logic res_rd_valid;
  host_rd_req_t res_rd;
  logic ptr_valid;
  logic [ADDR_W-1:PAGE_W] ptr_page;
  logic ptr_err;
  logic more_units;
  logic sgl_done;
  sgl_pos_t sgl_pos;
  logic ext_valid;
  logic ext_ready;
  walk_ext_t ext_in;
  logic done_valid;
  logic done_ready;
  walk_done_t done_in;
  logic [EXT_CNT_W-1:0] done_reserve;
  logic res_sgl;
  logic meta_owed;
  logic ext_push;
  walk_unit_t uq_in;
  logic res_busy;

  // Output space held for units past the front end
  logic [EXT_CNT_W-1:0] reserve;
  logic [EXT_CNT_W-1:0] ext_credit_r;
  logic [EXT_CNT_W-1:0] ext_credit_kept;
  logic [UNIT_CREDIT_W-1:0] unit_credit_r;
  logic room;
  logic ext_pop;
  logic done_pop;
  logic done_fire;

  // Register stop and clear in each lane
  // A copy per lane keeps the walker's control input off the lane logic.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_r <= 1'b0;
    end else begin
      drop_r <= i_drop;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bnv_fifo #(
      .WIDTH($bits(xfer_req_t)),
      .DEPTH(XFER_DEPTH)
  ) u_xfer_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop_r),
      .i_valid(i_xfer_valid),
      .o_ready(o_xfer_ready),
      .i_data (i_xfer),
      .o_valid(xq_valid),
      .i_ready(xq_pop),
      .o_data (xq_data),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign xq_pop = (state_r == F_IDLE) && xq_valid && !drop_r;

  // Locate the unit in the PRP list
  assign sgl = SGL_EN && (ctx_r.psdt == 2'b01);
  assign desc_type = ctx_r.dptr2[63:60];
  assign desc_len = ctx_r.dptr2[31:0];
  assign ext = ctx_r.host_meta && ctx_r.ext_lba;
  assign sep_meta = ctx_r.host_meta && !ctx_r.ext_lba && !ctx_r.dsm;
  assign entry_base = ctx_r.aux_count[PG_W-1:0];
  assign data_slots = last_list_page_r ? room_r : (room_r - 1'b1);
  assign need_list = !sgl && !one_page_r && !two_page_r && (page_last_r != '0);
  assign chain = need_list && !last_list_page_r && (rel_last_r >= PG_W'(data_slots));
  assign read1_addr = {
    ctx_r.dptr2[ADDR_W-1:PAGE_W], ctx_r.dptr2[PAGE_W-1:0] + {rel_first_r[PAGE_W-4:0], 3'b000}
  };
  assign read2_addr = {ptr_page_r, {PAGE_W{1'b0}}};

  always_comb begin
    if (chain) begin
      read1_entries = ENT_CNT_W'(PG_W'(data_slots) - rel_first_r + 1'b1);
    end else begin
      read1_entries = ENT_CNT_W'(rel_last_r - rel_first_r + 1'b1);
    end
    read2_entries = ENT_CNT_W'(rel_last_r - PG_W'(data_slots) + 1'b1);
  end

  always_ff @(posedge clk) begin
    case (state_r)
      F_IDLE: begin
        if (xq_pop) begin
          xfer_r   <= xq_data;
          blocks_r <= (NLB_W + 1)'(ctx_r.nlb) + 1'b1;
        end
      end
      F_CALC1: begin
        // Place the unit and the command in the data space
        if (ctx_r.dsm) begin
          first_r <= '0;
          len_r   <= ULEN_W'({ctx_r.dsm_nr, 4'd0}) + ULEN_W'(16);
          total_r <= OFF_W'({ctx_r.dsm_nr, 4'd0}) + OFF_W'(16);
        end else begin
          first_r <= (ctx_r.lbads4k ? (OFF_W'(xfer_r.first_block) << 12) :
                      (OFF_W'(xfer_r.first_block) << 9)) +
              (ext ? (OFF_W'(xfer_r.first_block) << 3) : '0);
          len_r <= (ctx_r.lbads4k ? (ULEN_W'(xfer_r.nblocks) << 12) :
                    (ULEN_W'(xfer_r.nblocks) << 9)) + (ext ? (ULEN_W'(xfer_r.nblocks) << 3) : '0);
          total_r <= (ctx_r.lbads4k ? (OFF_W'(blocks_r) << 12) : (OFF_W'(blocks_r) << 9)) +
              (ext ? (OFF_W'(blocks_r) << 3) : '0);
        end
        meta_low_r <= {1'b0, ctx_r.mptr[OFF_W-1:0]} + ((OFF_W + 1)'(xfer_r.first_block) << 3);
      end
      F_CALC2: begin
        // Walk an SGL unit here when its current data block covers it, so it needs no read
        direct_r <= sgl && (desc_type == 4'h0 || (desc_type == 4'h1 && xfer_r.c2h)) &&
            (desc_len >= 32'(len_r));
        start_r <= first_r + OFF_W'(ctx_r.dptr1[PAGE_W-1:0]);
        span_r <= total_r + OFF_W'(ctx_r.dptr1[PAGE_W-1:0]);
        meta_addr_r <= {
          ctx_r.mptr[ADDR_W-1:OFF_W] + (ADDR_W - OFF_W)'(meta_low_r[OFF_W]), meta_low_r[OFF_W-1:0]
        };
        room_r <= LIST_SLOTS - SLOT_IDX_W'(ctx_r.dptr2[PAGE_W-1:3]);
      end
      F_CALC3: begin
        desc_addr_nxt_r <= ctx_r.dptr1 + ADDR_W'(len_r);
        desc_len_nxt_r <= desc_len - 32'(len_r);
        page_last_r <= PG_W'((start_r + OFF_W'(len_r) - 1'b1) >> PAGE_W);
        entries_r <= PG_W'((span_r - 1'b1) >> PAGE_W);
        one_page_r <= span_r <= OFF_W'(HOST_PAGE_BYTES);
        two_page_r <= span_r <= OFF_W'(2 * HOST_PAGE_BYTES);
        page_first_r <= start_r[OFF_W-1:PAGE_W];
      end
      F_CALC4: begin
        // Subtract one and the base in one add, since a - 1 - b = a + ~b
        rel_first_r <= (page_first_r == '0) ? (~entry_base + 1'b1) : (page_first_r + ~entry_base);
        last_list_page_r <= (entries_r - entry_base) <= PG_W'(room_r);
      end
      F_CALC5: begin
        rel_last_r <= page_last_r + ~entry_base;
      end
      F_WAIT_PTR: begin
        if (ptr_valid) begin
          ptr_page_r <= ptr_page;
        end
      end
      F_WAIT_SGL: begin
        if (sgl_done) begin
          sgl_pos_r <= sgl_pos;
        end
      end
      default: ;
    endcase
  end

  // Keep the walk state of the held command
  always_ff @(posedge clk) begin
    if (i_load) begin
      ctx_r <= i_load_state;
    end else begin
      case (state_r)
        F_CHAIN: begin
          ctx_r.dptr2 <= {ptr_page_r, {PAGE_W{1'b0}}};
          ctx_r.aux_count <= ctx_r.aux_count + AUX_CNT_W'(data_slots);
        end
        F_WAIT_PTR: begin
          if (ptr_valid && ptr_err) begin
            ctx_r.failed <= 1'b1;
            ctx_r.fail_code <= FAIL_XFER;
          end
        end
        F_SAVE: begin
          ctx_r.dptr1 <= sgl_pos_r.desc[63:0];
          ctx_r.dptr2 <= sgl_pos_r.desc[127:64];
          ctx_r.aux_addr <= sgl_pos_r.next_addr;
          ctx_r.aux_count <= sgl_pos_r.remaining;
          ctx_r.aux_flag <= sgl_pos_r.seg_last;
          ctx_r.failed <= sgl_pos_r.failed;
          ctx_r.fail_code <= fail_encode(sgl_pos_r.status);
        end
        F_ADVANCE: begin
          ctx_r.dptr1 <= desc_addr_nxt_r;
          ctx_r.dptr2[31:0] <= desc_len_nxt_r;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop_r || i_load || i_clean) begin
      dirty_r <= 1'b0;
    end else if (state_r == F_CHAIN || state_r == F_SAVE || state_r == F_ADVANCE ||
                 (state_r == F_WAIT_PTR && ptr_valid && ptr_err)) begin
      dirty_r <= 1'b1;
    end
  end

  assign o_state = ctx_r;
  assign o_dirty = dirty_r;

  // Build the unit for the resolver
  always_comb begin
    unit_r = '0;
    unit_r.tag = xfer_r.tag;
    unit_r.slot = xfer_r.slot;
    unit_r.c2h = xfer_r.c2h;
    unit_r.lbads4k = ctx_r.lbads4k;
    unit_r.ext = ext && !ctx_r.dsm;
    unit_r.sep_meta = sep_meta;
    unit_r.sgl = sgl && !direct_r;
    unit_r.direct = direct_r;
    unit_r.bucket = (desc_type == 4'h1);
    unit_r.len = len_r;
    unit_r.page_off = start_r[PAGE_W-1:0];
    unit_r.prp1 = ctx_r.dptr1;
    unit_r.prp2 = ctx_r.dptr2;
    unit_r.use_prp1 = (page_first_r == '0);
    unit_r.use_prp2 = two_page_r && !one_page_r && (page_last_r != '0);
    unit_r.first_qword = read1_addr[4:3];
    unit_r.read1_entries = need_list ? read1_entries : '0;
    unit_r.chain = chain;
    unit_r.read2_entries = read2_entries;
    unit_r.meta_addr = meta_addr_r;
    unit_r.meta_len = META_LEN_W'({xfer_r.nblocks, 3'b000});
    if (ctx_r.failed) begin
      unit_r.err = 1'b1;
      unit_r.status = fail_decode(ctx_r.fail_code);
    end else if (SGL_EN && ctx_r.psdt[1]) begin
      unit_r.err = 1'b1;
      unit_r.status = ST_INVALID_FIELD;
    end else if (!sgl && ctx_r.dptr1[1:0] != '0) begin
      unit_r.err = 1'b1;
      unit_r.status = ST_INVALID_PRP_OFFSET;
    end else if (!sgl && need_list && ctx_r.dptr2[2:0] != '0) begin
      unit_r.err = 1'b1;
      unit_r.status = ST_INVALID_PRP_OFFSET;
    end
    if (unit_r.err || sgl || direct_r) begin
      unit_r.read1_entries = '0;
      unit_r.chain = 1'b0;
    end

    // Mark a failed unit as not walked, since the resolver answers it at once
    if (unit_r.err) begin
      unit_r.sgl = 1'b0;
    end
  end

  // Push a unit only when its extents and result are sure to fit, so the
  // resolver never stalls the shared list beat stream on a full FIFO. A walked
  // SGL unit holds no space ahead, because its descriptor blocks are taken into
  // the prefetch frames whatever the FIFO holds.
  always_comb begin
    if (unit_r.err) begin
      reserve = '0;
    end else if (unit_r.sgl) begin
      reserve = '0;
    end else if (unit_r.direct) begin
      reserve = EXT_CNT_W'(1) + EXT_CNT_W'(sep_meta);
    end else begin
      reserve = EXT_CNT_W'(page_last_r - page_first_r) + EXT_CNT_W'(1) + EXT_CNT_W'(sep_meta);
    end
  end

  always_comb begin
    uq_in = unit_r;
    uq_in.reserve = reserve;
  end

  // Leave room for the metadata extent that a walked SGL unit still owes
  // The resolver pushes it after the front end has moved on, so a unit reserved
  // in that time would otherwise count on the same FIFO entry.
  assign room = uq_ready && (ext_credit_r >= reserve + EXT_CNT_W'(meta_owed)) &&
      (unit_credit_r != '0);
  assign uq_push = (state_r == F_PUSH) && room;
  assign fe_rd_valid = (state_r == F_READ1) || (state_r == F_READ2);

  always_ff @(posedge clk) begin
    if (state_r == F_PUSH) begin
      fe_rd <= '{addr: read1_addr, len: RD_LEN_W'({read1_entries, 3'b000})};
    end else if (state_r == F_CHAIN) begin
      fe_rd <= '{addr: read2_addr, len: RD_LEN_W'({read2_entries, 3'b000})};
    end
  end

  // Sequence the front end
  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      state_r <= F_IDLE;
    end else begin
      case (state_r)
        F_IDLE: begin
          if (xq_pop) begin
            state_r <= F_CALC1;
          end
        end
        F_CALC1: state_r <= F_CALC2;
        F_CALC2: state_r <= F_CALC3;
        F_CALC3: state_r <= F_CALC4;
        F_CALC4: state_r <= F_CALC5;
        F_CALC5: state_r <= F_PUSH;
        F_PUSH: begin
          if (room) begin
            if (unit_r.direct && !unit_r.err) begin
              state_r <= F_ADVANCE;
            end else if (unit_r.sgl && !unit_r.err) begin
              state_r <= F_WAIT_SGL;
            end else if (unit_r.read1_entries != '0) begin
              state_r <= F_READ1;
            end else begin
              state_r <= F_IDLE;
            end
          end
        end
        F_READ1: begin
          if (i_rd_ack) begin
            state_r <= unit_r.chain ? F_WAIT_PTR : F_IDLE;
          end
        end
        // A chain pointer from a failed read is never followed, and the command fails
        F_WAIT_PTR: begin
          if (ptr_valid) begin
            state_r <= ptr_err ? F_IDLE : F_CHAIN;
          end
        end
        F_CHAIN: state_r <= F_READ2;
        F_READ2: begin
          if (i_rd_ack) begin
            state_r <= F_IDLE;
          end
        end
        F_WAIT_SGL: begin
          if (sgl_done) begin
            state_r <= F_SAVE;
          end
        end
        F_SAVE: state_r <= F_IDLE;
        F_ADVANCE: state_r <= F_IDLE;
        default: state_r <= F_IDLE;
      endcase
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bnv_fifo #(
      .WIDTH($bits(walk_unit_t)),
      .DEPTH(UNIT_DEPTH)
  ) u_unit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop_r),
      .i_valid(uq_push),
      .o_ready(uq_ready),
      .i_data (uq_in),
      .o_valid(uq_valid),
      .i_ready(uq_pop),
      .o_data (uq_data),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bnv_walk_resolve u_resolve (
      .clk(clk),
      .rst_n(rst_n),
      .i_drop(drop_r),
      .i_new_cmd(i_load),
      .i_more_units(more_units),
      .i_unit_valid(uq_valid),
      .o_unit_ready(uq_pop),
      .i_unit(uq_data),
      .o_ptr_valid(ptr_valid),
      .o_ptr_page(ptr_page),
      .o_ptr_err(ptr_err),
      .i_sgl_pos(
      '{
          desc: {ctx_r.dptr2, ctx_r.dptr1},
          next_addr: ctx_r.aux_addr,
          remaining: ctx_r.aux_count,
          seg_last: ctx_r.aux_flag,
          failed: ctx_r.failed,
          status: fail_decode(ctx_r.fail_code)
      }
      ),
      .o_sgl_done(sgl_done),
      .o_sgl_pos(sgl_pos),
      .o_rd_valid(res_rd_valid),
      .i_rd_ready(i_rd_ack && !fe_rd_valid),
      .o_rd(res_rd),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat(i_beat),
      .o_ext_valid(ext_valid),
      .i_ext_ready(ext_ready),
      .o_ext(ext_in),
      .o_done_valid(done_valid),
      .i_done_ready(done_ready),
      .o_done(done_in),
      .o_done_reserve(done_reserve),
      .o_unit_sgl(res_sgl),
      .o_meta_owed(meta_owed),
      .o_busy(res_busy)
  );

  // Let the resolver read ahead while the lane holds more units of its command
  assign more_units = xq_valid || (state_r != F_IDLE);

  // Share the lane's read request between the front end and the resolver
  assign o_rd_valid = fe_rd_valid || res_rd_valid;
  assign o_rd = fe_rd_valid ? fe_rd : res_rd;

  /* verilator lint_off PINCONNECTEMPTY */
  bnv_fifo #(
      .WIDTH($bits(walk_ext_t)),
      .DEPTH(EXT_DEPTH)
  ) u_ext_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop_r),
      .i_valid(ext_valid),
      .o_ready(ext_ready),
      .i_data (ext_in),
      .o_valid(o_ext_valid),
      .i_ready(i_ext_ready),
      .o_data (o_ext),
      .o_count()
  );

  bnv_fifo #(
      .WIDTH($bits(walk_done_t)),
      .DEPTH(UNIT_DEPTH)
  ) u_done_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop_r),
      .i_valid(done_valid),
      .o_ready(done_ready),
      .i_data (done_in),
      .o_valid(o_done_valid),
      .i_ready(i_done_ready),
      .o_data (o_done),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Return held space as extents leave and as resolved units release the unused rest
  assign ext_pop = o_ext_valid && i_ext_ready;
  assign done_pop = o_done_valid && i_done_ready;
  assign done_fire = done_valid && done_ready;
  assign ext_push = ext_valid && ext_ready;

  // Add the extent taken by the segmenter last, since its ready comes late in the cycle
  assign ext_credit_kept = ext_credit_r - (uq_push ? reserve : '0) -
      EXT_CNT_W'(ext_push && res_sgl) +
      ((done_fire && !res_sgl) ? (done_reserve - done_in.ext_count) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      ext_credit_r  <= EXT_CNT_W'(EXT_DEPTH);
      unit_credit_r <= UNIT_CREDIT_W'(UNIT_DEPTH);
    end else begin
      ext_credit_r  <= ext_pop ? (ext_credit_kept + 1'b1) : ext_credit_kept;
      unit_credit_r <= unit_credit_r - UNIT_CREDIT_W'(uq_push) + UNIT_CREDIT_W'(done_pop);
    end
  end

  // Free the lane for another command once its front end has no unit
  // Units already in the resolver carry all they need, except a walked SGL
  // unit, which the front end waits for anyway.
  assign o_free = (state_r == F_IDLE) && !xq_valid;
  assign o_idle = o_free && !uq_valid && !res_busy;

`ifndef SYNTHESIS
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_rd_valid && res_rd_valid));
  a_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_ack |-> o_rd_valid);
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_load |-> o_free);
  a_sgl_walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   uq_valid && uq_pop && uq_data.sgl |-> state_r == F_WAIT_SGL);
  a_ext_fits :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r)
                   ext_valid && !res_sgl |-> ext_ready);
  a_done_fits :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r) done_valid |-> done_ready);
  a_sgl_ext_unreserved :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r)
                   ext_push && res_sgl |-> ext_credit_r != '0);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ext_credit_r <= EXT_CNT_W'(EXT_DEPTH) &&
                   unit_credit_r <= UNIT_CREDIT_W'(UNIT_DEPTH));
  a_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   uq_push |-> reserve <= EXT_CNT_W'(RESERVE_MAX));
  a_reserve_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done_fire && !res_sgl |-> done_in.ext_count <= done_reserve);
  a_list_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
                   uq_push && unit_r.read1_entries != '0 |->
                   unit_r.read1_entries <= 3'd4 && (!unit_r.chain || unit_r.read2_entries <= 3'd3));
  a_cursor_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
                   uq_push && need_list && !unit_r.err |-> rel_first_r <= PG_W'(data_slots));
  a_sgl_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sgl_done |-> state_r == F_WAIT_SGL);
  a_ptr_expected :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r)
                   ptr_valid |-> state_r == F_WAIT_PTR);
`endif

endmodule
