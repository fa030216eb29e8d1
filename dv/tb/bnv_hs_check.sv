// Handshake reset checker

module bnv_hs_check (
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input logic i_ready
);

  // Accept nothing while in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !i_ready);

  // Offer nothing once a reset edge has cleared the sender
  // A registered valid still holds its pre-reset value in the first reset cycle.
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !i_valid);

endmodule
