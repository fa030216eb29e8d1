// Walker error stream with ready held or raised in reset

module bnv_xerr_reset_fv
  import bnv_pkg::*;
  import bnv_walk_pkg::*;
(
    input logic       clk,
    input logic       i_rst_n,
    input logic       i_drop,
    input logic       i_done_valid,
    input walk_done_t i_done,
    input logic       i_ext_valid,
    input walk_ext_t  i_ext,
    input logic       i_seg_ready
);

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && i_rst_n;

  // Ready as the scheduler gates it, and with the gate inverted
  // The scheduler's response stage takes every error, so its ready before the gate is constant one.
  logic xerr_ready_int;
  logic held_ready;
  logic raised_ready;

  assign xerr_ready_int = 1'b1;
  assign held_ready = rst_n && xerr_ready_int;
  assign raised_ready = rst_n || xerr_ready_int;

  // Two copies on the same inputs
  logic held_done_ready;
  logic held_ext_ready;
  logic held_seg_valid;
  seg_t held_seg;
  logic held_xerr_valid;
  xfer_err_t held_xerr;
  logic held_busy;
  logic raised_done_ready;
  logic raised_ext_ready;
  logic raised_seg_valid;
  seg_t raised_seg;
  logic raised_xerr_valid;
  xfer_err_t raised_xerr;
  logic raised_busy;

  bnv_walk_seg u_held (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_drop      (i_drop),
      .i_done_valid(i_done_valid),
      .o_done_ready(held_done_ready),
      .i_done      (i_done),
      .i_ext_valid (i_ext_valid),
      .o_ext_ready (held_ext_ready),
      .i_ext       (i_ext),
      .o_seg_valid (held_seg_valid),
      .i_seg_ready (i_seg_ready),
      .o_seg       (held_seg),
      .o_xerr_valid(held_xerr_valid),
      .i_xerr_ready(held_ready),
      .o_xerr      (held_xerr),
      .o_busy      (held_busy)
  );

  bnv_walk_seg u_raised (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_drop      (i_drop),
      .i_done_valid(i_done_valid),
      .o_done_ready(raised_done_ready),
      .i_done      (i_done),
      .i_ext_valid (i_ext_valid),
      .o_ext_ready (raised_ext_ready),
      .i_ext       (i_ext),
      .o_seg_valid (raised_seg_valid),
      .i_seg_ready (i_seg_ready),
      .o_seg       (raised_seg),
      .o_xerr_valid(raised_xerr_valid),
      .i_xerr_ready(raised_ready),
      .o_xerr      (raised_xerr),
      .o_busy      (raised_busy)
  );

  // Same handshakes, and the same payload whenever it is offered
  // The copies start from independent register contents, so a payload is compared only with its valid.
  always_comb begin
    if (started_r) begin
      a_done_ready : assert (held_done_ready == raised_done_ready);
      a_ext_ready : assert (held_ext_ready == raised_ext_ready);
      a_seg_valid : assert (held_seg_valid == raised_seg_valid);
      a_seg : assert (!held_seg_valid || held_seg == raised_seg);
      a_xerr_valid : assert (held_xerr_valid == raised_xerr_valid);
      a_xerr : assert (!held_xerr_valid || held_xerr == raised_xerr);
      a_busy : assert (held_busy == raised_busy);
    end
  end

  // Note a reset that meets a held error
  logic reset_on_error_r = 1'b0;

  always_ff @(posedge clk) begin
    if (started_r && !rst_n && held_xerr_valid) begin
      reset_on_error_r <= 1'b1;
    end
  end

  // Reach an error, a reset while it is held, and a new error after that reset
  always_comb begin
    if (started_r) begin
      cover (rst_n && held_xerr_valid);
      cover (!rst_n && held_xerr_valid);
      cover (reset_on_error_r && rst_n && held_xerr_valid);
    end
  end

endmodule
