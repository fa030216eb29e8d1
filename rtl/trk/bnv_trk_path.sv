// Bitmap path update

module bnv_trk_path
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input  pop_e                                  i_kind,
    input  logic [           23:0]                i_glba,
    input  logic [ UNIT_CNT_W-1:0]                i_nblocks,
    input  logic [  LINE_BITS-1:0]                i_clear,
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
  logic [LINE_BITS-1:0] unit_bits;
  logic [2:0][LINE_BITS-1:0] set_bits;
  logic [2:0] parent;
  logic [2:0] grows_kept;
  logic [2:0] differs_cleared;
  logic [2:0] clears;
  logic path_l2;
  logic path_l1;

  assign bit_l2 = i_glba[23:16];
  assign bit_l1 = i_glba[15:8];
  assign bit_l0 = i_glba[7:0];

  // A cleared parent hides whatever the line below holds
  // The level 3 bit arrives late, so the path bits are plain ANDs of bits read in parallel.
  assign path_l2 = i_top_set && i_lines[2][bit_l2];
  assign path_l1 = path_l2 && i_lines[1][bit_l1];
  assign parent = {i_top_set, path_l2, path_l1};

  assign o_parent_set = parent;

  // Written blocks of the unit
  always_comb begin
    for (int b = 0; b < UNIT_MASK_W; b++) begin
      o_written_mask[b] = path_l1 && (b < int'(i_nblocks)) && i_lines[0][bit_l0+BIT_W'(b)];
    end
  end

  // Set the path of a mark, or clear the bits of a walker step
  assign unit_bits   = range_bits(bit_l0, BIT_END_W'(bit_l0) + BIT_END_W'(i_nblocks));
  assign set_bits[0] = unit_bits;
  assign set_bits[1] = LINE_BITS'(1) << bit_l1;
  assign set_bits[2] = LINE_BITS'(1) << bit_l2;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      if (i_kind == POP_STEP) begin
        o_upd[l] = i_lines[l] & ~i_clear;
      end else begin
        o_upd[l] = (parent[l] ? i_lines[l] : '0) | set_bits[l];
      end
    end
  end

  // Decide each level's change from reductions that need no parent bit
  // A kept line changes when a set bit is new, and a hidden line whenever it differs from the
  // set bits alone. The parent bit then only selects between the two.
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      grows_kept[l] = |(set_bits[l] & ~i_lines[l]);
      differs_cleared[l] = (set_bits[l] != i_lines[l]);
      clears[l] = |(i_lines[l] & i_clear);
      if (i_kind == POP_STEP) begin
        o_changed[l] = i_use[l] && clears[l];
      end else begin
        o_changed[l] = i_use[l] && (parent[l] ? grows_kept[l] : differs_cleared[l]);
      end
    end
  end

endmodule
