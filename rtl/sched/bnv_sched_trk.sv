// Tracker operation issue and answers

module bnv_sched_trk
  import bnv_pkg::*;
  import bnv_sched_pkg::*;
#(
    parameter int unsigned SLOTS = NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Lookups from the lookahead ring
    input  logic    i_lk_valid,
    output logic    o_lk_ready,
    input  trk_op_t i_lk,

    // Operations queued at bind
    input  logic    i_op_valid,
    output logic    o_op_ready,
    input  trk_op_t i_op,

    // Operations released by placement
    input  logic              i_opb_valid,
    output logic              o_opb_ready,
    input  logic [SLOT_W-1:0] i_opb_slot,
    input  logic [ GEN_W-1:0] i_opb_gen,
    input  logic              i_opb_read,

    // Tracker fields written at bind
    input logic                   i_bind_valid,
    // Slot bits past SLOTS are zero at reduced sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [SLOT_W-1:0] i_bind_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input unit_trk_t              i_bind_trk,

    // Allocation tracker
    output logic     o_trk_valid,
    input  logic     i_trk_ready,
    output trk_op_t  o_trk,
    input  logic     i_trk_rsp_valid,
    output logic     o_trk_rsp_ready,
    input  trk_rsp_t i_trk_rsp,

    // Answers
    output logic                  o_lk_rsp_valid,
    output trk_rsp_t              o_lk_rsp,
    output logic                  o_ack_valid,
    output logic     [SLOT_W-1:0] o_ack_slot,
    output logic                  o_ack_read,
    output logic                  o_ack_err,
    output logic                  o_drain_ack_valid,
    output logic     [SLOT_W-1:0] o_drain_ack_slot,
    input  logic                  i_drain_wait_rsp,

    // Watchdog
    output logic              o_wd_arm_valid,
    output logic [SLOT_W-1:0] o_wd_arm_slot,

    output logic o_idle
);

  localparam int unsigned SLOT_IW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam logic [UNIT_ID_W-1:0] DRAIN_UID = '1;

  logic b_valid_r;
  logic [SLOT_W-1:0] b_slot_r;
  logic [GEN_W-1:0] b_gen_r;
  logic b_read_r;
  unit_trk_t b_trk;
  trk_op_t b_op;
  logic b_take;
  logic b_load;

  logic out_valid_r;
  trk_op_t out_r;
  logic out_load;
  logic a_take;
  logic l_take;

  logic arm_flush_r;
  logic [SLOT_W-1:0] arm_flush_slot_r;
  logic ack_arm;

  // Read the tracker fields of a placed unit
  bnv_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(unit_trk_t)),
      .MACRO(1'b1)
  ) u_trk_ram (
      .clk    (clk),
      .i_we   (i_bind_valid),
      .i_waddr(SLOT_IW'(i_bind_slot)),
      .i_wdata(i_bind_trk),
      .i_re   (b_load),
      .i_raddr(SLOT_IW'(i_opb_slot)),
      .o_rdata(b_trk)
  );

  assign o_opb_ready = rst_n && (!b_valid_r || b_take);
  assign b_load = i_opb_valid && o_opb_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_r <= 1'b0;
    end else if (o_opb_ready) begin
      b_valid_r <= i_opb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_slot_r <= i_opb_slot;
      b_gen_r  <= i_opb_gen;
      b_read_r <= i_opb_read;
    end
  end

  always_comb begin
    b_op = '0;
    b_op.op = b_read_r ? TRK_READ : TRK_MARK;
    b_op.slot = b_slot_r;
    b_op.gen = b_gen_r;
    b_op.ns = b_trk.ns;
    b_op.glba = b_trk.glba;
    b_op.nblocks = b_trk.nblocks;
    b_op.lbads4k = b_trk.lbads4k;
    b_op.meta8 = b_trk.meta8;
    b_op.fua = b_trk.fua;
    b_op.deac = b_trk.deac;
  end

  // Placed units go first, then bind operations, then lookups
  assign out_load = !out_valid_r || i_trk_ready;
  assign b_take = out_load && b_valid_r;
  assign a_take = out_load && !b_valid_r && i_op_valid;
  assign l_take = out_load && !b_valid_r && !i_op_valid && i_lk_valid;
  assign o_op_ready = out_load && !b_valid_r;
  assign o_lk_ready = out_load && !b_valid_r && !i_op_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= b_valid_r || i_op_valid || i_lk_valid;
    end
  end

  // Mark the drain flush in its uid, so that its answer is told from a Flush command's
  always_ff @(posedge clk) begin
    if (b_take) begin
      out_r <= b_op;
    end else if (a_take) begin
      out_r <= i_op;
      if (i_op.drain) begin
        out_r.uid <= DRAIN_UID;
      end
    end else if (l_take) begin
      out_r <= i_lk;
    end
  end

  assign o_trk_valid = out_valid_r;
  assign o_trk = out_r;

  // Arm the watchdog for a Flush command's flush once the tracker takes it
  // The drain flush is armed on its answer instead, because the tracker holds it until the
  // walker has emptied the table and that wait must not count as back-end time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_flush_r <= 1'b0;
    end else begin
      arm_flush_r <= out_valid_r && i_trk_ready && (out_r.op == TRK_FLUSH) && !out_r.drain;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_r && i_trk_ready) begin
      arm_flush_slot_r <= out_r.slot;
    end
  end

  // Route answers, holding them while a flush arm goes out
  assign o_trk_rsp_ready = rst_n && !arm_flush_r;
  assign o_lk_rsp_valid = i_trk_rsp_valid && o_trk_rsp_ready && (i_trk_rsp.op == TRK_LOOKUP);
  assign o_lk_rsp = i_trk_rsp;
  assign o_ack_valid = i_trk_rsp_valid && o_trk_rsp_ready &&
                       ((i_trk_rsp.op == TRK_READ) || (i_trk_rsp.op == TRK_MARK));
  assign o_ack_slot = i_trk_rsp.slot;
  assign o_ack_read = (i_trk_rsp.op == TRK_READ);
  assign o_ack_err = i_trk_rsp.err;

  // Answers of Flush commands are dropped, and the drain's ends the shutdown's write-back wait
  assign o_drain_ack_valid = i_trk_rsp_valid && o_trk_rsp_ready && (i_trk_rsp.op == TRK_FLUSH) &&
                             (i_trk_rsp.uid == DRAIN_UID);
  assign o_drain_ack_slot = i_trk_rsp.slot;

  // Arm on an answer, and on the drain's only while its back-end response is still due
  assign ack_arm = (o_ack_valid && !i_trk_rsp.err) || (o_drain_ack_valid && i_drain_wait_rsp);

  assign o_wd_arm_valid = arm_flush_r || ack_arm;
  assign o_wd_arm_slot = arm_flush_r ? arm_flush_slot_r : i_trk_rsp.slot;

  assign o_idle = !out_valid_r && !b_valid_r;

`ifndef SYNTHESIS
  a_trk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_trk_valid && !i_trk_ready |=> o_trk_valid && $stable(
      o_trk
  ));
  a_lk_take :
  assert property (@(posedge clk) disable iff (!rst_n) i_lk_valid && o_lk_ready |-> l_take);
  a_op_take :
  assert property (@(posedge clk) disable iff (!rst_n) i_op_valid && o_op_ready |-> a_take);
  a_one_arm :
  assert property (@(posedge clk) disable iff (!rst_n) !(arm_flush_r && ack_arm));
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !o_opb_ready && !o_trk_rsp_ready);
`endif

endmodule
