// Slot free list

module bnv_buf_alloc
  import bnv_pkg::*;
#(
    parameter  int unsigned SLOTS   = NUM_SLOTS,
    localparam int unsigned SLOT_BW = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Offer
    output logic o_alloc_valid,
    input logic i_alloc_ready,
    output logic [SLOT_BW-1:0] o_alloc_slot,
    output logic [GEN_W-1:0] o_alloc_gen,

    // Return
    input logic i_free_valid,
    input logic [SLOT_BW-1:0] i_free_slot,

    // Status
    input logic [SLOTS-1:0] i_kept,
    output logic o_idle
);

  logic [SLOTS-1:0] free_r;
  logic [GEN_W-1:0] gen_r[SLOTS];
  logic offer_valid_r;
  logic [SLOT_BW-1:0] offer_slot_r;
  logic [SLOTS-1:0] candidates;
  logic candidate_found;
  logic [SLOT_BW-1:0] candidate_slot;
  logic alloc_fire;

  // Pick the lowest free slot other than the one on offer
  always_comb begin
    candidates = free_r;
    if (offer_valid_r) begin
      candidates[offer_slot_r] = 1'b0;
    end
    candidate_found = 1'b0;
    candidate_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (candidates[s]) begin
        candidate_found = 1'b1;
        candidate_slot  = SLOT_BW'(s);
      end
    end
  end

  assign alloc_fire = offer_valid_r && i_alloc_ready;

  // Offer and return slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_r <= '1;
      for (int s = 0; s < SLOTS; s++) begin
        gen_r[s] <= '0;
      end
      offer_valid_r <= 1'b0;
      offer_slot_r  <= '0;
    end else begin
      if (!offer_valid_r || alloc_fire) begin
        offer_valid_r <= candidate_found;
        offer_slot_r  <= candidate_slot;
      end
      if (alloc_fire) begin
        free_r[offer_slot_r] <= 1'b0;
      end
      if (i_free_valid) begin
        free_r[i_free_slot] <= 1'b1;
        gen_r[i_free_slot]  <= gen_r[i_free_slot] + 1'b1;
      end
    end
  end

  // Hide the offer in the first cycle of a reset, before the register clears
  assign o_alloc_valid = offer_valid_r && rst_n;
  assign o_alloc_slot = offer_slot_r;
  assign o_alloc_gen = gen_r[offer_slot_r];
  assign o_idle = &(free_r | i_kept);

`ifndef SYNTHESIS
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_free_valid |-> !free_r[i_free_slot]);
  a_offer_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid_r |-> free_r[offer_slot_r]);
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   offer_valid_r && !i_alloc_ready |=> offer_valid_r && $stable(
      offer_slot_r
  ));
  a_kept_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (i_kept & free_r) == '0);
  a_offer_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !offer_valid_r && (free_r != '0) |=> offer_valid_r);
  logic [SLOT_BW-1:0] freed_slot_r;
  logic [  GEN_W-1:0] freed_gen_r;

  always_ff @(posedge clk) begin
    freed_slot_r <= i_free_slot;
    freed_gen_r  <= gen_r[i_free_slot];
  end

  a_free_gen_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_free_valid |=> gen_r[freed_slot_r] == freed_gen_r + 1'b1);
`endif

endmodule
