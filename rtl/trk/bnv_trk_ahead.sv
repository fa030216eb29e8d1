// Bitmap cache stage line match

module bnv_trk_ahead
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned SETS   = CACHE_SETS,
    localparam int unsigned LINE_W = $clog2(SETS) + WAY_W
) (
    input logic clk,

    // Lines of the stages and of the operation entering the read stage
    input logic [2:0][LINE_W-1:0] i_op_cline,
    input logic [2:0][LINE_W-1:0] i_next_cline,
    input logic [2:0][LINE_W-1:0] i_r_cline,
    input logic [2:0][LINE_W-1:0] i_u_cline,
    input logic [2:0][LINE_W-1:0] i_w_cline,

    // Stage movement in this cycle
    input logic i_op_valid,
    input logic i_next_valid,
    input logic i_r_load,
    input logic i_r_issue,
    input logic i_u_move,

    // Lines of the decide stage in the next cycle
    input logic                   i_load,
    input logic [2:0]             i_load_alloc,
    input logic [2:0][LINE_W-1:0] i_head_cline,
    input logic [2:0][LINE_W-1:0] i_alloc_cline,
    input logic [2:0][LINE_W-1:0] i_held_cline,

    // Stage lines equal to the decide stage's line of the same level
    output logic [2:0] o_next_match,
    output logic [2:0] o_r_match,
    output logic [2:0] o_u_match,
    output logic [2:0] o_w_match
);

  localparam int unsigned CANDS = 3;
  localparam int unsigned HEAD = 0;
  localparam int unsigned ALLOC = 1;
  localparam int unsigned HELD = 2;

  // Compare every candidate line with every stage line of its level
  logic [CANDS-1:0][2:0][LINE_W-1:0] cand;
  logic [CANDS-1:0][2:0] eq_op;
  logic [CANDS-1:0][2:0] eq_next;
  logic [CANDS-1:0][2:0] eq_r;
  logic [CANDS-1:0][2:0] eq_u;
  logic [CANDS-1:0][2:0] eq_w;

  always_comb begin
    cand[HEAD]  = i_head_cline;
    cand[ALLOC] = i_alloc_cline;
    cand[HELD]  = i_held_cline;
    for (int c = 0; c < CANDS; c++) begin
      for (int l = 0; l < 3; l++) begin
        eq_op[c][l]   = cand[c][l] == i_op_cline[l];
        eq_next[c][l] = cand[c][l] == i_next_cline[l];
        eq_r[c][l]    = cand[c][l] == i_r_cline[l];
        eq_u[c][l]    = cand[c][l] == i_u_cline[l];
        eq_w[c][l]    = cand[c][l] == i_w_cline[l];
      end
    end
  end

  // Follow each line to the stage that holds it next
  logic [CANDS-1:0][2:0] to_next;
  logic [CANDS-1:0][2:0] to_r;
  logic [CANDS-1:0][2:0] to_u;
  logic [CANDS-1:0][2:0] to_w;

  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      for (int l = 0; l < 3; l++) begin
        to_next[c][l] = i_op_valid ? eq_op[c][l] : eq_next[c][l];
        if (i_r_load) begin
          to_r[c][l] = i_next_valid ? eq_next[c][l] : eq_op[c][l];
        end else begin
          to_r[c][l] = eq_r[c][l];
        end
        to_u[c][l] = i_r_issue ? eq_r[c][l] : eq_u[c][l];
        to_w[c][l] = i_u_move ? eq_u[c][l] : eq_w[c][l];
      end
    end
  end

  // Select the decide stage's next line of each level
  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) begin
      if (!i_load) begin
        o_next_match[l] <= to_next[HELD][l];
        o_r_match[l] <= to_r[HELD][l];
        o_u_match[l] <= to_u[HELD][l];
        o_w_match[l] <= to_w[HELD][l];
      end else if (i_load_alloc[l]) begin
        o_next_match[l] <= to_next[ALLOC][l];
        o_r_match[l] <= to_r[ALLOC][l];
        o_u_match[l] <= to_u[ALLOC][l];
        o_w_match[l] <= to_w[ALLOC][l];
      end else begin
        o_next_match[l] <= to_next[HEAD][l];
        o_r_match[l] <= to_r[HEAD][l];
        o_u_match[l] <= to_u[HEAD][l];
        o_w_match[l] <= to_w[HEAD][l];
      end
    end
  end

endmodule
