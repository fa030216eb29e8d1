// Bitmap cache tag compare

module bnv_trk_probe
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS     = CACHE_SETS,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned LINES    = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W   = SET_BITS + WAY_W
) (
    // Only the kind, block and line fields are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input cop_t i_op,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [LINES-1:0]                 i_tag_valid,
    input logic [LINES-1:0][LINE_IDX_W-1:0] i_tag_line,

    output logic [2:0]                 o_hit,
    output logic [2:0][    LINE_W-1:0] o_cline,
    output logic [2:0][LINE_IDX_W-1:0] o_line
);

  // Level 0 takes the lower half of the sets, level 1 the third quarter and level 2 the last
  // quarter, so the three lines of one path always sit in different banks and are read in the
  // same cycle. Line bit 0 picks the level 0 bank, so that the fill of one line and the read of
  // its neighbour do not meet on one bank port.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_BITS-1:0] set_of(input logic [1:0] level,
                                                 input logic [LINE_IDX_W-1:0] line);
    case (level)
      2'd0: return {1'b0, line[0], line[SET_BITS-2:1]};
      2'd1: return {2'b10, line[SET_BITS-3:0]};
      default: return {2'b11, line[SET_BITS-3:0]};
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [2:0][SET_BITS-1:0] set;

  // Compare the path line of each level with the four ways of its set, which hold lines of that
  // level only
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      o_line[l] = op_line(i_op, 2'(l));
      set[l] = set_of(2'(l), o_line[l]);
      o_hit[l] = 1'b0;
      o_cline[l] = {set[l], WAY_W'(0)};
      for (int w = 0; w < CACHE_WAYS; w++) begin
        logic [LINE_W-1:0] idx;
        idx = {set[l], WAY_W'(w)};
        if (i_tag_valid[idx] && (i_tag_line[idx] == o_line[l])) begin
          o_hit[l]   = 1'b1;
          o_cline[l] = idx;
        end
      end
    end
  end

endmodule
