// Bitmap cache decide-stage hazards

module bnv_trk_hazard
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS     = CACHE_SETS,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned LINES    = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W   = SET_BITS + WAY_W
) (
    // Operation at the decide stage and its compare results
    // Only the kind and level fields decide which lines are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cop_t                   i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [2:0]             i_hit,
    input logic [2:0][LINE_W-1:0] i_cline,
    input logic                   i_top_bit,
    input logic                   i_top_busy,

    // Line state
    input logic [LINES-1:0] i_fill_out,
    input logic [LINES-1:0] i_held,
    input logic [      2:0] i_write_match,

    // Lines of the operation
    output logic [2:0] o_use,
    output logic [2:0] o_miss,
    output logic [2:0] o_wait_fill,
    output logic [2:0] o_wait_held,
    output logic       o_hazard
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
      if (o_use[l] && i_hit[l] && i_write_match[l]) begin
        o_hazard = 1'b1;
      end
    end
    // Level 3 decides which lines a lookup reads and whether a mark reads DRAM
    if (((i_op.kind == POP_LOOKUP) || (i_op.kind == POP_MARK)) && i_top_busy) begin
      o_hazard = 1'b1;
    end
  end

endmodule
