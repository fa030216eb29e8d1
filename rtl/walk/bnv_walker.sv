// PRP and SGL walker

module bnv_walker
  import bnv_pkg::*;
  import bnv_walk_pkg::*;
#(
    parameter bit SGL_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Control, of which only stop and clear act on the walker
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walk context and unit requests
    input logic i_ctx_valid,
    output logic o_ctx_ready,
    input walk_ctx_t i_ctx,
    input logic i_xfer_valid,
    output logic o_xfer_ready,
    input xfer_req_t i_xfer,
    output logic o_xerr_valid,
    input logic i_xerr_ready,
    output xfer_err_t o_xerr,

    // DMA segments
    output logic o_seg_valid,
    input  logic i_seg_ready,
    output seg_t o_seg,

    // List reads
    output logic o_list_rd_valid,
    input logic i_list_rd_ready,
    output host_rd_req_t o_list_rd,
    input logic i_list_beat_valid,
    output logic o_list_beat_ready,
    input host_rd_beat_t i_list_beat,

    // Status
    output logic o_idle
);

  localparam int unsigned PG_W = OFF_W - PAGE_W;
  localparam int unsigned SLOT_IDX_W = 10;
  localparam int unsigned UQ_DEPTH = 8;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned OUTSTANDING_W = 6;
  localparam logic [PAGE_W:0] PAGE_BYTES = (PAGE_W + 1)'(HOST_PAGE_BYTES);
  localparam logic [SLOT_IDX_W-1:0] LIST_SLOTS = SLOT_IDX_W'(HOST_PAGE_BYTES / 8);

  typedef enum logic [3:0] {
    F_IDLE,
    F_LOAD,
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

  logic drop;
  fe_state_e state_r;
  xfer_req_t xfer_r;
  walk_state_t ctx_r;
  logic xfer_accept;
  logic ctx_push;

  // Context RAM ports
  logic ram_we;
  logic [TAG_W-1:0] ram_waddr;
  walk_state_t ram_wdata;
  walk_state_t ram_rdata;
  walk_state_t ctx_init;
  logic bypass_r;
  walk_state_t bypass_data_r;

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
  logic res_beat_ready;
  logic ptr_valid;
  logic [ADDR_W-1:PAGE_W] ptr_page;
  logic sgl_done;
  sgl_pos_t sgl_pos;
  logic ext_valid;
  logic ext_ready;
  walk_ext_t ext_in;
  logic ext_out_valid;
  logic ext_out_ready;
  walk_ext_t ext_out;
  logic done_valid;
  logic done_ready;
  walk_done_t done_in;
  logic done_out_valid;
  logic done_out_ready;
  walk_done_t done_out;
  logic res_busy;
  logic seg_busy;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] rd_beats;
  logic rd_accept;
  logic beat_accept;

  assign drop = i_ctrl.stop || i_ctrl.clear;

  // Store each command's context
  assign o_ctx_ready = rst_n && (state_r != F_CHAIN) && (state_r != F_SAVE) &&
      (state_r != F_ADVANCE);
  assign ctx_push = i_ctx_valid && o_ctx_ready;

  always_comb begin
    ctx_init = '0;
    ctx_init.psdt = i_ctx.psdt;
    ctx_init.dptr1 = i_ctx.dptr1;
    ctx_init.dptr2 = i_ctx.dptr2;
    ctx_init.mptr = i_ctx.mptr;
    ctx_init.lbads4k = i_ctx.lbads4k;
    ctx_init.host_meta = i_ctx.host_meta;
    ctx_init.ext_lba = i_ctx.ext_lba;
    ctx_init.nlb = i_ctx.nlb;
    ctx_init.dsm = i_ctx.dsm;
    ctx_init.dsm_nr = i_ctx.dsm_nr;
  end

  always_comb begin
    ram_we = ctx_push;
    ram_waddr = i_ctx.tag;
    ram_wdata = ctx_init;
    if (state_r == F_CHAIN) begin
      ram_we = 1'b1;
      ram_waddr = xfer_r.tag;
      ram_wdata = ctx_r;
      ram_wdata.dptr2 = {ptr_page_r, {PAGE_W{1'b0}}};
      ram_wdata.aux_count = ctx_r.aux_count + AUX_CNT_W'(data_slots);
    end else if (state_r == F_SAVE) begin
      ram_we = 1'b1;
      ram_waddr = xfer_r.tag;
      ram_wdata = ctx_r;
      ram_wdata.dptr1 = sgl_pos_r.desc[63:0];
      ram_wdata.dptr2 = sgl_pos_r.desc[127:64];
      ram_wdata.aux_addr = sgl_pos_r.next_addr;
      ram_wdata.aux_count = sgl_pos_r.remaining;
      ram_wdata.aux_flag = sgl_pos_r.seg_last;
    end else if (state_r == F_ADVANCE) begin
      ram_we = 1'b1;
      ram_waddr = xfer_r.tag;
      ram_wdata = ctx_r;
      ram_wdata.dptr1 = desc_addr_nxt_r;
      ram_wdata.dptr2[31:0] = desc_len_nxt_r;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(walk_state_t))
  ) u_ctx_ram (
      .clk    (clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (xfer_accept),
      .i_raddr(i_xfer.tag),
      .o_rdata(ram_rdata)
  );

  // Take the context written in the read cycle, because the RAM returns old data then
  always_ff @(posedge clk) begin
    if (xfer_accept) begin
      bypass_r <= ctx_push && (i_ctx.tag == i_xfer.tag);
      bypass_data_r <= ctx_init;
    end
  end

  // Accept unit requests
  assign o_xfer_ready = rst_n && ((state_r == F_IDLE) || drop);
  assign xfer_accept = i_xfer_valid && o_xfer_ready && !drop;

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
        if (xfer_accept) begin
          xfer_r <= i_xfer;
        end
      end
      F_LOAD: begin
        ctx_r <= bypass_r ? bypass_data_r : ram_rdata;
        blocks_r <= (NLB_W + 1)'(bypass_r ? bypass_data_r.nlb : ram_rdata.nlb) + 1'b1;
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
    if (SGL_EN && ctx_r.psdt[1]) begin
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
  end

  assign uq_push = (state_r == F_PUSH) && uq_ready;
  assign fe_rd_valid = (state_r == F_READ1) || (state_r == F_READ2);

  always_ff @(posedge clk) begin
    if (state_r == F_PUSH) begin
      fe_rd <= '{addr: read1_addr, len: RD_LEN_W'({read1_entries, 3'b000})};
    end else if (state_r == F_CHAIN) begin
      fe_rd <= '{addr: read2_addr, len: RD_LEN_W'({read2_entries, 3'b000})};
    end
  end

  // Sequence the front end
  // A stop withdraws a list read that is still offered, because the DMA takes no
  // request during stop. A read taken in the same cycle is counted and drained.
  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      state_r <= F_IDLE;
    end else begin
      case (state_r)
        F_IDLE: begin
          if (xfer_accept) begin
            state_r <= F_LOAD;
          end
        end
        F_LOAD: state_r <= F_CALC1;
        F_CALC1: state_r <= F_CALC2;
        F_CALC2: state_r <= F_CALC3;
        F_CALC3: state_r <= F_CALC4;
        F_CALC4: state_r <= F_CALC5;
        F_CALC5: state_r <= F_PUSH;
        F_PUSH: begin
          if (uq_ready) begin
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
          if (i_list_rd_ready) begin
            state_r <= unit_r.chain ? F_WAIT_PTR : F_IDLE;
          end
        end
        F_WAIT_PTR: begin
          if (ptr_valid) begin
            state_r <= F_CHAIN;
          end
        end
        F_CHAIN: state_r <= F_READ2;
        F_READ2: begin
          if (i_list_rd_ready) begin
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
  // Occupancy is not needed, o_ready and o_valid are enough
  bnv_fifo #(
      .WIDTH($bits(walk_unit_t)),
      .DEPTH(UQ_DEPTH)
  ) u_unit_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop),
      .i_valid(uq_push),
      .o_ready(uq_ready),
      .i_data (unit_r),
      .o_valid(uq_valid),
      .i_ready(uq_pop),
      .o_data (uq_data),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bnv_walk_resolve u_resolve (
      .clk(clk),
      .rst_n(rst_n),
      .i_drop(drop),
      .i_unit_valid(uq_valid),
      .o_unit_ready(uq_pop),
      .i_unit(uq_data),
      .o_ptr_valid(ptr_valid),
      .o_ptr_page(ptr_page),
      .i_sgl_pos(
      '{
          desc: {ctx_r.dptr2, ctx_r.dptr1},
          next_addr: ctx_r.aux_addr,
          remaining: ctx_r.aux_count,
          seg_last: ctx_r.aux_flag
      }
      ),
      .o_sgl_done(sgl_done),
      .o_sgl_pos(sgl_pos),
      .o_rd_valid(res_rd_valid),
      .i_rd_ready(i_list_rd_ready && !fe_rd_valid),
      .o_rd(res_rd),
      .i_beat_valid(i_list_beat_valid && !drop),
      .o_beat_ready(res_beat_ready),
      .i_beat(i_list_beat),
      .o_ext_valid(ext_valid),
      .i_ext_ready(ext_ready),
      .o_ext(ext_in),
      .o_done_valid(done_valid),
      .i_done_ready(done_ready),
      .o_done(done_in),
      .o_busy(res_busy)
  );

  // Share the list read port with SGL descriptor reads
  assign o_list_rd_valid = fe_rd_valid || res_rd_valid;
  assign o_list_rd = fe_rd_valid ? fe_rd : res_rd;
  assign rd_accept = o_list_rd_valid && i_list_rd_ready;
  assign rd_beats = OUTSTANDING_W'(({1'b0, o_list_rd.addr[4:0]} + o_list_rd.len[5:0] - 1'b1) >> 5) +
      1'b1;
  assign o_list_beat_ready = rst_n && (drop ? (outstanding_r != '0) : res_beat_ready);
  assign beat_accept = i_list_beat_valid && o_list_beat_ready;

  // Count beats still to come, so a stop can drain them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + (rd_accept ? rd_beats : '0) - OUTSTANDING_W'(beat_accept);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bnv_fifo #(
      .WIDTH($bits(walk_ext_t)),
      .DEPTH(EXT_DEPTH)
  ) u_ext_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop),
      .i_valid(ext_valid),
      .o_ready(ext_ready),
      .i_data (ext_in),
      .o_valid(ext_out_valid),
      .i_ready(ext_out_ready),
      .o_data (ext_out),
      .o_count()
  );

  bnv_fifo #(
      .WIDTH($bits(walk_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop),
      .i_valid(done_valid),
      .o_ready(done_ready),
      .i_data (done_in),
      .o_valid(done_out_valid),
      .i_ready(done_out_ready),
      .o_data (done_out),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bnv_walk_seg u_seg (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_drop      (drop),
      .i_done_valid(done_out_valid),
      .o_done_ready(done_out_ready),
      .i_done      (done_out),
      .i_ext_valid (ext_out_valid),
      .o_ext_ready (ext_out_ready),
      .i_ext       (ext_out),
      .o_seg_valid (o_seg_valid),
      .i_seg_ready (i_seg_ready),
      .o_seg       (o_seg),
      .o_xerr_valid(o_xerr_valid),
      .i_xerr_ready(i_xerr_ready),
      .o_xerr      (o_xerr),
      .o_busy      (seg_busy)
  );

  assign o_idle = (state_r == F_IDLE) && !res_busy && !seg_busy && !uq_valid && !ext_out_valid &&
      !done_out_valid && (outstanding_r == '0);

`ifndef SYNTHESIS
  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_ctx_valid && !o_ctx_ready |=> i_ctx_valid && $stable(
      i_ctx
  ));
  a_list_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || drop)
                   o_list_rd_valid && !i_list_rd_ready |=> o_list_rd_valid && $stable(
      o_list_rd
  ));
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_rd_valid && res_rd_valid));
  a_list_rd_size :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_list_rd_valid |-> o_list_rd.len != '0 && o_list_rd.len <= RD_LEN_W'(32) &&
                   ({1'b0, o_list_rd.addr[PAGE_W-1:0]} + (PAGE_W + 1)'(o_list_rd.len)) <=
                   PAGE_BYTES);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_accept |-> outstanding_r != '0);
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
  assert property (@(posedge clk) disable iff (!rst_n || drop) ptr_valid |-> state_r == F_WAIT_PTR);
`endif

endmodule
