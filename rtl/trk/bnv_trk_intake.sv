// Bitmap cache read intake

module bnv_trk_intake
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS   = CACHE_SETS,
    localparam int unsigned LINE_W = $clog2(SETS) + WAY_W
) (
    input logic clk,
    input logic rst_n,

    // Operation that the read stage does not take in this cycle, with its control flags
    input logic                   i_push,
    input cop_t                   i_op,
    input logic [2:0]             i_use,
    input logic [2:0][LINE_W-1:0] i_cline,
    input logic [2:0]             i_wr,
    input logic                   i_top_wr,
    input logic [3:0]             i_top_line,

    // The read stage takes the older entry
    input logic i_pop,

    // Entries, the older first. The flags are clear in an empty entry.
    output logic [1:0]                  o_valid,
    output cop_t [1:0]                  o_op,
    output logic [1:0][2:0]             o_use,
    output logic [1:0][2:0][LINE_W-1:0] o_cline,
    output logic [1:0][2:0]             o_hold,
    output logic [1:0][2:0]             o_wr,
    output logic [1:0]                  o_top_wr,
    output logic [1:0][3:0]             o_top_line
);

  logic [1:0] valid_r;
  cop_t [1:0] op_r;
  logic [1:0][2:0] use_r;
  logic [1:0][2:0][LINE_W-1:0] cline_r;
  logic [1:0][2:0] hold_r;
  logic [1:0][2:0] wr_r;
  logic [1:0] top_wr_r;
  logic [1:0][3:0] top_line_r;

  assign o_valid = valid_r;
  assign o_op = op_r;
  assign o_use = use_r;
  assign o_cline = cline_r;
  assign o_hold = hold_r;
  assign o_wr = wr_r;
  assign o_top_wr = top_wr_r;
  assign o_top_line = top_line_r;

  // Shift on a pop, then write the first free entry
  logic slot;

  assign slot = i_pop ? valid_r[1] : valid_r[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r  <= '0;
      hold_r   <= '0;
      wr_r     <= '0;
      top_wr_r <= '0;
    end else begin
      if (i_pop) begin
        valid_r[0] <= valid_r[1];
        hold_r[0] <= hold_r[1];
        wr_r[0] <= wr_r[1];
        top_wr_r[0] <= top_wr_r[1];
        valid_r[1] <= 1'b0;
        hold_r[1] <= '0;
        wr_r[1] <= '0;
        top_wr_r[1] <= 1'b0;
      end
      if (i_push) begin
        valid_r[slot] <= 1'b1;
        hold_r[slot] <= i_use;
        wr_r[slot] <= i_wr;
        top_wr_r[slot] <= i_top_wr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_pop) begin
      op_r[0] <= op_r[1];
      use_r[0] <= use_r[1];
      cline_r[0] <= cline_r[1];
      top_line_r[0] <= top_line_r[1];
    end
    if (i_push) begin
      op_r[slot] <= i_op;
      use_r[slot] <= i_use;
      cline_r[slot] <= i_cline;
      top_line_r[slot] <= i_top_line;
    end
  end

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) i_push |-> !valid_r[1] || i_pop);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_pop |-> valid_r[0]);
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) valid_r[1] |-> valid_r[0]);
`endif

endmodule
