// Placement unit accounting

module bnv_dma_units
  import bnv_pkg::*;
#(
    parameter int unsigned SLOTS   = NUM_SLOTS,
    parameter int unsigned RD_TAGS = HOST_RD_TAGS
) (
    input logic clk,
    input logic rst_n,

    input logic i_clear,

    // Segment accepted
    input logic i_open_valid,
    input logic [SLOT_W-1:0] i_open_slot,
    input logic [TAG_W-1:0] i_open_tag,
    input logic i_open_last,

    // Read issued
    input logic i_issue,
    input logic [SLOT_W-1:0] i_issue_slot,
    input logic i_issue_last,

    // Read placed
    input logic i_retire,
    input logic [SLOT_W-1:0] i_retire_slot,
    input logic i_err_valid,
    input logic [SLOT_W-1:0] i_err_slot,

    // Flush of a finished unit
    output logic o_flush_active,
    output logic [SLOT_W-1:0] o_flush_slot,
    output logic [TAG_W-1:0] o_flush_tag,
    output logic o_flush_err,
    input logic i_flush_end,

    output logic o_done_any
);

  localparam int unsigned SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned OUT_W = $clog2(RD_TAGS + 1);

  // Reads in flight per slot, valid only where the slot's zero flag is clear
  logic [OUT_W-1:0] out_r[SLOTS];
  logic [SLOTS-1:0] zero_r;
  logic [SLOTS-1:0] last_r;
  logic [SLOTS-1:0] err_r;
  logic [TAG_W-1:0] tag_r[SLOTS];
  logic [SLOTS-1:0] done;

  logic [SLOT_IDX_W-1:0] open_slot;
  logic [SLOT_IDX_W-1:0] issue_slot;
  logic [SLOT_IDX_W-1:0] retire_slot;
  logic [SLOT_IDX_W-1:0] err_slot;
  logic same_slot;
  logic [OUT_W-1:0] issue_out;
  logic [OUT_W-1:0] retire_out;

  logic flush_active_r;
  logic [SLOT_IDX_W-1:0] flush_slot_r;
  logic pick_found;
  logic [SLOT_IDX_W-1:0] pick;

  // Drop the slot bits above the size
  assign open_slot   = SLOT_IDX_W'(i_open_slot);
  assign issue_slot  = SLOT_IDX_W'(i_issue_slot);
  assign retire_slot = SLOT_IDX_W'(i_retire_slot);
  assign err_slot    = SLOT_IDX_W'(i_err_slot);

  // Read the two counters that may change this cycle
  assign same_slot  = i_issue && i_retire && (issue_slot == retire_slot);
  assign issue_out  = zero_r[issue_slot] ? '0 : out_r[issue_slot];
  assign retire_out = out_r[retire_slot];

  always_ff @(posedge clk) begin
    if (i_issue && !same_slot) begin
      out_r[issue_slot] <= issue_out + 1'b1;
    end
    if (i_retire && !same_slot) begin
      out_r[retire_slot] <= retire_out - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      zero_r <= '1;
    end else begin
      if (i_issue && !same_slot) begin
        zero_r[issue_slot] <= 1'b0;
      end
      if (i_retire && !same_slot) begin
        zero_r[retire_slot] <= (retire_out == OUT_W'(1));
      end
    end
  end

  // Pick the lowest finished unit
  always_comb begin
    done = last_r & zero_r;
    pick_found = 1'b0;
    pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (done[s]) begin
        pick_found = 1'b1;
        pick = SLOT_IDX_W'(s);
      end
    end
  end

  // Track last segments, errors and the flush
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      last_r <= '0;
      err_r <= '0;
      flush_active_r <= 1'b0;
      flush_slot_r <= '0;
    end else begin
      // A bit bucket moves no data but can still end the unit
      if (i_open_valid && i_open_last) begin
        last_r[open_slot] <= 1'b1;
      end
      if (i_issue && i_issue_last) begin
        last_r[issue_slot] <= 1'b1;
      end
      if (i_err_valid) begin
        err_r[err_slot] <= 1'b1;
      end
      if (!flush_active_r && pick_found) begin
        flush_active_r <= 1'b1;
        flush_slot_r   <= pick;
        last_r[pick]   <= 1'b0;
      end else if (i_flush_end) begin
        flush_active_r <= 1'b0;
        err_r[flush_slot_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_open_valid) begin
      tag_r[open_slot] <= i_open_tag;
    end
  end

  assign o_flush_active = flush_active_r;
  assign o_flush_slot = SLOT_W'(flush_slot_r);
  assign o_flush_tag = tag_r[flush_slot_r];
  assign o_flush_err = err_r[flush_slot_r];
  assign o_done_any = (done != '0);

`ifndef SYNTHESIS
  a_out_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) i_retire |-> !zero_r[retire_slot]);
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_issue && !zero_r[issue_slot] |-> out_r[issue_slot] != '1);
  a_open_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_open_valid |-> 32'(i_open_slot) < SLOTS);
  a_issue_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_issue |-> 32'(i_issue_slot) < SLOTS);
  a_retire_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_retire |-> 32'(i_retire_slot) < SLOTS);
  a_err_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) i_err_valid |-> 32'(i_err_slot) < SLOTS);
  a_flush_end_active :
  assert property (@(posedge clk) disable iff (!rst_n) i_flush_end |-> flush_active_r);
`endif

endmodule
