// Round-robin picker

module bnv_rr_pick #(
    parameter  int unsigned WIDTH = 128,
    localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             i_clear,
    input  logic [WIDTH-1:0] i_req,
    input  logic             i_advance,
    input  logic [IDX_W-1:0] i_advance_idx,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  // Requesters above the last grant, kept as a mask to keep the decode off the path
  logic [WIDTH-1:0] upper_r;
  logic [WIDTH-1:0] upper_req;
  logic             upper_any;
  logic [IDX_W-1:0] upper_idx;
  logic [IDX_W-1:0] lower_idx;

  assign upper_req = i_req & upper_r;
  assign upper_any = |upper_req;

  // Find the lowest requester in each half
  always_comb begin
    upper_idx = '0;
    lower_idx = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_idx = IDX_W'(i);
      end
      if (i_req[i]) begin
        lower_idx = IDX_W'(i);
      end
    end
  end

  assign o_valid = |i_req;
  assign o_idx   = upper_any ? upper_idx : lower_idx;

  // Move the mask past the granted index
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      upper_r <= '1;
    end else if (i_advance) begin
      for (int i = 0; i < WIDTH; i++) begin
        upper_r[i] <= (IDX_W'(i) > i_advance_idx);
      end
    end
  end

`ifndef SYNTHESIS
  a_idx_requested :
  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> i_req[o_idx]);
  a_advance_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_advance |-> (32'(i_advance_idx) < WIDTH));
`endif

endmodule
