// Context tag match

module bnv_sched_cam
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned CONTEXTS = CTX_NUM
) (
    input logic clk,

    // Tag written when a context is taken
    input logic             i_we,
    input logic [CTX_W-1:0] i_waddr,
    input logic [TAG_W-1:0] i_wtag,

    // Match against the live contexts
    input  logic [CONTEXTS-1:0] i_live,
    input  logic [   TAG_W-1:0] i_tag,
    output logic                o_hit,
    output logic [   CTX_W-1:0] o_ctx
);

  logic [CONTEXTS-1:0][TAG_W-1:0] tag_r;
  logic [CONTEXTS-1:0] match;

  // Store the tag per context
  always_ff @(posedge clk) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (i_we && (i_waddr == CTX_W'(i))) begin
        tag_r[i] <= i_wtag;
      end
    end
  end

  // Compare and encode, at most one live context holds a tag
  always_comb begin
    o_ctx = '0;
    for (int i = 0; i < CONTEXTS; i++) begin
      match[i] = i_live[i] && (tag_r[i] == i_tag);
      if (match[i]) begin
        o_ctx = o_ctx | CTX_W'(i);
      end
    end
  end

  assign o_hit = (match != '0);

`ifndef SYNTHESIS
  a_tag_unique :
  assert property (@(posedge clk) $onehot0(match));
`endif

endmodule
