// Bitmap cache tag stage

module bnv_trk_probe
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    // Operation at the head of the cache queue
    // Only the kind, block, level and line fields are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input cop_t i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_top_bit,
    input logic i_top_busy,

    // Tags
    input logic [CACHE_LINES-1:0]                 i_tag_valid,
    input logic [CACHE_LINES-1:0]                 i_tag_dirty,
    input logic [CACHE_LINES-1:0][           1:0] i_tag_level,
    input logic [CACHE_LINES-1:0][LINE_IDX_W-1:0] i_tag_line,
    input logic [ CACHE_SETS-1:0][     WAY_W-1:0] i_victim_ptr,

    // Line state
    input logic [CACHE_LINES-1:0] i_fill_out,
    input logic [CACHE_LINES-1:0] i_held,
    input logic [CACHE_LINES-1:0] i_write_lines,
    input logic [CACHE_LINES-1:0] i_no_evict,

    // Lines of the operation
    output logic [2:0]              o_use,
    output logic [2:0][CLINE_W-1:0] o_cline,
    output logic [2:0]              o_wait,
    output logic                    o_hazard,

    // First missing line and its victim
    output logic                  o_alloc_need,
    output logic [           1:0] o_alloc_level,
    output logic [     SET_W-1:0] o_alloc_set,
    output logic [LINE_IDX_W-1:0] o_alloc_line,
    output logic                  o_victim_found,
    output logic [     WAY_W-1:0] o_victim_way,
    output logic                  o_victim_dirty
);

  logic [2:0][LINE_IDX_W-1:0] line;
  logic [2:0][SET_W-1:0] set;
  logic [2:0] hit;
  logic [2:0] miss;

  // Compare three sets
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      line[l] = op_line(i_op, 2'(l));
      set[l] = set_of(2'(l), line[l]);
      hit[l] = 1'b0;
      o_cline[l] = {set[l], WAY_W'(0)};
      for (int w = 0; w < CACHE_WAYS; w++) begin
        logic [CLINE_W-1:0] idx;
        idx = {set[l], WAY_W'(w)};
        if (i_tag_valid[idx] && (i_tag_level[idx] == 2'(l)) && (i_tag_line[idx] == line[l])) begin
          hit[l] = 1'b1;
          o_cline[l] = idx;
        end
      end
    end
  end

  // A lookup under a cleared level 3 bit needs no line unless its level 2 line is cached
  always_comb begin
    case (i_op.kind)
      POP_LOOKUP: o_use = (i_top_bit || hit[2]) ? 3'b111 : 3'b000;
      POP_MARK: o_use = 3'b111;
      POP_STEP: o_use = (i_op.level == 2'd3) ? 3'b000 : (3'b001 << i_op.level);
      default: o_use = 3'b000;
    endcase
  end

  // Wait for fills, parked operations and writes in flight
  always_comb begin
    o_hazard = 1'b0;
    for (int l = 0; l < 3; l++) begin
      miss[l]   = o_use[l] && !hit[l];
      o_wait[l] = o_use[l] && hit[l] && (i_fill_out[o_cline[l]] || i_held[o_cline[l]]);
      if (o_use[l] && hit[l] && i_write_lines[o_cline[l]]) begin
        o_hazard = 1'b1;
      end
    end
    // Level 3 decides which lines a lookup reads and whether a mark reads DRAM
    if (((i_op.kind == POP_LOOKUP) || (i_op.kind == POP_MARK)) && i_top_busy) begin
      o_hazard = 1'b1;
    end
  end

  // Allocate one missing line a cycle
  always_comb begin
    o_alloc_level = 2'd0;
    o_alloc_need  = 1'b0;
    for (int l = 2; l >= 0; l--) begin
      if (miss[l]) begin
        o_alloc_level = 2'(l);
        o_alloc_need  = 1'b1;
      end
    end
  end

  assign o_alloc_set  = set[o_alloc_level];
  assign o_alloc_line = line[o_alloc_level];

  // Pick an empty way, then a clean one, then a dirty one to write back
  always_comb begin
    logic [CACHE_WAYS-1:0] usable;
    logic [CACHE_WAYS-1:0] clean;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      logic [CLINE_W-1:0] idx;
      idx = {o_alloc_set, WAY_W'(w)};
      usable[w] = !i_fill_out[idx] && !i_held[idx] && !i_no_evict[idx];
      clean[w] = !i_tag_valid[idx] || !i_tag_dirty[idx];
    end
    o_victim_found = 1'b0;
    o_victim_way   = i_victim_ptr[o_alloc_set];
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (!o_victim_found && usable[w] && !i_tag_valid[{o_alloc_set, WAY_W'(w)}]) begin
        o_victim_found = 1'b1;
        o_victim_way   = WAY_W'(w);
      end
    end
    for (int i = 0; i < CACHE_WAYS; i++) begin
      logic [WAY_W-1:0] w;
      w = i_victim_ptr[o_alloc_set] + WAY_W'(i);
      if (!o_victim_found && usable[w] && clean[w]) begin
        o_victim_found = 1'b1;
        o_victim_way   = w;
      end
    end
    for (int i = 0; i < CACHE_WAYS; i++) begin
      logic [WAY_W-1:0] w;
      w = i_victim_ptr[o_alloc_set] + WAY_W'(i);
      if (!o_victim_found && usable[w]) begin
        o_victim_found = 1'b1;
        o_victim_way   = w;
      end
    end
  end

  assign o_victim_dirty = i_tag_valid[{o_alloc_set, o_victim_way}] &&
      i_tag_dirty[{o_alloc_set, o_victim_way}];

endmodule
