// Placement merge entries

module bnv_dma_merge
  import bnv_pkg::*;
#(
    parameter  int unsigned SLOTS    = NUM_SLOTS,
    parameter  int unsigned ENTRIES  = 16,
    parameter  int unsigned WQ_DEPTH = 4,
    localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic i_clear,

    // Partly covered words of the next segment
    input logic [SLOT_W-1:0] i_seg_slot,
    input logic i_seg_bucket,
    input logic [WORD_W-1:0] i_first_word,
    input logic [WORD_W-1:0] i_final_word,
    input logic i_first_partial,
    input logic i_final_partial,
    output logic o_seg_fits,
    input logic i_seg_pop,

    // Placed words
    output logic o_step_room,
    input logic i_step_valid,
    input logic [SLOT_W-1:0] i_step_slot,
    input logic [WORD_W-1:0] i_step_word,
    input logic [DATA_W-1:0] i_step_data,
    input logic [DATA_W/8-1:0] i_step_mask,

    // Flush of a finished unit
    input logic i_flush_active,
    input logic [SLOT_W-1:0] i_flush_slot,
    input logic [TAG_W-1:0] i_flush_tag,
    input logic i_flush_err,
    output logic o_flush_end,

    // Write queue
    input logic [WQ_CNT_W-1:0] i_wq_count,
    output logic o_wq_push,
    output logic o_wq_marker,
    output logic [SLOT_W-1:0] o_wq_slot,
    output logic [WORD_W-1:0] o_wq_word,
    output logic [DATA_W-1:0] o_wq_data,
    output logic [TAG_W-1:0] o_wq_tag,
    output logic o_wq_err,

    output logic o_idle
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned BYTES = DATA_W / 8;

  typedef enum logic [1:0] {
    OP_STEP   = 2'd0,
    OP_FLUSH  = 2'd1,
    OP_MARKER = 2'd2
  } op_e;

  // Entry tags and byte masks in flops, data in the RAM
  logic [ENTRIES-1:0] valid_r;
  logic [SLOT_IDX_W-1:0] slot_r[ENTRIES];
  logic [WORD_W-1:0] word_r[ENTRIES];
  logic [BYTES-1:0] mask_r[ENTRIES];

  // Allocation
  logic first_hit;
  logic final_hit;
  logic first_need;
  logic final_need;
  logic [ENTRY_W-1:0] free_first;
  logic [ENTRY_W-1:0] free_second;
  logic [1:0] free_count;
  logic [ENTRY_W-1:0] final_entry;

  // Lookup stage
  logic room;
  logic [ENTRIES-1:0] step_hit;
  logic [ENTRY_W-1:0] step_entry;
  logic flush_go;
  logic [ENTRIES-1:0] flush_match;
  logic flush_found;
  logic [ENTRY_W-1:0] flush_entry;
  logic look_valid;
  logic [ENTRY_W-1:0] look_entry;

  // Merge stage
  logic d_valid_r;
  op_e d_op_r;
  logic [ENTRY_W-1:0] d_entry_r;
  logic [SLOT_W-1:0] d_slot_r;
  logic [WORD_W-1:0] d_word_r;
  logic [DATA_W-1:0] d_data_r;
  logic [BYTES-1:0] d_mask_r;
  logic [TAG_W-1:0] d_tag_r;
  logic d_err_r;
  logic [DATA_W-1:0] ram_rdata;
  logic [DATA_W-1:0] entry_data;
  logic [BYTES-1:0] entry_mask;
  logic bypass_r;
  logic [DATA_W-1:0] bypass_data_r;
  logic [BYTES-1:0] merged_mask;
  logic [DATA_W-1:0] merged_data;
  logic [DATA_W-1:0] flush_data;
  logic d_step;
  logic step_partial;
  logic step_full;
  logic entry_write;
  logic entry_free;

  // Look up the partly covered words of the next segment
  always_comb begin
    first_hit = 1'b0;
    final_hit = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e] && slot_r[e] == SLOT_IDX_W'(i_seg_slot)) begin
        if (word_r[e] == i_first_word) begin
          first_hit = 1'b1;
        end
        if (word_r[e] == i_final_word) begin
          final_hit = 1'b1;
        end
      end
    end
    first_need = i_first_partial && !first_hit && !i_seg_bucket;
    final_need = i_final_partial && !final_hit && !i_seg_bucket;
  end

  // Pick up to two free entries
  always_comb begin
    free_first  = '0;
    free_second = '0;
    free_count  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        free_second = free_first;
        free_first  = ENTRY_W'(e);
        free_count  = (free_count == 2'd2) ? 2'd2 : free_count + 1'b1;
      end
    end
  end

  assign o_seg_fits = (2'(first_need) + 2'(final_need) <= free_count);
  assign final_entry = first_need ? free_second : free_first;

  // Leave room in the write queue for the word in the merge stage
  assign room = (WQ_CNT_W'(d_valid_r) + i_wq_count) < WQ_CNT_W'(WQ_DEPTH);
  assign o_step_room = room;

  // Find the entry of a placed word
  always_comb begin
    step_entry = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      step_hit[e] = valid_r[e] && slot_r[e] == SLOT_IDX_W'(i_step_slot) && word_r[e] == i_step_word;
      if (step_hit[e]) begin
        step_entry = ENTRY_W'(e);
      end
    end
  end

  // Find the next open word of a finished unit, past the one leaving now
  always_comb begin
    flush_go = i_flush_active && room;
    flush_found = 1'b0;
    flush_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      flush_match[e] = valid_r[e] && slot_r[e] == SLOT_IDX_W'(i_flush_slot) &&
          !(entry_free && d_entry_r == ENTRY_W'(e));
      if (flush_match[e]) begin
        flush_found = 1'b1;
        flush_entry = ENTRY_W'(e);
      end
    end
  end

  assign o_flush_end = flush_go && !flush_found;
  assign look_valid  = i_step_valid || (flush_go && flush_found);
  assign look_entry  = i_step_valid ? step_entry : flush_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid_r <= 1'b0;
      d_op_r <= OP_STEP;
    end else begin
      d_valid_r <= i_step_valid || flush_go;
      if (i_step_valid) begin
        d_op_r <= OP_STEP;
      end else if (flush_go) begin
        d_op_r <= flush_found ? OP_FLUSH : OP_MARKER;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_step_valid) begin
      d_entry_r <= step_entry;
      d_slot_r  <= i_step_slot;
      d_word_r  <= i_step_word;
      d_data_r  <= i_step_data;
      d_mask_r  <= i_step_mask;
    end else if (flush_go) begin
      d_entry_r <= flush_entry;
      d_slot_r  <= i_flush_slot;
      d_word_r  <= word_r[flush_entry];
      d_tag_r   <= i_flush_tag;
      d_err_r   <= i_flush_err;
    end
  end

  // Entry data
  bnv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk    (clk),
      .i_we   (entry_write),
      .i_waddr(d_entry_r),
      .i_wdata(merged_data),
      .i_re   (look_valid),
      .i_raddr(look_entry),
      .o_rdata(ram_rdata)
  );

  // Take a write made in the cycle of the read from a register, because the RAM returns the old word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_r <= 1'b0;
    end else begin
      bypass_r <= look_valid && entry_write && (look_entry == d_entry_r);
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write) begin
      bypass_data_r <= merged_data;
    end
  end

  // Merge the placed bytes into the entry
  always_comb begin
    entry_data = bypass_r ? bypass_data_r : ram_rdata;
    entry_mask = mask_r[d_entry_r];
    d_step = d_valid_r && (d_op_r == OP_STEP);
    merged_mask = entry_mask | d_mask_r;
    for (int j = 0; j < BYTES; j++) begin
      merged_data[8*j+:8] = d_mask_r[j] ? d_data_r[8*j+:8] : entry_data[8*j+:8];
      flush_data[8*j+:8]  = entry_mask[j] ? entry_data[8*j+:8] : 8'd0;
    end
    step_partial = (d_mask_r != '0) && (d_mask_r != '1);
    step_full = (d_mask_r == '1) || (step_partial && merged_mask == '1);
    entry_write = d_step && step_partial && !step_full;
    entry_free = d_valid_r && ((d_op_r == OP_FLUSH) || (d_step && step_partial && step_full));
  end

  // Queue a whole word, an open word of a finished unit or the unit marker
  always_comb begin
    o_wq_push   = d_valid_r && (d_op_r != OP_STEP || step_full);
    o_wq_marker = (d_op_r == OP_MARKER);
    o_wq_slot   = d_slot_r;
    o_wq_word   = (d_op_r == OP_MARKER) ? '0 : d_word_r;
    o_wq_tag    = (d_op_r == OP_MARKER) ? d_tag_r : '0;
    o_wq_err    = (d_op_r == OP_MARKER) && d_err_r;
    case (d_op_r)
      OP_FLUSH: o_wq_data = flush_data;
      OP_STEP:  o_wq_data = (d_mask_r == '1) ? d_data_r : merged_data;
      default:  o_wq_data = '0;
    endcase
  end

  // Update entries
  // A clear drops words of units whose segments stopped arriving
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      if (entry_free) begin
        valid_r[d_entry_r] <= 1'b0;
      end
      if (i_seg_pop && first_need) begin
        valid_r[free_first] <= 1'b1;
      end
      if (i_seg_pop && final_need) begin
        valid_r[final_entry] <= 1'b1;
      end
    end
  end

  // Open new entries last, so that they win over a late write to a cleared entry
  always_ff @(posedge clk) begin
    if (entry_write) begin
      mask_r[d_entry_r] <= merged_mask;
    end
    if (i_seg_pop && first_need) begin
      slot_r[free_first] <= SLOT_IDX_W'(i_seg_slot);
      word_r[free_first] <= i_first_word;
      mask_r[free_first] <= '0;
    end
    if (i_seg_pop && final_need) begin
      slot_r[final_entry] <= SLOT_IDX_W'(i_seg_slot);
      word_r[final_entry] <= i_final_word;
      mask_r[final_entry] <= '0;
    end
  end

  assign o_idle = !d_valid_r;

`ifndef SYNTHESIS
  // Mirror of the entry data, to check the RAM and the bypass
  logic [DATA_W-1:0] mirror_r[ENTRIES];
  logic [DATA_W-1:0] mirror_bits;

  always_comb begin
    for (int j = 0; j < BYTES; j++) begin
      mirror_bits[8*j+:8] = {8{entry_mask[j]}};
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write) begin
      mirror_r[d_entry_r] <= merged_data;
    end
  end

  a_seg_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_seg_pop |-> 32'(i_seg_slot) < SLOTS);
  a_partial_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_step_valid && (i_step_mask != '0) && (i_step_mask != '1) |-> $onehot(
      step_hit
  ));
  a_merge_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_step && step_partial |-> (entry_mask & d_mask_r) == '0);
  a_entry_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_valid_r && (d_op_r != OP_MARKER) && (d_op_r == OP_FLUSH || step_partial) |->
                   ((entry_data ^ mirror_r[d_entry_r]) & mirror_bits) == '0);
  a_step_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) i_step_valid |-> !i_flush_active);
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) (i_step_valid || flush_go) |-> room);
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) o_wq_push |-> i_wq_count < WQ_CNT_W'(WQ_DEPTH));
`endif

endmodule
