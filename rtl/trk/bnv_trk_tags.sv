// Bitmap cache tags

module bnv_trk_tags
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS     = CACHE_SETS,
    parameter  int unsigned PARK_W   = 6,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned LINES    = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W   = SET_BITS + WAY_W
) (
    input logic clk,
    input logic rst_n,

    // Allocation of the decide stage's missing lines
    input logic                       i_alloc,
    input logic [2:0]                 i_alloc_miss,
    input logic [2:0][    LINE_W-1:0] i_alloc_cline,
    input logic [2:0][     WAY_W-1:0] i_alloc_way,
    input logic [2:0][LINE_IDX_W-1:0] i_alloc_line,

    // Park of the decide stage's operation and the replay that leaves
    input logic                          i_park,
    input logic [       2:0]             i_park_use,
    input logic [       2:0][LINE_W-1:0] i_park_cline,
    input logic [PARK_W-1:0]             i_park_slot,
    input logic                          i_unpark,
    input logic [       2:0]             i_unpark_use,
    input logic [       2:0][LINE_W-1:0] i_unpark_cline,
    input logic [PARK_W-1:0]             i_unpark_slot,

    // Line fills
    input logic              i_fill,
    input logic [LINE_W-1:0] i_fill_cline,

    // Line written by the write stage and by the write-back engine
    input logic              i_written,
    input logic [LINE_W-1:0] i_written_cline,
    input logic              i_written_through,
    input logic              i_written_dirty,
    input logic              i_wb_done,
    input logic [LINE_W-1:0] i_wb_cline,

    output logic [LINES-1:0]                 o_tag_valid,
    output logic [LINES-1:0]                 o_tag_dirty,
    output logic [LINES-1:0][LINE_IDX_W-1:0] o_tag_line,
    output logic [ SETS-1:0][     WAY_W-1:0] o_victim_ptr,
    output logic [LINES-1:0]                 o_fill_out,
    output logic [LINES-1:0]                 o_held,
    output logic [LINES-1:0][    PARK_W-1:0] o_tail
);

  function automatic logic [1:0] line_level(input logic [LINE_W-1:0] cline);
    return !cline[LINE_W-1] ? 2'd0 : (!cline[LINE_W-2] ? 2'd1 : 2'd2);
  endfunction

  // Tags in flops, because the compare stage reads three sets in every cycle
  logic [LINES-1:0] tag_valid_r;
  logic [LINES-1:0] tag_dirty_r;
  logic [LINES-1:0] fill_out_r;
  logic [LINES-1:0][LINE_IDX_W-1:0] tag_line_r;
  logic [SETS-1:0][WAY_W-1:0] victim_ptr_r;

  // Youngest parked operation on each line
  logic [LINES-1:0] tail_valid_r;
  logic [LINES-1:0][PARK_W-1:0] tail_r;

  assign o_tag_valid = tag_valid_r;
  assign o_tag_dirty = tag_dirty_r;
  assign o_tag_line = tag_line_r;
  assign o_victim_ptr = victim_ptr_r;
  assign o_fill_out = fill_out_r;
  assign o_held = tail_valid_r;
  assign o_tail = tail_r;

  // A line of a set is only ever allocated and parked by the level that owns the set, so every
  // line takes its tag from that one level
  logic [LINES-1:0] alloc_line;
  logic [LINES-1:0] park_line;
  logic [LINES-1:0] unpark_line;

  always_comb begin
    for (int k = 0; k < LINES; k++) begin
      logic [1:0] level;
      level = line_level(LINE_W'(k));
      alloc_line[k] = i_alloc && i_alloc_miss[level] && (i_alloc_cline[level] == LINE_W'(k));
      park_line[k] = i_park && i_park_use[level] && (i_park_cline[level] == LINE_W'(k));
      unpark_line[k] = i_unpark && i_unpark_use[level] && (i_unpark_cline[level] == LINE_W'(k)) &&
          (tail_r[k] == i_unpark_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_r  <= '0;
      tag_dirty_r  <= '0;
      fill_out_r   <= '0;
      tail_valid_r <= '0;
      victim_ptr_r <= '0;
    end else begin
      for (int k = 0; k < LINES; k++) begin
        // Fills land in the line banks, never in an operation
        if (i_fill && (i_fill_cline == LINE_W'(k))) begin
          fill_out_r[k] <= 1'b0;
        end

        // Allocate every missing line of the operation
        if (alloc_line[k]) begin
          tag_valid_r[k] <= 1'b1;
          fill_out_r[k]  <= 1'b1;
        end

        // A replay that leaves drops its hold, then a new park takes the line
        if (unpark_line[k]) begin
          tail_valid_r[k] <= 1'b0;
        end
        if (park_line[k]) begin
          tail_valid_r[k] <= 1'b1;
        end

        // Dirty after a walker clear, clean after an allocation, a write-through or a write-back
        if (alloc_line[k]) begin
          tag_dirty_r[k] <= 1'b0;
        end
        if (i_written && (i_written_cline == LINE_W'(k))) begin
          if (i_written_through) begin
            tag_dirty_r[k] <= 1'b0;
          end else if (i_written_dirty) begin
            tag_dirty_r[k] <= 1'b1;
          end
        end
        if (i_wb_done && (i_wb_cline == LINE_W'(k))) begin
          tag_dirty_r[k] <= 1'b0;
        end
      end

      for (int set = 0; set < SETS; set++) begin
        logic [1:0] level;
        level = line_level(LINE_W'(set << WAY_W));
        if (i_alloc && i_alloc_miss[level] &&
            (i_alloc_cline[level][LINE_W-1-:SET_BITS] == SET_BITS'(set))) begin
          victim_ptr_r[set] <= i_alloc_way[level] + 1'b1;
        end
      end
    end
  end

  // Tag lines and hold tails carry no control state
  always_ff @(posedge clk) begin
    for (int k = 0; k < LINES; k++) begin
      if (alloc_line[k]) begin
        tag_line_r[k] <= i_alloc_line[line_level(LINE_W'(k))];
      end
      if (park_line[k]) begin
        tail_r[k] <= i_park_slot;
      end
    end
  end

`ifndef SYNTHESIS
  a_park_on_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_alloc |-> ((alloc_line & (fill_out_r | tail_valid_r)) == '0));
  for (genvar l = 0; l < 3; l++) begin : g_park_check
    a_park_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
                     i_park && i_park_use[l] |=> tail_valid_r[$past(
        i_park_cline[l]
    )]);
  end
`endif

endmodule
