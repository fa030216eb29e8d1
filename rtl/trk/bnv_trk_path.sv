// Bitmap path update

module bnv_trk_path
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input  pop_e                                  i_kind,
    input  logic [           23:0]                i_glba,
    input  logic [ UNIT_CNT_W-1:0]                i_nblocks,
    input  logic [      BIT_W-1:0]                i_lo,
    input  logic [  BIT_END_W-1:0]                i_hi,
    input  logic [            2:0][LINE_BITS-1:0] i_lines,
    input  logic [            2:0]                i_use,
    input  logic                                  i_top_set,
    output logic [            2:0][LINE_BITS-1:0] o_upd,
    output logic [            2:0]                o_changed,
    output logic [            2:0]                o_parent_set,
    output logic [UNIT_MASK_W-1:0]                o_written_mask
);

  logic [BIT_W-1:0] bit_l2;
  logic [BIT_W-1:0] bit_l1;
  logic [BIT_W-1:0] bit_l0;
  logic [LINE_BITS-1:0] eff2;
  logic [LINE_BITS-1:0] eff1;
  logic [LINE_BITS-1:0] eff0;
  logic [LINE_BITS-1:0] unit_bits;
  logic [LINE_BITS-1:0] clear_bits;
  logic path_l2;
  logic path_l1;

  assign bit_l2 = i_glba[23:16];
  assign bit_l1 = i_glba[15:8];
  assign bit_l0 = i_glba[7:0];

  // A cleared parent hides whatever the line below holds
  always_comb begin
    eff2 = i_top_set ? i_lines[2] : '0;
    path_l2 = eff2[bit_l2];
    eff1 = path_l2 ? i_lines[1] : '0;
    path_l1 = eff1[bit_l1];
    eff0 = path_l1 ? i_lines[0] : '0;
  end

  assign o_parent_set = {i_top_set, path_l2, path_l1};

  // Written blocks of the unit
  always_comb begin
    for (int b = 0; b < UNIT_MASK_W; b++) begin
      o_written_mask[b] = (b < int'(i_nblocks)) && eff0[bit_l0+BIT_W'(b)];
    end
  end

  // Set the path of a mark, or clear the bits of a walker step
  always_comb begin
    unit_bits  = range_bits(bit_l0, BIT_END_W'(bit_l0) + BIT_END_W'(i_nblocks));
    clear_bits = range_bits(i_lo, i_hi);
    if (i_kind == POP_STEP) begin
      for (int l = 0; l < 3; l++) begin
        o_upd[l] = i_lines[l] & ~clear_bits;
      end
    end else begin
      o_upd[0] = eff0 | unit_bits;
      o_upd[1] = eff1 | (LINE_BITS'(1) << bit_l1);
      o_upd[2] = eff2 | (LINE_BITS'(1) << bit_l2);
    end
    for (int l = 0; l < 3; l++) begin
      o_changed[l] = i_use[l] && (o_upd[l] != i_lines[l]);
    end
  end

endmodule
