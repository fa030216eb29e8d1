// Bitmap cache stage line match

module bnv_trk_ahead
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lines of the stages and of the operation entering the read stage
    input logic [2:0][CLINE_W-1:0] i_op_cline,
    input logic [2:0][CLINE_W-1:0] i_next_cline,
    input logic [2:0][CLINE_W-1:0] i_r_cline,
    input logic [2:0][CLINE_W-1:0] i_u_cline,
    input logic [2:0][CLINE_W-1:0] i_w_cline,

    // Levels that each stage writes, and those of the operation entering the read stage
    input logic [2:0] i_op_writes,
    input logic [2:0] i_next_writes,
    input logic [2:0] i_r_writes,
    input logic [2:0] i_u_writes,

    // Stage movement in this cycle
    input logic i_op_valid,
    input logic i_next_valid,
    input logic i_r_load,
    input logic i_r_issue,
    input logic i_u_move,

    // Lines of the decide stage in the next cycle
    input logic                    i_load,
    input logic [2:0]              i_load_alloc,
    input logic [2:0][CLINE_W-1:0] i_head_cline,
    input logic [2:0][CLINE_W-1:0] i_alloc_cline,
    input logic [2:0][CLINE_W-1:0] i_held_cline,

    // Levels that each stage writes, rebuilt from registers of their own
    output logic [2:0] o_next_writes,
    output logic [2:0] o_r_writes,
    output logic [2:0] o_u_writes,

    // Stage lines written that equal the decide stage's line of the same level, and the write
    // stage's line equal to it
    output logic [2:0] o_write_match,
    output logic [2:0] o_w_match
);

  localparam int unsigned CANDS = 3;
  localparam int unsigned HEAD = 0;
  localparam int unsigned ALLOC = 1;
  localparam int unsigned HELD = 2;

  // Compare every candidate line with every stage line of its level
  logic [CANDS-1:0][2:0][CLINE_W-1:0] cand;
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

  // Register the compares with the moves and the load that decide where each line goes. The
  // moves and the load are known late in the cycle, so they select the results a cycle later
  // instead of steering every compare before its register.
  logic [CANDS-1:0][2:0] eq_op_r;
  logic [CANDS-1:0][2:0] eq_next_r;
  logic [CANDS-1:0][2:0] eq_r_r;
  logic [CANDS-1:0][2:0] eq_u_r;
  logic [CANDS-1:0][2:0] eq_w_r;
  logic op_valid_r;
  logic next_valid_r;
  logic r_load_r;
  logic r_issue_r;
  logic u_move_r;
  logic load_r;
  logic [2:0] load_alloc_r;

  // The written levels get registers of their own, because the stage registers they come from
  // drive every line set of the cache.
  logic [2:0] op_writes_r;
  logic [2:0] next_writes_r;
  logic [2:0] r_writes_r;
  logic [2:0] u_writes_r;

  always_ff @(posedge clk) begin
    eq_op_r   <= eq_op;
    eq_next_r <= eq_next;
    eq_r_r    <= eq_r;
    eq_u_r    <= eq_u;
    eq_w_r    <= eq_w;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
      r_load_r <= 1'b0;
      r_issue_r <= 1'b0;
      u_move_r <= 1'b0;
      load_r <= 1'b0;
      load_alloc_r <= '0;
      op_writes_r <= '0;
      next_writes_r <= '0;
      r_writes_r <= '0;
      u_writes_r <= '0;
    end else begin
      op_valid_r <= i_op_valid;
      next_valid_r <= i_next_valid;
      r_load_r <= i_r_load;
      r_issue_r <= i_r_issue;
      u_move_r <= i_u_move;
      load_r <= i_load;
      load_alloc_r <= i_load_alloc;
      op_writes_r <= i_op_writes;
      next_writes_r <= i_next_writes;
      r_writes_r <= i_r_writes;
      u_writes_r <= i_u_writes;
    end
  end

  // Select the decide stage's line of each level
  logic [2:0][1:0] cand_sel;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      if (!load_r) begin
        cand_sel[l] = 2'(HELD);
      end else if (load_alloc_r[l]) begin
        cand_sel[l] = 2'(ALLOC);
      end else begin
        cand_sel[l] = 2'(HEAD);
      end
    end
  end

  // Follow each line and its written levels to the stage that holds them now
  logic [2:0] next_match;
  logic [2:0] r_match;
  logic [2:0] u_match;

  always_comb begin
    for (int l = 0; l < 3; l++) begin
      next_match[l] = op_valid_r ? eq_op_r[cand_sel[l]][l] : eq_next_r[cand_sel[l]][l];
      if (r_load_r) begin
        o_next_writes[l] = 1'b0;
        o_r_writes[l] = next_valid_r ? next_writes_r[l] : (op_valid_r && op_writes_r[l]);
        r_match[l] = next_valid_r ? eq_next_r[cand_sel[l]][l] : eq_op_r[cand_sel[l]][l];
      end else begin
        o_next_writes[l] = op_valid_r ? op_writes_r[l] : next_writes_r[l];
        o_r_writes[l] = r_writes_r[l];
        r_match[l] = eq_r_r[cand_sel[l]][l];
      end
      o_u_writes[l] = r_issue_r ? r_writes_r[l] : (!u_move_r && u_writes_r[l]);
      u_match[l] = r_issue_r ? eq_r_r[cand_sel[l]][l] : eq_u_r[cand_sel[l]][l];
      o_w_match[l] = u_move_r ? eq_u_r[cand_sel[l]][l] : eq_w_r[cand_sel[l]][l];
      o_write_match[l] = (next_match[l] && o_next_writes[l]) || (r_match[l] && o_r_writes[l]) ||
          (u_match[l] && o_u_writes[l]);
    end
  end

endmodule
