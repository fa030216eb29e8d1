// Back-end read data path

module bnv_be_rd_path
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter bit PI_EN = 1'b1,
    parameter int unsigned SLOTS = NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Unit contexts written at bind
    input logic                  i_bind_valid,
    // Slot bits past SLOTS are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [SLOT_W-1:0] i_bind_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input unit_dp_t              i_bind_dp,

    // Back-end read beats
    input  logic      i_be_rdata_valid,
    output logic      o_be_rdata_ready,
    input  be_rbeat_t i_be_rdata,

    // Fill work
    input  logic  i_fill_valid,
    output logic  o_fill_ready,
    input  work_t i_fill,

    // Slot state
    input logic [SLOTS-1:0]            i_rd_out,
    input logic [SLOTS-1:0]            i_fenced,
    input logic [SLOTS-1:0][GEN_W-1:0] i_gen,

    // Unit events
    output logic                   o_rd_first_valid,
    output logic      [SLOT_W-1:0] o_rd_first_slot,
    output logic                   o_rd_last_valid,
    output logic      [SLOT_W-1:0] o_rd_last_slot,
    output logic                   o_rd_st_valid,
    output slot_evt_t              o_rd_st,
    output logic                   o_rd_done_valid,
    output logic      [SLOT_W-1:0] o_rd_done_slot,
    output logic                   o_cmp_done_valid,
    output slot_evt_t              o_cmp_done,
    output logic                   o_rdpi_valid,
    output slot_evt_t              o_rdpi,

    // Data buffer
    output logic                 o_bwr_valid,
    input  logic                 i_bwr_ready,
    output buf_wr_t              o_bwr,
    output logic                 o_crd_valid,
    input  logic                 i_crd_ready,
    output buf_rd_t              o_crd,
    input  logic                 i_crd_rvalid,
    input  logic    [DATA_W-1:0] i_crd_rdata,

    output logic o_stale_data,
    output logic o_idle
);

  localparam int unsigned SLOT_IW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned SIDE_DEPTH = 4;
  localparam int unsigned CMP_DEPTH = 4;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = DATA_W / LANES;

  // Unit record handed from the fill stage to the slot stage
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    cls_e                  cls;
    logic [BEAT_IDX_W-1:0] data_beats;
    logic [LANES-1:0]      meta_lanes0;
    logic [LANES-1:0]      meta_lanes1;
  } side_t;

  // Beat waiting for its slot word
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [DATA_W-1:0] data;
    logic [LANES-1:0]  lanes;
    logic              last;
  } cmp_t;

  // Beat entering the fill stage
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [GEN_W-1:0]       gen;
    logic [DATA_W-1:0]      data;
    logic                   last;
    logic [UNIT_MASK_W-1:0] nodata;
    logic                   fill;
  } in_beat_t;

  // Source select
  logic [SLOT_IW-1:0] be_slot;
  logic be_pass;
  logic be_fenced;
  logic be_drop;
  logic be_take;
  logic be_busy_r;
  logic fill_busy_r;
  logic [SLOT_W-1:0] fill_slot_r;
  logic [GEN_W-1:0] fill_gen_r;
  logic [BEAT_IDX_W-1:0] fill_count_r;
  logic [BEAT_IDX_W-1:0] fill_total_r;
  logic fill_start;
  logic fill_beat;
  logic in_valid;
  in_beat_t in_beat;
  logic stale_r;
  logic rd_last_r;
  logic [SLOT_W-1:0] rd_last_slot_r;

  // Fill stage
  logic r1_valid_r;
  logic r1_ready;
  in_beat_t r1_r;
  // Metadata presence comes with each beat count
  /* verilator lint_off UNUSEDSIGNAL */
  unit_dp_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r1_mid_r;
  logic r1_ctx_sent_r;
  logic [BEAT_IDX_W-1:0] r1_index_r;
  logic [BEAT_IDX_W-1:0] r1_data_beats;
  logic r1_meta;
  logic [UNIT_MASK_W-1:0] r1_valid_blocks;
  logic [UNIT_MASK_W-1:0] r1_fill_mask;
  logic [DATA_W-1:0] r1_data;
  logic [LANE_W-1:0] data_pattern;
  logic [LANE_W-1:0] meta_pattern;
  logic r1_dulbe_r;
  logic r1_dulbe_now;
  side_t side_in;
  logic side_ready;
  logic side_valid;
  side_t side_out;

  // Protection engine handshakes
  logic pi_ctx_valid;
  logic pi_ctx_ready;
  pi_ctx_t pi_ctx;
  logic pi_in_valid;
  logic pi_in_ready;
  be_wbeat_t pi_in;
  logic pi_out_valid;
  logic pi_out_ready;
  // Slot and generation travel in the unit record
  /* verilator lint_off UNUSEDSIGNAL */
  be_wbeat_t pi_out;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot stage
  logic [WORD_W-1:0] word_r;
  logic [LANES-1:0] out_lanes;
  logic out_meta;
  logic out_take;
  logic cmp_push;
  logic cmp_ready;
  logic cmp_valid;
  cmp_t cmp_in;
  cmp_t cmp_head;
  logic cmp_mismatch_r;
  logic cmp_lane_diff;
  logic rd_done_r;
  logic [SLOT_W-1:0] rd_done_slot_r;
  logic cmp_done_r;
  slot_evt_t cmp_done_evt_r;

  // Check slot and generation of each back-end beat
  assign be_slot = SLOT_IW'(i_be_rdata.slot);
  assign be_pass = i_rd_out[be_slot] && (i_gen[be_slot] == i_be_rdata.gen);
  assign be_fenced = i_fenced[be_slot] && (i_gen[be_slot] == i_be_rdata.gen);
  assign be_drop = i_be_rdata_valid && !be_pass;
  assign be_take = i_be_rdata_valid && be_pass && !fill_busy_r && r1_ready;
  assign o_be_rdata_ready = be_drop || (be_pass && !fill_busy_r && r1_ready);

  // Start a fill unit only between back-end units
  assign fill_start = i_fill_valid && !fill_busy_r && !be_busy_r && !(i_be_rdata_valid && be_pass);
  assign o_fill_ready = fill_start;
  assign fill_beat = fill_busy_r && r1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      be_busy_r   <= 1'b0;
      fill_busy_r <= 1'b0;
    end else begin
      if (be_take) begin
        be_busy_r <= !i_be_rdata.last;
      end
      if (fill_start) begin
        fill_busy_r <= 1'b1;
      end else if (fill_beat && (fill_count_r == fill_total_r)) begin
        fill_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_start) begin
      fill_slot_r <= i_fill.slot;
      fill_gen_r <= i_fill.gen;
      fill_count_r <= '0;
      fill_total_r <= data_beats(
          i_fill.nblocks, i_fill.lbads4k
      ) + BEAT_IDX_W'(meta_beats(
          i_fill.nblocks, i_fill.lbads4k, i_fill.meta8
      )) - 1'b1;
    end else if (fill_beat) begin
      fill_count_r <= fill_count_r + 1'b1;
    end
  end

  always_comb begin
    in_valid = be_take || fill_beat;
    if (fill_busy_r) begin
      in_beat.slot = fill_slot_r;
      in_beat.gen = fill_gen_r;
      in_beat.data = '0;
      in_beat.last = (fill_count_r == fill_total_r);
      in_beat.nodata = '1;
      in_beat.fill = 1'b1;
    end else begin
      in_beat.slot = i_be_rdata.slot;
      in_beat.gen = i_be_rdata.gen;
      in_beat.data = i_be_rdata.data;
      in_beat.last = i_be_rdata.last;
      in_beat.nodata = i_be_rdata.nodata;
      in_beat.fill = 1'b0;
    end
  end

  // Report stale beats and the end of each back-end unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_r   <= 1'b0;
      rd_last_r <= 1'b0;
    end else begin
      stale_r   <= be_drop && !be_fenced;
      rd_last_r <= be_take && i_be_rdata.last;
    end
  end

  always_ff @(posedge clk) begin
    if (be_take) begin
      rd_last_slot_r <= i_be_rdata.slot;
    end
  end

  assign o_stale_data = stale_r;
  assign o_rd_last_valid = rd_last_r;
  // The first beat is reported at once, so a timeout in the same cycle sees it
  assign o_rd_first_valid = be_take && !be_busy_r;
  assign o_rd_first_slot = i_be_rdata.slot;
  assign o_rd_last_slot = rd_last_slot_r;

  // Unit context, read with every beat
  bnv_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(unit_dp_t)),
      .MACRO(1'b1)
  ) u_ctx_ram (
      .clk    (clk),
      .i_we   (i_bind_valid),
      .i_waddr(SLOT_IW'(i_bind_slot)),
      .i_wdata(i_bind_dp),
      .i_re   (in_valid),
      .i_raddr(SLOT_IW'(in_beat.slot)),
      .o_rdata(ctx)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_r <= 1'b0;
    end else if (r1_ready) begin
      r1_valid_r <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      r1_r <= in_beat;
    end
  end

  // Replace deallocated and missing blocks with the fill pattern
  assign r1_data_beats = data_beats(ctx.nblocks, ctx.lbads4k);
  assign r1_meta = (r1_index_r >= r1_data_beats);
  assign r1_valid_blocks = block_mask(ctx.nblocks);
  assign r1_fill_mask = (r1_r.fill ? '1 : (ctx.dealloc | r1_r.nodata)) & r1_valid_blocks;
  assign data_pattern = (ctx.drb == 3'b010) ? '1 : '0;
  assign meta_pattern = (ctx.pi_type != 2'd0) ? '1 : data_pattern;

  always_comb begin
    r1_data = r1_r.data;
    if (!r1_meta) begin
      if (ctx.lbads4k ? r1_fill_mask[0] : r1_fill_mask[r1_index_r[6:4]]) begin
        r1_data = {LANES{data_pattern}};
      end
    end else if (ctx.lbads4k) begin
      if (r1_fill_mask[0]) begin
        r1_data[LANE_W-1:0] = meta_pattern;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (r1_fill_mask[{r1_index_r[0], 2'(l)}]) begin
          r1_data[l*LANE_W+:LANE_W] = meta_pattern;
        end
      end
    end
  end

  // Missing blocks count as deallocated under DULBE
  assign r1_dulbe_now = ctx.dulbe && !r1_r.fill && ((r1_r.nodata & r1_valid_blocks) != '0);

  // Unit record for the slot stage
  always_comb begin
    side_in.slot = r1_r.slot;
    side_in.cls = ctx.cls;
    side_in.data_beats = r1_data_beats;
    for (int l = 0; l < LANES; l++) begin
      side_in.meta_lanes0[l] = ctx.lbads4k ? (l == 0) : r1_valid_blocks[l];
      side_in.meta_lanes1[l] = ctx.lbads4k ? 1'b0 : r1_valid_blocks[LANES+l];
    end
    if (ctx.pract && (ctx.pi_type != 2'd0)) begin
      side_in.meta_lanes0 = '0;
      side_in.meta_lanes1 = '0;
    end
  end

  bnv_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(pi_ctx_valid && pi_ctx_ready),
      .o_ready(side_ready),
      .i_data (side_in),
      .o_valid(side_valid),
      .i_ready(out_take && pi_out.last),
      .o_data (side_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Send the unit context ahead of its first beat
  always_comb begin
    pi_ctx.slot = r1_r.slot;
    pi_ctx.mode = ((ctx.pi_type != 2'd0) && (ctx.prchk != 3'd0)) ? PI_CHECK : PI_PASS;
    pi_ctx.pi_type = ctx.pi_type;
    pi_ctx.lbads4k = ctx.lbads4k;
    pi_ctx.nblocks = ctx.nblocks;
    pi_ctx.prchk = ctx.prchk;
    pi_ctx.reftag = ctx.reftag;
    pi_ctx.apptag = ctx.apptag;
    pi_ctx.appmask = ctx.appmask;
    pi_ctx.skip = r1_fill_mask;
  end

  assign pi_ctx_valid = r1_valid_r && !r1_mid_r && !r1_ctx_sent_r && side_ready;
  assign pi_in_valid = r1_valid_r && (r1_mid_r || r1_ctx_sent_r);
  assign r1_ready = !r1_valid_r || (pi_in_valid && pi_in_ready);

  always_comb begin
    pi_in.slot = r1_r.slot;
    pi_in.gen = r1_r.gen;
    pi_in.data = r1_data;
    pi_in.last = r1_r.last;
    pi_in.poison = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_mid_r <= 1'b0;
      r1_ctx_sent_r <= 1'b0;
      r1_index_r <= '0;
      r1_dulbe_r <= 1'b0;
    end else begin
      if (pi_ctx_valid && pi_ctx_ready) begin
        r1_ctx_sent_r <= 1'b1;
      end
      if (pi_in_valid && pi_in_ready) begin
        r1_mid_r   <= !r1_r.last;
        r1_index_r <= r1_r.last ? '0 : r1_index_r + 1'b1;
        r1_dulbe_r <= r1_r.last ? 1'b0 : (r1_dulbe_r || r1_dulbe_now);
        if (r1_r.last) begin
          r1_ctx_sent_r <= 1'b0;
        end
      end
    end
  end

  // Report Deallocated or Unwritten Logical Block Error at the end of the unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_rd_st_valid <= 1'b0;
    end else begin
      o_rd_st_valid <= pi_in_valid && pi_in_ready && r1_r.last && (r1_dulbe_r || r1_dulbe_now);
    end
  end

  always_ff @(posedge clk) begin
    if (pi_in_valid && pi_in_ready) begin
      o_rd_st.slot   <= r1_r.slot;
      o_rd_st.status <= ST_DEALLOCATED;
    end
  end

  // Check protection information, or pass beats straight on
  if (PI_EN) begin : g_pi
    bnv_pi_rd u_pi_rd (
        .clk         (clk),
        .rst_n       (rst_n),
        .i_ctx_valid (pi_ctx_valid),
        .o_ctx_ready (pi_ctx_ready),
        .i_ctx       (pi_ctx),
        .i_beat_valid(pi_in_valid),
        .o_beat_ready(pi_in_ready),
        .i_beat      (pi_in),
        .o_beat_valid(pi_out_valid),
        .i_beat_ready(pi_out_ready),
        .o_beat      (pi_out),
        .o_res_valid (o_rdpi_valid),
        .i_res_ready (1'b1),
        .o_res       (o_rdpi)
    );
  end else begin : g_no_pi
    // The context has no consumer without the protection engine
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ctx;
    assign unused_ctx = ^{pi_ctx_valid, pi_ctx};
    /* verilator lint_on UNUSEDSIGNAL */
    assign pi_ctx_ready = 1'b1;
    assign pi_out_valid = pi_in_valid;
    assign pi_in_ready = pi_out_ready;
    assign pi_out = pi_in;
    assign o_rdpi_valid = 1'b0;
    assign o_rdpi = '0;
  end

  // Place beats in the slot, compare them, or drop them for Verify
  assign out_meta  = (word_r >= WORD_W'(META_WORD_BASE));
  assign out_lanes = !out_meta ? '1 : (word_r[0] ? side_out.meta_lanes1 : side_out.meta_lanes0);

  always_comb begin
    o_bwr_valid  = 1'b0;
    o_crd_valid  = 1'b0;
    pi_out_ready = 1'b0;
    unique case (side_out.cls)
      CLS_READ: begin
        o_bwr_valid  = pi_out_valid && side_valid;
        pi_out_ready = i_bwr_ready && side_valid;
      end
      CLS_COMPARE: begin
        o_crd_valid  = pi_out_valid && side_valid && cmp_ready;
        pi_out_ready = i_crd_ready && side_valid && cmp_ready;
      end
      default: begin
        pi_out_ready = side_valid;
      end
    endcase
  end

  assign out_take = pi_out_valid && pi_out_ready;

  always_comb begin
    o_bwr.slot = side_out.slot;
    o_bwr.word = word_r;
    o_bwr.data = pi_out.data;
    o_bwr.last = pi_out.last;
    o_crd.slot = side_out.slot;
    o_crd.word = word_r;
  end

  // Data words from 0, metadata words from the metadata base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_r <= '0;
    end else if (out_take) begin
      if (pi_out.last) begin
        word_r <= '0;
      end else if (word_r == WORD_W'(side_out.data_beats - 1'b1)) begin
        word_r <= WORD_W'(META_WORD_BASE);
      end else begin
        word_r <= word_r + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_done_r <= 1'b0;
    end else begin
      rd_done_r <= out_take && pi_out.last && (side_out.cls != CLS_COMPARE);
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      rd_done_slot_r <= side_out.slot;
    end
  end

  assign o_rd_done_valid = rd_done_r;
  assign o_rd_done_slot = rd_done_slot_r;

  // Compare engine
  assign cmp_push = o_crd_valid && i_crd_ready;
  assign cmp_in.slot = side_out.slot;
  assign cmp_in.data = pi_out.data;
  assign cmp_in.lanes = out_lanes;
  assign cmp_in.last = pi_out.last;

  bnv_fifo #(
      .WIDTH($bits(cmp_t)),
      .DEPTH(CMP_DEPTH)
  ) u_cmp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(cmp_push),
      .o_ready(cmp_ready),
      .i_data (cmp_in),
      .o_valid(cmp_valid),
      .i_ready(i_crd_rvalid),
      .o_data (cmp_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    cmp_lane_diff = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (cmp_head.lanes[l] &&
          (cmp_head.data[l*LANE_W+:LANE_W] != i_crd_rdata[l*LANE_W+:LANE_W])) begin
        cmp_lane_diff = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_mismatch_r <= 1'b0;
      cmp_done_r <= 1'b0;
    end else begin
      cmp_done_r <= i_crd_rvalid && cmp_head.last;
      if (i_crd_rvalid) begin
        cmp_mismatch_r <= cmp_head.last ? 1'b0 : (cmp_mismatch_r || cmp_lane_diff);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_crd_rvalid) begin
      cmp_done_evt_r.slot   <= cmp_head.slot;
      cmp_done_evt_r.status <= (cmp_mismatch_r || cmp_lane_diff) ? ST_COMPARE_FAILURE : ST_SUCCESS;
    end
  end

  assign o_cmp_done_valid = cmp_done_r;
  assign o_cmp_done = cmp_done_evt_r;

  assign o_idle = !be_busy_r && !fill_busy_r && !r1_valid_r && !side_valid && !cmp_valid;

`ifndef SYNTHESIS
  a_bwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_bwr_valid && !i_bwr_ready |=> o_bwr_valid && $stable(
      o_bwr
  ));
  a_crd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_crd_valid && !i_crd_ready |=> o_crd_valid && $stable(
      o_crd
  ));
  // Check every take against its handshake, in both directions for the slot stage
  a_be_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_be_rdata_valid && o_be_rdata_ready) == (be_take || be_drop));
  a_side_push :
  assert property (@(posedge clk) disable iff (!rst_n) pi_ctx_valid && pi_ctx_ready |-> side_ready);
  a_bwr_take :
  assert property (@(posedge clk) disable iff (!rst_n) o_bwr_valid && i_bwr_ready |-> out_take);
  a_crd_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_crd_valid && i_crd_ready |-> out_take && cmp_ready);
  a_out_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_take |-> ((side_out.cls == CLS_READ) ? (o_bwr_valid && i_bwr_ready) :
                                 (side_out.cls == CLS_COMPARE) ? (o_crd_valid && i_crd_ready) : 1'b1));
  a_crd_return :
  assert property (@(posedge clk) disable iff (!rst_n) i_crd_rvalid |-> cmp_valid);
  a_side_present :
  assert property (@(posedge clk) disable iff (!rst_n) pi_out_valid |-> side_valid);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(be_take && fill_beat));
  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_take |-> word_r < WORD_W'(META_WORD_BASE + SLOT_META_WORDS));
`endif

endmodule
