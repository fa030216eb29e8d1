// Half of bitmap level 3

module bnv_trk_top
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    localparam int unsigned LINES = L3_LINES / 2
) (
    input logic clk,
    input logic rst_n,

    // Writes from the update stage and from a reload
    input logic                 i_we,
    input logic [          2:0] i_line,
    input logic [LINE_BITS-1:0] i_data,
    input logic                 i_reload_we,
    input logic [          2:0] i_reload_line,
    input logic [LINE_BITS-1:0] i_reload_data,

    // Bit reads of the decide and update stages
    input  logic [2:0][10:0] i_bit_addr,
    output logic [2:0]       o_bit,

    // Line read of the update stage
    input  logic [          2:0] i_line_addr,
    output logic [LINE_BITS-1:0] o_line
);

  // Level 3 in flops, because the decide stage reads two bits of it in every cycle
  logic [LINES-1:0][LINE_BITS-1:0] top_r;

  // Write in pipeline order at the update stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_r <= '0;
    end else begin
      for (int i = 0; i < LINES; i++) begin
        if (i_we && (i_line == 3'(i))) begin
          top_r[i] <= i_data;
        end
        if (i_reload_we && (i_reload_line == 3'(i))) begin
          top_r[i] <= i_reload_data;
        end
      end
    end
  end

  // Read
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      o_bit[k] = top_r[i_bit_addr[k][10:8]][i_bit_addr[k][7:0]];
    end
  end

  assign o_line = top_r[i_line_addr];

`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_we && i_reload_we));
`endif

endmodule
