// Bitmap cache victim ways

module bnv_trk_victim
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS     = CACHE_SETS,
    parameter  int unsigned FLIGHT   = 20,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned LINES    = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W   = SET_BITS + WAY_W
) (
    // Set of each level
    input logic [2:0][SET_BITS-1:0] i_set,

    // Tags
    input logic [LINES-1:0]            i_tag_valid,
    input logic [LINES-1:0]            i_tag_dirty,
    input logic [ SETS-1:0][WAY_W-1:0] i_victim_ptr,

    // Lines that must not be evicted: fills and parks by line, lines in flight and up to six
    // more lines to leave alone by their number
    input logic [ LINES-1:0]             i_fill_out,
    input logic [ LINES-1:0]             i_held,
    input logic [FLIGHT-1:0]             i_flight_valid,
    input logic [FLIGHT-1:0][LINE_W-1:0] i_flight,
    input logic [       5:0]             i_spare_valid,
    input logic [       5:0][LINE_W-1:0] i_spare,

    // Victim way of each level
    output logic [2:0]            o_found,
    output logic [2:0][WAY_W-1:0] o_way,
    output logic [2:0]            o_dirty
);

  // Pick an empty way, then a clean one, then a dirty one to write back. The three levels use
  // disjoint sets, so their victims never collide. Lines in flight are compared with the four
  // ways by number rather than decoded into a line set, which keeps the choice shallow.
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      logic [CACHE_WAYS-1:0] usable;
      logic [CACHE_WAYS-1:0] clean;
      logic [WAY_W-1:0] ptr;
      ptr = i_victim_ptr[i_set[l]];
      for (int w = 0; w < CACHE_WAYS; w++) begin
        logic [LINE_W-1:0] idx;
        logic spared;
        idx = {i_set[l], WAY_W'(w)};
        spared = 1'b0;
        for (int s = 0; s < 6; s++) begin
          if (i_spare_valid[s] && (i_spare[s] == idx)) begin
            spared = 1'b1;
          end
        end
        for (int f = 0; f < FLIGHT; f++) begin
          if (i_flight_valid[f] && (i_flight[f] == idx)) begin
            spared = 1'b1;
          end
        end
        usable[w] = !i_fill_out[idx] && !i_held[idx] && !spared;
        clean[w]  = !i_tag_valid[idx] || !i_tag_dirty[idx];
      end

      o_found[l] = 1'b0;
      o_way[l]   = ptr;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        if (!o_found[l] && usable[w] && !i_tag_valid[{i_set[l], WAY_W'(w)}]) begin
          o_found[l] = 1'b1;
          o_way[l]   = WAY_W'(w);
        end
      end
      for (int i = 0; i < CACHE_WAYS; i++) begin
        logic [WAY_W-1:0] w;
        w = ptr + WAY_W'(i);
        if (!o_found[l] && usable[w] && clean[w]) begin
          o_found[l] = 1'b1;
          o_way[l]   = w;
        end
      end
      for (int i = 0; i < CACHE_WAYS; i++) begin
        logic [WAY_W-1:0] w;
        w = ptr + WAY_W'(i);
        if (!o_found[l] && usable[w]) begin
          o_found[l] = 1'b1;
          o_way[l]   = w;
        end
      end
      o_dirty[l] = !clean[o_way[l]];
    end
  end

endmodule
