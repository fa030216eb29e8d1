// Slot allocator proof harness

module bnv_buf_alloc_fv
  import bnv_pkg::*;
#(
    parameter int unsigned SLOTS = 8
) (
    input logic                     clk,
    input logic                     i_rst_n,
    input logic                     i_alloc_ready,
    input logic                     i_free_valid,
    input logic [$clog2(SLOTS)-1:0] i_free_slot,
    input logic [        SLOTS-1:0] i_kept
);

  localparam int unsigned SLOT_BW = $clog2(SLOTS);

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && i_rst_n;

  // Unit under proof
  logic               alloc_valid;
  logic [SLOT_BW-1:0] alloc_slot;
  logic [  GEN_W-1:0] alloc_gen;
  logic               idle;
  logic               take;

  bnv_buf_alloc #(
      .SLOTS(SLOTS)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .o_alloc_valid(alloc_valid),
      .i_alloc_ready(i_alloc_ready),
      .o_alloc_slot (alloc_slot),
      .o_alloc_gen  (alloc_gen),
      .i_free_valid (i_free_valid),
      .i_free_slot  (i_free_slot),
      .i_kept       (i_kept),
      .o_idle       (idle)
  );

  assign take = alloc_valid && i_alloc_ready;

  // Shadow of the slots held by the environment and of their generations
  logic [SLOTS-1:0] held_r;
  logic [GEN_W-1:0] gen_r [SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_r <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        gen_r[s] <= '0;
      end
    end else begin
      if (take) begin
        held_r[alloc_slot] <= 1'b1;
      end
      if (i_free_valid) begin
        held_r[i_free_slot] <= 1'b0;
        gen_r[i_free_slot]  <= gen_r[i_free_slot] + 1'b1;
      end
    end
  end

  // Free only a held slot, and keep only held slots
  always_comb begin
    if (rst_n) begin
      assume (!i_free_valid || held_r[i_free_slot]);
      assume ((i_kept & ~held_r) == '0);
    end
  end

  // Remember the previous cycle for the progress bound
  logic quiet_d1_r = 1'b0;
  logic offer_d1_r = 1'b0;
  logic all_held_d1_r = 1'b0;

  always_ff @(posedge clk) begin
    quiet_d1_r    <= rst_n;
    offer_d1_r    <= alloc_valid;
    all_held_d1_r <= (held_r == '1);
  end

  always_comb begin
    if (rst_n) begin
      // A slot handed out is not held already
      assert (!take || !held_r[alloc_slot]);
      assert (!alloc_valid || !held_r[alloc_slot]);

      // Every slot is either free in the allocator or held, never both or neither
      assert (u_alloc.free_r == ~held_r);

      // The offered slot is free
      assert (!alloc_valid || u_alloc.free_r[alloc_slot]);

      // Generations step once per free
      for (int s = 0; s < SLOTS; s++) begin
        assert (u_alloc.gen_r[s] == gen_r[s]);
      end

      // Idle exactly when nothing but kept slots is held
      assert (idle == ((held_r & ~i_kept) == '0));

      // A free slot is offered one cycle after a cycle without an offer
      assert (!(quiet_d1_r && !offer_d1_r && !all_held_d1_r && !alloc_valid));
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (held_r == '1);
      cover (take && (alloc_slot == SLOT_BW'(SLOTS - 1)));
      cover (take && held_r == '0 && gen_r[0] == GEN_W'(2));
      cover (i_free_valid && take);
      cover (idle && (held_r != '0));
    end
  end

endmodule
