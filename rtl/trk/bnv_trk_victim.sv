// Bitmap cache hazards and victim ways

module bnv_trk_victim
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    // Operation at the decide stage and its compare results
    // Only the kind and level fields decide which lines are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cop_t                    i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [2:0]              i_hit,
    input logic [2:0][CLINE_W-1:0] i_cline,
    input logic                    i_top_bit,
    input logic                    i_top_busy,

    // Tags
    input logic [CACHE_LINES-1:0]            i_tag_valid,
    input logic [CACHE_LINES-1:0]            i_tag_dirty,
    input logic [ CACHE_SETS-1:0][WAY_W-1:0] i_victim_ptr,

    // Line state
    input logic [CACHE_LINES-1:0] i_fill_out,
    input logic [CACHE_LINES-1:0] i_held,
    input logic [CACHE_LINES-1:0] i_write_lines,
    input logic [CACHE_LINES-1:0] i_no_evict,

    // Lines of the operation
    output logic [2:0] o_use,
    output logic [2:0] o_miss,
    output logic [2:0] o_wait_fill,
    output logic [2:0] o_wait_held,
    output logic       o_hazard,

    // Victim way of every missing line
    output logic [2:0]            o_victim_found,
    output logic [2:0][WAY_W-1:0] o_victim_way,
    output logic [2:0]            o_victim_dirty
);

  // A lookup under a cleared level 3 bit needs no line unless its level 2 line is cached
  always_comb begin
    case (i_op.kind)
      POP_LOOKUP: o_use = (i_top_bit || i_hit[2]) ? 3'b111 : 3'b000;
      POP_MARK: o_use = 3'b111;
      POP_STEP: o_use = (i_op.level == 2'd3) ? 3'b000 : (3'b001 << i_op.level);
      default: o_use = 3'b000;
    endcase
  end

  // Wait for fills, parked operations and writes in flight
  always_comb begin
    o_hazard = 1'b0;
    for (int l = 0; l < 3; l++) begin
      o_miss[l] = o_use[l] && !i_hit[l];
      o_wait_fill[l] = o_use[l] && i_hit[l] && i_fill_out[i_cline[l]];
      o_wait_held[l] = o_use[l] && i_hit[l] && i_held[i_cline[l]];
      if (o_use[l] && i_hit[l] && i_write_lines[i_cline[l]]) begin
        o_hazard = 1'b1;
      end
    end
    // Level 3 decides which lines a lookup reads and whether a mark reads DRAM
    if (((i_op.kind == POP_LOOKUP) || (i_op.kind == POP_MARK)) && i_top_busy) begin
      o_hazard = 1'b1;
    end
  end

  // Pick an empty way, then a clean one, then a dirty one to write back. The three levels use
  // disjoint sets, so their victims never collide.
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      logic [SET_W-1:0] set;
      logic [CACHE_WAYS-1:0] usable;
      logic [CACHE_WAYS-1:0] clean;
      logic [WAY_W-1:0] ptr;
      set = i_cline[l][CLINE_W-1-:SET_W];
      ptr = i_victim_ptr[set];
      for (int w = 0; w < CACHE_WAYS; w++) begin
        logic [CLINE_W-1:0] idx;
        idx = {set, WAY_W'(w)};
        usable[w] = !i_fill_out[idx] && !i_held[idx] && !i_no_evict[idx];
        clean[w] = !i_tag_valid[idx] || !i_tag_dirty[idx];
      end

      o_victim_found[l] = 1'b0;
      o_victim_way[l]   = ptr;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (!o_victim_found[l] && usable[w] && !i_tag_valid[{set, WAY_W'(w)}]) begin
          o_victim_found[l] = 1'b1;
          o_victim_way[l]   = WAY_W'(w);
        end
      end
      for (int i = 0; i < CACHE_WAYS; i++) begin
        logic [WAY_W-1:0] w;
        w = ptr + WAY_W'(i);
        if (!o_victim_found[l] && usable[w] && clean[w]) begin
          o_victim_found[l] = 1'b1;
          o_victim_way[l]   = w;
        end
      end
      for (int i = 0; i < CACHE_WAYS; i++) begin
        logic [WAY_W-1:0] w;
        w = ptr + WAY_W'(i);
        if (!o_victim_found[l] && usable[w]) begin
          o_victim_found[l] = 1'b1;
          o_victim_way[l]   = w;
        end
      end
      o_victim_dirty[l] = !clean[o_victim_way[l]];
    end
  end

endmodule
