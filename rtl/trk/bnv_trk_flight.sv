// Bitmap cache lines in flight

module bnv_trk_flight
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS   = CACHE_SETS,
    localparam int unsigned LINES  = CACHE_WAYS * SETS,
    localparam int unsigned LINE_W = $clog2(SETS) + WAY_W
) (
    // Clock and reset of the checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lines, held and written levels and level 3 writes of the intake entries and the read,
    // update and write stages, each clear in an empty stage
    input logic [1:0][       2:0][LINE_W-1:0] i_n_cline,
    input logic [1:0][       2:0]             i_n_hold,
    input logic [1:0][       2:0]             i_n_wr,
    input logic [1:0]                         i_n_top_wr,
    input logic [1:0][       3:0]             i_n_top_line,
    input logic [2:0][LINE_W-1:0]             i_r_cline,
    input logic [2:0]                         i_r_hold,
    input logic [2:0]                         i_r_wr,
    input logic                               i_r_top_wr,
    input logic [3:0]                         i_r_top_line,
    input logic [2:0][LINE_W-1:0]             i_u_cline,
    input logic [2:0]                         i_u_hold,
    input logic [2:0]                         i_u_wr,
    input logic                               i_u_top_wr,
    input logic [3:0]                         i_u_top_line,
    input logic [2:0][LINE_W-1:0]             i_w_cline,
    input logic [2:0]                         i_w_ram,
    input logic [2:0]                         i_w_dram,
    input logic                               i_w_top_wr,
    input logic [3:0]                         i_w_top_line,

    // Lines of the decide and replay stages
    input logic [2:0][LINE_W-1:0] i_held_cline,
    input logic [2:0]             i_rp_use,
    input logic [2:0][LINE_W-1:0] i_rp_cline,

    output logic [   LINES-1:0]             o_busy_lines,
    output logic [L3_LINES-1:0]             o_busy_top,
    output logic [   LINES-1:0]             o_write_lines,
    output logic [        14:0]             o_flight_valid,
    output logic [        14:0][LINE_W-1:0] o_flight,
    output logic [         2:0]             o_write_match,
    output logic                            o_rp_write
);

  // Operations in flight may write these lines and level 3 lines
  always_comb begin
    o_busy_lines = '0;
    o_busy_top   = '0;
    for (int l = 0; l < 3; l++) begin
      for (int n = 0; n < 2; n++) begin
        if (i_n_hold[n][l]) begin
          o_busy_lines[i_n_cline[n][l]] = 1'b1;
        end
      end
      if (i_r_hold[l]) begin
        o_busy_lines[i_r_cline[l]] = 1'b1;
      end
      if (i_u_hold[l]) begin
        o_busy_lines[i_u_cline[l]] = 1'b1;
      end
      if (i_w_ram[l] || i_w_dram[l]) begin
        o_busy_lines[i_w_cline[l]] = 1'b1;
      end
    end
    for (int n = 0; n < 2; n++) begin
      if (i_n_top_wr[n]) begin
        o_busy_top[i_n_top_line[n]] = 1'b1;
      end
    end
    if (i_r_top_wr) begin
      o_busy_top[i_r_top_line] = 1'b1;
    end
    if (i_u_top_wr) begin
      o_busy_top[i_u_top_line] = 1'b1;
    end
    if (i_w_top_wr) begin
      o_busy_top[i_w_top_line] = 1'b1;
    end
  end

  // The same lines by number, for the victim choice
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      o_flight_valid[l] = i_n_hold[0][l];
      o_flight[l] = i_n_cline[0][l];
      o_flight_valid[3+l] = i_n_hold[1][l];
      o_flight[3+l] = i_n_cline[1][l];
      o_flight_valid[6+l] = i_r_hold[l];
      o_flight[6+l] = i_r_cline[l];
      o_flight_valid[9+l] = i_u_hold[l];
      o_flight[9+l] = i_u_cline[l];
      o_flight_valid[12+l] = i_w_ram[l] || i_w_dram[l];
      o_flight[12+l] = i_w_cline[l];
    end
  end

  // Lines that an operation in flight writes must not be read before the write lands
  always_comb begin
    o_write_lines = '0;
    for (int l = 0; l < 3; l++) begin
      for (int n = 0; n < 2; n++) begin
        if (i_n_wr[n][l]) begin
          o_write_lines[i_n_cline[n][l]] = 1'b1;
        end
      end
      if (i_r_wr[l]) begin
        o_write_lines[i_r_cline[l]] = 1'b1;
      end
      if (i_u_wr[l]) begin
        o_write_lines[i_u_cline[l]] = 1'b1;
      end
      if (i_w_ram[l]) begin
        o_write_lines[i_w_cline[l]] = 1'b1;
      end
    end
  end

  // Compare lines level by level instead of through the line sets, because a line belongs to the
  // sets of one level only. Both compares start from registers of the stages.
  always_comb begin
    o_rp_write = 1'b0;
    for (int l = 0; l < 3; l++) begin
      o_write_match[l] = (i_n_wr[0][l] && (i_n_cline[0][l] == i_held_cline[l])) ||
          (i_n_wr[1][l] && (i_n_cline[1][l] == i_held_cline[l])) ||
          (i_r_wr[l] && (i_r_cline[l] == i_held_cline[l])) ||
          (i_u_wr[l] && (i_u_cline[l] == i_held_cline[l])) ||
          (i_w_ram[l] && (i_w_cline[l] == i_held_cline[l]));
      if (i_rp_use[l] && ((i_n_wr[0][l] && (i_n_cline[0][l] == i_rp_cline[l])) ||
                          (i_n_wr[1][l] && (i_n_cline[1][l] == i_rp_cline[l])) ||
                          (i_r_wr[l] && (i_r_cline[l] == i_rp_cline[l])) ||
                          (i_u_wr[l] && (i_u_cline[l] == i_rp_cline[l])) ||
                          (i_w_ram[l] && (i_w_cline[l] == i_rp_cline[l])))) begin
        o_rp_write = 1'b1;
      end
    end
  end


`ifndef SYNTHESIS
  // A stage writes only lines that it holds
  a_writes_held :
  assert property (@(posedge clk) disable iff (!rst_n) ((i_n_wr[0] & ~i_n_hold[0]) == '0) &&
                   ((i_n_wr[1] & ~i_n_hold[1]) == '0) && ((i_r_wr & ~i_r_hold) == '0) &&
                   ((i_u_wr & ~i_u_hold) == '0));
`endif

endmodule
