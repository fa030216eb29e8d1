// FIFO with an empty bypass

module bnv_sched_pass_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic             o_held
);

  logic held_valid;
  logic [WIDTH-1:0] held_data;
  logic bypass_taken;

  // An entry goes straight through when nothing is queued and the consumer takes it
  assign bypass_taken = i_valid && !held_valid && i_ready;

  bnv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_clear(1'b0),
      .i_valid(i_valid && !bypass_taken),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(held_valid),
      .i_ready(i_ready),
      .o_data (held_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level is not needed here
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_valid = held_valid || i_valid;
  assign o_held  = held_valid;
  assign o_data  = held_valid ? held_data : i_data;

`ifndef SYNTHESIS
  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> o_ready);
`endif

endmodule
