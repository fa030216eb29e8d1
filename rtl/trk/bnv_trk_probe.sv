// Bitmap cache tag compare

module bnv_trk_probe
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    // Only the kind, block and line fields are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input cop_t i_op,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [CACHE_LINES-1:0]                 i_tag_valid,
    input logic [CACHE_LINES-1:0][LINE_IDX_W-1:0] i_tag_line,

    output logic [2:0]                 o_hit,
    output logic [2:0][   CLINE_W-1:0] o_cline,
    output logic [2:0][LINE_IDX_W-1:0] o_line
);

  logic [2:0][SET_W-1:0] set;

  // Compare the path line of each level with the four ways of its set, which hold lines of that
  // level only
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      o_line[l] = op_line(i_op, 2'(l));
      set[l] = set_of(2'(l), o_line[l]);
      o_hit[l] = 1'b0;
      o_cline[l] = {set[l], WAY_W'(0)};
      for (int w = 0; w < CACHE_WAYS; w++) begin
        logic [CLINE_W-1:0] idx;
        idx = {set[l], WAY_W'(w)};
        if (i_tag_valid[idx] && (i_tag_line[idx] == o_line[l])) begin
          o_hit[l]   = 1'b1;
          o_cline[l] = idx;
        end
      end
    end
  end

endmodule
