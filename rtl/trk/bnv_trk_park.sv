// Parked bitmap operations

module bnv_trk_park
  import bnv_pkg::*;
  import bnv_trk_pkg::*;
#(
    parameter  int unsigned DEPTH  = CACHE_PARK_DEPTH,
    parameter  int unsigned SETS   = CACHE_SETS,
    localparam int unsigned PTR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LINE_W = $clog2(SETS) + WAY_W
) (
    input logic clk,
    input logic rst_n,

    // Park an operation behind its lines
    input  logic                         i_park,
    input  cop_t                         i_park_op,
    input  logic [      2:0]             i_park_use,
    input  logic [      2:0][LINE_W-1:0] i_park_cline,
    input  logic [      2:0]             i_park_fill,
    input  logic [      2:0]             i_park_pred_valid,
    input  logic [      2:0][ PTR_W-1:0] i_park_pred,
    output logic                         o_full,
    output logic [PTR_W-1:0]             o_free_slot,
    output logic                         o_empty,

    // Line fills
    input logic              i_fill,
    input logic [LINE_W-1:0] i_fill_cline,

    // Pick a ready operation for replay
    output logic                         o_ready,
    output logic [PTR_W-1:0]             o_ready_slot,
    output logic [      2:0]             o_ready_use,
    output logic [      2:0][LINE_W-1:0] o_ready_cline,
    input  logic                         i_take,
    output cop_t                         o_take_op,

    // Replay leaves for the line read
    input logic             i_done,
    input logic [PTR_W-1:0] i_done_slot
);

  // Entries
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0] taken_r;
  logic [DEPTH-1:0][2:0] use_r;
  logic [DEPTH-1:0][2:0][LINE_W-1:0] cline_r;
  logic [DEPTH-1:0][2:0] fill_wait_r;
  logic [DEPTH-1:0][2:0] pred_valid_r;
  logic [DEPTH-1:0][2:0][PTR_W-1:0] pred_r;

  // Operation payloads
  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cop_t))
  ) u_ops (
      .clk    (clk),
      .i_we   (i_park),
      .i_waddr(o_free_slot),
      .i_wdata(i_park_op),
      .i_re   (i_take),
      .i_raddr(o_ready_slot),
      .o_rdata(o_take_op)
  );

  // Lowest free entry
  always_comb begin
    o_free_slot = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        o_free_slot = PTR_W'(i);
      end
    end
  end

  assign o_full  = &valid_r;
  assign o_empty = (valid_r == '0);

  // An entry is ready once its lines are filled and every operation ahead on them has left
  logic [DEPTH-1:0] ready;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ready[i] = valid_r[i] && !taken_r[i] && (fill_wait_r[i] == '0) && (pred_valid_r[i] == '0);
    end
  end

  always_comb begin
    o_ready = 1'b0;
    o_ready_slot = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (ready[i]) begin
        o_ready = 1'b1;
        o_ready_slot = PTR_W'(i);
      end
    end
  end

  assign o_ready_use   = use_r[o_ready_slot];
  assign o_ready_cline = cline_r[o_ready_slot];

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
      taken_r <= '0;
      fill_wait_r <= '0;
      pred_valid_r <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        // Wake the entry when a line it waits for is filled
        for (int l = 0; l < 3; l++) begin
          if (i_fill && (cline_r[i][l] == i_fill_cline)) begin
            fill_wait_r[i][l] <= 1'b0;
          end
        end

        if (i_done && (i_done_slot == PTR_W'(i))) begin
          valid_r[i] <= 1'b0;
          taken_r[i] <= 1'b0;
        end

        // Release the successors of an entry as it is taken. The replay stage holds one
        // operation and passes it on in order, so a successor still reaches the read stage
        // after it.
        if (i_take) begin
          if (o_ready_slot == PTR_W'(i)) begin
            taken_r[i] <= 1'b1;
          end
          for (int l = 0; l < 3; l++) begin
            if (pred_r[i][l] == o_ready_slot) begin
              pred_valid_r[i][l] <= 1'b0;
            end
          end
        end

        // A predecessor already taken, or a fill in this cycle, is never waited for
        if (i_park && (o_free_slot == PTR_W'(i))) begin
          valid_r[i] <= 1'b1;
          taken_r[i] <= 1'b0;
          for (int l = 0; l < 3; l++) begin
            fill_wait_r[i][l] <= i_park_use[l] && i_park_fill[l] &&
                !(i_fill && (i_park_cline[l] == i_fill_cline));
            pred_valid_r[i][l] <= i_park_use[l] && i_park_pred_valid[l] &&
                !taken_r[i_park_pred[l]] && !(i_take && (i_park_pred[l] == o_ready_slot));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_park && (o_free_slot == PTR_W'(i))) begin
        use_r[i]   <= i_park_use;
        cline_r[i] <= i_park_cline;
        pred_r[i]  <= i_park_pred;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) i_park |-> !o_full);
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> o_ready);
  a_fill_then_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_take |-> (fill_wait_r[o_ready_slot] == '0));
  a_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_done |-> valid_r[i_done_slot] && taken_r[i_done_slot]);
`endif

endmodule
