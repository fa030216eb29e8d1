// Walker segment generator

module bnv_walk_seg
  import bnv_pkg::*;
  import bnv_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_drop,

    // Resolved units and their extents
    input logic i_done_valid,
    output logic o_done_ready,
    input walk_done_t i_done,
    input logic i_ext_valid,
    output logic o_ext_ready,
    input walk_ext_t i_ext,

    // Segments and unit errors
    output logic o_seg_valid,
    input logic i_seg_ready,
    output seg_t o_seg,
    output logic o_xerr_valid,
    input logic i_xerr_ready,
    output xfer_err_t o_xerr,

    output logic o_busy
);

  localparam int unsigned POS_W = SLOT_BYTE_W;
  localparam logic [POS_W-1:0] PAGE_BYTES = POS_W'(HOST_PAGE_BYTES);
  localparam logic [POS_W-1:0] NO_LIMIT = '1;
  localparam logic [POS_W-1:0] META_BASE = POS_W'(META_WORD_BASE * BEAT_BYTES);
  localparam logic [POS_W-1:0] BLOCK_512 = POS_W'(512);
  localparam logic [POS_W-1:0] META_BYTES = POS_W'(8);
  localparam int unsigned OUT_DEPTH = 2;

  typedef enum logic [2:0] {
    S_IDLE,
    S_LOAD,
    S_EMIT,
    S_DRAIN,
    S_ERR,
    S_CLOSE
  } state_e;

  logic drop_r;
  state_e state_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Error flag and extent count are taken from i_done when the unit is loaded
  walk_done_t unit_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXT_CNT_W-1:0] ext_left_r;
  logic [ADDR_W-1:0] addr_r;
  logic [ULEN_W-1:0] rem_r;
  logic bucket_r;
  logic meta_r;
  logic last_r;
  logic [UNIT_CNT_W-1:0] block_r;
  logic [POS_W-1:0] block_pos_r;
  logic [POS_W-1:0] data_pos_r;
  logic [POS_W-1:0] meta_pos_r;

  logic out_push;
  logic out_ready;
  seg_t out_seg;
  logic xerr_valid_r;
  xfer_err_t xerr_r;
  logic seg_free;
  logic emit;
  logic close;
  logic ext_take;
  logic ext_load;
  logic raise;

  logic [POS_W-1:0] block_bytes;
  logic [POS_W-1:0] page_rem;
  logic [POS_W-1:0] piece_rem;
  logic [POS_W-1:0] slot_off;
  logic [POS_W-1:0] step;
  logic [POS_W-1:0] step_piece;
  logic [ULEN_W-1:0] rem_after;
  logic extent_end;
  logic [POS_W-1:0] block_pos_nxt;
  logic [PAGE_W:0] addr_low_nxt;
  logic [ADDR_W-1:PAGE_W] page_inc;

  // Register stop and clear for the segmenter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_r <= 1'b0;
    end else begin
      drop_r <= i_drop;
    end
  end

  assign seg_free = out_ready;
  assign emit = (state_r == S_EMIT) && seg_free;
  assign close = (state_r == S_CLOSE) && !xerr_valid_r && seg_free;

  // Raise a unit error once the unit's earlier segments have been taken
  assign raise = (state_r == S_ERR) && !o_seg_valid && (!xerr_valid_r || i_xerr_ready);
  assign o_done_ready = rst_n && (state_r == S_IDLE) && !drop_r;

  // Load the next extent in the cycle the current one ends, so a one-segment extent takes a cycle
  assign ext_take = (state_r == S_LOAD) || (emit && extent_end && !last_r);
  assign ext_load = ext_take && i_ext_valid;
  assign o_ext_ready = rst_n && (ext_take || (state_r == S_DRAIN && ext_left_r != '0)) && !drop_r;

  // Map the data space position to slot bytes
  assign block_bytes = unit_r.lbads4k ? PAGE_BYTES : BLOCK_512;
  assign page_rem = bucket_r ? NO_LIMIT : (PAGE_BYTES - {1'b0, addr_r[PAGE_W-1:0]});

  always_comb begin
    if (meta_r) begin
      slot_off  = META_BASE + meta_pos_r;
      piece_rem = NO_LIMIT;
    end else if (!unit_r.ext) begin
      slot_off  = data_pos_r;
      piece_rem = NO_LIMIT;
    end else if (block_pos_r < block_bytes) begin
      slot_off  = (unit_r.lbads4k ? '0 : {1'b0, block_r[2:0], 9'd0}) + block_pos_r;
      piece_rem = block_bytes - block_pos_r;
    end else begin
      slot_off  = META_BASE + {7'd0, block_r[2:0], 3'd0} + (block_pos_r - block_bytes);
      piece_rem = block_bytes + META_BYTES - block_pos_r;
    end
  end

  // Take the shortest of extent, slot piece and host page
  always_comb begin
    step_piece = (piece_rem < page_rem) ? piece_rem : page_rem;
    extent_end = !({{(ULEN_W - POS_W) {1'b0}}, step_piece} < rem_r);
    step = extent_end ? rem_r[POS_W-1:0] : step_piece;
  end

  assign rem_after = rem_r - ULEN_W'(step);

  // Step the address without a 64-bit add, because a segment ends at most on its page end
  assign addr_low_nxt = {1'b0, addr_r[PAGE_W-1:0]} + step[PAGE_W:0];
  assign page_inc = addr_r[ADDR_W-1:PAGE_W] + 1'b1;
  assign block_pos_nxt = block_pos_r + step;

  // Walk units, extents and segments
  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      state_r <= S_IDLE;
      ext_left_r <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (i_done_valid) begin
            ext_left_r <= i_done.ext_count;
            if (i_done.stream) begin
              state_r <= S_LOAD;
            end else if (i_done.err) begin
              state_r <= (i_done.ext_count != '0) ? S_DRAIN : S_ERR;
            end else begin
              state_r <= S_LOAD;
            end
          end
        end
        S_LOAD: begin
          if (i_ext_valid) begin
            state_r <= i_ext.fail ? S_ERR : S_EMIT;
          end
        end
        S_EMIT: begin
          if (emit && extent_end) begin
            if (last_r) begin
              state_r <= S_IDLE;
            end else if (i_ext_valid) begin
              state_r <= i_ext.fail ? S_ERR : S_EMIT;
            end else begin
              state_r <= S_LOAD;
            end
          end
        end
        S_DRAIN: begin
          if (ext_left_r == '0) begin
            state_r <= S_ERR;
          end else if (i_ext_valid) begin
            ext_left_r <= ext_left_r - 1'b1;
          end
        end
        S_ERR: begin
          if (raise) begin
            state_r <= S_CLOSE;
          end
        end
        S_CLOSE: begin
          if (close) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Track the position within the unit
  always_ff @(posedge clk) begin
    if (state_r == S_IDLE && i_done_valid) begin
      unit_r <= i_done;
      block_r <= '0;
      block_pos_r <= '0;
      data_pos_r <= '0;
      meta_pos_r <= '0;
    end
    if (emit) begin
      addr_r <= {
        addr_low_nxt[PAGE_W] ? page_inc : addr_r[ADDR_W-1:PAGE_W], addr_low_nxt[PAGE_W-1:0]
      };
      rem_r <= rem_after;
      if (meta_r) begin
        meta_pos_r <= meta_pos_r + step;
      end else begin
        data_pos_r <= data_pos_r + step;
        if (block_pos_nxt == block_bytes + META_BYTES) begin
          block_r <= block_r + 1'b1;
          block_pos_r <= '0;
        end else begin
          block_pos_r <= block_pos_nxt;
        end
      end
    end
    if (ext_load) begin
      addr_r <= i_ext.addr;
      rem_r <= i_ext.len;
      bucket_r <= i_ext.bucket;
      meta_r <= i_ext.meta;
      last_r <= i_ext.last;
      if (i_ext.fail) begin
        unit_r.status <= status_t'(i_ext.addr[$bits(status_t)-1:0]);
      end
    end
  end

  // Queue segments, and close every error unit with a bucket segment that ends it
  // The closing segment follows the unit's error, so the scheduler knows the unit
  // failed before the DMA reports it. It moves no data.
  always_comb begin
    out_seg = '{
        c2h: unit_r.c2h,
        bucket: bucket_r,
        addr: addr_r,
        len: SEG_LEN_W'(step),
        slot: unit_r.slot,
        slot_off: slot_off,
        tag: unit_r.tag,
        last: extent_end && last_r
    };
    if (state_r == S_CLOSE) begin
      out_seg.bucket = 1'b1;
      out_seg.addr = '0;
      out_seg.len = SEG_LEN_W'(1);
      out_seg.slot_off = '0;
      out_seg.last = 1'b1;
    end
  end

  assign out_push = emit || close;

  bnv_fifo #(
      .WIDTH($bits(seg_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(drop_r),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_seg),
      .o_valid(o_seg_valid),
      .i_ready(i_seg_ready),
      .o_data (o_seg),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hold each unit error until taken
  always_ff @(posedge clk) begin
    if (!rst_n || drop_r) begin
      xerr_valid_r <= 1'b0;
    end else if (raise) begin
      xerr_valid_r <= 1'b1;
    end else if (i_xerr_ready) begin
      xerr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (raise) begin
      xerr_r <= '{tag: unit_r.tag, slot: unit_r.slot, status: unit_r.status};
    end
  end

  assign o_xerr_valid = xerr_valid_r;
  assign o_xerr = xerr_r;
  assign o_busy = (state_r != S_IDLE) || o_seg_valid || xerr_valid_r;

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_done_ready && !o_ext_ready);
  a_seg_hold :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r)
                   o_seg_valid && !i_seg_ready |=> o_seg_valid && $stable(
      o_seg
  ));
  a_xerr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r)
                   o_xerr_valid && !i_xerr_ready |=> o_xerr_valid && $stable(
      o_xerr
  ));
  a_unit_has_extents :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_r == S_IDLE && i_done_valid && !i_done.err && !i_done.stream |->
                   i_done.ext_count != '0);
  a_no_empty_extent :
  assert property (@(posedge clk) disable iff (!rst_n) ext_load && !i_ext.fail |-> i_ext.len != '0);
  a_fail_streamed :
  assert property (@(posedge clk) disable iff (!rst_n) ext_load && i_ext.fail |-> unit_r.err == 1'b0);
  a_close_after_error :
  assert property (@(posedge clk) disable iff (!rst_n || drop_r) close |-> !o_xerr_valid);
  a_segment_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit && !bucket_r |-> ({1'b0, addr_r[PAGE_W-1:0]} + step) <= PAGE_BYTES);
  a_step_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> step != '0);
`endif

endmodule
